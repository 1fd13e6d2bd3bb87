module mtc_near_arb
  import mtc_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  input  near_req_t [3:0] src_req_i,
  output near_rsp_t [3:0] src_rsp_o,

  output near_req_t near_req_o,
  input  near_rsp_t near_rsp_i
);
  `include "mtc_assert.svh"
endmodule
