// Sequence queue between parser and executor, three in and up to four out a
// cycle. The first four entries are also held in a head window of flops, so
// the executor plans from registers rather than through the read-pointer mux.
// The window is refilled in the same cycle as the pop and push that change
// it, from the entries behind it or straight from the pushed sequences, so
// it adds no cycle between parser and executor.
module mtc_decomp_seq_queue
  import mtc_decomp_pkg::*;
#(
    parameter int unsigned Depth = SeqQueueDepth,
    parameter int unsigned Lanes = 3,
    parameter int unsigned HeadLanes = BeatSeqs
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic        [          1:0] push_i,
    input  decomp_seq_t [    Lanes-1:0] data_i,
    output logic        [ SeqFreeW-1:0] free_o,
    input  logic        [  SeqPopW-1:0] pop_i,
    output decomp_seq_t [HeadLanes-1:0] head_o,
    output logic        [HeadLanes-1:0] head_valid_o
);
  `include "mtc_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Reach = 2 * HeadLanes;

  decomp_seq_t                 storage_q   [Depth];
  logic        [     PtrW-1:0] write_ptr_q;
  logic        [     PtrW-1:0] read_ptr_q;
  logic        [   CountW-1:0] count_q;
  decomp_seq_t [HeadLanes-1:0] head_q;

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

  // Entries from the head on, with the pushed ones behind the last held
  decomp_seq_t [Reach-1:0] ahead;

  for (genvar slot = 0; slot < Reach; slot++) begin : g_ahead
    decomp_seq_t held;

    if (slot < HeadLanes) begin : g_window
      assign held = head_q[slot];
    end else begin : g_storage
      assign held = storage_q[read_ptr_q+PtrW'(slot)];
    end

    always_comb begin
      ahead[slot] = held;
      if (count_q <= CountW'(slot)) begin
        ahead[slot] = data_i[0];
        for (int unsigned lane = 1; lane < Lanes; lane++) begin
          if (CountW'(slot) - count_q == CountW'(lane)) ahead[slot] = data_i[lane];
        end
      end
    end
  end

  // Head window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < HeadLanes; lane++) begin
        head_q[lane] <= ahead[lane+32'(pop_i)];
      end
    end
  end

  for (genvar lane = 0; lane < HeadLanes; lane++) begin : g_head
    assign head_o[lane]       = head_q[lane];
    assign head_valid_o[lane] = (count_q > CountW'(lane));
  end

  `MTC_ASSERT_INIT(DepthIsPowerOfTwo, (1 << PtrW) == Depth)
  `MTC_ASSERT_INIT(WindowInQueue, Reach <= Depth)
  `MTC_ASSERT_INIT(PopFitsWindow, (1 << SeqPopW) > HeadLanes)
  `MTC_ASSERT(PushFits, SeqFreeW'(push_i) <= free_o || clear_i, clk_i, rst_ni)
  `MTC_ASSERT(PopHeld, (CountW'(pop_i) <= count_q) || clear_i, clk_i, rst_ni)

  for (genvar lane = 0; lane < HeadLanes; lane++) begin : g_head_check
    `MTC_ASSERT(HeadMatchesStorage,
                count_q > CountW'(lane) |-> head_q[lane] == storage_q[read_ptr_q+PtrW'(lane)],
                clk_i, rst_ni)
  end
endmodule
