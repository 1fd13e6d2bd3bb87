// Allocation answer, two cycles after the request handshake
module mtc_alloc_answer
  import mtc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               take_i,
    input logic                               ok_i,
    input logic [    ClassW-1:0]              class_i,
    input logic [   SectorW-1:0]              index_i,
    input logic [NumClasses-1:1][SectorW-1:0] sector_base_i,

    output alloc_rsp_t rsp_o
);
  `include "mtc_assert.svh"

  logic               valid_q;
  logic               ok_q;
  logic [ ClassW-1:0] class_q;
  logic [SectorW-1:0] index_q;
  logic [SectorW-1:0] base_q;
  logic [SectorW-1:0] sector;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      ok_q    <= ok_i;
      class_q <= class_i;
      index_q <= index_i;
      base_q  <= (class_i == '0) ? '0 : sector_base_i[class_i];
    end
  end

  // First sector of slot i is base + class * i, with the class size taken
  // apart into shifted copies of i. The four terms go through two carry-save
  // steps into a single adder, because four chained adders do not fit in a
  // cycle. Class 0 counts as size 1 with base 0, so its sector is the frame.
  logic [SectorW-1:0] term_one;
  logic [SectorW-1:0] term_two;
  logic [SectorW-1:0] term_four;
  logic [SectorW-1:0] save_sum;
  logic [SectorW-1:0] save_carry;
  logic [SectorW-1:0] final_sum;
  logic [SectorW-1:0] final_carry;

  assign term_one = (class_q[0] || class_q == '0) ? index_q : '0;
  assign term_two = class_q[1] ? (index_q << 1) : '0;
  assign term_four = class_q[2] ? (index_q << 2) : '0;

  assign save_sum = term_one ^ term_two ^ term_four;
  assign save_carry  = ((term_one & term_two) | (term_one & term_four) | (term_two & term_four)) << 1;
  assign final_sum = save_sum ^ save_carry ^ base_q;
  assign final_carry = ((save_sum & save_carry) | (save_sum & base_q) | (save_carry & base_q)) << 1;
  assign sector = final_sum + final_carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
    end else begin
      rsp_o.valid      <= valid_q;
      rsp_o.ok         <= ok_q;
      rsp_o.size_class <= class_q;
      rsp_o.index      <= index_q;
      rsp_o.sector     <= sector;
    end
  end

  `MTC_ASSERT(AnswerTwoCyclesAfterTake, rsp_o.valid == $past(take_i, 2), clk_i, rst_ni)

`ifndef SYNTHESIS
  // The carry-save sum is the base plus the product
  logic [SectorW-1:0] product;

  assign product = base_q + SectorW'(index_q * ((class_q == '0) ? SectorW'(1) : SectorW'(class_q)));

  `MTC_ASSERT(SectorIsBasePlusProduct, valid_q |-> sector == product, clk_i, rst_ni)
`endif
endmodule
