// Error reports of the allocator. Slot faults go out at once, and near-tier
// error responses wait in two small queues (one per response channel), which
// their issuers keep from overflowing.
module mtc_alloc_errors
  import mtc_pkg::*;
#(
    parameter  int unsigned ReadErrors  = 4,
    parameter  int unsigned WriteErrors = 16,
    localparam int unsigned ReadCountW  = $clog2(ReadErrors + 1),
    localparam int unsigned WriteCountW = $clog2(WriteErrors + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      slot_valid_i,
    input err_code_e                 slot_code_i,
    input logic      [SyndromeW-1:0] slot_syndrome_i,

    input logic                 read_valid_i,
    input logic [SyndromeW-1:0] read_syndrome_i,
    input logic                 write_valid_i,
    input logic [SyndromeW-1:0] write_syndrome_i,

    output logic [ ReadCountW-1:0] read_count_o,
    output logic [WriteCountW-1:0] write_count_o,
    output logic                   idle_o,

    output err_report_t err_o
);
  `include "mtc_assert.svh"

  logic                 read_empty;
  logic                 read_pop;
  logic [SyndromeW-1:0] read_head;
  logic                 read_full;
  logic                 write_empty;
  logic                 write_pop;
  logic [SyndromeW-1:0] write_head;
  logic                 write_full;

  mtc_fifo #(
      .Width(SyndromeW),
      .Depth(ReadErrors)
  ) u_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (read_valid_i),
      .data_i (read_syndrome_i),
      .full_o (read_full),
      .pop_i  (read_pop),
      .data_o (read_head),
      .empty_o(read_empty),
      .count_o(read_count_o)
  );

  mtc_fifo #(
      .Width(SyndromeW),
      .Depth(WriteErrors)
  ) u_write (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (write_valid_i),
      .data_i (write_syndrome_i),
      .full_o (write_full),
      .pop_i  (write_pop),
      .data_o (write_head),
      .empty_o(write_empty),
      .count_o(write_count_o)
  );

  // Slot faults first, then read errors, then write errors
  assign read_pop  = !slot_valid_i && !read_empty;
  assign write_pop = !slot_valid_i && read_empty && !write_empty;
  assign idle_o    = read_empty && write_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (slot_valid_i) begin
        err_o.valid    <= 1'b1;
        err_o.code     <= slot_code_i;
        err_o.syndrome <= slot_syndrome_i;
      end else if (read_pop) begin
        err_o.valid    <= 1'b1;
        err_o.code     <= ErrNearSlverr;
        err_o.syndrome <= read_head;
      end else if (write_pop) begin
        err_o.valid    <= 1'b1;
        err_o.code     <= ErrNearSlverr;
        err_o.syndrome <= write_head;
      end
    end
  end

  `MTC_ASSERT(ReadQueueRoom, !(read_valid_i && read_full), clk_i, rst_ni)
  `MTC_ASSERT(WriteQueueRoom, !(write_valid_i && write_full), clk_i, rst_ni)
  `MTC_ASSERT(SlotFaultCoded, slot_valid_i |-> slot_code_i != ErrNone, clk_i, rst_ni)
endmodule
