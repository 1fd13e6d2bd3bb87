// Error and event counters of the control unit
module mtc_ctrl_stats
  import mtc_pkg::*;
#(
    parameter int unsigned Counters = 18,
    parameter int unsigned ErrorClasses = 10
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  err_report_t [  ErrSources-1:0]               err_i,
    input  mig_events_t                                  events_i,
    input  logic        [    Counters-1:0]               clear_i,
    output logic        [    Counters-1:0][CounterW-1:0] counters_o,
    output logic        [ErrorClasses-1:0]               class_hit_o
);
  `include "mtc_assert.svh"

  localparam int unsigned IncW = $clog2(ErrSources + 1);

  // Error classes, also the first counters
  localparam int unsigned ClassMetaCorr = 0;
  localparam int unsigned ClassMetaUncorr = 1;
  localparam int unsigned ClassCrc = 2;
  localparam int unsigned ClassFmt = 3;
  localparam int unsigned ClassNearSlverr = 4;
  localparam int unsigned ClassFarSlverr = 5;
  localparam int unsigned ClassAlloc = 6;
  localparam int unsigned ClassTimeout = 7;
  localparam int unsigned ClassCapacity = 8;
  localparam int unsigned ClassRetired = 9;

  // Event counters
  localparam int unsigned CountPromotion = 10;
  localparam int unsigned CountDemotion = 11;
  localparam int unsigned CountZeroPage = 12;
  localparam int unsigned CountIncompressible = 13;
  localparam int unsigned CountAbort = 14;
  localparam int unsigned CountEmptyRing = 15;
  localparam int unsigned CountServe = 16;
  localparam int unsigned CountPreempt = 17;

  function automatic logic [ErrorClasses-1:0] error_class(input err_code_e code);
    logic [ErrorClasses-1:0] hit;
    hit = '0;
    case (code)
      ErrMetaCorrected: hit[ClassMetaCorr] = 1'b1;
      ErrMetaUncorrected, ErrMetaRange: hit[ClassMetaUncorr] = 1'b1;
      ErrCrc: hit[ClassCrc] = 1'b1;
      ErrFmtZeroOffset, ErrFmtOffsetRange, ErrFmtLiteralOver, ErrFmtMatchOver,
      ErrFmtInputOver, ErrFmtEndRule, ErrFmtShort:
      hit[ClassFmt] = 1'b1;
      ErrNearSlverr, ErrHostNearSlverr, ErrMetaFillSlverr, ErrMetaWbSlverr:
      hit[ClassNearSlverr] = 1'b1;
      ErrFarSlverr: hit[ClassFarSlverr] = 1'b1;
      ErrAllocDoubleFree, ErrAllocDoubleUse, ErrAllocRange: hit[ClassAlloc] = 1'b1;
      ErrJobTimeout: hit[ClassTimeout] = 1'b1;
      ErrCapacity: hit[ClassCapacity] = 1'b1;
      ErrRetired: hit[ClassRetired] = 1'b1;
      ErrNone: hit = '0;
      default: hit = '0;
    endcase
    return hit;
  endfunction

  // Per-class report counts this cycle
  logic [ErrSources-1:0][ErrorClasses-1:0] source_class;
  logic [  Counters-1:0][        IncW-1:0] increment;

  for (genvar source = 0; source < ErrSources; source++) begin : g_classify
    assign source_class[source] = err_i[source].valid ? error_class(err_i[source].code) : '0;
  end

  always_comb begin
    increment = '0;
    for (int unsigned class_index = 0; class_index < ErrorClasses; class_index++) begin
      for (int unsigned source = 0; source < ErrSources; source++) begin
        increment[class_index] = increment[class_index] + IncW'(source_class[source][class_index]);
      end
    end
    increment[CountPromotion]      = IncW'(events_i.promotion);
    increment[CountDemotion]       = IncW'(events_i.demotion);
    increment[CountZeroPage]       = IncW'(events_i.zero_page);
    increment[CountIncompressible] = IncW'(events_i.incompressible);
    increment[CountAbort]          = IncW'(events_i.aborted);
    increment[CountEmptyRing]      = IncW'(events_i.empty_ring);
    increment[CountServe]          = IncW'(events_i.serve);
    increment[CountPreempt]        = IncW'(events_i.preempt);
  end

  always_comb begin
    class_hit_o = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      class_hit_o = class_hit_o | source_class[source];
    end
  end

  // Saturating counters
  logic [Counters-1:0][CounterW-1:0] counter_q;

  for (genvar index = 0; index < Counters; index++) begin : g_counter
    logic [CounterW-1:0] base;
    logic [  CounterW:0] sum;

    assign base = clear_i[index] ? '0 : counter_q[index];
    assign sum  = {1'b0, base} + (CounterW + 1)'(increment[index]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[index] <= '0;
      end else if (clear_i[index] || increment[index] != '0) begin
        counter_q[index] <= sum[CounterW] ? '1 : sum[CounterW-1:0];
      end
    end

    `MTC_ASSERT(CounterNeverFalls, !clear_i[index] |=> counter_q[index] >= $past(counter_q[index]),
                clk_i, rst_ni)
  end

  assign counters_o = counter_q;

  `MTC_ASSERT_INIT(CountersCoverEvents, Counters == CountPreempt + 1)
endmodule
