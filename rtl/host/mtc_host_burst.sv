// Line range and beat stepping parameters of one host burst
module mtc_host_burst
  import mtc_pkg::*;
(
    input  logic       [          11:0] addr_i,
    input  logic       [           7:0] len_i,
    input  logic       [           2:0] size_i,
    input  axi_burst_e                  burst_i,
    output logic       [           2:0] size_o,
    output logic                        fixed_o,
    output logic       [          11:0] wrap_mask_o,
    output logic       [     LineW-1:0] first_line_o,
    output logic       [     LineW-1:0] last_line_o,
    output logic       [     LineW-1:0] start_line_o,
    output logic       [LineCountW-1:0] line_count_o
);
  `include "mtc_assert.svh"

  logic [ 2:0] size;
  logic [11:0] beat_mask;
  logic [15:0] len_bytes;
  logic [ 9:0] incr_end_line;
  logic        wrap_legal;
  logic [11:0] wrap_mask;

  // A 512-bit bus has no beat wider than a line
  assign size          = (size_i > SizeLine) ? SizeLine : size_i;
  assign size_o        = size;

  // The last byte is the aligned start plus (len + 1) beats minus one. We
  // add len beats to the start with its low bits set, which needs no
  // increment and one adder, because the burst fields arrive late on the port.
  assign beat_mask     = (12'd1 << size) - 12'd1;
  assign len_bytes     = {8'd0, len_i} << size;
  assign incr_end_line = 10'(({4'd0, addr_i | beat_mask} + len_bytes) >> 6);
  assign wrap_legal    = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);
  assign wrap_mask     = len_bytes[11:0] | beat_mask;

  always_comb begin
    fixed_o      = 1'b0;
    wrap_mask_o  = 12'hfff;
    start_line_o = addr_i[11:6];
    first_line_o = addr_i[11:6];
    last_line_o  = addr_i[11:6];

    if (burst_i == BurstFixed) begin
      fixed_o = 1'b1;
    end else if (burst_i == BurstWrap && wrap_legal) begin
      wrap_mask_o  = wrap_mask;
      first_line_o = addr_i[11:6] & ~wrap_mask[11:6];
      last_line_o  = addr_i[11:6] | wrap_mask[11:6];
    end else if (incr_end_line[9:6] != 4'd0) begin
      // An INCR burst that crosses 4 KiB is illegal. It gets the whole page
      // so that its beats still land in its own slots.
      first_line_o = '0;
      last_line_o  = '1;
    end else begin
      last_line_o = incr_end_line[5:0];
    end
  end

  assign line_count_o = LineCountW'(last_line_o - first_line_o) + LineCountW'(1);
endmodule
