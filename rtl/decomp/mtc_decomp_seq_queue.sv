// Sequence queue between parser and executor, three in and three out a cycle
module mtc_decomp_seq_queue
  import mtc_decomp_pkg::*;
#(
    parameter int unsigned Depth = SeqQueueDepth,
    parameter int unsigned Lanes = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic        [         1:0] push_i,
    input  decomp_seq_t [   Lanes-1:0] data_i,
    output logic        [SeqFreeW-1:0] free_o,
    input  logic        [         1:0] pop_i,
    output decomp_seq_t [   Lanes-1:0] head_o,
    output logic        [   Lanes-1:0] head_valid_o
);
  `include "mtc_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  decomp_seq_t              storage_q   [Depth];
  logic        [  PtrW-1:0] write_ptr_q;
  logic        [  PtrW-1:0] read_ptr_q;
  logic        [CountW-1:0] count_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_head
    assign head_o[lane]       = storage_q[read_ptr_q+PtrW'(lane)];
    assign head_valid_o[lane] = (count_q > CountW'(lane));
  end

  assign free_o = SeqFreeW'(CountW'(Depth) - count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrW'(push_i);
      read_ptr_q  <= read_ptr_q + PtrW'(pop_i);
      count_q     <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (2'(lane) < push_i) storage_q[write_ptr_q+PtrW'(lane)] <= data_i[lane];
    end
  end

  `MTC_ASSERT_INIT(DepthIsPowerOfTwo, (1 << PtrW) == Depth)
  `MTC_ASSERT(PushFits, SeqFreeW'(push_i) <= free_o || clear_i, clk_i, rst_ni)
  `MTC_ASSERT(PopHeld, (CountW'(pop_i) <= count_q) || clear_i, clk_i, rst_ni)
endmodule
