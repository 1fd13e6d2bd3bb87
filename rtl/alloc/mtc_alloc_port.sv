// Near-port master of the allocator: bitmap, ring and save-area traffic
module mtc_alloc_port
  import mtc_pkg::*;
#(
    parameter int unsigned LineAddrW = NearAddrW - 6,
    parameter int unsigned CountW = SectorCountW,
    parameter int unsigned OpW = 2,
    parameter int unsigned WriteBeats = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [LineAddrW-1:0] save_line_i,

    // reads
    input  logic                 bitmap_ar_valid_i,
    input  logic [LineAddrW-1:0] bitmap_ar_line_i,
    input  logic [      OpW-1:0] bitmap_ar_op_i,
    output logic                 bitmap_ar_take_o,
    input  logic                 refill_ar_valid_i,
    input  logic [LineAddrW-1:0] refill_ar_line_i,
    output logic                 refill_ar_take_o,
    input  logic                 restore_ar_valid_i,
    input  logic                 restore_ar_index_i,
    output logic                 restore_ar_take_o,

    // writes
    input  logic                 bitmap_aw_valid_i,
    input  logic [LineAddrW-1:0] bitmap_aw_line_i,
    input  logic [      OpW-1:0] bitmap_aw_op_i,
    input  logic [          5:0] bitmap_aw_byte_index_i,
    input  logic [          7:0] bitmap_aw_byte_i,
    output logic                 bitmap_aw_take_o,
    input  logic                 ring_aw_valid_i,
    input  logic [LineAddrW-1:0] ring_aw_line_i,
    input  logic [          3:0] ring_aw_word_i,
    input  logic [  SectorW-1:0] ring_aw_index_i,
    output logic                 ring_aw_take_o,
    input  logic                 save_aw_valid_i,
    input  logic                 save_aw_index_i,
    output logic                 save_aw_take_o,

    // save-area contents
    input logic [NumClasses-1:0][CountW-1:0] head_i,
    input logic [NumClasses-1:0][CountW-1:0] tail_i,
    input logic [NumClasses-1:0][CountW-1:0] count_i,
    input logic [NumClasses-1:0][CountW-1:0] bump_i,

    // responses by source
    output logic bitmap_r_valid_o,
    output logic refill_r_valid_o,
    output logic restore_r_valid_o,
    output logic bitmap_b_valid_o,
    output logic ring_b_valid_o,
    output logic save_b_valid_o,
    output logic r_error_o,
    output logic b_error_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i
);
  `include "mtc_assert.svh"

  // Tags: bitmap operations use their buffer index, the rest one tag each
  localparam logic [NearTagW-1:0] TagRefill = 6'h10;
  localparam logic [NearTagW-1:0] TagRing = 6'h20;
  localparam logic [NearTagW-1:0] TagSave = 6'h30;

  typedef enum logic [1:0] {
    BeatBitmap,
    BeatRing,
    BeatSave
  } beat_kind_e;

  localparam int unsigned BeatW = 2 + 32 + 6;

  function automatic near_ax_t line_request(input logic [LineAddrW-1:0] line,
                                            input logic [NearTagW-1:0] tag);
    near_ax_t request;
    request       = '0;
    request.id    = NearIdW'(tag);
    request.addr  = {line, 6'd0};
    request.len   = 8'd0;
    request.size  = SizeLine;
    request.burst = BurstIncr;
    return request;
  endfunction

  // Address channels, registered
  near_ax_t ar_q;
  logic     ar_valid_q;
  near_ax_t aw_q;
  logic     aw_valid_q;
  logic     ar_load;
  logic     aw_free;
  logic     aw_load;
  logic     w_full;

  assign ar_load = !ar_valid_q || near_rsp_i.ar_ready;
  assign aw_free = !aw_valid_q || near_rsp_i.aw_ready;
  assign aw_load = aw_free && !w_full;

  assign bitmap_ar_take_o = ar_load && bitmap_ar_valid_i;
  assign refill_ar_take_o = ar_load && !bitmap_ar_valid_i && refill_ar_valid_i;
  assign restore_ar_take_o = ar_load && !bitmap_ar_valid_i && !refill_ar_valid_i
                           && restore_ar_valid_i;

  assign bitmap_aw_take_o = aw_load && bitmap_aw_valid_i;
  assign ring_aw_take_o = aw_load && !bitmap_aw_valid_i && ring_aw_valid_i;
  assign save_aw_take_o = aw_load && !bitmap_aw_valid_i && !ring_aw_valid_i && save_aw_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= bitmap_ar_take_o || refill_ar_take_o || restore_ar_take_o;
        if (bitmap_ar_take_o) begin
          ar_q <= line_request(bitmap_ar_line_i, NearTagW'(bitmap_ar_op_i));
        end else if (refill_ar_take_o) begin
          ar_q <= line_request(refill_ar_line_i, TagRefill);
        end else if (restore_ar_take_o) begin
          ar_q <= line_request(save_line_i + LineAddrW'(restore_ar_index_i), TagSave);
        end
      end

      // A handshake frees the register even when the W queue is full
      if (aw_free) begin
        aw_valid_q <= bitmap_aw_take_o || ring_aw_take_o || save_aw_take_o;
        if (bitmap_aw_take_o) begin
          aw_q <= line_request(bitmap_aw_line_i, NearTagW'(bitmap_aw_op_i));
        end else if (ring_aw_take_o) begin
          aw_q <= line_request(ring_aw_line_i, TagRing);
        end else if (save_aw_take_o) begin
          aw_q <= line_request(save_line_i + LineAddrW'(save_aw_index_i), TagSave);
        end
      end
    end
  end

  // W beats, queued in AW order as short descriptors
  logic                   w_push;
  logic       [BeatW-1:0] w_push_data;
  logic                   w_empty;
  logic       [BeatW-1:0] w_head;
  beat_kind_e             w_kind;
  logic       [     31:0] w_word;
  logic       [      5:0] w_position;

  assign w_push = bitmap_aw_take_o || ring_aw_take_o || save_aw_take_o;

  always_comb begin
    if (bitmap_aw_take_o) begin
      w_push_data = {BeatBitmap, 24'd0, bitmap_aw_byte_i, bitmap_aw_byte_index_i};
    end else if (ring_aw_take_o) begin
      w_push_data = {BeatRing, 32'(ring_aw_index_i), 2'd0, ring_aw_word_i};
    end else begin
      w_push_data = {BeatSave, 32'd0, 6'(save_aw_index_i)};
    end
  end

  mtc_fifo #(
      .Width(BeatW),
      .Depth(WriteBeats)
  ) u_w (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (w_push),
      .data_i (w_push_data),
      .full_o (w_full),
      .pop_i  (near_rsp_i.w_ready && !w_empty),
      .data_o (w_head),
      .empty_o(w_empty),
      .count_o()
  );

  assign {w_kind, w_word, w_position} = w_head;

  // Save line: 16 bytes per class (head, tail, count, bump), four classes a line
  logic [NearDataW-1:0] save_data;

  always_comb begin
    save_data = '0;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      int unsigned size_class;
      size_class                 = 4 * 32'(w_position[0]) + slot;
      save_data[128*slot+:32]    = 32'(head_i[size_class]);
      save_data[128*slot+32+:32] = 32'(tail_i[size_class]);
      save_data[128*slot+64+:32] = 32'(count_i[size_class]);
      save_data[128*slot+96+:32] = 32'(bump_i[size_class]);
    end
  end

  // R and B ready stay low in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_comb begin
    near_req_o          = '0;
    near_req_o.ar_valid = ar_valid_q;
    near_req_o.ar       = ar_q;
    near_req_o.aw_valid = aw_valid_q;
    near_req_o.aw       = aw_q;
    near_req_o.w_valid  = !w_empty;
    near_req_o.r_ready  = running_q;
    near_req_o.b_ready  = running_q;
    if (!w_empty) begin
      near_req_o.w.last = 1'b1;
      case (w_kind)
        BeatBitmap: begin
          near_req_o.w.data = {(NearDataW / 8) {w_word[7:0]}};
          near_req_o.w.strb = {{(NearDataW / 8 - 1) {1'b0}}, 1'b1} << w_position;
        end
        BeatRing: begin
          near_req_o.w.data = {(NearDataW / 32) {w_word}};
          near_req_o.w.strb = {{(NearDataW / 8 - 4) {1'b0}}, 4'hF} << {w_position[3:0], 2'b00};
        end
        BeatSave: begin
          near_req_o.w.data = save_data;
          near_req_o.w.strb = '1;
        end
        default: begin
          near_req_o.w.data = '0;
          near_req_o.w.strb = '0;
        end
      endcase
    end
  end

  // Responses by tag
  logic [NearTagW-1:0] r_tag;
  logic [NearTagW-1:0] b_tag;

  assign r_tag             = near_rsp_i.r.id[NearTagW-1:0];
  assign b_tag             = near_rsp_i.b.id[NearTagW-1:0];
  assign r_error_o         = near_rsp_i.r.resp != RespOkay;
  assign b_error_o         = near_rsp_i.b.resp != RespOkay;

  assign bitmap_r_valid_o  = near_rsp_i.r_valid && r_tag[NearTagW-1:4] == 2'd0;
  assign refill_r_valid_o  = near_rsp_i.r_valid && r_tag == TagRefill;
  assign restore_r_valid_o = near_rsp_i.r_valid && r_tag == TagSave;
  assign bitmap_b_valid_o  = near_rsp_i.b_valid && b_tag[NearTagW-1:4] == 2'd0;
  assign ring_b_valid_o    = near_rsp_i.b_valid && b_tag == TagRing;
  assign save_b_valid_o    = near_rsp_i.b_valid && b_tag == TagSave;

  `MTC_ASSERT_STABLE(NearArStable, near_req_o.ar_valid, near_rsp_i.ar_ready, near_req_o.ar, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(NearAwStable, near_req_o.aw_valid, near_rsp_i.aw_ready, near_req_o.aw, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(NearWStable, near_req_o.w_valid, near_rsp_i.w_ready, near_req_o.w, clk_i,
                     rst_ni)
  `MTC_ASSERT(KnownReadTag,
              near_rsp_i.r_valid |-> bitmap_r_valid_o || refill_r_valid_o || restore_r_valid_o,
              clk_i, rst_ni)
  `MTC_ASSERT(KnownWriteTag,
              near_rsp_i.b_valid |-> bitmap_b_valid_o || ring_b_valid_o || save_b_valid_o, clk_i,
              rst_ni)
endmodule
