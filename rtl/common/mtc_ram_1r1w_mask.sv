// One-read one-write RAM wrapper with a bit write mask, read data registered
module mtc_ram_1r1w_mask #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] write_addr_i,
    input  logic [        Width-1:0] write_data_i,
    input  logic [        Width-1:0] write_mask_i,
    input  logic                     read_i,
    input  logic [$clog2(Depth)-1:0] read_addr_i,
    output logic [        Width-1:0] read_data_o
);
  `include "mtc_assert.svh"

  localparam int unsigned AddrW = $clog2(Depth);

  // Arrays over 4,096 bits are tiled from the register-file macros, which
  // take the mask bit for bit. Smaller ones stay as flops.
`ifdef SYNTHESIS
  localparam bit UseMacro = (Width * Depth) > 4096;
  localparam int unsigned MacroDepth = (Depth > 64) ? 128 : 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Columns * MacroWidth - Width;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    logic [              Rows-1:0][Columns*MacroWidth-1:0] row_data;
    logic [Columns*MacroWidth-1:0]                         write_wide;
    logic [Columns*MacroWidth-1:0]                         mask_wide;
    logic [              RowW-1:0]                         read_row_q;
    logic [              RowW-1:0]                         read_row;
    logic [              RowW-1:0]                         write_row;

    // Padding bits of the last column are never written
    if (PadW > 0) begin : g_pad
      assign write_wide = {{PadW{1'b0}}, write_data_i};
      assign mask_wide  = {{PadW{1'b0}}, write_mask_i};
    end else begin : g_no_pad
      assign write_wide = write_data_i;
      assign mask_wide  = write_mask_i;
    end

    if (Rows > 1) begin : g_rows
      assign read_row  = read_addr_i[AddrW-1:MacroAddrW];
      assign write_row = write_addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_i) read_row_q <= read_row;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] column_mask;
        logic                  column_write;

        // A column with no mask bit set is not enabled at all
        assign column_mask  = mask_wide[column*MacroWidth+:MacroWidth];
        assign column_write = write_i && (write_row == RowW'(row)) && (column_mask != '0);

        if (MacroDepth == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (column_write),
              .waddr_in (MacroAddrW'(write_addr_i)),
              .wdata_in (write_wide[column*MacroWidth+:MacroWidth]),
              .wmask_in (column_mask),
              .ren_in   (read_i && (read_row == RowW'(row))),
              .raddr_in (MacroAddrW'(read_addr_i)),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (column_write),
              .waddr_in (MacroAddrW'(write_addr_i)),
              .wdata_in (write_wide[column*MacroWidth+:MacroWidth]),
              .wmask_in (column_mask),
              .ren_in   (read_i && (read_row == RowW'(row))),
              .raddr_in (MacroAddrW'(read_addr_i)),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign read_data_o = row_data[read_row_q][Width-1:0];
`endif
  end else begin : g_flops
    // Behavioural array. A read of the address written in the same cycle
    // returns the old word, as the register-file macros do.
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        storage_q[write_addr_i] <= (storage_q[write_addr_i] & ~write_mask_i) |
                                   (write_data_i & write_mask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) read_data_o <= storage_q[read_addr_i];
    end
  end

  `MTC_ASSERT_INIT(DepthIsPowerOfTwo, (1 << AddrW) == Depth)
endmodule
