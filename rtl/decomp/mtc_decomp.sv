module mtc_decomp
  import mtc_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  // stream buffers
  input  stream_setup_t setup_i,
  input  stream_beat_t  beat_i,

  // decode jobs
  input  decode_start_t start_i,
  output logic          start_ready_o,
  input  logic          abort_i,

  // every decoded line, in order, for the new frame
  output decode_line_t  line_o,
  input  logic          line_ready_i,

  // lines of the forward range, after the CRC has checked or poisoned
  output fwd_line_t     fwd_o,
  input  logic          fwd_ready_i,

  output decode_done_t  done_o
);
  `include "mtc_assert.svh"
endmodule
