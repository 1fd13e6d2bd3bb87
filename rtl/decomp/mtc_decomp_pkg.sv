// Types shared by the decompressor's parser and executor
package mtc_decomp_pkg;
  import mtc_pkg::*;

  // Output positions run from 0 to PageBytes inclusive
  localparam int unsigned PosW = $clog2(PageBytes) + 1;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned MinMatch = 4;
  localparam int unsigned BeatOut = 16;
  localparam int unsigned SeqQueueDepth = 16;
  localparam int unsigned SeqFreeW = $clog2(SeqQueueDepth + 1);

  // Output beat geometry
  localparam int unsigned BeatIdxW = $clog2(BeatOut);
  localparam int unsigned BeatCountW = BeatIdxW + 1;
  localparam int unsigned LitWindow = 2 * FarBeatBytes;
  localparam int unsigned LitIdxW = $clog2(LitWindow);
  localparam int unsigned BeatSeqs = 4;
  localparam int unsigned SeqPopW = $clog2(BeatSeqs + 1);

  // A sequence as the executor sees it. A zero match length marks the last
  // sequence, which carries literals only.
  typedef struct packed {
    logic [StreamLenW-1:0] lit_src;
    logic [PosW-1:0]       lit_len;
    logic [OffsetW-1:0]    offset;
    logic [PosW-1:0]       match_len;
  } decomp_seq_t;

  // The share of one sequence in a planned beat, in beat byte positions.
  // Literals fill [lit_start, match_start) and the match [match_start, stop).
  // Reach is the match offset capped at 16: a match byte below it copies from
  // before the beat, and any other from the byte reach places earlier.
  typedef struct packed {
    logic [BeatCountW-1:0] lit_start;
    logic [BeatCountW-1:0] match_start;
    logic [BeatCountW-1:0] stop;
    logic [LitIdxW-1:0]    lit_index;
    logic [BeatCountW-1:0] reach;
  } beat_span_t;

  // Where one output byte comes from: the literal window, a match read port
  // (one per sequence of the beat) or an earlier byte of the same beat
  typedef enum logic [2:0] {
    FromLit   = 3'd0,
    FromPortA = 3'd1,
    FromPortB = 3'd2,
    FromPortC = 3'd3,
    FromPortD = 3'd4,
    FromBeat  = 3'd5
  } byte_src_e;

  typedef struct packed {
    byte_src_e          src;
    logic [LitIdxW-1:0] index;
  } byte_sel_t;

endpackage
