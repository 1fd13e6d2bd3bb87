module mtc_host
  import mtc_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  mtc_cfg_t     cfg_i,

  // host AXI4 slave
  input  logic         ar_valid_i,
  input  host_ax_t     ar_i,
  output logic         ar_ready_o,
  input  logic         aw_valid_i,
  input  host_ax_t     aw_i,
  output logic         aw_ready_o,
  input  logic         w_valid_i,
  input  host_w_t      w_i,
  output logic         w_ready_o,
  output logic         r_valid_o,
  output host_r_t      r_o,
  input  logic         r_ready_i,
  output logic         b_valid_o,
  output host_b_t      b_o,
  input  logic         b_ready_i,

  // metadata lookups
  output meta_req_t    meta_req_o,
  input  logic         meta_req_ready_i,
  input  meta_rsp_t    meta_rsp_i,
  input  meta_wake_t   meta_wake_i,

  // lines forwarded by demand jobs
  input  fwd_line_t    fwd_i,

  // drain queries of the delayed free path and the demotion write drain
  input  drain_query_t drain_query_i,
  output logic         drain_busy_o,

  output near_req_t    near_req_o,
  input  near_rsp_t    near_rsp_i,

  output err_report_t  err_o
);
  `include "mtc_assert.svh"
endmodule
