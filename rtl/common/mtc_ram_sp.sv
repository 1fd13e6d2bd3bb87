// Single-port RAM wrapper, read data one cycle after the address
module mtc_ram_sp #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] write_data_i,
    output logic [        Width-1:0] read_data_o
);
  `include "mtc_assert.svh"

  localparam int unsigned AddrW = $clog2(Depth);

  // Arrays over 4,096 bits are tiled from the single-port macros, chosen by
  // depth. Smaller ones stay as flops.
`ifdef SYNTHESIS
  localparam bit UseMacro = (Width * Depth) > 4096;
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 128) ? 128
                                     : (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth = (MacroDepth == 64) ? 256 : (MacroDepth == 128) ? 64
                                     : (MacroDepth == 256) ? 256 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    logic [              Rows-1:0][Columns*MacroWidth-1:0] row_data;
    logic [Columns*MacroWidth-1:0]                         write_wide;
    logic [              RowW-1:0]                         row_q;
    logic [              RowW-1:0]                         row;
    logic [        MacroAddrW-1:0]                         macro_addr;

    assign write_wide = {{(Columns * MacroWidth - Width) {1'b0}}, write_data_i};
    assign macro_addr = MacroAddrW'(addr_i);

    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) row_q <= row;
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic select;
        assign select = enable_i && (row == RowW'(row_index));
        if (MacroDepth == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (write_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row_index][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 128) begin : g_128
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (write_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row_index][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (write_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row_index][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (write_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row_index][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign read_data_o = row_data[row_q][Width-1:0];
`endif
  end else begin : g_flops
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) storage_q[addr_i] <= write_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) read_data_o <= storage_q[addr_i];
    end
  end

  `MTC_ASSERT_INIT(DepthIsPowerOfTwo, (1 << AddrW) == Depth)
endmodule
