module mtc_alloc
  import mtc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  mtc_cfg_t               cfg_i,

  input  alloc_req_t             req_i,
  output logic                   req_ready_o,
  output alloc_rsp_t             rsp_o,
  input  alloc_free_t            free_i,
  output logic                   free_ready_o,

  output logic                   frame_avail_o,
  output logic                   frame_freed_o,
  output logic [FrameCountW-1:0] free_frames_o,

  output near_req_t              near_req_o,
  input  near_rsp_t              near_rsp_i,

  output err_report_t            err_o
);
  `include "mtc_assert.svh"
endmodule
