// Migration engine. Job slots, one per lock-table entry, run demand
// promotions, serve jobs, zero fills, demotions and background promotions.
// They share the stream buffers, the compressor, both memory ports and one
// delayed free path, and the CLOCK sweep feeds the background jobs under a
// token-bucket cap.
module mtc_migrate
  import mtc_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    // jobs from the metadata unit
    input  job_start_t             job_start_i,
    output logic        [Jobs-1:0] job_slot_free_o,
    output meta_req_t              meta_req_o,
    input  logic                   meta_req_ready_i,
    input  meta_rsp_t              meta_rsp_i,
    input  meta_wake_t             meta_wake_i,
    input  alloc_free_t            meta_free_i,
    output logic                   meta_free_ready_o,

    // allocator
    output alloc_req_t                    alloc_req_o,
    input  logic                          alloc_req_ready_i,
    input  alloc_rsp_t                    alloc_rsp_i,
    input  logic                          slot_freed_i,
    input  logic        [     ClassW-1:0] slot_freed_class_i,
    output alloc_free_t                   alloc_free_o,
    input  logic                          alloc_free_ready_i,
    input  logic        [FrameCountW-1:0] free_frames_i,
    input  logic                          frame_wait_i,

    // tracker
    output drain_query_t drain_query_o,
    input  logic         drain_busy_i,
    output fwd_line_t    fwd_o,

    // decompressor
    output stream_setup_t decomp_setup_o,
    output stream_beat_t  decomp_beat_o,
    output decode_start_t decomp_start_o,
    input  logic          decomp_start_ready_i,
    output logic          decomp_withdraw_o,
    output logic          decomp_abort_o,
    input  decode_line_t  decomp_line_i,
    output logic          decomp_line_ready_o,
    input  fwd_line_t     decomp_fwd_i,
    output logic          decomp_fwd_ready_o,
    input  decode_done_t  decomp_done_i,

    // compressor
    output comp_line_t   comp_line_o,
    input  logic         comp_line_ready_i,
    output logic         comp_flush_o,
    input  comp_result_t comp_result_i,
    output logic         comp_release_o,
    input  comp_beat_t   comp_beat_i,
    output logic         comp_beat_ready_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i,
    output far_req_t  far_req_o,
    input  far_rsp_t  far_rsp_i,

    output err_report_t err_o,
    output mig_events_t events_o,
    output logic        idle_o
);
  `include "mtc_assert.svh"

  import mtc_migrate_pkg::*;

  if (Jobs != 2 && Jobs != 4) begin : g_jobs
    $error("Jobs must be 2 or 4");
  end

  // One job slot always stays free for demand jobs
  localparam int unsigned BackgroundJobs = (MaxBackgroundJobs < Jobs) ? MaxBackgroundJobs : Jobs - 1;

  localparam int unsigned MetaRequesters = Jobs + 1;
  localparam int unsigned MetaPickW = $clog2(MetaRequesters);

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Job slots
  // ---------------------------------------------------------------------------
  job_ctl_t    [Jobs-1:0] ctl;
  job_stat_t   [Jobs-1:0] stat;
  meta_req_t   [Jobs-1:0] job_meta_req;
  logic        [Jobs-1:0] job_meta_gnt;
  meta_rsp_t   [Jobs-1:0] job_meta_rsp;
  alloc_req_t  [Jobs-1:0] job_alloc_req;
  logic        [Jobs-1:0] job_alloc_gnt;
  alloc_rsp_t  [Jobs-1:0] job_alloc_rsp;
  logic        [Jobs-1:0] job_drain_req;
  logic        [Jobs-1:0] job_drain_gnt;
  logic        [Jobs-1:0] job_drain_answer;
  logic                   job_drain_busy;
  alloc_free_t [Jobs-1:0] job_free;
  logic        [Jobs-1:0] job_free_gnt;
  err_report_t [Jobs-1:0] job_err;
  logic        [Jobs-1:0] job_err_gnt;
  mig_events_t [Jobs-1:0] job_events;
  logic        [Jobs-1:0] job_start;
  logic                   frames_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frames_short_q <= 1'b0;
    else frames_short_q <= (free_frames_i == '0);
  end

  for (genvar j = 0; j < Jobs; j++) begin : g_job
    assign job_start[j] = job_start_i.valid && (job_start_i.job == $bits(job_start_i.job)'(j));

    mtc_migrate_job #(
        .Slot(j)
    ) u_job (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_i         (cfg_i),
        .free_frames_i (free_frames_i),
        .frame_wait_i  (frame_wait_i),
        .start_i       (job_start_i),
        .meta_req_o    (job_meta_req[j]),
        .meta_gnt_i    (job_meta_gnt[j]),
        .meta_rsp_i    (job_meta_rsp[j]),
        .alloc_req_o   (job_alloc_req[j]),
        .alloc_gnt_i   (job_alloc_gnt[j]),
        .alloc_rsp_i   (job_alloc_rsp[j]),
        .comp_result_i (comp_result_i),
        .drain_req_o   (job_drain_req[j]),
        .drain_gnt_i   (job_drain_gnt[j]),
        .drain_answer_i(job_drain_answer[j]),
        .drain_busy_i  (job_drain_busy),
        .free_o        (job_free[j]),
        .free_gnt_i    (job_free_gnt[j]),
        .err_o         (job_err[j]),
        .err_gnt_i     (job_err_gnt[j]),
        .events_o      (job_events[j]),
        .ctl_o         (ctl[j]),
        .stat_i        (stat[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Metadata requests
  // ---------------------------------------------------------------------------
  meta_req_t                      sweep_meta_req;
  logic                           sweep_meta_gnt;
  meta_rsp_t                      sweep_meta_rsp;
  meta_req_t [MetaRequesters-1:0] meta_request;
  meta_req_t                      meta_q;
  logic      [     MetaPickW-1:0] meta_pointer_q;
  logic                           meta_found;
  logic      [     MetaPickW-1:0] meta_pick;
  logic                           meta_load;

  always_comb begin
    for (int j = 0; j < Jobs; j++) meta_request[j] = job_meta_req[j];
    meta_request[Jobs] = sweep_meta_req;
  end

  // Round robin from the pointer, wrapping at the sweep
  always_comb begin
    meta_found = 1'b0;
    meta_pick  = '0;
    for (int offset = MetaRequesters - 1; offset >= 0; offset--) begin
      int unsigned index;
      index = int'(meta_pointer_q) + offset;
      if (index >= MetaRequesters) index = index - MetaRequesters;
      if (meta_request[index].valid) begin
        meta_found = 1'b1;
        meta_pick  = MetaPickW'(index);
      end
    end
  end

  assign meta_load = meta_found && ready_q && (!meta_q.valid || meta_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q         <= '0;
      meta_pointer_q <= '0;
    end else if (meta_load) begin
      meta_q         <= meta_request[meta_pick];
      meta_pointer_q <= (meta_pick == MetaPickW'(MetaRequesters - 1)) ? '0 : meta_pick + 1'b1;
    end else if (meta_req_ready_i) begin
      meta_q.valid <= 1'b0;
    end
  end

  assign meta_req_o = meta_q;

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      job_meta_gnt[j] = meta_load && (meta_pick == MetaPickW'(j));
      job_meta_rsp[j] = meta_rsp_i;
      job_meta_rsp[j].valid = meta_rsp_i.valid && (meta_rsp_i.tag != MetaTagSweep) &&
                              (meta_rsp_i.tag[JobW-1:0] == JobW'(j));
    end
    sweep_meta_gnt       = meta_load && (meta_pick == MetaPickW'(Jobs));
    sweep_meta_rsp       = meta_rsp_i;
    sweep_meta_rsp.valid = meta_rsp_i.valid && (meta_rsp_i.tag == MetaTagSweep);
  end

  // ---------------------------------------------------------------------------
  // Allocator requests, answered in order
  // ---------------------------------------------------------------------------
  alloc_req_t            alloc_q;
  logic       [JobW-1:0] alloc_pointer_q;
  logic                  alloc_found;
  logic       [JobW-1:0] alloc_pick;
  logic                  alloc_load;
  logic                  alloc_order_empty;
  logic       [JobW-1:0] alloc_order_job;

  always_comb begin
    alloc_found = 1'b0;
    alloc_pick  = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = alloc_pointer_q + JobW'(offset);
      if (job_alloc_req[index].valid) begin
        alloc_found = 1'b1;
        alloc_pick  = index;
      end
    end
  end

  assign alloc_load = alloc_found && ready_q && (!alloc_q.valid || alloc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q         <= '0;
      alloc_pointer_q <= '0;
    end else if (alloc_load) begin
      alloc_q         <= job_alloc_req[alloc_pick];
      alloc_pointer_q <= alloc_pick + 1'b1;
    end else if (alloc_req_ready_i) begin
      alloc_q.valid <= 1'b0;
    end
  end

  assign alloc_req_o = alloc_q;

  mtc_fifo #(
      .Width(JobW),
      .Depth(Jobs)
  ) u_alloc_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (alloc_load),
      .data_i (alloc_pick),
      .full_o (),
      .pop_i  (alloc_rsp_i.valid),
      .data_o (alloc_order_job),
      .empty_o(alloc_order_empty),
      .count_o()
  );

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      job_alloc_gnt[j]       = alloc_load && (alloc_pick == JobW'(j));
      job_alloc_rsp[j]       = alloc_rsp_i;
      job_alloc_rsp[j].valid = alloc_rsp_i.valid && (alloc_order_job == JobW'(j));
    end
  end

  // ---------------------------------------------------------------------------
  // Shared datapath
  // ---------------------------------------------------------------------------
  logic                                      reserve_ok;
  logic                                      reserve;
  logic                                      reserve_drop;
  logic                                      background_start;
  logic      [Admitters-1:0]                 admit;
  logic      [Admitters-1:0][      JobW-1:0] admit_job;
  logic      [Admitters-1:0][   ChargeW-1:0] admit_bytes;
  logic      [  Issuers-1:0]                 issue;
  logic      [  Issuers-1:0][      JobW-1:0] issue_job;
  logic      [  Issuers-1:0][   ChargeW-1:0] issue_bytes;
  logic      [     Jobs-1:0]                 stream_holds;
  logic      [     Jobs-1:0][StreamBufW-1:0] stream_buffer;
  logic      [     Jobs-1:0]                 far_read_start;
  logic      [     Jobs-1:0]                 decode_done;
  err_code_e [     Jobs-1:0]                 decode_code;
  logic      [     Jobs-1:0]                 preempted;
  logic                                      preempt_event;
  logic                                      line_valid;
  logic      [     JobW-1:0]                 line_job;
  logic      [    LineW-1:0]                 line_index;
  logic      [NearDataW-1:0]                 line_data;
  logic                                      line_ready;
  logic      [     Jobs-1:0]                 zero_done;
  logic                                      write_valid;
  logic      [     JobW-1:0]                 write_job;
  logic      [   FrameW-1:0]                 write_frame;
  logic      [    LineW-1:0]                 write_line;
  logic      [NearDataW-1:0]                 write_data;
  logic                                      write_background;
  logic                                      write_ready;
  logic      [     Jobs-1:0]                 compress_holds;
  logic      [     Jobs-1:0]                 compress_done;
  err_code_e                                 compress_code;
  logic                                      read_go;
  logic                                      read_stop;
  logic      [     JobW-1:0]                 read_job;
  logic      [   FrameW-1:0]                 read_frame;
  logic      [     Jobs-1:0]                 near_write_busy;
  logic      [     Jobs-1:0]                 near_error;
  logic      [     Jobs-1:0]                 near_busy;
  logic      [     Jobs-1:0]                 far_write_done;
  logic      [     Jobs-1:0]                 far_write_error;
  logic      [     Jobs-1:0]                 far_write_busy;
  logic      [     Jobs-1:0]                 far_write_open;
  logic      [     Jobs-1:0]                 far_busy;

  assign background_start = job_start_i.valid && (job_start_i.kind inside {JobDemote, JobPromoteBg});

  mtc_migrate_bucket #(
      .Jobs(Jobs)
  ) u_bucket (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (cfg_i.enable),
      .rate_bytes_i  (cfg_i.bw_bytes),
      .burst_bytes_i (cfg_i.bw_burst),
      .ctl_i         (ctl),
      .reserve_ok_o  (reserve_ok),
      .reserve_i     (reserve),
      .reserve_drop_i(reserve_drop),
      .start_i       (background_start),
      .start_job_i   (JobW'(job_start_i.job)),
      .admit_i       (admit),
      .admit_job_i   (admit_job),
      .admit_bytes_i (admit_bytes),
      .issue_i       (issue),
      .issue_job_i   (issue_job),
      .issue_bytes_i (issue_bytes)
  );

  mtc_migrate_stream #(
      .Jobs(Jobs)
  ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctl_i           (ctl),
      .enable_i        (cfg_i.enable),
      .admit_o         (admit[AdmitStream]),
      .admit_job_o     (admit_job[AdmitStream]),
      .admit_bytes_o   (admit_bytes[AdmitStream]),
      .holds_o         (stream_holds),
      .buffer_o        (stream_buffer),
      .far_read_start_o(far_read_start),
      .done_o          (decode_done),
      .code_o          (decode_code),
      .preempted_o     (preempted),
      .preempt_event_o (preempt_event),
      .setup_o         (decomp_setup_o),
      .start_o         (decomp_start_o),
      .start_ready_i   (decomp_start_ready_i),
      .withdraw_o      (decomp_withdraw_o),
      .abort_o         (decomp_abort_o),
      .line_i          (decomp_line_i),
      .line_ready_o    (decomp_line_ready_o),
      .fwd_i           (decomp_fwd_i),
      .fwd_ready_o     (decomp_fwd_ready_o),
      .done_i          (decomp_done_i),
      .write_valid_o   (line_valid),
      .write_job_o     (line_job),
      .write_line_o    (line_index),
      .write_data_o    (line_data),
      .write_ready_i   (line_ready),
      .fwd_o           (fwd_o)
  );

  mtc_migrate_frame_writer #(
      .Jobs(Jobs)
  ) u_frame_writer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctl_i             (ctl),
      .zero_done_o       (zero_done),
      .line_valid_i      (line_valid),
      .line_job_i        (line_job),
      .line_i            (line_index),
      .line_data_i       (line_data),
      .line_ready_o      (line_ready),
      .write_valid_o     (write_valid),
      .write_job_o       (write_job),
      .write_frame_o     (write_frame),
      .write_line_o      (write_line),
      .write_data_o      (write_data),
      .write_background_o(write_background),
      .write_ready_i     (write_ready)
  );

  mtc_migrate_demote #(
      .Jobs(Jobs)
  ) u_demote (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctl_i         (ctl),
      .near_error_i  (near_error),
      .enable_i      (cfg_i.enable),
      .admit_o       (admit[AdmitCompress]),
      .admit_job_o   (admit_job[AdmitCompress]),
      .admit_bytes_o (admit_bytes[AdmitCompress]),
      .holds_o       (compress_holds),
      .done_o        (compress_done),
      .code_o        (compress_code),
      .read_go_o     (read_go),
      .read_stop_o   (read_stop),
      .read_job_o    (read_job),
      .read_frame_o  (read_frame),
      .comp_result_i (comp_result_i),
      .comp_flush_o  (comp_flush_o),
      .comp_release_o(comp_release_o)
  );

  mtc_migrate_near #(
      .Jobs(Jobs)
  ) u_near (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .frame_base_i       (cfg_i.frame_base),
      .frames_short_i     (frames_short_q),
      .write_valid_i      (write_valid),
      .write_job_i        (write_job),
      .write_frame_i      (write_frame),
      .write_line_i       (write_line),
      .write_data_i       (write_data),
      .write_background_i (write_background),
      .write_ready_o      (write_ready),
      .read_go_i          (read_go),
      .read_stop_i        (read_stop),
      .read_job_i         (read_job),
      .read_frame_i       (read_frame),
      .comp_line_o        (comp_line_o),
      .comp_line_ready_i  (comp_line_ready_i),
      .clear_i            (job_start),
      .write_busy_o       (near_write_busy),
      .error_o            (near_error),
      .busy_o             (near_busy),
      .read_issue_o       (issue[IssueNearRead]),
      .read_issue_job_o   (issue_job[IssueNearRead]),
      .read_issue_bytes_o (issue_bytes[IssueNearRead]),
      .write_issue_o      (issue[IssueNearWrite]),
      .write_issue_job_o  (issue_job[IssueNearWrite]),
      .write_issue_bytes_o(issue_bytes[IssueNearWrite]),
      .near_req_o         (near_req_o),
      .near_rsp_i         (near_rsp_i)
  );

  mtc_migrate_far #(
      .Jobs(Jobs)
  ) u_far (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctl_i              (ctl),
      .holds_buffer_i     (stream_holds),
      .buffer_i           (stream_buffer),
      .read_start_i       (far_read_start),
      .read_issue_o       (issue[IssueFarRead]),
      .read_issue_job_o   (issue_job[IssueFarRead]),
      .read_issue_bytes_o (issue_bytes[IssueFarRead]),
      .write_issue_o      (issue[IssueFarWrite]),
      .write_issue_job_o  (issue_job[IssueFarWrite]),
      .write_issue_bytes_o(issue_bytes[IssueFarWrite]),
      .beat_o             (decomp_beat_o),
      .comp_beat_i        (comp_beat_i),
      .comp_beat_ready_o  (comp_beat_ready_o),
      .write_done_o       (far_write_done),
      .write_error_o      (far_write_error),
      .write_busy_o       (far_write_busy),
      .write_open_o       (far_write_open),
      .busy_o             (far_busy),
      .far_req_o          (far_req_o),
      .far_rsp_i          (far_rsp_i)
  );

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      stat[j].holds           = stream_holds[j] || compress_holds[j];
      stat[j].decode_done     = decode_done[j];
      stat[j].decode_code     = decode_code[j];
      stat[j].preempted       = preempted[j];
      stat[j].zero_done       = zero_done[j];
      stat[j].compress_done   = compress_done[j];
      stat[j].compress_code   = compress_code;
      stat[j].far_write_done  = far_write_done[j];
      stat[j].far_write_error = far_write_error[j];
      stat[j].far_write_busy  = far_write_busy[j];
      stat[j].far_write_open  = far_write_open[j];
      stat[j].near_write_busy = near_write_busy[j];
      stat[j].near_error      = near_error[j];
      stat[j].ids_busy        = near_busy[j] || far_busy[j];
    end
  end

  // A slot is offered to the lock table only once every memory ID of its
  // last job has had its response, so a late beat can never reach a new job
  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      job_slot_free_o[j] = ready_q && !ctl[j].active && !stat[j].ids_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Delayed free path and drain queries
  // ---------------------------------------------------------------------------
  logic [Jobs-1:0][PageW-1:0] drain_page;

  always_comb begin
    for (int j = 0; j < Jobs; j++) drain_page[j] = ctl[j].page;
  end

  logic free_idle;

  mtc_migrate_free #(
      .Jobs(Jobs)
  ) u_free (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_free_i         (job_free),
      .job_free_gnt_o     (job_free_gnt),
      .meta_free_i        (meta_free_i),
      .meta_free_ready_o  (meta_free_ready_o),
      .alloc_free_o       (alloc_free_o),
      .alloc_free_ready_i (alloc_free_ready_i),
      .page_drain_req_i   (job_drain_req),
      .page_drain_page_i  (drain_page),
      .page_drain_gnt_o   (job_drain_gnt),
      .page_drain_answer_o(job_drain_answer),
      .page_drain_busy_o  (job_drain_busy),
      .drain_query_o      (drain_query_o),
      .drain_busy_i       (drain_busy_i),
      .idle_o             (free_idle)
  );

  // No job holds a slot and no frame or slot waits to be freed. A job that
  // gave up its far burst keeps its slot until the burst ends, so it counts.
  logic jobs_idle;

  always_comb begin
    jobs_idle = free_idle;
    for (int j = 0; j < Jobs; j++) begin
      if (ctl[j].active || stat[j].ids_busy) jobs_idle = 1'b0;
    end
  end

  assign idle_o = jobs_idle;

  logic slot_free_fire;

  assign slot_free_fire = alloc_free_o.valid && alloc_free_ready_i
                       && (alloc_free_o.size_class != '0);

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  logic [JobW:0] background_count;
  logic          background_full;

  always_comb begin
    background_count = '0;
    for (int j = 0; j < Jobs; j++) begin
      background_count = background_count + (JobW + 1)'(ctl[j].active && ctl[j].background);
    end
  end

  assign background_full = (background_count >= (JobW + 1)'(BackgroundJobs));

  // Dry classes, registered off the allocator answer. The refill generation
  // of the class is taken with the answer, so the sweep can tell whether a
  // slot came back after the allocator decided the class was empty.
  logic                                  dry_q;
  logic [     PageW-1:0]                 dry_page_q;
  logic [    ClassW-1:0]                 dry_class_q;
  logic [RefillGenW-1:0]                 dry_generation_q;
  logic [NumClasses-1:0][RefillGenW-1:0] refill_generation;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dry_q            <= 1'b0;
      dry_page_q       <= '0;
      dry_class_q      <= '0;
      dry_generation_q <= '0;
    end else begin
      dry_q            <= alloc_rsp_i.valid && !alloc_rsp_i.ok && (alloc_rsp_i.size_class != '0);
      dry_page_q       <= ctl[alloc_order_job].page;
      dry_class_q      <= alloc_rsp_i.size_class;
      dry_generation_q <= refill_generation[alloc_rsp_i.size_class];
    end
  end

  mtc_migrate_sweep u_sweep (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .free_frames_i      (free_frames_i),
      .background_full_i  (background_full),
      .meta_wake_i        (meta_wake_i),
      .dry_i              (dry_q),
      .dry_page_i         (dry_page_q),
      .dry_class_i        (dry_class_q),
      .dry_generation_i   (dry_generation_q),
      .refill_i           (slot_freed_i),
      .refill_class_i     (slot_freed_class_i),
      .refill_generation_o(refill_generation),
      .reserve_ok_i       (reserve_ok),
      .reserve_o          (reserve),
      .reserve_drop_o     (reserve_drop),
      .meta_req_o         (sweep_meta_req),
      .meta_gnt_i         (sweep_meta_gnt),
      .meta_rsp_i         (sweep_meta_rsp)
  );

  // ---------------------------------------------------------------------------
  // Error reports and events
  // ---------------------------------------------------------------------------
  err_report_t            err_q;
  logic        [JobW-1:0] err_pointer_q;
  logic                   err_found;
  logic        [JobW-1:0] err_pick;
  mig_events_t            events_q;
  mig_events_t            events;

  always_comb begin
    err_found = 1'b0;
    err_pick  = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = err_pointer_q + JobW'(offset);
      if (job_err[index].valid) begin
        err_found = 1'b1;
        err_pick  = index;
      end
    end
  end

  always_comb begin
    job_err_gnt = '0;
    if (err_found) job_err_gnt[err_pick] = 1'b1;
  end

  always_comb begin
    events = '0;
    for (int j = 0; j < Jobs; j++) events = events | job_events[j];
    events.preempt = preempt_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      err_pointer_q <= '0;
      events_q      <= '0;
    end else begin
      err_q       <= job_err[err_pick];
      err_q.valid <= err_found;
      if (err_found) err_pointer_q <= err_pick + 1'b1;
      events_q <= events;
    end
  end

  assign err_o    = err_q;

  assign events_o = events_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [Jobs-1:0] unlocking_q;

  // A job holds nothing once its unlock is sent, because the sweep may lock
  // the same page again for a new job before the old one is idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlocking_q <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        if (!ctl[j].active) unlocking_q[j] <= 1'b0;
        else if (job_meta_gnt[j] && job_meta_req[j].op == MetaUnlock) unlocking_q[j] <= 1'b1;
      end
    end
  end

  // Frame and slot ownership. Only frames and slots the allocator has handed
  // out are checked. A demotion's frame and a promotion's old slot come from
  // the table, and a damaged table can name one frame in two NEAR entries,
  // one slot in two FAR entries or a free one, which the allocator then
  // reports as a double free. The same free can hand a held frame or slot
  // out again, so a job stops counting as the holder once a free of its
  // frame or slot has reached the allocator. The allocator answers two
  // cycles after it takes the entry from its prefetch, so a free in those
  // cycles counts too.
  localparam int unsigned FreeHistory = 2;

  logic                                frame_free_fire;
  logic [       Jobs-1:0]              frame_freed_q;
  logic [       Jobs-1:0]              slot_freed_q;
  logic [       Jobs-1:0]              holds_frame;
  logic [       Jobs-1:0]              holds_slot;

  logic [FreeHistory-1:0]              frame_seen_q;
  logic [FreeHistory-1:0]              free_seen_q;
  logic [FreeHistory-1:0][SectorW-1:0] free_sector_q;
  logic                                answer_frame_freed;
  logic                                answer_freed;

  assign frame_free_fire = alloc_free_o.valid && alloc_free_ready_i
                        && (alloc_free_o.size_class == '0);

  always_comb begin
    answer_frame_freed = frame_free_fire && (alloc_free_o.location == alloc_rsp_i.sector);
    answer_freed       = slot_free_fire && (alloc_free_o.location == alloc_rsp_i.sector);
    for (int k = 0; k < FreeHistory; k++) begin
      if (frame_seen_q[k] && free_sector_q[k] == alloc_rsp_i.sector) answer_frame_freed = 1'b1;
      if (free_seen_q[k] && free_sector_q[k] == alloc_rsp_i.sector) answer_freed = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_seen_q  <= '0;
      free_seen_q   <= '0;
      free_sector_q <= '0;
      frame_freed_q <= '0;
      slot_freed_q  <= '0;
    end else begin
      frame_seen_q  <= {frame_seen_q[FreeHistory-2:0], frame_free_fire};
      free_seen_q   <= {free_seen_q[FreeHistory-2:0], slot_free_fire};
      free_sector_q <= {free_sector_q[FreeHistory-2:0], alloc_free_o.location};
      for (int j = 0; j < Jobs; j++) begin
        if (job_alloc_rsp[j].valid && alloc_rsp_i.size_class == '0) begin
          frame_freed_q[j] <= answer_frame_freed;
        end else if (frame_free_fire && ctl[j].frame_valid
                     && alloc_free_o.location == SectorW'(ctl[j].frame)) begin
          frame_freed_q[j] <= 1'b1;
        end
        if (job_alloc_rsp[j].valid && alloc_rsp_i.size_class != '0) begin
          slot_freed_q[j] <= answer_freed;
        end else if (slot_free_fire && ctl[j].slot_valid
                     && alloc_free_o.location == ctl[j].slot_sector) begin
          slot_freed_q[j] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      holds_frame[j] = !unlocking_q[j] && ctl[j].frame_valid && !frame_freed_q[j];
      holds_slot[j]  = ctl[j].slot_valid && !slot_freed_q[j];
    end
  end

  logic frame_shared;
  logic slot_shared;

  always_comb begin
    frame_shared = 1'b0;
    slot_shared  = 1'b0;
    for (int a = 0; a < Jobs; a++) begin
      for (int b = 0; b < Jobs; b++) begin
        if (a != b) begin
          if (holds_frame[a] && holds_frame[b] && ctl[a].frame == ctl[b].frame) frame_shared = 1'b1;
          if (holds_slot[a] && holds_slot[b] && ctl[a].slot_sector == ctl[b].slot_sector) begin
            slot_shared = 1'b1;
          end
        end
      end
    end
  end

  `MTC_ASSERT(FrameHeldOnce, !frame_shared, clk_i, rst_ni)
  `MTC_ASSERT(SlotHeldOnce, !slot_shared, clk_i, rst_ni)

  // Once its watchdog has fired a job winds down within a fixed number of
  // cycles: an abort, its answers from the metadata unit and its frees. The
  // bound ends at the unlock, because a demotion that left a far burst behind
  // keeps its slot after that until the burst has its B.
  logic [Jobs-1:0][$clog2(WindDownCycles)-1:0] wind_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wind_down_q <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        if (!ctl[j].active || !ctl[j].timeout || unlocking_q[j]) wind_down_q[j] <= '0;
        else if (wind_down_q[j] != '1) wind_down_q[j] <= wind_down_q[j] + 1'b1;
      end
    end
  end

  logic [Jobs-1:0] wound_down;
  logic [Jobs-1:0] retried;
  logic [Jobs-1:0] started_busy;

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      wound_down[j]   = (wind_down_q[j] == '1);
      retried[j]      = job_meta_rsp[j].valid && (job_meta_rsp[j].status == MetaStatRetry);
      started_busy[j] = job_start[j] && !job_slot_free_o[j];
    end
  end

  `MTC_ASSERT(JobEndsWithinBound, wound_down == '0, clk_i, rst_ni)
  `MTC_ASSERT(JobOpsNeverRetried, retried == '0, clk_i, rst_ni)
  `MTC_ASSERT(StartOnFreeSlot, started_busy == '0, clk_i, rst_ni)

  `MTC_ASSERT(BackgroundJobsCapped, background_count <= (JobW + 1)'(BackgroundJobs), clk_i, rst_ni)
  `MTC_ASSERT(FarReadAlwaysReady, far_req_o.r_ready |=> far_req_o.r_ready, clk_i, rst_ni)
  `MTC_ASSERT(AllocAnswerExpected, alloc_rsp_i.valid |-> !alloc_order_empty, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(MetaRequestStable, meta_req_o.valid, meta_req_ready_i, meta_req_o, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(AllocRequestStable, alloc_req_o.valid, alloc_req_ready_i, alloc_req_o, clk_i,
                     rst_ni)
endmodule
