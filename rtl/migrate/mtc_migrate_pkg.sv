// Types shared between the sub-modules of the migration engine
package mtc_migrate_pkg;
  import mtc_pkg::*;

  // Outstanding memory traffic per job
  localparam int unsigned NearCountW = 7;
  localparam int unsigned FarCountW = 8;
  localparam int unsigned FarWriteCountW = 2;

  // Near tag fields: {kind, 2'b00, job}
  localparam logic [1:0] NearKindWrite = 2'd0;
  localparam logic [1:0] NearKindRead = 2'd1;

  // Meta tag of the sweep, jobs use their slot number
  localparam logic [MetaTagW-1:0] MetaTagSweep = 8'h80;

  // Demotion reads into the compressor
  localparam int unsigned ReadFifoLines = 8;
  localparam int unsigned ReadChunkLines = 4;

  // Slot-back count per class in the sweep. Only a few slot-backs can fall
  // between the allocator answer and the dry report, so four bits never wrap.
  localparam int unsigned RefillGenW = 4;

  // Delayed free queue
  localparam int unsigned FreeQueueDepth = 16;

  // Token bucket: admissions at the stream buffer and the compressor,
  // bursts issued on the near read, near write, far read and far write paths
  localparam int unsigned ChargeW = 14;
  localparam int unsigned Admitters = 2;
  localparam int unsigned Issuers = 4;
  localparam int unsigned AdmitBytes = PageBytes + StreamMaxBytes;
  localparam int unsigned AdmitStream = 0;
  localparam int unsigned AdmitCompress = 1;
  localparam int unsigned IssueNearRead = 0;
  localparam int unsigned IssueNearWrite = 1;
  localparam int unsigned IssueFarRead = 2;
  localparam int unsigned IssueFarWrite = 3;

  // Cycles a job may take to wind down once its watchdog has fired
  localparam int unsigned WindDownCycles = 4096;

  // Cycles after its watchdog fires that a job still waits for the B of its
  // frame writes before it retires the frame
  localparam int unsigned ExpiredWriteWaitCycles = WindDownCycles / 2;

  // Cycles after its watchdog fires that a demotion still waits for the far
  // port to close its burst before it leaves the burst behind
  localparam int unsigned ExpiredFarWaitCycles = 256;

  // What a job slot asks of the shared datapath
  typedef struct packed {
    logic                  active;
    logic                  background;
    job_kind_e             kind;
    logic [PageW-1:0]      page;
    logic [FrameW-1:0]     frame;
    logic                  frame_valid;
    logic                  frame_pending;
    logic                  decode_req;
    logic                  serve;
    logic [SectorW-1:0]    far_sector;
    logic [StreamLenW-1:0] far_length;
    logic [CrcW-1:0]       far_crc;
    logic                  zero_req;
    logic                  compress_req;
    logic                  far_write_req;
    logic [SectorW-1:0]    slot_sector;
    logic                  slot_valid;
    logic                  timeout;
    logic [ReadTagW-1:0]   fwd_tag;
    logic [LineW-1:0]      fwd_first;
    logic [LineW-1:0]      fwd_last;
  } job_ctl_t;

  // What the shared datapath tells a job slot
  typedef struct packed {
    logic      holds;
    logic      decode_done;
    err_code_e decode_code;
    logic      preempted;
    logic      zero_done;
    logic      compress_done;
    err_code_e compress_code;
    logic      far_write_done;
    logic      far_write_error;
    logic      far_write_busy;
    logic      far_write_open;
    logic      near_write_busy;
    logic      near_error;
    logic      ids_busy;
  } job_stat_t;

endpackage
