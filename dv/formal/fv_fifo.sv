// Formal harness of the flop FIFO, with one watched entry
module fv_fifo #(
  parameter int unsigned Width = 2,
  parameter int unsigned Depth = 3
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             clear_i,
  input logic             push_i,
  input logic [Width-1:0] data_i,
  input logic             pop_i,
  input logic             watch_i
);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              full;
  logic              empty;
  logic [Width-1:0]  data;
  logic [CountW-1:0] count;

  mtc_fifo #(
    .Width(Width),
    .Depth(Depth)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full),
    .pop_i  (pop_i),
    .data_o (data),
    .empty_o(empty),
    .count_o(count)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full;
  assign do_pop  = pop_i && !empty;

  // Entries held, counted outside the FIFO
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (clear_i) held_q <= '0;
    else held_q <= held_q + CountW'(do_push) - CountW'(do_pop);
  end

  // Watched entry: its data and the number of entries ahead of it
  logic              watching_q;
  logic [Width-1:0]  watched_q;
  logic [CountW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else if (clear_i) begin
      watching_q <= 1'b0;
    end else begin
      if (watching_q && do_pop) begin
        if (ahead_q == '0) watching_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
      if (!watching_q && watch_i && do_push) begin
        watching_q <= 1'b1;
        watched_q  <= data_i;
        ahead_q    <= held_q - CountW'(do_pop);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (count == held_q);
      assert (empty == (held_q == '0));
      assert (full == (held_q == CountW'(Depth)));
      if (watching_q) assert (ahead_q < held_q);
      if (watching_q && do_pop && ahead_q == '0) assert (data == watched_q);
    end
  end
endmodule
