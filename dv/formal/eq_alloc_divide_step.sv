// Equivalence of the divider step with a mutant that sets the top bit of the
// subtrahend: only bit ClassW of the difference changes, and it is dropped
module eq_alloc_divide_step (
  input logic [2:0] remainder,
  input logic [7:0] bits,
  input logic [2:0] divisor
);
  localparam int unsigned ClassW = 3;
  localparam int unsigned StepBits = 8;

  function automatic logic [StepBits+ClassW-1:0] step(
    input logic [ClassW-1:0] remainder_in,
    input logic [StepBits-1:0] bits_in,
    input logic [ClassW-1:0] divisor_in,
    input logic top
  );
    logic [ClassW:0]     partial;
    logic [ClassW-1:0]   rest;
    logic [StepBits-1:0] quotient;
    rest = remainder_in;
    for (int unsigned bit_index = StepBits; bit_index > 0; bit_index--) begin
      partial = {rest, bits_in[bit_index-1]};
      if (partial >= {1'b0, divisor_in}) begin
        partial = partial - {top, divisor_in};
        quotient[bit_index-1] = 1'b1;
      end else begin
        quotient[bit_index-1] = 1'b0;
      end
      rest = partial[ClassW-1:0];
    end
    return {quotient, rest};
  endfunction

  always_comb begin
    assert (step(remainder, bits, divisor, 1'b0) == step(remainder, bits, divisor, 1'b1));
  end
endmodule
