// Domestic-MTC top level. The asynchronous reset is synchronized here, and
// every unit sees the synchronized reset only.
module mtc_top
  import mtc_pkg::*;
#(
    // host port
    parameter int unsigned ReadTrackers = mtc_pkg::ReadTrackers,
    parameter int unsigned WriteTrackers = mtc_pkg::WriteTrackers,
    parameter int unsigned ReadSlots = mtc_pkg::ReadSlots,
    parameter int unsigned WriteSlots = mtc_pkg::WriteSlots,

    // metadata unit
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    parameter int unsigned VictimSlots = mtc_meta_pkg::VictimSlots,
    parameter int unsigned LockEntries = mtc_meta_pkg::LockEntries,

    // control unit
    parameter int unsigned ErrLogEntries = mtc_pkg::ErrLogEntries,

    // compressor
    parameter int unsigned HashEntries = mtc_comp_pkg::HashEntries,

    // allocator and migration engine
    parameter int unsigned PrefetchDepth = mtc_pkg::PrefetchDepth,
    parameter int unsigned Jobs          = mtc_pkg::Jobs
) (
    input logic clk_i,
    input logic rst_ni,

    // host AXI4 slave
    input  logic [    HostIdW-1:0] host_awid_i,
    input  logic [  HostAddrW-1:0] host_awaddr_i,
    input  logic [            7:0] host_awlen_i,
    input  logic [            2:0] host_awsize_i,
    input  logic [            1:0] host_awburst_i,
    input  logic                   host_awlock_i,
    input  logic [            3:0] host_awcache_i,
    input  logic [            2:0] host_awprot_i,
    input  logic [            3:0] host_awqos_i,
    input  logic                   host_awvalid_i,
    output logic                   host_awready_o,
    input  logic [  HostDataW-1:0] host_wdata_i,
    input  logic [HostDataW/8-1:0] host_wstrb_i,
    input  logic                   host_wlast_i,
    input  logic                   host_wvalid_i,
    output logic                   host_wready_o,
    output logic [    HostIdW-1:0] host_bid_o,
    output logic [            1:0] host_bresp_o,
    output logic                   host_bvalid_o,
    input  logic                   host_bready_i,
    input  logic [    HostIdW-1:0] host_arid_i,
    input  logic [  HostAddrW-1:0] host_araddr_i,
    input  logic [            7:0] host_arlen_i,
    input  logic [            2:0] host_arsize_i,
    input  logic [            1:0] host_arburst_i,
    input  logic                   host_arlock_i,
    input  logic [            3:0] host_arcache_i,
    input  logic [            2:0] host_arprot_i,
    input  logic [            3:0] host_arqos_i,
    input  logic                   host_arvalid_i,
    output logic                   host_arready_o,
    output logic [    HostIdW-1:0] host_rid_o,
    output logic [  HostDataW-1:0] host_rdata_o,
    output logic [            1:0] host_rresp_o,
    output logic                   host_rlast_o,
    output logic [  HostUserW-1:0] host_ruser_o,
    output logic                   host_rvalid_o,
    input  logic                   host_rready_i,

    // near-tier AXI4 master
    output logic [    NearIdW-1:0] near_awid_o,
    output logic [  NearAddrW-1:0] near_awaddr_o,
    output logic [            7:0] near_awlen_o,
    output logic [            2:0] near_awsize_o,
    output logic [            1:0] near_awburst_o,
    output logic                   near_awvalid_o,
    input  logic                   near_awready_i,
    output logic [  NearDataW-1:0] near_wdata_o,
    output logic [NearDataW/8-1:0] near_wstrb_o,
    output logic                   near_wlast_o,
    output logic                   near_wvalid_o,
    input  logic                   near_wready_i,
    input  logic [    NearIdW-1:0] near_bid_i,
    input  logic [            1:0] near_bresp_i,
    input  logic                   near_bvalid_i,
    output logic                   near_bready_o,
    output logic [    NearIdW-1:0] near_arid_o,
    output logic [  NearAddrW-1:0] near_araddr_o,
    output logic [            7:0] near_arlen_o,
    output logic [            2:0] near_arsize_o,
    output logic [            1:0] near_arburst_o,
    output logic                   near_arvalid_o,
    input  logic                   near_arready_i,
    input  logic [    NearIdW-1:0] near_rid_i,
    input  logic [  NearDataW-1:0] near_rdata_i,
    input  logic [            1:0] near_rresp_i,
    input  logic                   near_rlast_i,
    input  logic                   near_rvalid_i,
    output logic                   near_rready_o,

    // far-tier AXI4 master
    output logic [    FarIdW-1:0] far_awid_o,
    output logic [  FarAddrW-1:0] far_awaddr_o,
    output logic [           7:0] far_awlen_o,
    output logic [           2:0] far_awsize_o,
    output logic [           1:0] far_awburst_o,
    output logic                  far_awvalid_o,
    input  logic                  far_awready_i,
    output logic [  FarDataW-1:0] far_wdata_o,
    output logic [FarDataW/8-1:0] far_wstrb_o,
    output logic                  far_wlast_o,
    output logic                  far_wvalid_o,
    input  logic                  far_wready_i,
    input  logic [    FarIdW-1:0] far_bid_i,
    input  logic [           1:0] far_bresp_i,
    input  logic                  far_bvalid_i,
    output logic                  far_bready_o,
    output logic [    FarIdW-1:0] far_arid_o,
    output logic [  FarAddrW-1:0] far_araddr_o,
    output logic [           7:0] far_arlen_o,
    output logic [           2:0] far_arsize_o,
    output logic [           1:0] far_arburst_o,
    output logic                  far_arvalid_o,
    input  logic                  far_arready_i,
    input  logic [    FarIdW-1:0] far_rid_i,
    input  logic [  FarDataW-1:0] far_rdata_i,
    input  logic [           1:0] far_rresp_i,
    input  logic                  far_rlast_i,
    input  logic                  far_rvalid_i,
    output logic                  far_rready_o,

    // APB control port
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    output logic irq_o
);
  `include "mtc_assert.svh"

  // The metadata unit hands out job slots sized by the package, so the block
  // takes only the package's job count until that unit has its own parameter
  if (Jobs != mtc_pkg::Jobs) begin : g_bad_jobs
    $error("mtc_top: Jobs must be %0d", mtc_pkg::Jobs);
  end

  logic                              rst_n;
  logic                              rst_early_n;

  mtc_cfg_t                          cfg;

  host_ax_t                          host_ar;
  host_ax_t                          host_aw;
  host_w_t                           host_w;
  host_r_t                           host_r;
  host_b_t                           host_b;

  meta_req_t                         host_meta_req;
  logic                              host_meta_req_ready;
  meta_rsp_t                         host_meta_rsp;
  logic                              host_meta_stale;
  meta_req_t                         mig_meta_req;
  logic                              mig_meta_req_ready;
  meta_rsp_t                         mig_meta_rsp;
  meta_req_t                         ctrl_meta_req;
  logic                              ctrl_meta_req_ready;
  meta_rsp_t                         ctrl_meta_rsp;
  meta_wake_t                        meta_wake;

  job_start_t                        job_start;
  logic            [       Jobs-1:0] job_slot_free;

  fwd_line_t                         fwd;
  drain_query_t                      drain_query;
  logic                              drain_busy;

  alloc_req_t                        alloc_req;
  logic                              alloc_req_ready;
  alloc_rsp_t                        alloc_rsp;
  alloc_free_t                       alloc_free;
  logic                              alloc_free_ready;
  alloc_free_t                       meta_free;
  logic                              meta_free_ready;
  logic                              frame_avail;
  logic                              frame_freed;
  logic                              frame_wait;
  logic                              slot_freed;
  logic            [     ClassW-1:0] slot_freed_class;
  logic            [FrameCountW-1:0] free_frames;
  alloc_cmd_t                        alloc_cmd;
  alloc_cmd_done_t                   alloc_cmd_done;

  stream_setup_t                     decomp_setup;
  stream_beat_t                      decomp_beat;
  decode_start_t                     decomp_start;
  logic                              decomp_start_ready;
  logic                              decomp_withdraw;
  logic                              decomp_abort;
  decode_line_t                      decomp_line;
  logic                              decomp_line_ready;
  fwd_line_t                         decomp_fwd;
  logic                              decomp_fwd_ready;
  decode_done_t                      decomp_done;

  comp_line_t                        comp_line;
  logic                              comp_line_ready;
  logic                              comp_flush;
  comp_result_t                      comp_result;
  logic                              comp_release;
  comp_beat_t                        comp_beat;
  logic                              comp_beat_ready;

  near_req_t       [            3:0] near_src_req;
  near_rsp_t       [            3:0] near_src_rsp;
  near_req_t                         near_req;
  near_rsp_t                         near_rsp;
  far_req_t                          far_req;
  far_rsp_t                          far_rsp;

  err_report_t     [ ErrSources-1:0] err_reports;
  mig_events_t                       mig_events;
  logic                              mig_idle;
  logic                              meta_clean;

  // Reset
  mtc_rst_sync u_rst_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_early_no(rst_early_n),
      .rst_no      (rst_n)
  );

  // Host port mapping
  assign host_aw = '{
          id: host_awid_i,
          addr: host_awaddr_i,
          len: host_awlen_i,
          size: host_awsize_i,
          burst: axi_burst_e'(host_awburst_i),
          lock: host_awlock_i,
          cache: host_awcache_i,
          prot: host_awprot_i,
          qos: host_awqos_i
      };
  assign host_ar = '{
          id: host_arid_i,
          addr: host_araddr_i,
          len: host_arlen_i,
          size: host_arsize_i,
          burst: axi_burst_e'(host_arburst_i),
          lock: host_arlock_i,
          cache: host_arcache_i,
          prot: host_arprot_i,
          qos: host_arqos_i
      };
  assign host_w = '{data: host_wdata_i, strb: host_wstrb_i, last: host_wlast_i};

  assign host_rid_o = host_r.id;
  assign host_rdata_o = host_r.data;
  assign host_rresp_o = host_r.resp;
  assign host_rlast_o = host_r.last;
  assign host_ruser_o = host_r.poison;
  assign host_bid_o = host_b.id;
  assign host_bresp_o = host_b.resp;

  // Host port and request tracker
  mtc_host #(
      .ReadTrackers (ReadTrackers),
      .WriteTrackers(WriteTrackers),
      .ReadSlots    (ReadSlots),
      .WriteSlots   (WriteSlots)
  ) u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rst_early_ni    (rst_early_n),
      .cfg_i           (cfg),
      .ar_valid_i      (host_arvalid_i),
      .ar_i            (host_ar),
      .ar_ready_o      (host_arready_o),
      .aw_valid_i      (host_awvalid_i),
      .aw_i            (host_aw),
      .aw_ready_o      (host_awready_o),
      .w_valid_i       (host_wvalid_i),
      .w_i             (host_w),
      .w_ready_o       (host_wready_o),
      .r_valid_o       (host_rvalid_o),
      .r_o             (host_r),
      .r_ready_i       (host_rready_i),
      .b_valid_o       (host_bvalid_o),
      .b_o             (host_b),
      .b_ready_i       (host_bready_i),
      .meta_req_o      (host_meta_req),
      .meta_req_ready_i(host_meta_req_ready),
      .meta_rsp_i      (host_meta_rsp),
      .meta_wake_i     (meta_wake),
      .meta_stale_o    (host_meta_stale),
      .fwd_i           (fwd),
      .drain_query_i   (drain_query),
      .drain_busy_o    (drain_busy),
      .near_req_o      (near_src_req[NearSrcHost]),
      .near_rsp_i      (near_src_rsp[NearSrcHost]),
      .frame_wait_o    (frame_wait),
      .err_o           (err_reports[ErrSrcHost])
  );

  // Metadata unit
  mtc_meta #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .Mshrs       (Mshrs),
      .VictimSlots (VictimSlots),
      .LockEntries (LockEntries)
  ) u_meta (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .host_req_i      (host_meta_req),
      .host_req_ready_o(host_meta_req_ready),
      .host_rsp_o      (host_meta_rsp),
      .host_stale_i    (host_meta_stale),
      .mig_req_i       (mig_meta_req),
      .mig_req_ready_o (mig_meta_req_ready),
      .mig_rsp_o       (mig_meta_rsp),
      .ctrl_req_i      (ctrl_meta_req),
      .ctrl_req_ready_o(ctrl_meta_req_ready),
      .ctrl_rsp_o      (ctrl_meta_rsp),
      .wake_o          (meta_wake),
      .job_start_o     (job_start),
      .job_slot_free_i (job_slot_free),
      .frame_avail_i   (frame_avail),
      .frame_wait_i    (frame_wait),
      .frame_freed_i   (frame_freed),
      .free_o          (meta_free),
      .free_ready_i    (meta_free_ready),
      .near_req_o      (near_src_req[NearSrcMeta]),
      .near_rsp_i      (near_src_rsp[NearSrcMeta]),
      .err_o           (err_reports[ErrSrcMeta]),
      .clean_o         (meta_clean)
  );

  // Decompressor
  mtc_decomp u_decomp (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .setup_i      (decomp_setup),
      .beat_i       (decomp_beat),
      .start_i      (decomp_start),
      .start_ready_o(decomp_start_ready),
      .withdraw_i   (decomp_withdraw),
      .abort_i      (decomp_abort),
      .line_o       (decomp_line),
      .line_ready_i (decomp_line_ready),
      .fwd_o        (decomp_fwd),
      .fwd_ready_i  (decomp_fwd_ready),
      .done_o       (decomp_done)
  );

  // Compressor
  mtc_comp #(
      .HashEntries(HashEntries)
  ) u_comp (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .line_i      (comp_line),
      .line_ready_o(comp_line_ready),
      .flush_i     (comp_flush),
      .result_o    (comp_result),
      .release_i   (comp_release),
      .beat_o      (comp_beat),
      .beat_ready_i(comp_beat_ready)
  );

  // Allocator
  mtc_alloc #(
      .PrefetchDepth(PrefetchDepth)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .req_i             (alloc_req),
      .req_ready_o       (alloc_req_ready),
      .rsp_o             (alloc_rsp),
      .free_i            (alloc_free),
      .free_ready_o      (alloc_free_ready),
      .frame_avail_o     (frame_avail),
      .frame_freed_o     (frame_freed),
      .slot_freed_o      (slot_freed),
      .slot_freed_class_o(slot_freed_class),
      .free_frames_o     (free_frames),
      .cmd_i             (alloc_cmd),
      .cmd_done_o        (alloc_cmd_done),
      .near_req_o        (near_src_req[NearSrcAlloc]),
      .near_rsp_i        (near_src_rsp[NearSrcAlloc]),
      .err_o             (err_reports[ErrSrcAlloc])
  );

  // Migration engine
  mtc_migrate #(
      .Jobs(Jobs)
  ) u_migrate (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .job_start_i         (job_start),
      .job_slot_free_o     (job_slot_free),
      .meta_req_o          (mig_meta_req),
      .meta_req_ready_i    (mig_meta_req_ready),
      .meta_rsp_i          (mig_meta_rsp),
      .meta_wake_i         (meta_wake),
      .meta_free_i         (meta_free),
      .meta_free_ready_o   (meta_free_ready),
      .alloc_req_o         (alloc_req),
      .alloc_req_ready_i   (alloc_req_ready),
      .alloc_rsp_i         (alloc_rsp),
      .slot_freed_i        (slot_freed),
      .slot_freed_class_i  (slot_freed_class),
      .alloc_free_o        (alloc_free),
      .alloc_free_ready_i  (alloc_free_ready),
      .free_frames_i       (free_frames),
      .frame_wait_i        (frame_wait),
      .drain_query_o       (drain_query),
      .drain_busy_i        (drain_busy),
      .fwd_o               (fwd),
      .decomp_setup_o      (decomp_setup),
      .decomp_beat_o       (decomp_beat),
      .decomp_start_o      (decomp_start),
      .decomp_start_ready_i(decomp_start_ready),
      .decomp_withdraw_o   (decomp_withdraw),
      .decomp_abort_o      (decomp_abort),
      .decomp_line_i       (decomp_line),
      .decomp_line_ready_o (decomp_line_ready),
      .decomp_fwd_i        (decomp_fwd),
      .decomp_fwd_ready_o  (decomp_fwd_ready),
      .decomp_done_i       (decomp_done),
      .comp_line_o         (comp_line),
      .comp_line_ready_i   (comp_line_ready),
      .comp_flush_o        (comp_flush),
      .comp_result_i       (comp_result),
      .comp_release_o      (comp_release),
      .comp_beat_i         (comp_beat),
      .comp_beat_ready_o   (comp_beat_ready),
      .near_req_o          (near_src_req[NearSrcMig]),
      .near_rsp_i          (near_src_rsp[NearSrcMig]),
      .far_req_o           (far_req),
      .far_rsp_i           (far_rsp),
      .err_o               (err_reports[ErrSrcMig]),
      .events_o            (mig_events),
      .idle_o              (mig_idle)
  );

  // Control and error unit
  mtc_ctrl #(
      .ErrLogEntries(ErrLogEntries)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (apb_psel_i),
      .penable_i       (apb_penable_i),
      .pwrite_i        (apb_pwrite_i),
      .paddr_i         (apb_paddr_i),
      .pwdata_i        (apb_pwdata_i),
      .pstrb_i         (apb_pstrb_i),
      .prdata_o        (apb_prdata_o),
      .pready_o        (apb_pready_o),
      .pslverr_o       (apb_pslverr_o),
      .cfg_o           (cfg),
      .meta_req_o      (ctrl_meta_req),
      .meta_req_ready_i(ctrl_meta_req_ready),
      .meta_rsp_i      (ctrl_meta_rsp),
      .err_i           (err_reports),
      .events_i        (mig_events),
      .free_frames_i   (free_frames),
      .jobs_idle_i     (mig_idle),
      .meta_clean_i    (meta_clean),
      .alloc_cmd_o     (alloc_cmd),
      .alloc_cmd_done_i(alloc_cmd_done),
      .irq_o           (irq_o)
  );

  // Near-port arbiter
  mtc_near_arb u_near_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .src_req_i (near_src_req),
      .src_rsp_o (near_src_rsp),
      .near_req_o(near_req),
      .near_rsp_i(near_rsp)
  );

  // Near port mapping
  assign near_awid_o = near_req.aw.id;
  assign near_awaddr_o = near_req.aw.addr;
  assign near_awlen_o = near_req.aw.len;
  assign near_awsize_o = near_req.aw.size;
  assign near_awburst_o = near_req.aw.burst;
  assign near_awvalid_o = near_req.aw_valid;
  assign near_wdata_o = near_req.w.data;
  assign near_wstrb_o = near_req.w.strb;
  assign near_wlast_o = near_req.w.last;
  assign near_wvalid_o = near_req.w_valid;
  assign near_bready_o = near_req.b_ready;
  assign near_arid_o = near_req.ar.id;
  assign near_araddr_o = near_req.ar.addr;
  assign near_arlen_o = near_req.ar.len;
  assign near_arsize_o = near_req.ar.size;
  assign near_arburst_o = near_req.ar.burst;
  assign near_arvalid_o = near_req.ar_valid;
  assign near_rready_o = near_req.r_ready;

  assign near_rsp = '{
          ar_ready: near_arready_i,
          aw_ready: near_awready_i,
          w_ready: near_wready_i,
          r_valid: near_rvalid_i,
          r: '{
              id: near_rid_i,
              data: near_rdata_i,
              resp: axi_resp_e'(near_rresp_i),
              last: near_rlast_i
          },
          b_valid: near_bvalid_i,
          b: '{id: near_bid_i, resp: axi_resp_e'(near_bresp_i)}
      };

  // Far port mapping
  assign far_awid_o = far_req.aw.id;
  assign far_awaddr_o = far_req.aw.addr;
  assign far_awlen_o = far_req.aw.len;
  assign far_awsize_o = far_req.aw.size;
  assign far_awburst_o = far_req.aw.burst;
  assign far_awvalid_o = far_req.aw_valid;
  assign far_wdata_o = far_req.w.data;
  assign far_wstrb_o = far_req.w.strb;
  assign far_wlast_o = far_req.w.last;
  assign far_wvalid_o = far_req.w_valid;
  assign far_bready_o = far_req.b_ready;
  assign far_arid_o = far_req.ar.id;
  assign far_araddr_o = far_req.ar.addr;
  assign far_arlen_o = far_req.ar.len;
  assign far_arsize_o = far_req.ar.size;
  assign far_arburst_o = far_req.ar.burst;
  assign far_arvalid_o = far_req.ar_valid;
  assign far_rready_o = far_req.r_ready;

  assign far_rsp = '{
          ar_ready: far_arready_i,
          aw_ready: far_awready_i,
          w_ready: far_wready_i,
          r_valid: far_rvalid_i,
          r: '{
              id: far_rid_i,
              data: far_rdata_i,
              resp: axi_resp_e'(far_rresp_i),
              last: far_rlast_i
          },
          b_valid: far_bvalid_i,
          b: '{id: far_bid_i, resp: axi_resp_e'(far_bresp_i)}
      };
endmodule
