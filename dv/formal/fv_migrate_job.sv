// Formal harness of one job slot of the migration engine. The metadata unit,
// the allocator, the free path, the error port and the datapath answer
// within fixed bounds, and each frame or far slot the job comes to own is
// tracked until it is freed, retired or committed to the page.
module fv_migrate_job
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
  parameter int unsigned GrantCycles = 2,
  parameter int unsigned StepCycles  = 4,
  parameter int unsigned Timeout     = 3,
  parameter int unsigned Dwell       = 8
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input mtc_cfg_t               cfg_i,
  input logic [FrameCountW-1:0] free_frames_i,
  input logic                   frame_wait_i,
  input job_start_t             start_i,
  input logic                   meta_gnt_i,
  input meta_rsp_t              meta_rsp_i,
  input logic                   alloc_gnt_i,
  input alloc_rsp_t             alloc_rsp_i,
  input comp_result_t           comp_result_i,
  input logic                   drain_gnt_i,
  input logic                   drain_answer_i,
  input logic                   drain_busy_i,
  input logic                   free_gnt_i,
  input logic                   err_gnt_i,
  input job_stat_t              stat_i
);
  localparam int unsigned WaitW = 3;
  localparam int unsigned DwellW = $clog2(Dwell + 1);

  // State encoding of the job
  localparam logic [4:0] StIdle       = 5'd0;
  localparam logic [4:0] StCompress   = 5'd7;
  localparam logic [4:0] StUnlockWait = 5'd16;
  localparam logic [4:0] StSlotWait   = 5'd17;

  meta_req_t   meta_req;
  alloc_req_t  alloc_req;
  logic        drain_req;
  alloc_free_t free;
  err_report_t err;
  mig_events_t events;
  job_ctl_t    ctl;

  mtc_migrate_job #(
    .Slot(0)
  ) u_job (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .free_frames_i (free_frames_i),
    .frame_wait_i  (frame_wait_i),
    .start_i       (start_i),
    .meta_req_o    (meta_req),
    .meta_gnt_i    (meta_gnt_i),
    .meta_rsp_i    (meta_rsp_i),
    .alloc_req_o   (alloc_req),
    .alloc_gnt_i   (alloc_gnt_i),
    .alloc_rsp_i   (alloc_rsp_i),
    .comp_result_i (comp_result_i),
    .drain_req_o   (drain_req),
    .drain_gnt_i   (drain_gnt_i),
    .drain_answer_i(drain_answer_i),
    .drain_busy_i  (drain_busy_i),
    .free_o        (free),
    .free_gnt_i    (free_gnt_i),
    .err_o         (err),
    .err_gnt_i     (err_gnt_i),
    .events_o      (events),
    .ctl_o         (ctl),
    .stat_i        (stat_i)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // Fixed configuration with a short watchdog
  always_ff @(posedge clk_i) if (past_valid_q) assume (cfg_i == $past(cfg_i));
  always_comb assume (cfg_i.job_timeout <= Timeout);

  // A job starts only in an idle slot, as the lock table sees it
  logic start;

  assign start = start_i.valid && start_i.job == '0;
  always_comb if (start) assume (!ctl.active);

  // Locations and pages are drawn from a few values, enough for a job's own
  // frame and slot to meet the page's old ones
  localparam int unsigned SmallW = 2;

  always_comb begin
    assume (start_i.page == '0);
    assume (start_i.fields.frame[FrameW-1:SmallW] == '0);
    assume (start_i.fields.sector[SectorW-1:SmallW] == '0);
    assume (start_i.fields.crc == '0);
    assume (start_i.fields.reserved == '0);
    assume (alloc_rsp_i.index[SectorW-1:SmallW] == '0);
    assume (alloc_rsp_i.sector[SectorW-1:SmallW] == '0);
    assume (comp_result_i.crc == '0);
    assume (meta_rsp_i.fields == '0);
  end

  // Each kind of job starts from the page state that the lookup or the sweep
  // checked when it took the lock
  always_comb begin
    if (start) begin
      unique case (start_i.kind)
        JobDemote:   assume (start_i.fields.state == PageNear);
        JobZeroFill: assume (start_i.fields.state == PageZero);
        default:     assume (start_i.fields.state == PageFar);
      endcase
      assume (start_i.kind inside {JobPromoteRead, JobPromoteWrite, JobZeroFill, JobDemote,
                                   JobPromoteBg});
    end
  end

  // Grants come only to a request, and within GrantCycles
  logic [WaitW-1:0] meta_wait_q;
  logic [WaitW-1:0] alloc_wait_q;
  logic [WaitW-1:0] drain_wait_q;
  logic [WaitW-1:0] free_wait_q;
  logic [WaitW-1:0] err_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_wait_q  <= '0;
      alloc_wait_q <= '0;
      drain_wait_q <= '0;
      free_wait_q  <= '0;
      err_wait_q   <= '0;
    end else begin
      meta_wait_q  <= (meta_req.valid && !meta_gnt_i) ? meta_wait_q + 1'b1 : '0;
      alloc_wait_q <= (alloc_req.valid && !alloc_gnt_i) ? alloc_wait_q + 1'b1 : '0;
      drain_wait_q <= (drain_req && !drain_gnt_i) ? drain_wait_q + 1'b1 : '0;
      free_wait_q  <= (free.valid && !free_gnt_i) ? free_wait_q + 1'b1 : '0;
      err_wait_q   <= (err.valid && !err_gnt_i) ? err_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!meta_gnt_i || meta_req.valid);
    assume (!alloc_gnt_i || alloc_req.valid);
    assume (!drain_gnt_i || drain_req);
    assume (!free_gnt_i || free.valid);
    assume (!err_gnt_i || err.valid);
    if (meta_req.valid && meta_wait_q == WaitW'(GrantCycles - 1)) assume (meta_gnt_i);
    if (alloc_req.valid && alloc_wait_q == WaitW'(GrantCycles - 1)) assume (alloc_gnt_i);
    if (drain_req && drain_wait_q == WaitW'(GrantCycles - 1)) assume (drain_gnt_i);
    if (free.valid && free_wait_q == WaitW'(GrantCycles - 1)) assume (free_gnt_i);
    if (err.valid && err_wait_q == WaitW'(GrantCycles - 1)) assume (err_gnt_i);
  end

  // The metadata unit, the allocator and the drain query answer exactly two
  // cycles after the grant
  logic [1:0]         meta_sent_q;
  meta_op_e [1:0]     meta_op_q;
  logic [1:0]         meta_clean_q;
  meta_fields_t [1:0] meta_fields_q;
  logic [1:0]         alloc_sent_q;
  logic [1:0]         alloc_frame_q;
  logic [1:0][ClassW-1:0] alloc_class_q;
  logic [1:0]         drain_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_sent_q   <= '0;
      meta_op_q     <= '{default: MetaCommit};
      meta_clean_q  <= '0;
      meta_fields_q <= '0;
      alloc_sent_q  <= '0;
      alloc_frame_q <= '0;
      alloc_class_q <= '0;
      drain_sent_q  <= '0;
    end else begin
      meta_sent_q   <= {meta_sent_q[0], meta_gnt_i};
      meta_op_q     <= {meta_op_q[0], meta_req.op};
      meta_clean_q  <= {meta_clean_q[0], meta_req.commit.commit_if_clean};
      meta_fields_q <= {meta_fields_q[0], meta_req.commit.fields};
      alloc_sent_q  <= {alloc_sent_q[0], alloc_gnt_i};
      alloc_frame_q <= {alloc_frame_q[0], alloc_req.size_class == '0};
      alloc_class_q <= {alloc_class_q[0], alloc_req.size_class};
      drain_sent_q  <= {drain_sent_q[0], drain_gnt_i};
    end
  end

  always_comb begin
    assume (meta_rsp_i.valid == meta_sent_q[1]);
    assume (alloc_rsp_i.valid == alloc_sent_q[1]);
    assume (drain_answer_i == drain_sent_q[1]);
    // A frame answer names a frame, and a slot answer its own class
    if (alloc_rsp_i.valid) assume (alloc_rsp_i.size_class == alloc_class_q[1]);
    if (alloc_rsp_i.valid && alloc_frame_q[1]) begin
      assume (alloc_rsp_i.index == alloc_rsp_i.sector);
      assume (alloc_rsp_i.index < SectorW'(1 << FrameW));
    end
    // The job holds its lock, so only a commit conditional on the abort flag
    // can be refused
    if (meta_rsp_i.valid && meta_op_q[1] == MetaCommit && !meta_clean_q[1]) begin
      assume (meta_rsp_i.status == MetaStatOk);
    end
    if (meta_rsp_i.valid && meta_op_q[1] == MetaCommit && meta_clean_q[1]) begin
      assume (meta_rsp_i.status inside {MetaStatOk, MetaStatAborted});
    end
  end

  // The datapath answers each step once, within StepCycles of the job
  // entering it, and the frame writes have their B within StepCycles
  logic decode_step;
  logic compress_step;
  logic [WaitW-1:0] step_wait_q;
  logic [4:0]       state_q;

  assign state_q       = u_job.state_q;
  assign decode_step   = ctl.decode_req && !ctl.frame_pending;
  assign compress_step = state_q == StCompress;

  logic [4:0] state_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_before_q <= StIdle;
      step_wait_q    <= '0;
    end else begin
      state_before_q <= state_q;
      if (state_q != state_before_q) step_wait_q <= WaitW'(1);
      else if (step_wait_q != '1) step_wait_q <= step_wait_q + 1'b1;
    end
  end

  // A compressed page that is neither zero nor incompressible fits in one to
  // seven sectors
  always_comb begin
    if (!comp_result_i.zero && !comp_result_i.incompressible) begin
      assume (comp_result_i.length != '0);
      assume (comp_result_i.length <= StreamLenW'(StreamMaxBytes));
    end
  end

  always_comb begin
    assume (!stat_i.decode_done || decode_step);
    assume (!stat_i.zero_done || ctl.zero_req);
    assume (!stat_i.compress_done || compress_step);
    assume (!stat_i.far_write_done || ctl.far_write_req);
    if (step_wait_q >= WaitW'(StepCycles - 1)) begin
      if (decode_step) assume (stat_i.decode_done);
      if (ctl.zero_req) assume (stat_i.zero_done);
      if (compress_step) assume (stat_i.compress_done);
      if (ctl.far_write_req) assume (stat_i.far_write_done);
      assume (!stat_i.near_write_busy);
      if (state_q == StSlotWait) assume (!stat_i.far_write_open && !stat_i.far_write_busy);
    end
  end

  // Ownership of the job's frame and far slot, and of the page's old frame
  // or old far slot once a commit has taken it from the page
  logic              frame_owed_q;
  logic [SmallW-1:0] frame_q;
  logic              slot_owed_q;
  logic [ClassW-1:0] slot_class_q;
  logic [SmallW-1:0] slot_sector_q;
  logic              old_frame_owed_q;
  logic              old_slot_owed_q;
  job_kind_e         job_kind_q;
  page_state_e       job_state_q;
  logic [SmallW-1:0] job_frame_q;
  logic [ClassW-1:0] job_class_q;
  logic [SmallW-1:0] job_sector_q;
  logic [1:0]        unlocks_q;
  logic [DwellW-1:0] dwell_q;

  logic commit_done;
  logic free_taken;
  logic retire_taken;
  logic frees_frame;
  logic frees_slot;
  logic frees_old_frame;
  logic frees_old_slot;
  logic retires_frame;
  logic retires_slot;
  logic job_ends;

  assign commit_done  = meta_rsp_i.valid && meta_op_q[1] == MetaCommit
                      && meta_rsp_i.status == MetaStatOk;
  assign free_taken   = free.valid && free_gnt_i;
  assign retire_taken = err.valid && err_gnt_i && err.code == ErrRetired;

  assign frees_frame     = free_taken && frame_owed_q && free.size_class == '0
                         && free.location == SectorW'(frame_q);
  assign frees_old_frame = free_taken && old_frame_owed_q && free.size_class == '0
                         && free.location == SectorW'(job_frame_q);
  assign frees_slot      = free_taken && slot_owed_q && free.size_class == slot_class_q
                         && free.location == SectorW'(slot_sector_q);
  assign frees_old_slot  = free_taken && old_slot_owed_q
                         && free.size_class == job_class_q
                         && free.location == SectorW'(job_sector_q);
  assign retires_frame   = retire_taken && frame_owed_q
                         && err.syndrome[SectorW-1:0] == SectorW'(frame_q);
  assign retires_slot    = retire_taken && slot_owed_q
                         && err.syndrome[SectorW-1:0] == SectorW'(slot_sector_q);
  assign job_ends        = ctl.active && u_job.state_d == StIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_owed_q     <= 1'b0;
      frame_q          <= '0;
      slot_owed_q      <= 1'b0;
      slot_class_q     <= '0;
      slot_sector_q    <= '0;
      old_frame_owed_q <= 1'b0;
      old_slot_owed_q  <= 1'b0;
      job_kind_q       <= JobPromoteRead;
      job_state_q      <= PageZero;
      job_frame_q      <= '0;
      job_class_q      <= '0;
      job_sector_q     <= '0;
      unlocks_q        <= '0;
      dwell_q          <= '0;
    end else begin
      if (u_job.state_d != state_q) dwell_q <= '0;
      else if (dwell_q != DwellW'(Dwell)) dwell_q <= dwell_q + 1'b1;

      if (start) begin
        job_kind_q   <= start_i.kind;
        job_state_q  <= start_i.fields.state;
        job_frame_q  <= start_i.fields.frame[SmallW-1:0];
        job_class_q  <= start_i.fields.size_class;
        job_sector_q <= start_i.fields.sector[SmallW-1:0];
        unlocks_q <= '0;
      end

      if (meta_gnt_i && meta_req.op == MetaUnlock) unlocks_q <= unlocks_q + 1'b1;

      // Taken from the allocator
      if (alloc_rsp_i.valid && alloc_rsp_i.ok && alloc_frame_q[1]) begin
        frame_owed_q <= 1'b1;
        frame_q      <= alloc_rsp_i.index[SmallW-1:0];
      end
      if (alloc_rsp_i.valid && alloc_rsp_i.ok && !alloc_frame_q[1]) begin
        slot_owed_q   <= 1'b1;
        slot_class_q  <= alloc_rsp_i.size_class;
        slot_sector_q <= alloc_rsp_i.sector[SmallW-1:0];
      end

      // Given to the page, or taken from it, by a commit
      if (commit_done) begin
        if (meta_fields_q[1].state == PageNear && frame_owed_q
            && meta_fields_q[1].frame == FrameW'(frame_q)) begin
          frame_owed_q <= 1'b0;
          if (job_state_q == PageFar) old_slot_owed_q <= 1'b1;
        end
        if (meta_fields_q[1].state == PageFar && slot_owed_q
            && meta_fields_q[1].sector == SectorW'(slot_sector_q)
            && meta_fields_q[1].size_class == slot_class_q) begin
          slot_owed_q <= 1'b0;
        end
        if (job_kind_q == JobDemote && meta_fields_q[1].state inside {PageFar, PageZero}) begin
          old_frame_owed_q <= 1'b1;
        end
      end

      // Freed or retired
      if (frees_frame || retires_frame) frame_owed_q <= 1'b0;
      if (frees_slot || retires_slot) slot_owed_q <= 1'b0;
      if (frees_old_frame) old_frame_owed_q <= 1'b0;
      if (frees_old_slot) old_slot_owed_q <= 1'b0;
    end
  end

  // Properties, in two proofs because each converges faster alone
`ifdef FV_JOB_BOUND
  always_comb begin
    if (rst_ni && ctl.active) begin
      // Every job ends within its bound: it stays fewer than Dwell cycles in
      // each state, and every step goes to a state of a higher encoding or
      // ends the job, so a job ends within 18 times Dwell cycles of its start
      assert (dwell_q < DwellW'(Dwell));
      if (u_job.state_d != state_q) assert (u_job.state_d > state_q || u_job.state_d == StIdle);
    end
  end
`else
  always_comb begin
    if (rst_ni) begin
      // a free names something the job owns
      if (free_taken) assert (frees_frame || frees_slot || frees_old_frame || frees_old_slot);

      // exactly one unlock a job, and nothing owned once it ends
      assert (unlocks_q <= 2'd1);
      if (job_ends) begin
        assert (unlocks_q == 2'd1);
        assert (!frame_owed_q && !old_frame_owed_q && !old_slot_owed_q);
        assert (!slot_owed_q || frees_slot || retires_slot);
      end
    end
  end
`endif
endmodule
