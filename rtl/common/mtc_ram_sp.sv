// Single-port RAM wrapper, read data one cycle after the address
module mtc_ram_sp #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 64
) (
  input  logic                     clk_i,
  input  logic                     enable_i,
  input  logic                     write_i,
  input  logic [$clog2(Depth)-1:0] addr_i,
  input  logic [Width-1:0]         write_data_i,
  output logic [Width-1:0]         read_data_o
);
  `include "mtc_assert.svh"

  logic [Width-1:0] storage_q [Depth];

  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) begin
      storage_q[addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) read_data_o <= storage_q[addr_i];
  end
endmodule
