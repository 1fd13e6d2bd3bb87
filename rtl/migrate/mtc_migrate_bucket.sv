// Token bucket of the background traffic, in bytes. A background job reserves
// its largest possible byte count when it is admitted, and each of its bursts
// draws its own bytes from the level as it is issued. The level never drops
// below the bytes still reserved, so the bytes issued in any 1,024 cycles stay
// within one refill plus the bucket depth, and an admitted job never waits
// for tokens halfway through.
module mtc_migrate_bucket
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic     [    31:0] rate_bytes_i,
    input logic     [    31:0] burst_bytes_i,
    input job_ctl_t [Jobs-1:0] ctl_i,

    // admissions at the stream buffer and compressor grants
    input  logic [Admitters-1:0]             admit_i,
    input  logic [Admitters-1:0][  JobW-1:0] admit_job_i,
    input  logic [Admitters-1:0][ChargeW-1:0] admit_bytes_i,
    output logic [Admitters-1:0]             ok_o,

    // bursts as they are loaded for issue
    input logic [Issuers-1:0]             issue_i,
    input logic [Issuers-1:0][  JobW-1:0] issue_job_i,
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
  logic [Jobs-1:0][DrawW-1:0] job_draw;
  logic [Jobs-1:0][DrawW-1:0] job_draw_q;
  logic [   DrawW-1:0]        draw;
  logic [   DrawW-1:0]        draw_q;
  logic [    Jobs-1:0]        release_q;

  always_comb begin
    draw = '0;
    for (int j = 0; j < Jobs; j++) job_draw[j] = '0;
    for (int k = 0; k < Issuers; k++) begin
      if (issue_q[k]) begin
        draw = draw + DrawW'(issue_bytes_q[k]);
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

  // Reservations. A finished job gives back what it did not draw. The
  // release runs through the same two stages as the draws, so a burst
  // issued just before the end is drawn before its reservation goes.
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

  assign refill   = (period_q == '1);
  assign refilled = level_q + LevelW'(rate_bytes_i);
  assign ceiling  = LevelW'(burst_bytes_i);

  always_comb begin
    level_d = level_q;
    debt_d  = draw_q;
    if (refill) begin
      // A lowered depth is reached by draining, never by a cut, which could
      // take the level below what is reserved
      level_d = refilled;
      if (refilled > ceiling) level_d = (level_q > ceiling) ? level_q : ceiling;
      debt_d  = debt_q + draw_q;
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
  // admission is followed by a few cycles without one until the compare has
  // seen it.
  logic [    NeedW-1:0] reserved_q;
  logic [    NeedW-1:0] need_q;
  logic                 room_q;
  logic [CooldownW-1:0] cooldown_q;
  logic                 turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      need_q     <= '0;
      room_q     <= 1'b0;
      cooldown_q <= '0;
      turn_q     <= 1'b0;
    end else begin
      reserved_q <= (NeedW'(remaining_q[0]) + NeedW'(remaining_q[1]))
                  + (NeedW'(remaining_q[2]) + NeedW'(remaining_q[3]));
      need_q     <= reserved_q + (NeedW'(debt_q) + NeedW'(AdmitBytes));
      room_q     <= level_q >= LevelW'(need_q);
      turn_q <= !turn_q;
      if (admit_i != '0) cooldown_q <= CooldownW'(Cooldown);
      else if (cooldown_q != '0) cooldown_q <= cooldown_q - 1'b1;
    end
  end

  always_comb begin
    ok_o = '0;
    if (room_q && cooldown_q == '0 && enable_i) ok_o[turn_q] = 1'b1;
  end

  // Checks
  logic [LevelW-1:0] reserved;

  always_comb begin
    reserved = LevelW'(debt_q);
    for (int j = 0; j < Jobs; j++) reserved = reserved + LevelW'(remaining_q[j]);
  end

  for (genvar j = 0; j < Jobs; j++) begin : g_checks
    `MTC_ASSERT(DrawWithinReservation, release_q[j] || job_draw_q[j] <= DrawW'(remaining_q[j]),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(LevelCoversReservations, level_q >= reserved, clk_i, rst_ni)
  `MTC_ASSERT(OneAdmissionPerCycle, $onehot0(admit_i), clk_i, rst_ni)
  `MTC_ASSERT(AdmitOnlyWhenOk, (admit_i & ~ok_o) == '0, clk_i, rst_ni)

  for (genvar a = 0; a < Admitters; a++) begin : g_admit_checks
    `MTC_ASSERT(AdmissionWithinThreshold, admit_i[a] |-> admit_bytes_i[a] <= ChargeW'(AdmitBytes),
                clk_i, rst_ni)
  end
endmodule
