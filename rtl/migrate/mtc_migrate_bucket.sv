// Token bucket of the background traffic, in bytes. The sweep reserves the
// largest byte count of a background job before it locks the page, and the
// reservation moves to the job slot once the job has started. Each burst then
// draws its own bytes from the level as it is issued. The level never drops
// below the bytes still reserved, so a started job never waits for tokens. A
// lowered depth cuts the level at once, but never below what is reserved.
module mtc_migrate_bucket
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic     [    31:0] rate_bytes_i,
    input logic     [    31:0] burst_bytes_i,
    input job_ctl_t [Jobs-1:0] ctl_i,

    // reservations of the sweep, and the jobs they start
    output logic            reserve_ok_o,
    input  logic            reserve_i,
    input  logic            reserve_drop_i,
    input  logic            start_i,
    input  logic [JobW-1:0] start_job_i,

    // exact byte counts at the stream buffer and compressor grants
    input logic [Admitters-1:0]              admit_i,
    input logic [Admitters-1:0][   JobW-1:0] admit_job_i,
    input logic [Admitters-1:0][ChargeW-1:0] admit_bytes_i,

    // bursts as they are loaded for issue
    input logic [Issuers-1:0]              issue_i,
    input logic [Issuers-1:0][   JobW-1:0] issue_job_i,
    input logic [Issuers-1:0][ChargeW-1:0] issue_bytes_i
);
  `include "mtc_assert.svh"

  localparam int unsigned PeriodW = 10;
  localparam int unsigned LevelW = 33;
  localparam int unsigned DrawW = ChargeW + 2;
  localparam int unsigned NeedW = ChargeW + 4;
  localparam int unsigned Cooldown = 5;
  localparam int unsigned CooldownW = $clog2(Cooldown + 1);

  // Issued bursts of background jobs
  logic [Issuers-1:0]              issue_q;
  logic [Issuers-1:0][   JobW-1:0] issue_job_q;
  logic [Issuers-1:0][ChargeW-1:0] issue_bytes_q;
  logic [   Jobs-1:0]              idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q       <= '0;
      issue_job_q   <= '0;
      issue_bytes_q <= '0;
      idle_q        <= '1;
    end else begin
      for (int k = 0; k < Issuers; k++) begin
        issue_q[k]       <= issue_i[k] && ctl_i[issue_job_i[k]].background;
        issue_job_q[k]   <= issue_job_i[k];
        issue_bytes_q[k] <= issue_bytes_i[k];
      end
      for (int j = 0; j < Jobs; j++) idle_q[j] <= !ctl_i[j].active;
    end
  end

  // Per-job and total draws
  logic [ Jobs-1:0][DrawW-1:0] job_draw;
  logic [ Jobs-1:0][DrawW-1:0] job_draw_q;
  logic [DrawW-1:0]            draw;
  logic [DrawW-1:0]            draw_q;
  logic [ Jobs-1:0]            release_q;

  always_comb begin
    draw = '0;
    for (int j = 0; j < Jobs; j++) job_draw[j] = '0;
    for (int k = 0; k < Issuers; k++) begin
      if (issue_q[k]) begin
        draw                     = draw + DrawW'(issue_bytes_q[k]);
        job_draw[issue_job_q[k]] = job_draw[issue_job_q[k]] + DrawW'(issue_bytes_q[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_draw_q <= '0;
      draw_q     <= '0;
      release_q  <= '1;
    end else begin
      job_draw_q <= job_draw;
      draw_q     <= draw;
      release_q  <= idle_q;
    end
  end

  // Reservation of the sweep. It moves to the job two cycles after the start,
  // when the slot's idle state has left the release stages, and is dropped
  // when the lock fails.
  logic                 pending_q;
  logic [1:0]           handover_q;
  logic [1:0][JobW-1:0] handover_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      handover_q     <= '0;
      handover_job_q <= '0;
    end else begin
      handover_q     <= {handover_q[0], start_i};
      handover_job_q <= {handover_job_q[0], start_job_i};
      if (reserve_i) pending_q <= 1'b1;
      else if (handover_q[1] || reserve_drop_i) pending_q <= 1'b0;
    end
  end

  // Job reservations. A finished job gives back what it did not draw. The
  // release runs through the same two stages as the draws, so a burst
  // issued just before the end is drawn before its reservation goes. The
  // grants only lower a reservation to the job's exact count.
  logic [Jobs-1:0][ChargeW-1:0] remaining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        if (release_q[j]) begin
          remaining_q[j] <= '0;
        end else if (DrawW'(remaining_q[j]) >= job_draw_q[j]) begin
          remaining_q[j] <= remaining_q[j] - ChargeW'(job_draw_q[j]);
        end else begin
          remaining_q[j] <= '0;
        end
        for (int a = 0; a < Admitters; a++) begin
          if (admit_i[a] && admit_job_i[a] == JobW'(j)) remaining_q[j] <= admit_bytes_i[a];
        end
        if (handover_q[1] && handover_job_q[1] == JobW'(j)) remaining_q[j] <= ChargeW'(AdmitBytes);
      end
    end
  end

  // Level. Draws collect in a debt register and are taken from the level on
  // the next cycle without a refill, which keeps one adder per path.
  logic [ LevelW-1:0] level_q;
  logic [ LevelW-1:0] level_d;
  logic [  DrawW-1:0] debt_q;
  logic [  DrawW-1:0] debt_d;
  logic [PeriodW-1:0] period_q;
  logic               refill;
  logic [ LevelW-1:0] refilled;
  logic [ LevelW-1:0] ceiling;
  logic [ LevelW-1:0] limit_q;
  logic               cut;

  assign refill   = (period_q == '1);
  assign refilled = level_q + LevelW'(rate_bytes_i);
  assign ceiling  = LevelW'(burst_bytes_i);

  // The level is cut to the depth, or to the bytes still reserved when those
  // are more. The reserved sum runs a few cycles late, so the cut waits out
  // the settle count after each reservation.
  logic [CooldownW-1:0] settle_q;

  assign cut = (settle_q == '0) && (level_q > limit_q);

  always_comb begin
    level_d = level_q;
    debt_d  = draw_q;
    if (refill) begin
      level_d = refilled;
      if (refilled > ceiling) level_d = (level_q > ceiling) ? level_q : ceiling;
      if (cut) level_d = limit_q;
      debt_d = debt_q + draw_q;
    end else if (cut) begin
      level_d = limit_q - LevelW'(debt_q);
    end else begin
      level_d = level_q - LevelW'(debt_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= '0;
      debt_q   <= '0;
      period_q <= '0;
    end else begin
      level_q  <= level_d;
      debt_q   <= debt_d;
      period_q <= period_q + 1'b1;
    end
  end

  // Admission: the level, less the debt and every reservation, must hold
  // the largest job. The sums and the compare are registered, so every
  // reservation or depth change is followed by a few cycles without one
  // until the compare has seen it.
  logic [    NeedW-1:0] reserved_q;
  logic [    NeedW-1:0] held_q;
  logic [    NeedW-1:0] need_q;
  logic                 room_q;
  logic [CooldownW-1:0] cooldown_q;
  logic [   LevelW-1:0] depth_q;
  logic                 depth_changed;

  assign depth_changed = (depth_q != ceiling);

  // Jobs are summed in pairs first, as two adders side by side
  logic [NeedW-1:0] remaining_sum;

  always_comb begin
    remaining_sum = '0;
    for (int pair = 0; pair < Jobs / 2; pair++) begin
      remaining_sum = remaining_sum + (NeedW'(remaining_q[2*pair]) + NeedW'(remaining_q[2*pair+1]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      held_q     <= '0;
      need_q     <= '0;
      room_q     <= 1'b0;
      cooldown_q <= '0;
      settle_q   <= '0;
      depth_q    <= '0;
      limit_q    <= '0;
    end else begin
      reserved_q <= remaining_sum + (pending_q ? NeedW'(AdmitBytes) : '0);
      held_q     <= reserved_q + NeedW'(debt_q);
      need_q     <= reserved_q + (NeedW'(debt_q) + NeedW'(AdmitBytes));
      room_q     <= level_q >= LevelW'(need_q);
      depth_q    <= ceiling;
      limit_q    <= (LevelW'(held_q) > ceiling) ? LevelW'(held_q) : ceiling;
      if (reserve_i || depth_changed) cooldown_q <= CooldownW'(Cooldown);
      else if (cooldown_q != '0) cooldown_q <= cooldown_q - 1'b1;
      if (reserve_i) settle_q <= CooldownW'(Cooldown);
      else if (settle_q != '0) settle_q <= settle_q - 1'b1;
    end
  end

  assign reserve_ok_o = room_q && (cooldown_q == '0) && !pending_q && enable_i;

  // Checks
  logic [LevelW-1:0] reserved;

  always_comb begin
    reserved = LevelW'(debt_q) + (pending_q ? LevelW'(AdmitBytes) : '0);
    for (int j = 0; j < Jobs; j++) reserved = reserved + LevelW'(remaining_q[j]);
  end

  for (genvar j = 0; j < Jobs; j++) begin : g_checks
    `MTC_ASSERT(DrawWithinReservation, release_q[j] || job_draw_q[j] <= DrawW'(remaining_q[j]),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(LevelCoversReservations, level_q >= reserved, clk_i, rst_ni)
  `MTC_ASSERT(ReserveOnlyWhenOk, reserve_i |-> reserve_ok_o, clk_i, rst_ni)
  `MTC_ASSERT(ReservationEndsOnce, pending_q |-> !(handover_q[1] && reserve_drop_i), clk_i, rst_ni)
  `MTC_ASSERT(StartHasReservation, start_i |-> pending_q, clk_i, rst_ni)
  `MTC_ASSERT(LevelWithinLimit, settle_q == '0 && depth_q == ceiling |=> level_q <= $past(limit_q),
              clk_i, rst_ni)

  for (genvar a = 0; a < Admitters; a++) begin : g_admit_checks
    `MTC_ASSERT(AdmissionWithinReservation,
                admit_i[a] |-> admit_bytes_i[a] <= remaining_q[admit_job_i[a]], clk_i, rst_ni)
  end
endmodule
