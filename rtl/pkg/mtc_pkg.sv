// Shared types, widths and unit interfaces of the controller
package mtc_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned HostAddrW = 39;
  localparam int unsigned NearAddrW = 37;
  localparam int unsigned FarAddrW = 38;
  localparam int unsigned HostDataW = 512;
  localparam int unsigned NearDataW = 512;
  localparam int unsigned FarDataW = 256;
  localparam int unsigned HostIdW = 8;
  localparam int unsigned HostUserW = 1;
  localparam int unsigned NearSrcW = 2;
  localparam int unsigned NearTagW = 6;
  localparam int unsigned NearIdW = NearSrcW + NearTagW;
  localparam int unsigned FarIdW = 4;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam int unsigned LineBytes = 64;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned LinesPerPage = PageBytes / LineBytes;
  localparam int unsigned LineW = $clog2(LinesPerPage);
  localparam int unsigned LineCountW = LineW + 1;
  localparam int unsigned PageW = HostAddrW - $clog2(PageBytes);
  localparam int unsigned PageCountW = PageW + 1;
  localparam int unsigned FrameW = NearAddrW - $clog2(PageBytes);
  localparam int unsigned FrameCountW = FrameW + 1;
  localparam int unsigned SectorBytes = 512;
  localparam int unsigned SectorW = FarAddrW - $clog2(SectorBytes);
  localparam int unsigned SectorCountW = SectorW + 1;
  localparam int unsigned ClassW = 3;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned MaxFarClass = 7;
  localparam int unsigned PrefetchDepth = 32;
  localparam int unsigned StreamLenW = 12;
  localparam int unsigned StreamMaxBytes = MaxFarClass * SectorBytes;
  localparam int unsigned FarBeatBytes = FarDataW / 8;
  localparam int unsigned StreamBeats = StreamMaxBytes / FarBeatBytes;
  localparam int unsigned StreamBeatW = $clog2(StreamBeats + 1);
  localparam int unsigned CrcW = 32;
  localparam int unsigned SyndromeW = 32;

  localparam int unsigned ReadTrackers = 64;
  localparam int unsigned WriteTrackers = 32;
  localparam int unsigned ReadTagW = $clog2(ReadTrackers);
  localparam int unsigned WriteTagW = $clog2(WriteTrackers);
  localparam int unsigned ReadSlots = 64;
  localparam int unsigned WriteSlots = 64;

  localparam int unsigned CacheEntries = 4096;
  localparam int unsigned CacheWays = 4;
  localparam int unsigned CacheSets = CacheEntries / CacheWays;
  localparam int unsigned SetW = $clog2(CacheSets);
  localparam int unsigned WayW = $clog2(CacheWays);
  localparam int unsigned Mshrs = 16;
  localparam int unsigned EntryBytes = 16;

  localparam int unsigned Jobs = 4;
  localparam int unsigned JobW = $clog2(Jobs);
  localparam int unsigned MaxBackgroundJobs = 3;
  localparam int unsigned StreamBuffers = 2;
  localparam int unsigned StreamBufW = $clog2(StreamBuffers);
  localparam int unsigned MetaTagW = 8;

  localparam int unsigned CounterW = 32;
  localparam int unsigned ErrLogEntries = 64;
  localparam int unsigned LogCountW = $clog2(ErrLogEntries + 1);

  // ---------------------------------------------------------------------------
  // AXI constants
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } axi_resp_e;

  localparam logic [2:0] SizeLine = 3'd6;
  localparam logic [2:0] SizeFarBeat = 3'd5;

  // ---------------------------------------------------------------------------
  // Host port channels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [HostAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    axi_burst_e           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } host_ax_t;

  typedef struct packed {
    logic [HostDataW-1:0]   data;
    logic [HostDataW/8-1:0] strb;
    logic                   last;
  } host_w_t;

  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [HostDataW-1:0] data;
    axi_resp_e            resp;
    logic                 last;
    logic                 poison;
  } host_r_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    axi_resp_e          resp;
  } host_b_t;

  // A host burst as the trackers keep it, decoded at its AR or AW handshake
  typedef struct packed {
    logic [HostIdW-1:0]    id;
    logic [PageW-1:0]      page;
    logic [11:0]           addr;
    logic [11:0]           wrap_mask;
    logic [2:0]            size;
    logic                  fixed;
    logic [7:0]            len;
    logic [LineW-1:0]      first;
    logic [LineW-1:0]      last;
    logic [LineW-1:0]      start;
    logic [LineCountW-1:0] count;
  } host_txn_t;

  // ---------------------------------------------------------------------------
  // Near port channels and the master bundle every near source drives
  // ---------------------------------------------------------------------------
  typedef enum logic [NearSrcW-1:0] {
    NearSrcMeta  = 2'd0,
    NearSrcHost  = 2'd1,
    NearSrcAlloc = 2'd2,
    NearSrcMig   = 2'd3
  } near_src_e;

  typedef struct packed {
    logic [NearIdW-1:0]   id;
    logic [NearAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    axi_burst_e           burst;
  } near_ax_t;

  typedef struct packed {
    logic [NearDataW-1:0]   data;
    logic [NearDataW/8-1:0] strb;
    logic                   last;
  } near_w_t;

  typedef struct packed {
    logic [NearIdW-1:0]   id;
    logic [NearDataW-1:0] data;
    axi_resp_e            resp;
    logic                 last;
  } near_r_t;

  typedef struct packed {
    logic [NearIdW-1:0] id;
    axi_resp_e          resp;
  } near_b_t;

  // A source drives only the tag bits of its IDs. The arbiter fills the
  // source field and strips it from R and B on the way back.
  typedef struct packed {
    logic     ar_valid;
    near_ax_t ar;
    logic     ar_background;
    logic     aw_valid;
    near_ax_t aw;
    logic     aw_background;
    logic     w_valid;
    near_w_t  w;
    logic     r_ready;
    logic     b_ready;
  } near_req_t;

  typedef struct packed {
    logic    ar_ready;
    logic    aw_ready;
    logic    w_ready;
    logic    r_valid;
    near_r_t r;
    logic    b_valid;
    near_b_t b;
  } near_rsp_t;

  // ---------------------------------------------------------------------------
  // Far port channels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FarIdW-1:0]   id;
    logic [FarAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    axi_burst_e          burst;
  } far_ax_t;

  typedef struct packed {
    logic [FarDataW-1:0]   data;
    logic [FarDataW/8-1:0] strb;
    logic                  last;
  } far_w_t;

  typedef struct packed {
    logic [FarIdW-1:0]   id;
    logic [FarDataW-1:0] data;
    axi_resp_e           resp;
    logic                last;
  } far_r_t;

  typedef struct packed {
    logic [FarIdW-1:0] id;
    axi_resp_e         resp;
  } far_b_t;

  typedef struct packed {
    logic    ar_valid;
    far_ax_t ar;
    logic    aw_valid;
    far_ax_t aw;
    logic    w_valid;
    far_w_t  w;
    logic    r_ready;
    logic    b_ready;
  } far_req_t;

  typedef struct packed {
    logic   ar_ready;
    logic   aw_ready;
    logic   w_ready;
    logic   r_valid;
    far_r_t r;
    logic   b_valid;
    far_b_t b;
  } far_rsp_t;

  // ---------------------------------------------------------------------------
  // Metadata entry
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PageZero        = 2'd0,
    PageNear        = 2'd1,
    PageFar         = 2'd2,
    PageQuarantined = 2'd3
  } page_state_e;

  localparam int unsigned EntryDataW = 120;
  localparam int unsigned EntryCheckW = 8;
  localparam int unsigned EntryW = EntryDataW + EntryCheckW;
  localparam int unsigned EntryReservedW = 15;

  // Field order is LSB first in the table: state in bits 1:0, check in 127:120
  typedef struct packed {
    logic [EntryReservedW-1:0] reserved;
    logic [CrcW-1:0]           crc;
    logic [StreamLenW-1:0]     length;
    logic [ClassW-1:0]         size_class;
    logic [SectorW-1:0]        sector;
    logic [FrameW-1:0]         frame;
    logic                      incompressible;
    logic                      referenced;
    page_state_e               state;
  } meta_fields_t;

  typedef struct packed {
    logic [EntryCheckW-1:0] check;
    meta_fields_t           fields;
  } meta_entry_t;

  // ---------------------------------------------------------------------------
  // Error codes, as logged and as seen by software
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ErrNone            = 5'd0,
    ErrMetaCorrected   = 5'd1,
    ErrMetaUncorrected = 5'd2,
    ErrMetaRange       = 5'd3,
    ErrMetaFillSlverr  = 5'd4,
    ErrMetaWbSlverr    = 5'd5,
    ErrCrc             = 5'd6,
    ErrFmtZeroOffset   = 5'd7,
    ErrFmtOffsetRange  = 5'd8,
    ErrFmtLiteralOver  = 5'd9,
    ErrFmtMatchOver    = 5'd10,
    ErrFmtInputOver    = 5'd11,
    ErrFmtEndRule      = 5'd12,
    ErrFmtShort        = 5'd13,
    ErrFarSlverr       = 5'd14,
    ErrNearSlverr      = 5'd15,
    ErrJobTimeout      = 5'd16,
    ErrAllocDoubleFree = 5'd17,
    ErrAllocDoubleUse  = 5'd18,
    ErrAllocRange      = 5'd19,
    ErrCapacity        = 5'd20,
    ErrRetired         = 5'd21,
    ErrHostNearSlverr  = 5'd22
  } err_code_e;

  typedef enum logic [1:0] {
    ErrSrcHost  = 2'd0,
    ErrSrcMeta  = 2'd1,
    ErrSrcMig   = 2'd2,
    ErrSrcAlloc = 2'd3
  } err_src_e;

  localparam int unsigned ErrSources = 4;

  // One report a cycle per source. The control unit never back-pressures a
  // report; one that finds the log full is counted as lost.
  typedef struct packed {
    logic                 valid;
    err_code_e            code;
    logic [PageW-1:0]     page;
    logic [SyndromeW-1:0] syndrome;
    logic                 quarantined;
  } err_report_t;

  // Event pulses counted by the control unit
  typedef struct packed {
    logic promotion;
    logic demotion;
    logic zero_page;
    logic incompressible;
    logic aborted;
    logic empty_ring;
    logic serve;
    logic preempt;
  } mig_events_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                    enable;
    logic                                    migrate_enable;
    logic [PageCountW-1:0]                   page_count;
    logic [NearAddrW-1:0]                    table_base;
    logic [NearAddrW-1:0]                    frame_base;
    logic [FrameCountW-1:0]                  frame_count;
    logic [NearAddrW-1:0]                    ring_base;
    logic [NearAddrW-1:0]                    bitmap_base;
    logic [NumClasses-1:1][SectorW-1:0]      class_sector_base;
    logic [NumClasses-1:1][SectorCountW-1:0] class_slot_count;
    logic [FrameCountW-1:0]                  low_watermark;
    logic [FrameCountW-1:0]                  high_watermark;
    logic [31:0]                             bw_bytes;
    logic [31:0]                             bw_burst;
    logic [31:0]                             write_wait_timeout;
    logic [31:0]                             job_timeout;
    logic [15:0]                             retry_backstop;
    logic [PageW-1:0]                        sweep_start;
    logic [15:0]                             sweep_interval;
  } mtc_cfg_t;

  // ---------------------------------------------------------------------------
  // Metadata unit requests and answers
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MetaLookupRead  = 4'd0,
    MetaLookupWrite = 4'd1,
    MetaSweepPeek   = 4'd2,
    MetaLockSweep   = 4'd3,
    MetaCommit      = 4'd4,
    MetaUnlock      = 4'd5,
    MetaQuarantine  = 4'd6,
    MetaRelease     = 4'd7,
    MetaFlush       = 4'd8,
    MetaInit        = 4'd9,
    MetaSetRef      = 4'd10
  } meta_op_e;

  typedef enum logic [2:0] {
    JobPromoteRead  = 3'd0,
    JobPromoteWrite = 3'd1,
    JobZeroFill     = 3'd2,
    JobDemote       = 3'd3,
    JobPromoteBg    = 3'd4
  } job_kind_e;

  typedef enum logic [2:0] {
    MetaStatOk      = 3'd0,
    MetaStatRetry   = 3'd1,
    MetaStatJob     = 3'd2,
    MetaStatFailed  = 3'd3,
    MetaStatAborted = 3'd4
  } meta_status_e;

  typedef enum logic [2:0] {
    RetryMiss      = 3'd0,
    RetryMshrFull  = 3'd1,
    RetrySetBusy   = 3'd2,
    RetryLocked    = 3'd3,
    RetryNoLock    = 3'd4,
    RetrySetPinned = 3'd5,
    RetryNoFrame   = 3'd6,
    RetryBusy      = 3'd7
  } retry_reason_e;

  // Commit outcomes of a job, checked against the lock's abort flag where
  // commit_if_clean is set
  typedef struct packed {
    logic [JobW-1:0] job;
    logic            commit_if_clean;
    meta_fields_t    fields;
  } meta_commit_t;

  typedef struct packed {
    logic                valid;
    meta_op_e            op;
    logic [PageW-1:0]    page;
    logic [MetaTagW-1:0] tag;
    logic [LineW-1:0]    first_line;
    logic [LineW-1:0]    last_line;
    page_state_e         expect_state;
    job_kind_e           job_kind;
    meta_commit_t        commit;
    // Read only with an unlock. A failed write promotion or zero fill sets
    // it, and the writes waiting for the page then answer SLVERR, because a
    // replay would only start the same job again.
    logic                fail_writes;
  } meta_req_t;

  typedef struct packed {
    logic                valid;
    logic [MetaTagW-1:0] tag;
    meta_op_e            op;
    meta_status_e        status;
    retry_reason_e       reason;
    logic [JobW-1:0]     job;
    meta_fields_t        fields;
  } meta_rsp_t;

  // Wake-ups for requesters waiting on a retry
  typedef struct packed {
    logic                fill_valid;
    logic [PageW-1:0]    fill_page;
    logic                fill_job_valid;
    logic [JobW-1:0]     fill_job;
    logic [MetaTagW-1:0] fill_tag;
    logic                mshr_free;
    logic                set_valid;
    logic [SetW-1:0]     set;
    logic                unlock_valid;
    logic [PageW-1:0]    unlock_page;
    logic                unlock_fail_writes;
    logic                frame_free;
  } meta_wake_t;

  // A new lock-table entry, and so a new job, for the migration engine
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    job_kind_e           kind;
    logic [PageW-1:0]    page;
    meta_fields_t        fields;
    logic [ReadTagW-1:0] fwd_tag;
    logic [LineW-1:0]    fwd_first;
    logic [LineW-1:0]    fwd_last;
  } job_start_t;

  // ---------------------------------------------------------------------------
  // Host tracker side channels
  // ---------------------------------------------------------------------------
  // Lines of a demand job forwarded into a read tracker's reserved slots
  typedef struct packed {
    logic                 valid;
    logic [ReadTagW-1:0]  tag;
    logic [LineW-1:0]     line;
    logic [NearDataW-1:0] data;
    logic                 poison;
  } fwd_line_t;

  typedef enum logic [1:0] {
    DrainWritesToPage = 2'd0,
    DrainXlatToFrame  = 2'd1,
    DrainXlatToPage   = 2'd2
  } drain_kind_e;

  // The answer to a drain query comes exactly two cycles after it
  typedef struct packed {
    logic              valid;
    drain_kind_e       kind;
    logic [PageW-1:0]  page;
    logic [FrameW-1:0] frame;
  } drain_query_t;

  // ---------------------------------------------------------------------------
  // Allocator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [ClassW-1:0] size_class;
  } alloc_req_t;

  typedef struct packed {
    logic               valid;
    logic               ok;
    logic [ClassW-1:0]  size_class;
    logic [SectorW-1:0] index;
    logic [SectorW-1:0] sector;
  } alloc_rsp_t;

  // The location is the frame for class 0 and the first sector otherwise
  typedef struct packed {
    logic               valid;
    logic [ClassW-1:0]  size_class;
    logic [SectorW-1:0] location;
  } alloc_free_t;

  // Save and restore of the ring pointers, issued by the control unit one at
  // a time and answered by one done pulse each
  typedef enum logic {
    AllocCmdSave    = 1'b0,
    AllocCmdRestore = 1'b1
  } alloc_cmd_e;

  typedef struct packed {
    logic       valid;
    alloc_cmd_e op;
  } alloc_cmd_t;

  typedef struct packed {
    logic valid;
    logic error;
  } alloc_cmd_done_t;

  // ---------------------------------------------------------------------------
  // Decompressor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [StreamBufW-1:0] buffer;
    logic [StreamLenW-1:0] length;
    logic [CrcW-1:0]       crc;
  } stream_setup_t;

  typedef struct packed {
    logic                   valid;
    logic [StreamBufW-1:0]  buffer;
    logic [StreamBeatW-1:0] beat;
    logic [FarDataW-1:0]    data;
    logic                   error;
  } stream_beat_t;

  typedef struct packed {
    logic                  valid;
    logic [StreamBufW-1:0] buffer;
    logic [JobW-1:0]       job;
    logic                  forward;
    logic [ReadTagW-1:0]   fwd_tag;
    logic [LineW-1:0]      fwd_first;
    logic [LineW-1:0]      fwd_last;
  } decode_start_t;

  typedef struct packed {
    logic                 valid;
    logic [LineW-1:0]     line;
    logic [NearDataW-1:0] data;
  } decode_line_t;

  typedef struct packed {
    logic            valid;
    logic [JobW-1:0] job;
    err_code_e       code;
  } decode_done_t;

  // ---------------------------------------------------------------------------
  // Compressor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [LineW-1:0]     line;
    logic [NearDataW-1:0] data;
  } comp_line_t;

  typedef struct packed {
    logic                  valid;
    logic                  zero;
    logic                  incompressible;
    logic [StreamLenW-1:0] length;
    logic [CrcW-1:0]       crc;
  } comp_result_t;

  typedef struct packed {
    logic                   valid;
    logic [StreamBeatW-1:0] beat;
    logic [FarDataW-1:0]    data;
    logic                   last;
  } comp_beat_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [NearAddrW-1:0] frame_line_addr(input logic [NearAddrW-1:0] frame_base,
                                                           input logic [FrameW-1:0] frame,
                                                           input logic [LineW-1:0] line);
    return frame_base + {frame, line, 6'd0};
  endfunction

  localparam int unsigned EntrySumW = NearAddrW - 4;

  // Written as a Kogge-Stone add, because the flow maps + to a ripple chain
  // and this sum sits on the metadata stage 0 and write-back paths
  function automatic logic [NearAddrW-1:0] entry_addr(input logic [NearAddrW-1:0] table_base,
                                                      input logic [PageW-1:0] page);
    logic [EntrySumW-1:0] addend;
    logic [EntrySumW-1:0] propagate;
    logic [EntrySumW-1:0] group_propagate;
    logic [EntrySumW-1:0] group_generate;
    addend          = EntrySumW'(page);
    propagate       = table_base[NearAddrW-1:4] ^ addend;
    group_propagate = propagate;
    group_generate  = table_base[NearAddrW-1:4] & addend;
    for (int span = 1; span < EntrySumW; span *= 2) begin
      for (int bit_index = EntrySumW - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index]
            | (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return {propagate ^ {group_generate[EntrySumW-2:0], 1'b0}, table_base[3:0]};
  endfunction

endpackage
