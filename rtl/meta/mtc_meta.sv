module mtc_meta
  import mtc_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  mtc_cfg_t             cfg_i,

  // requesters
  input  meta_req_t            host_req_i,
  output logic                 host_req_ready_o,
  output meta_rsp_t            host_rsp_o,
  input  meta_req_t            mig_req_i,
  output logic                 mig_req_ready_o,
  output meta_rsp_t            mig_rsp_o,
  input  meta_req_t            ctrl_req_i,
  output logic                 ctrl_req_ready_o,
  output meta_rsp_t            ctrl_rsp_o,
  output meta_wake_t           wake_o,

  // jobs created by lookups and sweep locks
  output job_start_t           job_start_o,
  input  logic [Jobs-1:0]      job_slot_free_i,

  // frame supply, for writes that need a frame
  input  logic                 frame_avail_i,
  input  logic                 frame_freed_i,

  // resources released by a release command, to the delayed free path
  output alloc_free_t          free_o,
  input  logic                 free_ready_i,

  output near_req_t            near_req_o,
  input  near_rsp_t            near_rsp_i,

  output err_report_t          err_o
);
  `include "mtc_assert.svh"
endmodule
