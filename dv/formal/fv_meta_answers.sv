// Formal harness of the metadata pipeline's answers on a reduced cache. With
// each port sending only its own operations, a host lookup is never answered
// Failed and the migration engine is never told to retry on a lock.
module fv_meta_answers
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
  parameter int unsigned CacheEntries = 64,
  parameter int unsigned Mshrs        = 4,
  parameter int unsigned LockEntries  = mtc_meta_pkg::LockEntries
) (
  input logic                                         clk_i,
  input logic                                         rst_ni,
  input mtc_cfg_t                                     cfg_i,
  input meta_req_t                                    host_req_i,
  input logic                                         host_stale_i,
  input meta_req_t                                    mig_req_i,
  input meta_req_t                                    ctrl_req_i,
  input logic [Jobs-1:0]                              job_slot_free_i,
  input logic                                         frame_avail_i,
  input logic                                         frame_wait_i,
  input logic                                         frame_freed_i,
  input logic                                         free_ready_i,
  input logic                                         mshr_match_i,
  input logic [$clog2(Mshrs):0]                       mshr_set_count_i,
  input logic                                         mshr_free_valid_i,
  input logic                                         mshr_ready_i,
  input logic [$clog2(Mshrs)-1:0]                     mshr_ready_index_i,
  input logic [PageW-1:0]                             mshr_ready_page_i,
  input meta_fields_t                                 mshr_fill_fields_i,
  input logic                                         mshr_fill_dirty_i,
  input requester_t                                   mshr_fill_requester_i,
  input logic                                         victim_match_i,
  input meta_fields_t                                 victim_match_fields_i,
  input logic                                         victim_full_i,
  input logic                                         victim_slot_free_i,
  input logic                                         victim_done_valid_i,
  input logic [$clog2(CacheEntries/CacheWays)-1:0]    victim_done_set_i,
  input logic                                         walk_valid_i,
  input logic [$clog2(CacheEntries/CacheWays)-1:0]    walk_set_i,
  input logic [WayW-1:0]                              walk_way_i,
  input logic                                         walker_busy_i,
  input logic                                         block_all_i,
  input logic                                         clear_i,
  input logic                                         failed_block_i,
  input logic                                         scan_read_i,
  input logic [$clog2(CacheEntries/CacheWays)-1:0]    scan_set_i
);
  logic      host_req_ready;
  meta_rsp_t host_rsp;
  logic      mig_req_ready;
  meta_rsp_t mig_rsp;
  logic      ctrl_req_ready;
  meta_rsp_t ctrl_rsp;

  mtc_meta_pipe #(
    .CacheEntries(CacheEntries),
    .CacheWays   (CacheWays),
    .Mshrs       (Mshrs),
    .LockEntries (LockEntries)
  ) u_pipe (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .host_req_i            (host_req_i),
    .host_req_ready_o      (host_req_ready),
    .host_rsp_o            (host_rsp),
    .host_stale_i          (host_stale_i),
    .mig_req_i             (mig_req_i),
    .mig_req_ready_o       (mig_req_ready),
    .mig_rsp_o             (mig_rsp),
    .ctrl_req_i            (ctrl_req_i),
    .ctrl_req_ready_o      (ctrl_req_ready),
    .ctrl_rsp_o            (ctrl_rsp),
    .wake_o                (),
    .job_start_o           (),
    .job_slot_free_i       (job_slot_free_i),
    .frame_avail_i         (frame_avail_i),
    .frame_wait_i          (frame_wait_i),
    .frame_freed_i         (frame_freed_i),
    .free_o                (),
    .free_ready_i          (free_ready_i),
    .s1_page_o             (),
    .mshr_match_i          (mshr_match_i),
    .mshr_set_count_i      (mshr_set_count_i),
    .mshr_free_valid_i     (mshr_free_valid_i),
    .mshr_alloc_o          (),
    .mshr_alloc_addr_o     (),
    .mshr_alloc_requester_o(),
    .mshr_alloc_copy_o     (),
    .mshr_alloc_fields_o   (),
    .mshr_ready_i          (mshr_ready_i),
    .mshr_ready_index_i    (mshr_ready_index_i),
    .mshr_ready_page_i     (mshr_ready_page_i),
    .mshr_inject_o         (),
    .mshr_fill_index_o     (),
    .mshr_fill_fields_i    (mshr_fill_fields_i),
    .mshr_fill_dirty_i     (mshr_fill_dirty_i),
    .mshr_fill_requester_i (mshr_fill_requester_i),
    .mshr_fill_done_o      (),
    .mshr_fill_park_o      (),
    .mshr_unpark_o         (),
    .victim_match_i        (victim_match_i),
    .victim_match_fields_i (victim_match_fields_i),
    .victim_full_i         (victim_full_i),
    .victim_push_o         (),
    .victim_push_page_o    (),
    .victim_push_fields_o  (),
    .victim_slot_free_i    (victim_slot_free_i),
    .victim_done_valid_i   (victim_done_valid_i),
    .victim_done_set_i     (victim_done_set_i),
    .walk_valid_i          (walk_valid_i),
    .walk_set_i            (walk_set_i),
    .walk_way_i            (walk_way_i),
    .walk_accept_o         (),
    .start_flush_o         (),
    .start_init_o          (),
    .start_tag_o           (),
    .walker_busy_i         (walker_busy_i),
    .block_all_i           (block_all_i),
    .clear_i               (clear_i),
    .failed_block_i        (failed_block_i),
    .scan_read_i           (scan_read_i),
    .scan_set_i            (scan_set_i),
    .scan_dirty_o          (),
    .dirtied_o             (),
    .empty_o               (),
    .s1_block_o            ()
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // Operations of each port, as the host port, the migration engine and the
  // control unit send them
  always_comb begin
    if (host_req_i.valid) begin
      assume (host_req_i.op == MetaLookupRead || host_req_i.op == MetaLookupWrite);
    end
    if (mig_req_i.valid) begin
      assume (mig_req_i.op == MetaSweepPeek || mig_req_i.op == MetaLockSweep
              || mig_req_i.op == MetaCommit || mig_req_i.op == MetaUnlock
              || mig_req_i.op == MetaSetRef);
    end
    if (ctrl_req_i.valid) begin
      assume (ctrl_req_i.op == MetaQuarantine || ctrl_req_i.op == MetaRelease
              || ctrl_req_i.op == MetaFlush || ctrl_req_i.op == MetaInit);
    end
  end

  // The host port flags only its own lookup in stage 1
  always_comb begin
    if (host_stale_i) begin
      assume (u_pipe.s1_q.valid && u_pipe.s1_q.kind == PipeRequest && u_pipe.s1_q.port == PortHost);
    end
  end

  // Properties. A stale host lookup takes no lock, starts no job or fill and
  // writes neither the flags nor the table.
  always_comb begin
    if (rst_ni) begin
      if (host_rsp.valid) assert (host_rsp.status != MetaStatFailed);
      if (mig_rsp.valid && mig_rsp.status == MetaStatRetry) assert (mig_rsp.reason != RetryLocked);
      if (u_pipe.host_stale) begin
        assert (!u_pipe.lock_take && !u_pipe.lock_abort && !u_pipe.job_start_d.valid);
        assert (!u_pipe.mshr_alloc_o && !u_pipe.flags_write && !u_pipe.ram_write);
      end
    end
  end
endmodule
