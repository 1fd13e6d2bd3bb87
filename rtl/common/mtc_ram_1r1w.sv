// One-read one-write RAM wrapper, read data registered one cycle after the address
module mtc_ram_1r1w #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 64
) (
  input  logic                     clk_i,
  input  logic                     write_i,
  input  logic [$clog2(Depth)-1:0] write_addr_i,
  input  logic [Width-1:0]         write_data_i,
  input  logic                     read_i,
  input  logic [$clog2(Depth)-1:0] read_addr_i,
  output logic [Width-1:0]         read_data_o
);
  `include "mtc_assert.svh"

  // Behavioural array. A read of the address written in the same cycle
  // returns the old word, as the register-file macros do.
  logic [Width-1:0] storage_q [Depth];

  always_ff @(posedge clk_i) begin
    if (write_i) storage_q[write_addr_i] <= write_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (read_i) read_data_o <= storage_q[read_addr_i];
  end
endmodule
