// Double-buffered page store of the compressor. Every read port is a replica of eight
// 64-bit banks, word w of a page in bank w mod 8, so one line write fills every bank
// and consecutive words can be read in one cycle. A narrow port returns the words w
// and w+1 one cycle after the address, and the wide port returns w to w+2.
module mtc_comp_pagebuf
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
#(
    parameter int unsigned Ports = 1,
    parameter int unsigned WidePorts = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // page load
    input  comp_line_t line_i,
    output logic       line_ready_o,

    // page hand-off
    output logic                  page_full_o,
    output logic [LineCountW-1:0] page_lines_o,
    output logic                  page_zero_o,
    output logic                  page_half_o,
    input  logic                  page_free_i,

    // read ports on the half being compressed
    input  logic [Ports-1:0]            read_i,
    input  logic [Ports-1:0][WordW-1:0] read_word_i,
    output logic [Ports-1:0][PairW-1:0] read_pair_o,

    // wide read ports
    input  logic [WidePorts-1:0]            wide_read_i,
    input  logic [WidePorts-1:0][WordW-1:0] wide_word_i,
    output logic [WidePorts-1:0][WideW-1:0] wide_data_o
);
  `include "mtc_assert.svh"

  localparam int unsigned RamW = WordBytes * 8;
  localparam int unsigned Rows = 2 * LinesPerPage;

  logic             active_q;
  logic             load_half_q;
  logic [LineW-1:0] load_line_q;
  logic [      1:0] full_q;
  logic [      1:0] zero_q;
  logic             load_zero_q;
  logic             comp_half_q;
  logic             line_take;
  logic             line_is_zero;
  logic             line_is_last;

  // Load side
  assign line_ready_o = active_q && !full_q[load_half_q];
  assign line_take    = line_i.valid && line_ready_o;
  assign line_is_zero = (line_i.data == '0);
  assign line_is_last = (load_line_q == LineW'(LinesPerPage - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      load_half_q <= 1'b0;
      load_line_q <= '0;
      full_q      <= '0;
      zero_q      <= '0;
      load_zero_q <= 1'b1;
      comp_half_q <= 1'b0;
    end else if (flush_i) begin
      active_q    <= 1'b1;
      load_half_q <= 1'b0;
      load_line_q <= '0;
      full_q      <= '0;
      zero_q      <= '0;
      load_zero_q <= 1'b1;
      comp_half_q <= 1'b0;
    end else begin
      active_q <= 1'b1;

      if (line_take) begin
        load_line_q <= load_line_q + 1'b1;
        load_zero_q <= line_is_last || (load_zero_q && line_is_zero);
        if (line_is_last) begin
          full_q[load_half_q] <= 1'b1;
          zero_q[load_half_q] <= load_zero_q && line_is_zero;
          load_half_q         <= !load_half_q;
        end
      end

      if (page_free_i) begin
        full_q[comp_half_q] <= 1'b0;
        comp_half_q         <= !comp_half_q;
      end
    end
  end

  assign page_full_o = full_q[comp_half_q];

  // Lines already in the half being compressed, so the scan can follow the load
  assign page_lines_o = full_q[comp_half_q] ? LineCountW'(LinesPerPage)
                      : (load_half_q == comp_half_q) ? {1'b0, load_line_q} : '0;
  assign page_zero_o = zero_q[comp_half_q];
  assign page_half_o = comp_half_q;

  // Storage replicas, narrow ports first
  for (genvar port = 0; port < Ports + WidePorts; port++) begin : g_port
    localparam int unsigned Span = (port >= Ports) ? WideWords : 2;

    logic                           port_read;
    logic [    WordW-1:0]           first_word;
    logic [          2:0]           first_bank_q;
    logic [WordBytes-1:0][RamW-1:0] bank_data;
    logic [     Span-1:0][RamW-1:0] words;

    if (port >= Ports) begin : g_wide
      assign port_read               = wide_read_i[port-Ports];
      assign first_word              = wide_word_i[port-Ports];
      assign wide_data_o[port-Ports] = words;
    end else begin : g_narrow
      assign port_read         = read_i[port];
      assign first_word        = read_word_i[port];
      assign read_pair_o[port] = words;
    end

    for (genvar bank = 0; bank < WordBytes; bank++) begin : g_bank
      logic [      2:0] distance;
      logic [LineW-1:0] bank_line;
      logic             bank_read;

      // Each bank holds one of the consecutive words, some of them on the next line
      assign distance  = 3'(bank) - first_word[2:0];
      assign bank_line = LineW'((first_word + WordW'(distance)) >> 3);
      assign bank_read = port_read && (32'(distance) < Span);

      mtc_ram_1r1w #(
          .Width(RamW),
          .Depth(Rows)
      ) u_ram (
          .clk_i       (clk_i),
          .write_i     (line_take),
          .write_addr_i({load_half_q, load_line_q}),
          .write_data_i(line_i.data[bank*RamW+:RamW]),
          .read_i      (bank_read),
          .read_addr_i ({comp_half_q, bank_line}),
          .read_data_o (bank_data[bank])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_bank_q <= '0;
      end else if (port_read) begin
        first_bank_q <= first_word[2:0];
      end
    end

    for (genvar index = 0; index < Span; index++) begin : g_word
      assign words[index] = bank_data[first_bank_q+3'(index)];
    end
  end

  // Checks
  `MTC_ASSERT(line_in_order, line_i.valid |-> line_i.line == load_line_q, clk_i, rst_ni)
  `MTC_ASSERT(line_stable, line_i.valid && !line_ready_o && !flush_i |=> line_i.valid && $stable
                           (line_i), clk_i, rst_ni)
  `MTC_ASSERT(free_only_full, page_free_i |-> full_q[comp_half_q], clk_i, rst_ni)
  `MTC_ASSERT(no_read_of_empty, |{read_i, wide_read_i} |-> page_lines_o != '0, clk_i, rst_ni)
endmodule
