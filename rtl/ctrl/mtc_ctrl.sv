module mtc_ctrl
  import mtc_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // APB slave
  input  logic                         psel_i,
  input  logic                         penable_i,
  input  logic                         pwrite_i,
  input  logic [ApbAddrW-1:0]          paddr_i,
  input  logic [ApbDataW-1:0]          pwdata_i,
  input  logic [ApbDataW/8-1:0]        pstrb_i,
  output logic [ApbDataW-1:0]          prdata_o,
  output logic                         pready_o,
  output logic                         pslverr_o,

  output mtc_cfg_t                     cfg_o,

  // commands to the metadata unit
  output meta_req_t                    meta_req_o,
  input  logic                         meta_req_ready_i,
  input  meta_rsp_t                    meta_rsp_i,

  // error reports and events
  input  err_report_t [ErrSources-1:0] err_i,
  input  mig_events_t                  events_i,
  input  logic [FrameCountW-1:0]       free_frames_i,

  output logic                         irq_o
);
  `include "mtc_assert.svh"
endmodule
