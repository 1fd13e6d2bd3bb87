// Metadata lookup of one tracker, with wait and replay on retry answers.
// Wake-ups are recorded from the cycle the request is issued, so one that
// passes while the retry answer is still in the metadata pipeline is not
// lost. A waiter that sees no wake-up re-issues after two backstop ticks.
// A write that waits for a frame gives up once its frame wait, counted by
// the write trackers, has passed WRITE_WAIT_TIMEOUT.
// The demand job of a read and the failed promotion of a write are known
// from their wake-up alone, so we keep those two until the next answer, and
// the metadata unit drops a lookup of ours that it meets after them.
module mtc_host_lookup
  import mtc_pkg::*;
#(
    parameter bit IsWrite = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         expired_i,
    input  logic                         start_i,
    input  logic                         issue_i,
    input  logic                         rsp_valid_i,
    input  meta_status_e                 status_i,
    input  retry_reason_e                reason_i,
    input  logic          [   PageW-1:0] page_i,
    input  logic          [MetaTagW-1:0] tag_i,
    input  meta_wake_t                   wake_i,
    input  logic                         tick_i,
    output logic                         pending_o,
    output logic                         busy_o,
    output logic                         job_heard_o,
    output logic                         ok_o,
    output logic                         job_o,
    output logic                         fail_o,
    output logic                         timeout_o,
    output logic                         no_frame_o,
    output logic                         stale_o
);
  `include "mtc_assert.svh"

  typedef enum logic [1:0] {
    LookupIdle,
    LookupPending,
    LookupIssued,
    LookupWaiting
  } lookup_state_e;

  // One flag per wake-up kind, indexed by retry reason, plus a job for us
  typedef struct packed {
    logic       job_mine;
    logic       write_failed;
    logic [7:0] reason;
  } wake_seen_t;

  lookup_state_e       state_q;
  lookup_state_e       state_d;
  retry_reason_e       reason_q;
  retry_reason_e       reason_d;
  wake_seen_t          seen_q;
  wake_seen_t          seen_d;
  wake_seen_t          wake_now;
  logic          [1:0] ticks_q;
  logic          [1:0] ticks_d;
  logic                any_wake;
  logic                answer_woken;
  logic                answer_failed;
  logic                wait_woken;
  logic                job_heard;

  // Wake-ups that concern this tracker now
  assign any_wake = wake_i.fill_valid || wake_i.mshr_free || wake_i.set_valid ||
                    wake_i.unlock_valid || wake_i.frame_free;

  always_comb begin
    wake_now                        = '0;
    wake_now.job_mine               = wake_i.fill_job_valid && (wake_i.fill_tag == tag_i);
    wake_now.reason[RetryMiss]      = wake_i.fill_valid && (wake_i.fill_page == page_i);
    wake_now.reason[RetryMshrFull]  = wake_i.mshr_free;
    wake_now.reason[RetrySetBusy]   = wake_i.set_valid && (wake_i.set == page_i[SetW-1:0]);
    wake_now.reason[RetryLocked]    = wake_i.unlock_valid && (wake_i.unlock_page == page_i);
    wake_now.reason[RetryNoLock]    = wake_i.unlock_valid;
    wake_now.reason[RetrySetPinned] = wake_i.unlock_valid;
    wake_now.reason[RetryNoFrame]   = wake_i.frame_free;
    wake_now.reason[RetryBusy]      = any_wake;
    wake_now.write_failed           = wake_i.unlock_fail_writes && wake_now.reason[RetryLocked];
  end

  assign answer_woken = seen_q.reason[reason_i] || wake_now.reason[reason_i];
  assign job_heard = !IsWrite && (seen_q.job_mine || wake_now.job_mine);
  assign answer_failed = IsWrite && (seen_q.write_failed || wake_now.write_failed);
  assign wait_woken = wake_now.reason[reason_q];

  // Our lookup in stage 1 is stale once we know its outcome. A wake-up of the
  // operation just ahead of it in stage 1 reaches us too late for this flag,
  // so the metadata unit matches that one itself.
  assign stale_o = state_q == LookupIssued && (IsWrite ? seen_q.write_failed : seen_q.job_mine);

  // Outcomes are taken from the state flops and the answer alone. Keep start_i
  // and issue_i out of this block, because a finished tracker must never reach
  // the start of another one in the same cycle.
  always_comb begin
    ok_o      = 1'b0;
    job_o     = 1'b0;
    fail_o    = 1'b0;
    timeout_o = 1'b0;

    // A read whose fill started its job takes the job at the next answer, and
    // a write that heard its promotion fail answers SLVERR. The metadata unit
    // has dropped that lookup and answered it Aborted.
    if (state_q == LookupIssued && rsp_valid_i) begin
      if (job_heard) begin
        job_o = 1'b1;
      end else if (answer_failed) begin
        fail_o = 1'b1;
      end else begin
        unique case (status_i)
          MetaStatOk:    ok_o = 1'b1;
          MetaStatJob: begin
            // A write never gets a job of its own
            job_o  = !IsWrite;
            fail_o = IsWrite;
          end
          MetaStatRetry: ;
          default:       fail_o = 1'b1;
        endcase
      end
    end

    if (state_q == LookupWaiting) begin
      // The fill started a demand job for this read, which forwards its lines
      job_o     = !IsWrite && wake_now.job_mine;
      fail_o    = IsWrite && reason_q == RetryLocked && wake_now.write_failed;
      timeout_o = IsWrite && reason_q == RetryNoFrame && expired_i;
    end
  end

  always_comb begin
    state_d  = state_q;
    reason_d = reason_q;
    seen_d   = seen_q | wake_now;
    ticks_d  = ticks_q;

    unique case (state_q)
      LookupIdle: begin
        seen_d = '0;
        if (start_i) state_d = LookupPending;
      end

      LookupPending: ;

      LookupIssued: begin
        if (rsp_valid_i) begin
          if (status_i == MetaStatRetry) begin
            reason_d = reason_i;
            ticks_d  = '0;
            if (job_o || fail_o) state_d = LookupIdle;
            else if (answer_woken) state_d = LookupPending;
            else state_d = LookupWaiting;
          end else begin
            state_d = LookupIdle;
          end
        end
      end

      LookupWaiting: begin
        if (tick_i && ticks_q != 2'd2) ticks_d = ticks_q + 2'd1;
        if (job_o || fail_o || timeout_o) state_d = LookupIdle;
        else if (wait_woken || ticks_q == 2'd2) state_d = LookupPending;
      end

      default: state_d = LookupIdle;
    endcase

    // Listening starts in the cycle of issue. A job or failed promotion heard
    // while the replay waited for its turn is kept, because the re-issued
    // lookup cannot learn it from the table.
    if (issue_i) begin
      state_d = LookupIssued;
      seen_d  = wake_now;
      if (state_q == LookupPending) begin
        seen_d.job_mine     = seen_q.job_mine || wake_now.job_mine;
        seen_d.write_failed = seen_q.write_failed || wake_now.write_failed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LookupIdle;
      reason_q <= RetryMiss;
      seen_q   <= '0;
      ticks_q  <= '0;
    end else begin
      state_q  <= state_d;
      reason_q <= reason_d;
      seen_q   <= seen_d;
      ticks_q  <= ticks_d;
    end
  end

  assign pending_o   = (state_q == LookupPending);
  assign busy_o      = (state_q != LookupIdle);
  assign no_frame_o  = IsWrite && state_q == LookupWaiting && reason_q == RetryNoFrame;
  assign job_heard_o = !IsWrite && seen_q.job_mine && state_q != LookupIdle;

  `MTC_ASSERT(IssueOnlyPending,
              issue_i |-> state_q == LookupPending || (state_q == LookupIdle && start_i), clk_i,
              rst_ni)
  `MTC_ASSERT(AnswerOnlyIssued, rsp_valid_i |-> state_q == LookupIssued, clk_i, rst_ni)
  `MTC_ASSERT(StartOnlyIdle, start_i |-> state_q == LookupIdle, clk_i, rst_ni)
  `MTC_ASSERT(AbortedOnlyStale,
              rsp_valid_i |-> (status_i == MetaStatAborted) == (job_heard || answer_failed), clk_i,
              rst_ni)
endmodule
