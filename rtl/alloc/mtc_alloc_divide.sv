// Freed location to slot index. A far location is a first sector, so its
// offset in the class region is divided by the class size. The divisor is at
// most 7, so the restoring division keeps a 3-bit remainder and retires eight
// quotient bits per stage. A nonzero remainder or a location below the region
// marks the free out of range.
module mtc_alloc_divide
  import mtc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    input  logic        accept_i,
    input  alloc_free_t free_i,
    output logic        free_ready_o,

    output logic               valid_o,
    input  logic               ready_i,
    output logic [ ClassW-1:0] class_o,
    output logic [SectorW-1:0] index_o,
    output logic [SectorW-1:0] location_o,
    output logic               misaligned_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Stages = 4;
  localparam int unsigned StepBits = 8;
  localparam int unsigned DividendW = Stages * StepBits;

  function automatic logic [StepBits+ClassW-1:0] divide_step(input logic [ClassW-1:0] remainder,
                                                             input logic [StepBits-1:0] bits,
                                                             input logic [ClassW-1:0] divisor);
    logic [    ClassW:0] partial;
    logic [  ClassW-1:0] rest;
    logic [StepBits-1:0] quotient;
    rest = remainder;
    for (int unsigned bit_index = StepBits; bit_index > 0; bit_index--) begin
      partial = {rest, bits[bit_index-1]};
      if (partial >= {1'b0, divisor}) begin
        partial               = partial - {1'b0, divisor};
        quotient[bit_index-1] = 1'b1;
      end else begin
        quotient[bit_index-1] = 1'b0;
      end
      rest = partial[ClassW-1:0];
    end
    return {quotient, rest};
  endfunction

  // Intake queue. A free is queued with its region base, so free_ready_o
  // comes from flops and the subtract starts from registers.
  localparam int unsigned IntakeW = ClassW + 2 * SectorW;
  localparam int unsigned IntakeDepth = 2;
  localparam int unsigned IntakeCountW = $clog2(IntakeDepth + 1);

  logic [     SectorW-1:0] region_base;
  logic                    intake_full;
  logic                    intake_empty;
  logic                    intake_pop;
  logic [      ClassW-1:0] intake_class;
  logic [     SectorW-1:0] intake_location;
  logic [     SectorW-1:0] intake_base;
  logic [IntakeCountW-1:0] intake_count;

  assign region_base  = (free_i.size_class == '0) ? '0 : cfg_i.class_sector_base[free_i.size_class];
  assign free_ready_o = accept_i && !intake_full;

  mtc_fifo #(
      .Width(IntakeW),
      .Depth(IntakeDepth)
  ) u_intake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (free_i.valid && free_ready_o),
      .data_i ({free_i.size_class, free_i.location, region_base}),
      .full_o (intake_full),
      .pop_i  (intake_pop),
      .data_o ({intake_class, intake_location, intake_base}),
      .empty_o(intake_empty),
      .count_o(intake_count)
  );

  // Region offset
  logic [SectorW:0] offset;

  assign offset = {1'b0, intake_location} - {1'b0, intake_base};

  // Stage registers
  logic [Stages:0]                valid_q;
  logic [Stages:0][   ClassW-1:0] class_q;
  logic [Stages:0][   ClassW-1:0] divisor_q;
  logic [Stages:0][DividendW-1:0] dividend_q;
  logic [Stages:0][DividendW-1:0] quotient_q;
  logic [Stages:0][   ClassW-1:0] remainder_q;
  logic [Stages:0]                below_q;
  logic [Stages:0][  SectorW-1:0] location_q;
  logic [Stages:0]                advance;

  always_comb begin
    advance[Stages] = valid_q[Stages] && ready_i;
    for (int stage = Stages - 1; stage >= 0; stage--) begin
      advance[stage] = valid_q[stage] && (!valid_q[stage+1] || advance[stage+1]);
    end
  end

  assign intake_pop = !intake_empty && (!valid_q[0] || advance[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (!valid_q[0] || advance[0]) valid_q[0] <= intake_pop;
      for (int unsigned stage = 1; stage <= Stages; stage++) begin
        if (advance[stage-1]) begin
          valid_q[stage] <= 1'b1;
        end else if (advance[stage]) begin
          valid_q[stage] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_pop) begin
      class_q[0]     <= intake_class;
      divisor_q[0]   <= (intake_class == '0) ? ClassW'(1) : intake_class;
      dividend_q[0]  <= DividendW'(offset[SectorW-1:0]);
      quotient_q[0]  <= '0;
      remainder_q[0] <= '0;
      below_q[0]     <= offset[SectorW];
      location_q[0]  <= intake_location;
    end
    for (int unsigned stage = 1; stage <= Stages; stage++) begin
      if (advance[stage-1]) begin
        logic [StepBits+ClassW-1:0] step;
        step = divide_step(remainder_q[stage-1], dividend_q[stage-1][DividendW-1-:StepBits],
                           divisor_q[stage-1]);
        class_q[stage] <= class_q[stage-1];
        divisor_q[stage] <= divisor_q[stage-1];
        dividend_q[stage] <= dividend_q[stage-1] << StepBits;
        quotient_q[stage] <= {
          quotient_q[stage-1][DividendW-StepBits-1:0], step[StepBits+ClassW-1:ClassW]
        };
        remainder_q[stage] <= step[ClassW-1:0];
        below_q[stage] <= below_q[stage-1];
        location_q[stage] <= location_q[stage-1];
      end
    end
  end

  assign valid_o      = valid_q[Stages];
  assign class_o      = class_q[Stages];
  assign index_o      = quotient_q[Stages][SectorW-1:0];
  assign location_o   = location_q[Stages];
  assign misaligned_o = below_q[Stages] || remainder_q[Stages] != '0;

`ifndef SYNTHESIS
  // Frees in flight match the valid stages, so none is lost or doubled
  int unsigned in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 0;
    end else begin
      in_flight_q <= in_flight_q + 32'(free_i.valid && free_ready_o) - 32'(valid_o && ready_i);
    end
  end

  `MTC_ASSERT(NothingLostOrDoubled, in_flight_q == $countones(valid_q) + 32'(intake_count), clk_i,
              rst_ni)
`endif

  `MTC_ASSERT_STABLE(OutputStable, valid_o, ready_i, {class_o, index_o, location_o}, clk_i, rst_ni)
  `MTC_ASSERT(RemainderBelowDivisor, valid_q[Stages] |-> remainder_q[Stages] < divisor_q[Stages],
              clk_i, rst_ni)
endmodule
