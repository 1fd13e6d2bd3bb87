// Internal types of the metadata unit
package mtc_meta_pkg;
  import mtc_pkg::*;

  localparam int unsigned VictimSlots = 8;
  localparam int unsigned LockEntries = Jobs;

  // Package structs carry the widest index a legal size can need. The smallest
  // cache has 16 sets, so a row's tag field is wide enough for it.
  localparam int unsigned MinCacheSets = 16;
  localparam int unsigned TagBits = PageW - $clog2(MinCacheSets);
  localparam int unsigned MshrW = $clog2(Mshrs);
  localparam int unsigned FailedRanges = 8;
  localparam int unsigned BlockW = NearAddrW - $clog2(PageBytes);
  localparam int unsigned WbAttempts = 4;
  localparam int unsigned SetMshrLimit = 2;
  localparam int unsigned PlruW = CacheWays - 1;
  localparam int unsigned InitBursts = 8;
  localparam int unsigned FlagSetsPerWord = 8;
  localparam int unsigned FlagSlotW = $clog2(FlagSetsPerWord);

  // Near tag layout: kind in bits 5:4, index below
  localparam logic [1:0] NearKindFill = 2'd0;
  localparam logic [1:0] NearKindWb = 2'd1;
  localparam logic [1:0] NearKindInit = 2'd2;

  typedef enum logic [1:0] {
    PortHost = 2'd0,
    PortMig  = 2'd1,
    PortCtrl = 2'd2
  } meta_port_e;

  typedef enum logic [1:0] {
    PipeRequest = 2'd0,
    PipeFill    = 2'd1,
    PipeWalk    = 2'd2
  } pipe_kind_e;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    meta_fields_t       fields;
  } way_row_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic referenced;
    logic incompressible;
  } way_flags_t;

  // The request that allocated an MSHR, for the job a fill may start
  typedef struct packed {
    logic                valid;
    meta_port_e          port;
    meta_op_e            op;
    logic [MetaTagW-1:0] tag;
    logic [LineW-1:0]    first_line;
    logic [LineW-1:0]    last_line;
  } requester_t;

  typedef struct packed {
    logic                 valid;
    pipe_kind_e           kind;
    meta_port_e           port;
    meta_req_t            req;
    logic [NearAddrW-1:0] entry_addr;
    logic [MshrW-1:0]     mshr;
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
  } pipe_op_t;

  typedef enum logic [2:0] {
    MshrFree     = 3'd0,
    MshrNeedRead = 3'd1,
    MshrWaitRead = 3'd2,
    MshrReady    = 3'd3,
    MshrFilling  = 3'd4,
    MshrParked   = 3'd5
  } mshr_state_e;

  // Fields of a page whose own entry cannot be trusted
  function automatic meta_fields_t quarantined_fields();
    meta_fields_t fields;
    fields       = '0;
    fields.state = PageQuarantined;
    return fields;
  endfunction

  // Tree pseudo-LRU over four ways: bit 0 picks the half, bits 1 and 2 the way
  function automatic logic [WayW-1:0] plru_victim(input logic [PlruW-1:0] plru);
    return plru[0] ? {1'b1, plru[2]} : {1'b0, plru[1]};
  endfunction

  function automatic logic [PlruW-1:0] plru_touch(input logic [PlruW-1:0] plru,
                                                  input logic [WayW-1:0] way);
    logic [PlruW-1:0] next;
    next = plru;
    if (!way[1]) begin
      next[0] = 1'b1;
      next[1] = !way[0];
    end else begin
      next[0] = 1'b0;
      next[2] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [BlockW-1:0] entry_block(input logic [NearAddrW-1:0] addr);
    return addr[NearAddrW-1:NearAddrW-BlockW];
  endfunction

endpackage
