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

  logic                  active_q;
  logic                  load_half_q;
  logic                  load_half_d;
  logic [     LineW-1:0] load_line_q;
  logic [     LineW-1:0] load_line_d;
  logic [           1:0] full_q;
  logic [           1:0] full_d;
  logic [           1:0] zero_q;
  logic [           1:0] zero_d;
  logic                  load_zero_q;
  logic                  load_zero_d;
  logic                  comp_half_q;
  logic                  comp_half_d;
  logic                  page_full_q;
  logic                  page_zero_q;
  logic [LineCountW-1:0] page_lines_q;
  logic                  line_take;
  logic                  line_is_zero;
  logic                  line_is_last;

  // Load side
  assign line_ready_o = active_q && !full_q[load_half_q];
  assign line_take    = line_i.valid && line_ready_o;
  assign line_is_zero = (line_i.data == '0);
  assign line_is_last = (load_line_q == LineW'(LinesPerPage - 1));

  always_comb begin
    load_half_d = load_half_q;
    load_line_d = load_line_q;
    full_d      = full_q;
    zero_d      = zero_q;
    load_zero_d = load_zero_q;
    comp_half_d = comp_half_q;

    if (line_take) begin
      load_line_d = load_line_q + 1'b1;
      load_zero_d = line_is_last || (load_zero_q && line_is_zero);
      if (line_is_last) begin
        full_d[load_half_q] = 1'b1;
        zero_d[load_half_q] = load_zero_q && line_is_zero;
        load_half_d         = !load_half_q;
      end
    end

    if (page_free_i) begin
      full_d[comp_half_q] = 1'b0;
      comp_half_d         = !comp_half_q;
    end
  end

  // The page status leaves from its own flops, computed from the next state, so the half
  // flops drive only their RAM address pins and the next-state logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      load_half_q  <= 1'b0;
      load_line_q  <= '0;
      full_q       <= '0;
      zero_q       <= '0;
      load_zero_q  <= 1'b1;
      comp_half_q  <= 1'b0;
      page_full_q  <= 1'b0;
      page_zero_q  <= 1'b0;
      page_lines_q <= '0;
    end else if (flush_i) begin
      active_q     <= 1'b1;
      load_half_q  <= 1'b0;
      load_line_q  <= '0;
      full_q       <= '0;
      zero_q       <= '0;
      load_zero_q  <= 1'b1;
      comp_half_q  <= 1'b0;
      page_full_q  <= 1'b0;
      page_zero_q  <= 1'b0;
      page_lines_q <= '0;
    end else begin
      active_q    <= 1'b1;
      load_half_q <= load_half_d;
      load_line_q <= load_line_d;
      full_q      <= full_d;
      zero_q      <= zero_d;
      load_zero_q <= load_zero_d;
      comp_half_q <= comp_half_d;
      page_full_q <= full_d[comp_half_d];
      page_zero_q <= zero_d[comp_half_d];
      if (full_d[comp_half_d]) page_lines_q <= LineCountW'(LinesPerPage);
      else if (load_half_d == comp_half_d) page_lines_q <= {1'b0, load_line_d};
      else page_lines_q <= '0;
    end
  end

  // Copies of the half flops for the RAM address pins, one per port and one for the
  // writes. Each toggles on its own output, so synthesis keeps them apart.
  localparam int unsigned AllPorts = Ports + WidePorts;

  logic [AllPorts-1:0] read_half_q;
  logic                write_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q  <= '0;
      write_half_q <= 1'b0;
    end else if (flush_i) begin
      read_half_q  <= '0;
      write_half_q <= 1'b0;
    end else begin
      if (page_free_i) read_half_q <= ~read_half_q;
      if (line_take && line_is_last) write_half_q <= !write_half_q;
    end
  end

  assign page_full_o  = page_full_q;
  assign page_lines_o = page_lines_q;
  assign page_zero_o  = page_zero_q;
  assign page_half_o  = comp_half_q;

  // Storage replicas, narrow ports first
  for (genvar port = 0; port < AllPorts; port++) begin : g_port
    localparam int unsigned Span = (port >= Ports) ? WideWords : 2;

    logic                           port_read;
    logic [    WordW-1:0]           first_word;
    logic [          2:0]           first_bank_q;
    logic [WordBytes-1:0][RamW-1:0] bank_data;
    logic [     Span-1:0][RamW-1:0] words;
    logic [    LineW-1:0]           first_line;
    logic [    LineW-1:0]           next_line;
    logic [WordBytes-1:0]           wrapped;

    if (port >= Ports) begin : g_wide
      assign port_read               = wide_read_i[port-Ports];
      assign first_word              = wide_word_i[port-Ports];
      assign wide_data_o[port-Ports] = words;
    end else begin : g_narrow
      assign port_read         = read_i[port];
      assign first_word        = read_word_i[port];
      assign read_pair_o[port] = words;
    end

    assign first_line = first_word[WordW-1:3];
    assign next_line  = first_line + 1'b1;
    assign wrapped    = ~({WordBytes{1'b1}} << first_word[2:0]);

    for (genvar bank = 0; bank < WordBytes; bank++) begin : g_bank
      logic [      2:0] distance;
      logic [LineW-1:0] bank_line;
      logic             bank_read;

      // Banks below the first word's bank hold their word on the next line
      assign distance  = 3'(bank) - first_word[2:0];
      assign bank_line = wrapped[bank] ? next_line : first_line;
      assign bank_read = port_read && (32'(distance) < Span);

      mtc_ram_1r1w #(
          .Width(RamW),
          .Depth(Rows)
      ) u_ram (
          .clk_i       (clk_i),
          .write_i     (line_take),
          .write_addr_i({write_half_q, load_line_q}),
          .write_data_i(line_i.data[bank*RamW+:RamW]),
          .read_i      (bank_read),
          .read_addr_i ({read_half_q[port], bank_line}),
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
  `MTC_ASSERT(status_matches,
              page_full_q == full_q[comp_half_q] && page_zero_q == zero_q[comp_half_q], clk_i,
              rst_ni)
  `MTC_ASSERT(half_copies_agree,
              read_half_q == {AllPorts{comp_half_q}} && write_half_q == load_half_q, clk_i, rst_ni)
endmodule
