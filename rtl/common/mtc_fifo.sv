// Flop FIFO with registered full and empty flags
module mtc_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [          Width-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          Width-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);
  `include "mtc_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [ Width-1:0] storage_q   [Depth];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              do_push;
  logic              do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;
  assign full_o  = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = storage_q[read_ptr_q];

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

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
      if (do_push) write_ptr_q <= next_ptr(write_ptr_q);
      if (do_pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // Payload storage needs no reset
  always_ff @(posedge clk_i) begin
    if (do_push) storage_q[write_ptr_q] <= data_i;
  end

  `MTC_ASSERT(NoPushWhenFull, !(push_i && full_o && !clear_i), clk_i, rst_ni)
  `MTC_ASSERT(NoPopWhenEmpty, !(pop_i && empty_o && !clear_i), clk_i, rst_ni)
  `MTC_ASSERT(CountInRange, count_q <= CountW'(Depth), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Reference queue: every entry leaves once, in order, with its data
  logic [Width-1:0] model_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else if (clear_i) begin
      model_q.delete();
    end else begin
      if (do_pop) void'(model_q.pop_front());
      if (do_push) model_q.push_back(data_i);
    end
  end

  `MTC_ASSERT(CountMatchesModel, 32'(count_q) == model_q.size(), clk_i, rst_ni)
  `MTC_ASSERT(PopInOrder, do_pop && !clear_i |-> data_o == model_q[0], clk_i, rst_ni)
`endif
endmodule
