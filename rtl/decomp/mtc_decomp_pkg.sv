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

  // A sequence as the executor sees it. A zero match length marks the last
  // sequence, which carries literals only.
  typedef struct packed {
    logic [StreamLenW-1:0] lit_src;
    logic [PosW-1:0]       lit_len;
    logic [OffsetW-1:0]    offset;
    logic [PosW-1:0]       match_len;
  } decomp_seq_t;

endpackage
