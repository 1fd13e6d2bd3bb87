// Cover points of the verification plan, bound into mtc_top
module mtc_cover
  import mtc_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         rst_n,

  input logic                         host_arvalid_i,
  input logic                         host_arready_o,
  input logic [7:0]                   host_arlen_i,
  input logic [2:0]                   host_arsize_i,
  input logic [1:0]                   host_arburst_i,
  input logic                         host_awvalid_i,
  input logic                         host_awready_o,
  input logic [7:0]                   host_awlen_i,
  input logic [2:0]                   host_awsize_i,
  input logic [1:0]                   host_awburst_i,
  input logic                         host_rvalid_o,
  input logic                         host_rready_i,
  input logic                         host_rlast_o,

  input logic                         far_arvalid_o,
  input logic                         far_arready_i,
  input logic [FarIdW-1:0]            far_arid_o,
  input logic                         far_rvalid_i,
  input logic                         far_rready_o,
  input logic                         far_rlast_i,
  input logic [FarIdW-1:0]            far_rid_i,
  input logic [1:0]                   far_rresp_i,

  input meta_rsp_t                    host_meta_rsp,
  input meta_rsp_t                    mig_meta_rsp,
  input meta_wake_t                   meta_wake,
  input near_req_t [3:0]              near_src_req,
  input near_rsp_t [3:0]              near_src_rsp,
  input err_report_t [ErrSources-1:0] err_reports,
  input decode_done_t                 decomp_done,
  input mig_events_t                  mig_events,
  input logic [Jobs-1:0]              job_slot_free
);
  localparam int unsigned FarIds = 2 ** FarIdW;

  // Flops of the block start from random values, so nothing is sampled before the first reset has been released.
  // The initial value is safe here because this module is never synthesized.
  logic armed_q;
  logic live;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_n) armed_q <= 1'b1;
  end

  assign live = armed_q && rst_n;

  logic ar_fire;
  logic aw_fire;

  assign ar_fire = live && host_arvalid_i && host_arready_o;
  assign aw_fire = live && host_awvalid_i && host_awready_o;

  // Burst types and sizes
  covergroup cg_read_burst @(posedge clk_i);
    cp_burst: coverpoint host_arburst_i iff (ar_fire) {
      bins fixed = {BurstFixed};
      bins incr = {BurstIncr};
      bins wrap = {BurstWrap};
    }
    cp_size: coverpoint host_arsize_i iff (ar_fire) {bins size[] = {[0 : 6]};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_write_burst @(posedge clk_i);
    cp_burst: coverpoint host_awburst_i iff (aw_fire) {
      bins fixed = {BurstFixed};
      bins incr = {BurstIncr};
      bins wrap = {BurstWrap};
    }
    cp_size: coverpoint host_awsize_i iff (aw_fire) {bins size[] = {[0 : 6]};}
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  cg_read_burst  read_burst_cov = new();
  cg_write_burst write_burst_cov = new();

  c_arlen_255: cover property (@(posedge clk_i) ar_fire && host_arlen_i == 8'd255);
  c_awlen_255: cover property (@(posedge clk_i) aw_fire && host_awlen_i == 8'd255);

  // Metadata answers
  c_meta_hit: cover property (@(posedge clk_i)
    live && host_meta_rsp.valid && host_meta_rsp.status == MetaStatOk);
  c_meta_job: cover property (@(posedge clk_i)
    live && host_meta_rsp.valid && host_meta_rsp.status == MetaStatJob);
  c_meta_aborted: cover property (@(posedge clk_i)
    live && mig_meta_rsp.valid && mig_meta_rsp.status == MetaStatAborted);
  c_meta_writeback: cover property (@(posedge clk_i)
    live && near_src_req[NearSrcMeta].aw_valid && near_src_rsp[NearSrcMeta].aw_ready);

  // Retry reasons, from the host or the migration engine
  logic          host_retry;
  logic          mig_retry;

  assign host_retry = live && host_meta_rsp.valid && host_meta_rsp.status == MetaStatRetry;
  assign mig_retry  = live && mig_meta_rsp.valid && mig_meta_rsp.status == MetaStatRetry;

  covergroup cg_retry @(posedge clk_i);
    cp_host: coverpoint host_meta_rsp.reason iff (host_retry) {
      bins miss = {RetryMiss};
      bins mshr_full = {RetryMshrFull};
      bins set_busy = {RetrySetBusy};
      bins locked = {RetryLocked};
      bins no_lock = {RetryNoLock};
      bins set_pinned = {RetrySetPinned};
      bins no_frame = {RetryNoFrame};
    }
    cp_migrate: coverpoint mig_meta_rsp.reason iff (mig_retry) {bins miss = {RetryMiss};}
  endgroup

  cg_retry retry_cov = new();

  // Wake-ups
  c_wake_fill: cover property (@(posedge clk_i) live && meta_wake.fill_valid);
  c_wake_fill_job: cover property (@(posedge clk_i) live && meta_wake.fill_job_valid);
  c_wake_mshr: cover property (@(posedge clk_i) live && meta_wake.mshr_free);
  c_wake_set: cover property (@(posedge clk_i) live && meta_wake.set_valid);
  c_wake_unlock: cover property (@(posedge clk_i) live && meta_wake.unlock_valid);
  c_wake_frame: cover property (@(posedge clk_i) live && meta_wake.frame_free);

  // Error codes, one source a cycle
  logic      err_valid;
  err_code_e err_code;

  always_comb begin
    err_valid = 1'b0;
    err_code  = ErrNone;
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (live && err_reports[source].valid) begin
        err_valid = 1'b1;
        err_code  = err_reports[source].code;
      end
    end
  end

  covergroup cg_errors @(posedge clk_i);
    cp_logged: coverpoint err_code iff (err_valid) {
      bins code[] = {[ErrMetaCorrected : ErrHostNearSlverr]};
    }
    cp_decoded: coverpoint decomp_done.code iff (live && decomp_done.valid) {
      bins clean = {ErrNone};
      bins code[] = {[ErrCrc : ErrFarSlverr]};
    }
  endgroup

  cg_errors errors_cov = new();

  // Far tier errors
  c_far_slverr_last: cover property (@(posedge clk_i)
    live && far_rvalid_i && far_rready_o && far_rlast_i && far_rresp_i == RespSlverr);
  c_far_slverr_mid: cover property (@(posedge clk_i)
    live && far_rvalid_i && far_rready_o && !far_rlast_i && far_rresp_i == RespSlverr);

  // Far reads of four jobs in flight, and beats out of issue order
  logic [FarIds-1:0] far_busy_q;
  logic [FarIdW-1:0] far_last_issued_q;
  int unsigned       far_busy_count;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      far_busy_q        <= '0;
      far_last_issued_q <= '0;
    end else begin
      if (far_arvalid_o && far_arready_i) begin
        far_busy_q[far_arid_o] <= 1'b1;
        far_last_issued_q      <= far_arid_o;
      end
      if (far_rvalid_i && far_rready_o && far_rlast_i) far_busy_q[far_rid_i] <= 1'b0;
    end
  end

  always_comb begin
    far_busy_count = 0;
    for (int unsigned id = 0; id < FarIds; id++) far_busy_count += int'(far_busy_q[id]);
  end

  c_far_four_ids: cover property (@(posedge clk_i) live && far_busy_count >= Jobs);
  c_far_reordered: cover property (@(posedge clk_i)
    live && far_rvalid_i && far_busy_count >= 2 && far_rid_i == far_last_issued_q);
  c_jobs_full: cover property (@(posedge clk_i) live && job_slot_free == '0);

  // Migration outcomes
  c_promotion: cover property (@(posedge clk_i) live && mig_events.promotion);
  c_demotion: cover property (@(posedge clk_i) live && mig_events.demotion);
  c_zero_page: cover property (@(posedge clk_i) live && mig_events.zero_page);
  c_incompressible: cover property (@(posedge clk_i) live && mig_events.incompressible);
  c_aborted: cover property (@(posedge clk_i) live && mig_events.aborted);
  c_empty_ring: cover property (@(posedge clk_i) live && mig_events.empty_ring);
  c_serve: cover property (@(posedge clk_i) live && mig_events.serve);
  c_preempt: cover property (@(posedge clk_i) live && mig_events.preempt);

  // Reset in mid-traffic, and an access in the first cycle after reset
  logic [7:0] reads_open_q;
  logic       in_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 8'(ar_fire) - 8'(host_rvalid_o && host_rready_i && host_rlast_o);
    end
    in_reset_q <= !rst_n;
  end

  c_reset_mid_traffic: cover property (@(posedge clk_i) armed_q && !rst_ni && reads_open_q != '0);
  c_read_after_reset: cover property (@(posedge clk_i) armed_q && in_reset_q && rst_n && ar_fire);
  c_write_after_reset: cover property (@(posedge clk_i) armed_q && in_reset_q && rst_n && aw_fire);
endmodule

bind mtc_top mtc_cover u_cover (.*);
