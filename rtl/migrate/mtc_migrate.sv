module mtc_migrate
  import mtc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  mtc_cfg_t               cfg_i,

  // jobs from the metadata unit
  input  job_start_t             job_start_i,
  output logic [Jobs-1:0]        job_slot_free_o,
  output meta_req_t              meta_req_o,
  input  logic                   meta_req_ready_i,
  input  meta_rsp_t              meta_rsp_i,
  input  meta_wake_t             meta_wake_i,
  input  alloc_free_t            meta_free_i,
  output logic                   meta_free_ready_o,

  // allocator
  output alloc_req_t             alloc_req_o,
  input  logic                   alloc_req_ready_i,
  input  alloc_rsp_t             alloc_rsp_i,
  output alloc_free_t            alloc_free_o,
  input  logic                   alloc_free_ready_i,
  input  logic [FrameCountW-1:0] free_frames_i,

  // tracker
  output drain_query_t           drain_query_o,
  input  logic                   drain_busy_i,
  output fwd_line_t              fwd_o,

  // decompressor
  output stream_setup_t          decomp_setup_o,
  output stream_beat_t           decomp_beat_o,
  output decode_start_t          decomp_start_o,
  input  logic                   decomp_start_ready_i,
  output logic                   decomp_abort_o,
  input  decode_line_t           decomp_line_i,
  output logic                   decomp_line_ready_o,
  input  fwd_line_t              decomp_fwd_i,
  output logic                   decomp_fwd_ready_o,
  input  decode_done_t           decomp_done_i,

  // compressor
  output comp_line_t             comp_line_o,
  input  logic                   comp_line_ready_i,
  output logic                   comp_flush_o,
  input  comp_result_t           comp_result_i,
  output logic                   comp_release_o,
  input  comp_beat_t             comp_beat_i,
  output logic                   comp_beat_ready_o,

  output near_req_t              near_req_o,
  input  near_rsp_t              near_rsp_i,
  output far_req_t               far_req_o,
  input  far_rsp_t               far_rsp_i,

  output err_report_t            err_o,
  output mig_events_t            events_o
);
  `include "mtc_assert.svh"
endmodule
