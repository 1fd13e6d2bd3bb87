// Error log of the control unit. Up to one report per source arrives each
// cycle and none may be refused, so the entries are kept in four banks (16
// entries each at the default size) and consecutive log positions go to
// consecutive banks. The reports of one
// cycle then land in distinct banks and are all written in that cycle.
// Reports that find the log full are counted as overflow.
module mtc_ctrl_log
  import mtc_pkg::*;
#(
    parameter int unsigned ErrLogEntries = mtc_pkg::ErrLogEntries
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input err_report_t [ErrSources-1:0] err_i,
    input logic                         pop_i,
    input logic                         overflow_clear_i,

    output logic                      head_valid_o,
    output err_code_e                 head_code_o,
    output err_src_e                  head_source_o,
    output logic                      head_quarantined_o,
    output logic      [    PageW-1:0] head_page_o,
    output logic      [SyndromeW-1:0] head_syndrome_o,
    output logic      [LogCountW-1:0] count_o,
    output logic      [ CounterW-1:0] overflow_o,
    output logic                      overflow_event_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Banks = ErrSources;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankDepth = ErrLogEntries / Banks;
  localparam int unsigned RowW = $clog2(BankDepth);
  localparam int unsigned PosW = $clog2(ErrLogEntries);
  localparam int unsigned CountW = $clog2(ErrLogEntries + 1);
  localparam int unsigned RankW = $clog2(ErrSources + 1);
  localparam int unsigned CodeW = $bits(err_code_e);
  localparam int unsigned SourceW = $bits(err_src_e);
  localparam int unsigned LogEntryW = CodeW + SourceW + 1 + PageW + SyndromeW;

  logic [      PosW-1:0]            head_q;
  logic [      PosW-1:0]            tail_q;
  logic [    CountW-1:0]            count_q;
  logic [  CounterW-1:0]            overflow_q;

  // Rank the reports to be logged
  logic [ErrSources-1:0]            logged;
  logic [ErrSources-1:0][RankW-1:0] rank;
  logic [ErrSources-1:0]            accepted;
  logic [     RankW-1:0]            logged_total;
  logic [     RankW-1:0]            accepted_total;
  logic [    CountW-1:0]            space;

  assign space = CountW'(ErrLogEntries) - count_q;

  always_comb begin
    logged_total   = '0;
    accepted_total = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      logged[source]   = err_i[source].valid && err_i[source].code != ErrMetaCorrected;
      rank[source]     = logged_total;
      accepted[source] = logged[source] && (CountW'(rank[source]) < space);
      logged_total     = logged_total + RankW'(logged[source]);
      accepted_total   = accepted_total + RankW'(accepted[source]);
    end
  end

  // Bank writes
  logic [Banks-1:0]                bank_write;
  logic [Banks-1:0][     RowW-1:0] bank_row;
  logic [Banks-1:0][LogEntryW-1:0] bank_data;

  always_comb begin
    bank_write = '0;
    bank_row   = '0;
    bank_data  = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      logic [PosW-1:0] position;
      position = tail_q + PosW'(rank[source]);
      if (accepted[source]) begin
        bank_write[position[BankW-1:0]] = 1'b1;
        bank_row[position[BankW-1:0]] = position[PosW-1:BankW];
        bank_data[position[BankW-1:0]] = {
          err_i[source].code,
          SourceW'(source),
          err_i[source].quarantined,
          err_i[source].page,
          err_i[source].syndrome
        };
      end
    end
  end

  logic [LogEntryW-1:0] storage_q[Banks][BankDepth];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    always_ff @(posedge clk_i) begin
      if (bank_write[bank]) storage_q[bank][bank_row[bank]] <= bank_data[bank];
    end
  end

  // Pointers and counts
  logic do_pop;
  logic lost;

  assign do_pop = pop_i && count_q != '0;
  assign lost   = logged_total != accepted_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PosW'(do_pop);
      tail_q  <= tail_q + PosW'(accepted_total);
      count_q <= count_q + CountW'(accepted_total) - CountW'(do_pop);
    end
  end

  // Overflow count, saturating
  logic [CounterW-1:0] overflow_base;
  logic [  CounterW:0] overflow_sum;

  assign overflow_base = overflow_clear_i ? '0 : overflow_q;
  assign overflow_sum  = {1'b0, overflow_base} + (CounterW + 1)'(logged_total - accepted_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (overflow_clear_i || lost) begin
      overflow_q <= overflow_sum[CounterW] ? '1 : overflow_sum[CounterW-1:0];
    end
  end

  // Head entry
  logic [LogEntryW-1:0] head_entry;

  assign head_entry = head_valid_o ? storage_q[head_q[BankW-1:0]][head_q[PosW-1:BankW]] : '0;

  assign head_valid_o = count_q != '0;
  assign {head_code_o, head_source_o, head_quarantined_o, head_page_o, head_syndrome_o} = head_entry;
  assign count_o = LogCountW'(count_q);
  assign overflow_o = overflow_q;
  assign overflow_event_o = lost;

  `MTC_ASSERT(LogCountInRange, count_q <= CountW'(ErrLogEntries), clk_i, rst_ni)
  `MTC_ASSERT(LogPointersAgree, tail_q == head_q + PosW'(count_q), clk_i, rst_ni)
  `MTC_ASSERT(LogFullOnlyWhenLost,
              lost |-> count_q + CountW'(accepted_total) == CountW'(ErrLogEntries), clk_i, rst_ni)
endmodule
