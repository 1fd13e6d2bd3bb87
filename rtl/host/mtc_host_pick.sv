// Round-robin pick of one request out of N
module mtc_host_pick #(
    parameter int unsigned N = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [        N-1:0] request_i,
    input  logic                 take_i,
    output logic                 valid_o,
    output logic [$clog2(N)-1:0] index_o
);
  `include "mtc_assert.svh"

  localparam int unsigned IndexW = $clog2(N);

  logic [IndexW-1:0] pointer_q;
  logic [     N-1:0] above;
  logic [     N-1:0] masked;
  logic [IndexW-1:0] masked_index;
  logic [IndexW-1:0] plain_index;

  assign above  = ~((N'(1) << pointer_q) - N'(1));
  assign masked = request_i & above;

  always_comb begin
    masked_index = '0;
    plain_index  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) masked_index = IndexW'(i);
      if (request_i[i]) plain_index = IndexW'(i);
    end
  end

  assign valid_o = |request_i;
  assign index_o = (|masked) ? masked_index : plain_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && valid_o) begin
      pointer_q <= index_o + IndexW'(1);
    end
  end

  `MTC_ASSERT(TakeOnlyValid, take_i |-> valid_o, clk_i, rst_ni)
  `MTC_ASSERT_INIT(PowerOfTwo, N == (1 << IndexW))
endmodule
