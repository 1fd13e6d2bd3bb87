// CLOCK sweep over the page numbers. Each step peeks one page, which clears
// its reference bit when it is NEAR, and may lock it for a demotion or a
// background promotion depending on the free-frame watermarks. The sweep
// takes the job's bandwidth reservation before the lock, so a locked page
// never waits for the cap. A page whose demotion found its class dry is
// passed over until that class gets a slot back or the page is used again.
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

    // demotions that found their class dry, and slots given back
    input  logic                                  dry_i,
    input  logic [     PageW-1:0]                 dry_page_i,
    input  logic [    ClassW-1:0]                 dry_class_i,
    input  logic [RefillGenW-1:0]                 dry_generation_i,
    input  logic                                  refill_i,
    input  logic [    ClassW-1:0]                 refill_class_i,
    output logic [NumClasses-1:0][RefillGenW-1:0] refill_generation_o,

    // bandwidth reservation of the next job
    input  logic reserve_ok_i,
    output logic reserve_o,
    output logic reserve_drop_o,

    output meta_req_t meta_req_o,
    input  logic      meta_gnt_i,
    input  meta_rsp_t meta_rsp_i
);
  `include "mtc_assert.svh"

  localparam int unsigned MissSlots = 4;
  localparam int unsigned MissSlotW = $clog2(MissSlots);
  localparam int unsigned DryEntries = 16;
  localparam int unsigned DryPickW = $clog2(DryEntries);
  localparam int unsigned PendingEntries = MaxBackgroundJobs + 1;
  localparam int unsigned PendingPickW = $clog2(PendingEntries);

  typedef enum logic [2:0] {
    SwWait,
    SwPeek,
    SwPeekWait,
    SwReserve,
    SwLock,
    SwLockWait
  } sweep_state_e;

  sweep_state_e                                      state_q;
  logic         [         PageW-1:0]                 hand_q;
  logic         [         PageW-1:0]                 page_q;
  logic                                              revisiting_q;
  logic         [              15:0]                 interval_q;
  logic                                              enabled_q;
  page_state_e                                       expect_q;
  job_kind_e                                         kind_q;
  logic         [     MissSlots-1:0]                 miss_valid_q;
  logic         [     MissSlots-1:0]                 miss_filled_q;
  logic         [     MissSlots-1:0][     PageW-1:0] miss_page_q;
  logic         [     MissSlots-1:0][          15:0] miss_timer_q;

  logic                                              running;
  logic                                              demote;
  logic                                              promote;
  logic         [           PageW:0]                 next_hand;
  logic         [         PageW-1:0]                 hand_wrapped;
  logic                                              missed;
  logic                                              step;
  logic                                              revisit_found;
  logic         [     MissSlotW-1:0]                 revisit_slot;
  logic                                              miss_full;
  logic         [     MissSlotW-1:0]                 free_slot;
  meta_fields_t                                      seen;

  // Dry pages, each with its class. A page is entered only while an entry is
  // free, so with more dry pages than entries the rest are tried on every turn.
  logic         [    DryEntries-1:0]                 dry_valid_q;
  logic         [    DryEntries-1:0][     PageW-1:0] dry_page_q;
  logic         [    DryEntries-1:0][    ClassW-1:0] dry_class_q;
  logic                                              dry_skip_q;
  logic         [    DryEntries-1:0]                 dry_hit;
  logic         [    DryEntries-1:0]                 dry_known;
  logic                                              dry_free_found;
  logic         [      DryPickW-1:0]                 dry_free;
  logic         [    NumClasses-1:0][RefillGenW-1:0] refill_generation_q;
  logic                                              dry_stale;
  logic                                              chosen;
  logic                                              advance;
  logic                                              wrap;
  logic                                              peek_used;
  logic                                              held;
  logic                                              held_q;
  logic                                              dry_enter;

  // Demotions locked by the sweep and not yet unlocked. A peek of a locked
  // page still clears its reference bit, so we note the use here and keep
  // the page out of the table when its demotion comes back dry.
  logic         [PendingEntries-1:0]                 pending_valid_q;
  logic         [PendingEntries-1:0][     PageW-1:0] pending_page_q;
  logic         [PendingEntries-1:0]                 pending_used_q;
  logic         [PendingEntries-1:0]                 pending_dry_used;
  logic                                              pending_free_found;
  logic         [  PendingPickW-1:0]                 pending_free;
  logic                                              locked_demote;

  always_comb begin
    dry_free_found = 1'b0;
    dry_free       = '0;
    for (int i = DryEntries - 1; i >= 0; i--) begin
      dry_hit[i]   = dry_valid_q[i] && (dry_page_q[i] == page_q);
      dry_known[i] = dry_valid_q[i] && (dry_page_q[i] == dry_page_i);
      if (!dry_valid_q[i]) begin
        dry_free_found = 1'b1;
        dry_free       = DryPickW'(i);
      end
    end
  end

  assign peek_used = (state_q == SwPeekWait) && meta_rsp_i.valid &&
                     (meta_rsp_i.status == MetaStatOk) && seen.referenced;

  // Pending demotions
  assign locked_demote = (state_q == SwLockWait) && meta_rsp_i.valid &&
                         (meta_rsp_i.status == MetaStatOk) && (kind_q == JobDemote);

  always_comb begin
    pending_free_found = 1'b0;
    pending_free       = '0;
    for (int i = PendingEntries - 1; i >= 0; i--) begin
      pending_dry_used[i] = pending_valid_q[i] && (pending_page_q[i] == dry_page_i) &&
                            pending_used_q[i];
      if (!pending_valid_q[i]) begin
        pending_free_found = 1'b1;
        pending_free       = PendingPickW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
      pending_page_q  <= '0;
      pending_used_q  <= '0;
    end else if (!running) begin
      pending_valid_q <= '0;
    end else begin
      for (int i = 0; i < PendingEntries; i++) begin
        if (peek_used && pending_page_q[i] == page_q) pending_used_q[i] <= 1'b1;
        if (meta_wake_i.unlock_valid && pending_page_q[i] == meta_wake_i.unlock_page) begin
          pending_valid_q[i] <= 1'b0;
        end
      end

      if (locked_demote && pending_free_found) begin
        pending_valid_q[pending_free] <= 1'b1;
        pending_page_q[pending_free]  <= page_q;
        pending_used_q[pending_free]  <= 1'b0;
      end
    end
  end

  // Slot-backs per class. A dry report whose class got a slot back after the
  // allocator answer is dropped, whatever the delay from answer to report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_generation_q <= '0;
    end else if (refill_i) begin
      refill_generation_q[refill_class_i] <= refill_generation_q[refill_class_i] + 1'b1;
    end
  end

  assign refill_generation_o = refill_generation_q;
  assign dry_stale = (refill_generation_q[dry_class_i] != dry_generation_i) ||
                     (refill_i && refill_class_i == dry_class_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dry_valid_q <= '0;
      dry_page_q  <= '0;
      dry_class_q <= '0;
      dry_skip_q  <= 1'b0;
    end else if (!running) begin
      dry_valid_q <= '0;
      dry_skip_q  <= 1'b0;
    end else begin
      dry_skip_q <= |dry_hit;

      for (int i = 0; i < DryEntries; i++) begin
        if (peek_used && dry_hit[i]) dry_valid_q[i] <= 1'b0;
        if (dry_valid_q[i] && refill_i && dry_class_q[i] == refill_class_i) begin
          dry_valid_q[i] <= 1'b0;
        end
      end

      if (dry_enter) begin
        dry_valid_q[dry_free] <= 1'b1;
        dry_page_q[dry_free]  <= dry_page_i;
        dry_class_q[dry_free] <= dry_class_i;
      end
    end
  end

  // A page is not entered after a slot-back of its class, nor when it was
  // used while its demotion ran
  assign dry_enter = dry_i && dry_known == '0 && dry_free_found && !dry_stale &&
                     pending_dry_used == '0 && !(peek_used && page_q == dry_page_i);

  // The hand stays on a candidate while every background job is taken. Moving
  // on would let the pages just ahead of it take the jobs on every turn and
  // starve the pages behind them.
  assign chosen = (meta_rsp_i.status == MetaStatOk) && running && !background_full_i &&
                  (demote || promote);
  assign held = (state_q == SwPeekWait) && meta_rsp_i.valid && !revisiting_q &&
                (meta_rsp_i.status == MetaStatOk) && running && background_full_i &&
                (demote || promote);

  // The hand moves on after every step that is not a revisit
  assign advance = !revisiting_q && (((state_q == SwPeekWait) && meta_rsp_i.valid && !chosen &&
                                      !held) ||
                                     ((state_q == SwReserve) && !running) ||
                                     ((state_q == SwLockWait) && meta_rsp_i.valid));

  assign wrap = advance && (next_hand >= cfg_i.page_count);

  assign running = cfg_i.enable && cfg_i.migrate_enable && (cfg_i.page_count != 0);
  assign seen = meta_rsp_i.fields;
  assign next_hand = {1'b0, hand_q} + 1'b1;
  assign hand_wrapped = (PageCountW'(hand_q) >= cfg_i.page_count) ? '0 : hand_q;

  assign demote  = (seen.state == PageNear) && !seen.referenced && !seen.incompressible &&
                   !dry_skip_q && (free_frames_i < cfg_i.low_watermark);
  assign promote = (seen.state == PageFar) && seen.referenced &&
                   (free_frames_i > cfg_i.high_watermark);

  // Missed peeks do not hold up the hand, because on a cold table a turn
  // would take one fill latency per page. Up to four missed pages are kept
  // and looked at again once their fill is in. While all four wait, the hand
  // stops, so the sweep never holds more than four fills.
  always_comb begin
    revisit_found = 1'b0;
    revisit_slot  = '0;
    free_slot     = '0;
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (miss_valid_q[i] && (miss_filled_q[i] || miss_timer_q[i] >= cfg_i.retry_backstop)) begin
        revisit_found = 1'b1;
        revisit_slot  = MissSlotW'(i);
      end
      if (!miss_valid_q[i]) free_slot = MissSlotW'(i);
    end
  end

  assign miss_full = &miss_valid_q;
  assign missed = (state_q == SwPeekWait) && meta_rsp_i.valid &&
                  (meta_rsp_i.status == MetaStatRetry) && (meta_rsp_i.reason == RetryMiss) &&
                  !revisiting_q;
  assign step = (state_q == SwWait) && running && enabled_q &&
                (interval_q >= cfg_i.sweep_interval) &&
                (revisit_found || (!miss_full && !(held_q && background_full_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (!running || (step && !revisit_found)) held_q <= 1'b0;
    else if (held) held_q <= 1'b1;
  end

  // A fill that lands while the peek's answer is still on its way counts
  logic peek_filled_q;
  logic fill_of_page;

  assign fill_of_page = meta_wake_i.fill_valid && (meta_wake_i.fill_page == page_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) peek_filled_q <= 1'b0;
    else if (state_q != SwPeek && state_q != SwPeekWait) peek_filled_q <= 1'b0;
    else if (fill_of_page) peek_filled_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q  <= '0;
      miss_filled_q <= '0;
      miss_page_q   <= '0;
      miss_timer_q  <= '0;
    end else if (!running) begin
      miss_valid_q <= '0;
    end else begin
      for (int i = 0; i < MissSlots; i++) begin
        if (meta_wake_i.fill_valid && meta_wake_i.fill_page == miss_page_q[i]) begin
          miss_filled_q[i] <= 1'b1;
        end
        if (miss_timer_q[i] != '1) miss_timer_q[i] <= miss_timer_q[i] + 1'b1;
      end

      if (step && revisit_found) miss_valid_q[revisit_slot] <= 1'b0;

      if (missed) begin
        miss_valid_q[free_slot]  <= 1'b1;
        miss_filled_q[free_slot] <= peek_filled_q || fill_of_page;
        miss_page_q[free_slot]   <= page_q;
        miss_timer_q[free_slot]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SwWait;
      hand_q       <= '0;
      page_q       <= '0;
      revisiting_q <= 1'b0;
      interval_q   <= '0;
      enabled_q    <= 1'b0;
      expect_q     <= PageNear;
      kind_q       <= JobDemote;
    end else begin
      enabled_q <= running;

      // The interval runs from one step to the next, across the answer wait
      if (state_q != SwWait && interval_q != '1) interval_q <= interval_q + 1'b1;

      unique case (state_q)
        SwWait: begin
          if (running && !enabled_q) begin
            hand_q     <= cfg_i.sweep_start;
            interval_q <= '0;
          end else if (step) begin
            interval_q <= '0;
            state_q    <= SwPeek;
            if (revisit_found) begin
              page_q       <= miss_page_q[revisit_slot];
              revisiting_q <= 1'b1;
            end else begin
              hand_q       <= hand_wrapped;
              page_q       <= hand_wrapped;
              revisiting_q <= 1'b0;
            end
          end else if (running && interval_q != '1) begin
            interval_q <= interval_q + 1'b1;
          end
        end

        SwPeek: begin
          if (meta_gnt_i) state_q <= SwPeekWait;
        end

        SwPeekWait: begin
          if (meta_rsp_i.valid) begin
            if (chosen) begin
              expect_q <= seen.state;
              kind_q   <= demote ? JobDemote : JobPromoteBg;
              state_q  <= SwReserve;
            end else begin
              state_q <= SwWait;
            end
          end
        end

        // The page is not locked yet, so the host never waits on this
        SwReserve: begin
          if (!running) begin
            state_q <= SwWait;
          end else if (reserve_ok_i) begin
            state_q <= SwLock;
          end
        end

        SwLock: begin
          if (meta_gnt_i) state_q <= SwLockWait;
        end

        SwLockWait: begin
          if (meta_rsp_i.valid) state_q <= SwWait;
        end

        default: state_q <= SwWait;
      endcase

      if (advance) hand_q <= wrap ? '0 : next_hand[PageW-1:0];
    end
  end

  always_comb begin
    meta_req_o              = '0;
    meta_req_o.valid        = (state_q == SwPeek) || (state_q == SwLock);
    meta_req_o.op           = (state_q == SwLock) ? MetaLockSweep : MetaSweepPeek;
    meta_req_o.page         = page_q;
    meta_req_o.tag          = MetaTagSweep;
    meta_req_o.expect_state = expect_q;
    meta_req_o.job_kind     = kind_q;
  end

  assign reserve_o = (state_q == SwReserve) && running && reserve_ok_i;
  assign reserve_drop_o = (state_q == SwLockWait) && meta_rsp_i.valid &&
                          (meta_rsp_i.status != MetaStatOk);

  `MTC_ASSERT(SweepAnswerExpected, meta_rsp_i.valid |-> state_q inside {SwPeekWait, SwLockWait},
              clk_i, rst_ni)
  `MTC_ASSERT(MissSlotFree, missed |-> !miss_full, clk_i, rst_ni)
  `MTC_ASSERT(DryPageOnce, $onehot0(dry_hit), clk_i, rst_ni)

  // A report is at most one slot-back behind, and a slot-back leaves no entry
  // of its class
  `MTC_ASSERT(
      DryReportRecent,
      dry_i |-> RefillGenW'(refill_generation_q[dry_class_i] - dry_generation_i) <= RefillGenW'(1),
      clk_i, rst_ni)

  for (genvar entry = 0; entry < DryEntries; entry++) begin : g_dry_check
    `MTC_ASSERT(DryClearedOnRefill,
                refill_i |=> !(dry_valid_q[entry] && dry_class_q[entry] == $past(refill_class_i)),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(PendingSlotFree, locked_demote |-> pending_free_found, clk_i, rst_ni)
  `MTC_ASSERT(PageInRange, state_q == SwPeek |-> PageCountW'(page_q) < cfg_i.page_count, clk_i,
              rst_ni)

  logic unused;
  assign unused = ^{cfg_i, seen, meta_wake_i, meta_rsp_i.tag, meta_rsp_i.op, meta_rsp_i.reason, meta_rsp_i.job};
endmodule
