// Token bucket of the background traffic, in bytes
module mtc_migrate_bucket
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] rate_bytes_i,
    input logic [31:0] burst_bytes_i,

    input  logic [2:0]              charge_i,
    input  logic [2:0][ChargeW-1:0] charge_bytes_i,
    output logic                    ok_o
);
  `include "mtc_assert.svh"

  localparam int unsigned PeriodW = 10;
  localparam int unsigned DebtW = ChargeW + 3;

  logic signed [BucketW-1:0] level_q, level_d;
  logic [DebtW-1:0] debt_q, debt_d;
  logic        [PeriodW-1:0] period_q;
  logic                      refill;
  logic        [  DebtW-1:0] charged;
  logic signed [BucketW-1:0] refilled;
  logic signed [BucketW-1:0] ceiling;

  always_comb begin
    charged = '0;
    for (int c = 0; c < 3; c++) begin
      if (charge_i[c]) charged = charged + DebtW'(charge_bytes_i[c]);
    end
  end

  // Charges collect in a debt register and are taken from the level on the
  // next cycle without a refill, which keeps one adder per path
  assign refill   = (period_q == '1);
  assign refilled = level_q + BucketW'(rate_bytes_i);
  assign ceiling  = BucketW'(burst_bytes_i);

  always_comb begin
    level_d = level_q;
    debt_d  = charged;
    if (refill) begin
      level_d = (refilled > ceiling) ? ceiling : refilled;
      debt_d  = debt_q + charged;
    end else begin
      level_d = level_q - BucketW'(debt_q);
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

  // Background traffic may start while the level is not negative. A start
  // can take it below zero by at most one stream and one page per charger.
  assign ok_o = !level_q[BucketW-1] && (debt_q == '0);

  localparam int unsigned FloorBytes = 8 * (StreamMaxBytes + PageBytes);
  localparam logic signed [BucketW-1:0] LevelFloor = -BucketW'(FloorBytes);

  `MTC_ASSERT(LevelBounded, level_q > LevelFloor, clk_i, rst_ni)
endmodule
