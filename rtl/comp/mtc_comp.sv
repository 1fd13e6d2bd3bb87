module mtc_comp
  import mtc_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // page lines in order 0 to 63
  input  comp_line_t   line_i,
  output logic         line_ready_o,
  input  logic         flush_i,

  // outcome of the page, then its stream in 32-byte beats
  output comp_result_t result_o,
  input  logic         release_i,
  output comp_beat_t   beat_o,
  input  logic         beat_ready_i
);
  `include "mtc_assert.svh"
endmodule
