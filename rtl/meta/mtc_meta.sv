// Metadata unit. Requests from the host port, the migration engine and the
// control unit share one lookup pipeline over a set-associative write-back
// cache of table entries. Misses read the table through the MSHRs, and dirty
// victims are written back from the victim buffer. A per-page lock table ties
// every migration job to its page until the job commits or unlocks.
module mtc_meta
  import mtc_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    parameter int unsigned VictimSlots = mtc_meta_pkg::VictimSlots,
    parameter int unsigned LockEntries = mtc_meta_pkg::LockEntries
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    // requesters
    input  meta_req_t  host_req_i,
    output logic       host_req_ready_o,
    output meta_rsp_t  host_rsp_o,
    input  logic       host_stale_i,
    input  meta_req_t  mig_req_i,
    output logic       mig_req_ready_o,
    output meta_rsp_t  mig_rsp_o,
    input  meta_req_t  ctrl_req_i,
    output logic       ctrl_req_ready_o,
    output meta_rsp_t  ctrl_rsp_o,
    output meta_wake_t wake_o,

    // jobs created by lookups and sweep locks
    output job_start_t            job_start_o,
    input  logic       [Jobs-1:0] job_slot_free_i,

    // frame supply, for writes that need a frame
    input logic frame_avail_i,
    input logic frame_wait_i,
    input logic frame_freed_i,

    // resources released by a release command, to the delayed free path
    output alloc_free_t free_o,
    input  logic        free_ready_i,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i,

    output err_report_t err_o,
    output logic        clean_o
);
  `include "mtc_assert.svh"
  import mtc_meta_pkg::*;

  localparam int unsigned Sets = CacheEntries / CacheWays;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned MshrBits = $clog2(Mshrs);

  // Legal sizes. The replacement tree is written for four ways, and the near
  // IDs hold four bits of MSHR or victim slot number.
  if (CacheWays != 4) begin : g_bad_ways
    $error("mtc_meta: CacheWays must be 4");
  end
  if (Sets < MinCacheSets || Sets > 2 ** SetW || 2 ** SetBits != Sets) begin : g_bad_entries
    $error("mtc_meta: CacheEntries must be a power of two from 64 to 4096");
  end
  if (Mshrs < 2 || Mshrs > 2 ** (NearTagW - 2)) begin : g_bad_mshrs
    $error("mtc_meta: Mshrs must be from 2 to 16");
  end
  if (VictimSlots < 2 || VictimSlots > 2 ** (NearTagW - 2)) begin : g_bad_victims
    $error("mtc_meta: VictimSlots must be from 2 to 16");
  end
  if (LockEntries < 2 || LockEntries > Jobs) begin : g_bad_locks
    $error("mtc_meta: LockEntries must be from 2 to the job count");
  end

  // Configuration is static while the unit works, so a registered copy costs
  // nothing and keeps the layout adders off the port timing.
  mtc_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // Pipeline
  logic         [    PageW-1:0] s1_page;
  logic                         mshr_match;
  logic         [   MshrBits:0] mshr_set_count;
  logic                         mshr_free_valid;
  logic                         mshr_alloc;
  logic         [NearAddrW-1:0] mshr_alloc_addr;
  requester_t                   mshr_alloc_requester;
  logic                         mshr_alloc_copy;
  meta_fields_t                 mshr_alloc_fields;
  logic                         mshr_ready;
  logic         [ MshrBits-1:0] mshr_ready_index;
  logic         [    PageW-1:0] mshr_ready_page;
  logic                         mshr_inject;
  logic         [ MshrBits-1:0] mshr_fill_index;
  meta_fields_t                 mshr_fill_fields;
  logic                         mshr_fill_dirty;
  requester_t                   mshr_fill_requester;
  logic                         mshr_fill_done;
  logic                         mshr_fill_park;
  logic                         mshr_unpark;
  logic                         mshr_idle;
  logic                         victim_match;
  meta_fields_t                 victim_match_fields;
  logic                         victim_full;
  logic                         victim_empty;
  logic                         victim_push;
  logic         [    PageW-1:0] victim_push_page;
  meta_fields_t                 victim_push_fields;
  logic                         victim_slot_free;
  logic                         victim_done_valid;
  logic         [  SetBits-1:0] victim_done_set;
  logic                         walk_valid;
  logic         [  SetBits-1:0] walk_set;
  logic         [     WayW-1:0] walk_way;
  logic                         walk_accept;
  logic                         start_flush;
  logic                         start_init;
  logic         [ MetaTagW-1:0] start_tag;
  logic                         walker_busy;
  logic                         block_all;
  logic                         clear;
  logic                         scan_read;
  logic         [  SetBits-1:0] scan_set;
  logic         [CacheWays-1:0] scan_dirty;
  logic                         dirtied;
  logic                         pipe_empty;
  logic         [   BlockW-1:0] s1_block;
  logic                         s1_block_hit;
  meta_rsp_t                    pipe_ctrl_rsp;
  meta_rsp_t                    walker_rsp;

  mtc_meta_pipe #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .Mshrs       (Mshrs),
      .LockEntries (LockEntries)
  ) u_pipe (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_q),
      .host_req_i            (host_req_i),
      .host_req_ready_o      (host_req_ready_o),
      .host_rsp_o            (host_rsp_o),
      .host_stale_i          (host_stale_i),
      .mig_req_i             (mig_req_i),
      .mig_req_ready_o       (mig_req_ready_o),
      .mig_rsp_o             (mig_rsp_o),
      .ctrl_req_i            (ctrl_req_i),
      .ctrl_req_ready_o      (ctrl_req_ready_o),
      .ctrl_rsp_o            (pipe_ctrl_rsp),
      .wake_o                (wake_o),
      .job_start_o           (job_start_o),
      .job_slot_free_i       (job_slot_free_i),
      .frame_avail_i         (frame_avail_i),
      .frame_wait_i          (frame_wait_i),
      .frame_freed_i         (frame_freed_i),
      .free_o                (free_o),
      .free_ready_i          (free_ready_i),
      .s1_page_o             (s1_page),
      .mshr_match_i          (mshr_match),
      .mshr_set_count_i      (mshr_set_count),
      .mshr_free_valid_i     (mshr_free_valid),
      .mshr_alloc_o          (mshr_alloc),
      .mshr_alloc_addr_o     (mshr_alloc_addr),
      .mshr_alloc_requester_o(mshr_alloc_requester),
      .mshr_alloc_copy_o     (mshr_alloc_copy),
      .mshr_alloc_fields_o   (mshr_alloc_fields),
      .mshr_ready_i          (mshr_ready),
      .mshr_ready_index_i    (mshr_ready_index),
      .mshr_ready_page_i     (mshr_ready_page),
      .mshr_inject_o         (mshr_inject),
      .mshr_fill_index_o     (mshr_fill_index),
      .mshr_fill_fields_i    (mshr_fill_fields),
      .mshr_fill_dirty_i     (mshr_fill_dirty),
      .mshr_fill_requester_i (mshr_fill_requester),
      .mshr_fill_done_o      (mshr_fill_done),
      .mshr_fill_park_o      (mshr_fill_park),
      .mshr_unpark_o         (mshr_unpark),
      .victim_match_i        (victim_match),
      .victim_match_fields_i (victim_match_fields),
      .victim_full_i         (victim_full),
      .victim_push_o         (victim_push),
      .victim_push_page_o    (victim_push_page),
      .victim_push_fields_o  (victim_push_fields),
      .victim_slot_free_i    (victim_slot_free),
      .victim_done_valid_i   (victim_done_valid),
      .victim_done_set_i     (victim_done_set),
      .walk_valid_i          (walk_valid),
      .walk_set_i            (walk_set),
      .walk_way_i            (walk_way),
      .walk_accept_o         (walk_accept),
      .start_flush_o         (start_flush),
      .start_init_o          (start_init),
      .start_tag_o           (start_tag),
      .walker_busy_i         (walker_busy),
      .block_all_i           (block_all),
      .clear_i               (clear),
      .failed_block_i        (s1_block_hit),
      .scan_read_i           (scan_read),
      .scan_set_i            (scan_set),
      .scan_dirty_o          (scan_dirty),
      .dirtied_o             (dirtied),
      .empty_o               (pipe_empty),
      .s1_block_o            (s1_block)
  );

  // Failed table ranges
  logic [BlockW-1:0] fill_block;
  logic              fill_block_hit;
  logic [BlockW-1:0] write_block;
  logic              write_block_hit;
  logic              range_insert;
  logic [BlockW-1:0] range_insert_block;
  logic              range_insert_new;

  mtc_meta_ranges u_ranges (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .lookup_block_i(s1_block),
      .lookup_hit_o  (s1_block_hit),
      .fill_block_i  (fill_block),
      .fill_hit_o    (fill_block_hit),
      .write_block_i (write_block),
      .write_hit_o   (write_block_hit),
      .insert_i      (range_insert),
      .insert_block_i(range_insert_block),
      .insert_new_o  (range_insert_new)
  );

  // Misses
  err_report_t fill_err;

  mtc_meta_mshr #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .Mshrs       (Mshrs)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_q),
      .clear_i          (clear),
      .page_i           (s1_page),
      .match_o          (mshr_match),
      .set_count_o      (mshr_set_count),
      .free_valid_o     (mshr_free_valid),
      .alloc_i          (mshr_alloc),
      .alloc_addr_i     (mshr_alloc_addr),
      .alloc_requester_i(mshr_alloc_requester),
      .alloc_copy_i     (mshr_alloc_copy),
      .alloc_fields_i   (mshr_alloc_fields),
      .ready_o          (mshr_ready),
      .ready_index_o    (mshr_ready_index),
      .ready_page_o     (mshr_ready_page),
      .inject_i         (mshr_inject),
      .fill_index_i     (mshr_fill_index),
      .fill_fields_o    (mshr_fill_fields),
      .fill_dirty_o     (mshr_fill_dirty),
      .fill_requester_o (mshr_fill_requester),
      .fill_done_i      (mshr_fill_done),
      .fill_park_i      (mshr_fill_park),
      .unpark_i         (mshr_unpark),
      .idle_o           (mshr_idle),
      .range_block_o    (fill_block),
      .range_hit_i      (fill_block_hit),
      .ar_valid_o       (near_req_o.ar_valid),
      .ar_o             (near_req_o.ar),
      .ar_ready_i       (near_rsp_i.ar_ready),
      .r_valid_i        (near_rsp_i.r_valid),
      .r_i              (near_rsp_i.r),
      .err_o            (fill_err)
  );

  // Victims and table writes
  logic        flush_mark;
  logic        flush_pending;
  logic        init_start;
  logic        init_busy;
  logic        init_failed;
  err_report_t write_err;

  mtc_meta_victim #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .VictimSlots (VictimSlots)
  ) u_victim (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_q),
      .page_i              (s1_page),
      .match_o             (victim_match),
      .match_fields_o      (victim_match_fields),
      .full_o              (victim_full),
      .empty_o             (victim_empty),
      .push_i              (victim_push),
      .push_page_i         (victim_push_page),
      .push_fields_i       (victim_push_fields),
      .slot_free_o         (victim_slot_free),
      .done_valid_o        (victim_done_valid),
      .done_set_o          (victim_done_set),
      .flush_mark_i        (flush_mark),
      .flush_pending_o     (flush_pending),
      .init_start_i        (init_start),
      .init_busy_o         (init_busy),
      .init_failed_o       (init_failed),
      .range_block_o       (write_block),
      .range_hit_i         (write_block_hit),
      .range_insert_o      (range_insert),
      .range_insert_block_o(range_insert_block),
      .range_insert_new_i  (range_insert_new),
      .aw_valid_o          (near_req_o.aw_valid),
      .aw_o                (near_req_o.aw),
      .aw_ready_i          (near_rsp_i.aw_ready),
      .w_valid_o           (near_req_o.w_valid),
      .w_o                 (near_req_o.w),
      .w_ready_i           (near_rsp_i.w_ready),
      .b_valid_i           (near_rsp_i.b_valid),
      .b_i                 (near_rsp_i.b),
      .err_o               (write_err)
  );

  // Flush and init
  logic walker_clean;

  mtc_meta_walker #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays)
  ) u_walker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_flush_i  (start_flush),
      .start_init_i   (start_init),
      .start_tag_i    (start_tag),
      .scan_read_o    (scan_read),
      .scan_set_o     (scan_set),
      .scan_dirty_i   (scan_dirty),
      .walk_valid_o   (walk_valid),
      .walk_set_o     (walk_set),
      .walk_way_o     (walk_way),
      .walk_accept_i  (walk_accept),
      .pipe_empty_i   (pipe_empty),
      .mshr_idle_i    (mshr_idle),
      .victim_empty_i (victim_empty),
      .flush_mark_o   (flush_mark),
      .flush_pending_i(flush_pending),
      .clear_o        (clear),
      .init_start_o   (init_start),
      .init_busy_i    (init_busy),
      .init_failed_i  (init_failed),
      .entry_dirtied_i(dirtied),
      .busy_o         (walker_busy),
      .clean_o        (walker_clean),
      .block_all_o    (block_all),
      .rsp_o          (walker_rsp)
  );

  assign ctrl_rsp_o = walker_rsp.valid ? walker_rsp : pipe_ctrl_rsp;

  // A save may proceed. Frees of release commands still queued here count as
  // unfinished work too, because a reset would leak their frame or slot.
  assign clean_o    = walker_clean && !dirtied && !free_o.valid;

  // Near port
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign near_req_o.ar_background = 1'b0;
  assign near_req_o.aw_background = 1'b0;
  assign near_req_o.r_ready       = ready_q;
  assign near_req_o.b_ready       = ready_q;

  // Error reports. A write-back report that meets a fill report waits.
  err_report_t write_err_head;
  logic        write_err_empty;
  logic        write_err_full;

  mtc_fifo #(
      .Width($bits(err_report_t)),
      .Depth(4)
  ) u_write_err (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (write_err.valid),
      .data_i (write_err),
      .full_o (write_err_full),
      .pop_i  (!fill_err.valid && !write_err_empty),
      .data_o (write_err_head),
      .empty_o(write_err_empty),
      .count_o()
  );

  always_comb begin
    err_o = fill_err;
    if (!fill_err.valid) begin
      err_o       = write_err_head;
      err_o.valid = !write_err_empty;
    end
  end

  // Operations of each port. A host lookup is therefore never answered Failed,
  // and the migration engine is never told to retry on a lock.
  logic host_op_known;
  logic mig_op_known;
  logic ctrl_op_known;
  logic mig_retry_locked;

  assign host_op_known = host_req_i.op inside {MetaLookupRead, MetaLookupWrite};
  assign mig_op_known = mig_req_i.op inside {MetaSweepPeek, MetaLockSweep, MetaCommit, MetaUnlock,
                                             MetaSetRef};
  assign ctrl_op_known = ctrl_req_i.op inside {MetaQuarantine, MetaRelease, MetaFlush, MetaInit};
  assign mig_retry_locked = mig_rsp_o.status == MetaStatRetry && mig_rsp_o.reason == RetryLocked;

  `MTC_ASSERT(HostOps, host_req_i.valid |-> host_op_known, clk_i, rst_ni)
  `MTC_ASSERT(MigrationOps, mig_req_i.valid |-> mig_op_known, clk_i, rst_ni)
  `MTC_ASSERT(CtrlOps, ctrl_req_i.valid |-> ctrl_op_known, clk_i, rst_ni)
  `MTC_ASSERT(HostNeverFailed, host_rsp_o.valid |-> host_rsp_o.status != MetaStatFailed, clk_i,
              rst_ni)
  `MTC_ASSERT(MigrationNeverLocked, !(mig_rsp_o.valid && mig_retry_locked), clk_i, rst_ni)
  `MTC_ASSERT(CtrlAnswersOnce, !(walker_rsp.valid && pipe_ctrl_rsp.valid), clk_i, rst_ni)
  `MTC_ASSERT(WriteErrRoom, !(write_err.valid && write_err_full), clk_i, rst_ni)
endmodule
