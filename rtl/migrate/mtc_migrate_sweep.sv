// CLOCK sweep over the page numbers. Each step peeks one page, which clears
// its reference bit when it is NEAR, and may lock it for a demotion or a
// background promotion depending on the free-frame watermarks.
module mtc_migrate_sweep
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input mtc_cfg_t                     cfg_i,
    input logic       [FrameCountW-1:0] free_frames_i,
    input logic                         background_full_i,
    input meta_wake_t                   meta_wake_i,

    output meta_req_t meta_req_o,
    input  logic      meta_gnt_i,
    input  meta_rsp_t meta_rsp_i
);
  `include "mtc_assert.svh"

  localparam int unsigned MaxRetries = 3;

  typedef enum logic [2:0] {
    SwWait,
    SwPeek,
    SwPeekWait,
    SwRetry,
    SwLock,
    SwLockWait
  } sweep_state_e;

  sweep_state_e              state_q;
  logic          [PageW-1:0] hand_q;
  logic          [     15:0] interval_q;
  logic          [      1:0] retries_q;
  logic                      enabled_q;
  page_state_e               expect_q;
  retry_reason_e             reason_q;
  logic                      fill_seen_q;
  logic                      any_seen_q;
  job_kind_e                 kind_q;

  logic                      running;
  logic                      demote;
  logic                      promote;
  logic          [  PageW:0] next_hand;
  meta_fields_t              seen;

  assign running = cfg_i.enable && cfg_i.migrate_enable && (cfg_i.page_count != 0);
  assign seen = meta_rsp_i.fields;
  assign next_hand = {1'b0, hand_q} + 1'b1;

  assign demote  = (seen.state == PageNear) && !seen.referenced && !seen.incompressible &&
                   (free_frames_i < cfg_i.low_watermark);
  assign promote = (seen.state == PageFar) && seen.referenced &&
                   (free_frames_i > cfg_i.high_watermark);

  // Wake-ups seen since the peek was issued
  logic any_wake;

  assign any_wake = meta_wake_i.fill_valid || meta_wake_i.mshr_free || meta_wake_i.set_valid ||
                    meta_wake_i.unlock_valid || meta_wake_i.frame_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q <= 1'b0;
      any_seen_q  <= 1'b0;
    end else if (state_q == SwPeek) begin
      fill_seen_q <= 1'b0;
      any_seen_q  <= 1'b0;
    end else begin
      if (meta_wake_i.fill_valid && meta_wake_i.fill_page == hand_q) fill_seen_q <= 1'b1;
      if (any_wake) any_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reason_q   <= RetryMiss;
      state_q    <= SwWait;
      hand_q     <= '0;
      interval_q <= '0;
      retries_q  <= '0;
      enabled_q  <= 1'b0;
      expect_q   <= PageNear;
      kind_q     <= JobDemote;
    end else begin
      enabled_q <= running;

      unique case (state_q)
        SwWait: begin
          if (running && !enabled_q) begin
            hand_q     <= cfg_i.sweep_start;
            interval_q <= '0;
          end else if (running) begin
            if (interval_q >= cfg_i.sweep_interval) begin
              interval_q <= '0;
              if (PageCountW'(hand_q) >= cfg_i.page_count) hand_q <= '0;
              state_q <= SwPeek;
            end else begin
              interval_q <= interval_q + 1'b1;
            end
          end
        end

        SwPeek: begin
          if (meta_gnt_i) state_q <= SwPeekWait;
        end

        SwPeekWait: begin
          if (meta_rsp_i.valid) begin
            // A retried peek waits for its wake-up, so a cold entry is
            // looked at once its fill is in rather than skipped
            if (meta_rsp_i.status == MetaStatRetry && retries_q != 2'(MaxRetries)) begin
              retries_q  <= retries_q + 1'b1;
              reason_q   <= meta_rsp_i.reason;
              interval_q <= '0;
              state_q    <= SwRetry;
            end else if (meta_rsp_i.status == MetaStatOk && running && !background_full_i &&
                         (demote || promote)) begin
              expect_q <= seen.state;
              kind_q   <= demote ? JobDemote : JobPromoteBg;
              state_q  <= SwLock;
            end else begin
              state_q <= SwWait;
              retries_q <= '0;
              hand_q    <= (next_hand >= cfg_i.page_count) ? '0 : next_hand[PageW-1:0];
            end
          end
        end

        SwRetry: begin
          interval_q <= interval_q + 1'b1;
          if (((reason_q == RetryMiss) ? fill_seen_q : any_seen_q) ||
              (interval_q >= cfg_i.retry_backstop)) begin
            state_q <= SwPeek;
          end
        end

        SwLock: begin
          if (meta_gnt_i) state_q <= SwLockWait;
        end

        SwLockWait: begin
          if (meta_rsp_i.valid) begin
            state_q   <= SwWait;
            retries_q <= '0;
            hand_q    <= (next_hand >= cfg_i.page_count) ? '0 : next_hand[PageW-1:0];
          end
        end

        default: state_q <= SwWait;
      endcase
    end
  end

  always_comb begin
    meta_req_o              = '0;
    meta_req_o.valid        = (state_q == SwPeek) || (state_q == SwLock);
    meta_req_o.op           = (state_q == SwLock) ? MetaLockSweep : MetaSweepPeek;
    meta_req_o.page         = hand_q;
    meta_req_o.tag          = MetaTagSweep;
    meta_req_o.expect_state = expect_q;
    meta_req_o.job_kind     = kind_q;
  end

  `MTC_ASSERT(SweepAnswerExpected, meta_rsp_i.valid |-> state_q inside {SwPeekWait, SwLockWait},
              clk_i, rst_ni)
  `MTC_ASSERT(HandInRange, state_q == SwPeek |-> PageCountW'(hand_q) < cfg_i.page_count, clk_i,
              rst_ni)

  logic unused;
  assign unused = ^{cfg_i, seen, meta_wake_i, meta_rsp_i.tag, meta_rsp_i.op, meta_rsp_i.reason, meta_rsp_i.job};
endmodule
