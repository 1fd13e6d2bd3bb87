// LZ4 sequence encoder of the compressor. Each sequence is turned into the byte
// string token, literal length bytes, literals, offset and match length bytes, and
// that string leaves sixteen bytes a cycle. A long match comes as a head record up to
// the offset and a tail record with the length bytes. Literal lanes come from one
// unaligned page buffer read per cycle, so short sequences take a single cycle.
module mtc_comp_encode
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic enable_i,

    // sequences from the match finder
    input  logic                      seq_valid_i,
    input  sequence_t                 seq_i,
    output logic                      seq_ready_o,
    output logic      [SeqCountW-1:0] backlog_o,

    // page buffer literal port
    output logic             read_o,
    output logic [WordW-1:0] read_word_o,
    input  logic [WideW-1:0] read_data_i,

    // stream bytes
    output chunk_t chunk_o
);
  `include "mtc_assert.svh"

  localparam logic [PosCountW-1:0] TokenMax = PosCountW'(15);

  // Sequence queue
  sequence_t                     queue_head;
  logic                          queue_full;
  logic                          queue_empty;
  logic                          queue_pop;

  // Length stage
  logic                          a_valid_q;
  logic                          a_last_q;
  logic                          a_head_q;
  logic                          a_tail_q;
  logic        [       PosW-1:0] a_anchor_q;
  logic        [  PosCountW-1:0] a_literals_q;
  logic        [       PosW-1:0] a_offset_q;
  logic        [       PosW-1:0] a_match_q;
  logic                          a_take;

  // Extension count stage
  logic                          b_valid_q;
  logic                          b_last_q;
  logic                          b_head_q;
  logic                          b_tail_q;
  logic        [       PosW-1:0] b_anchor_q;
  logic        [  PosCountW-1:0] b_literals_q;
  logic        [       PosW-1:0] b_offset_q;
  logic        [            3:0] b_match_q;
  logic                          b_lit_long_q;
  logic                          b_match_long_q;
  logic        [            7:0] b_lit_excess_q;
  logic        [            7:0] b_match_excess_q;
  logic        [       ExtW-1:0] b_lit_ext_q;
  logic        [       ExtW-1:0] b_match_ext_q;
  logic                          b_take;

  // Sequence being emitted
  logic                          emit_valid_q;
  seq_fields_t                   emit_fields_q;
  logic        [     TotalW-1:0] emit_sent_q;
  logic        [     TotalW-1:0] emit_remaining_q;
  logic        [       PosW-1:0] emit_pointer_q;
  logic                          emit_final;
  logic                          emit_go;
  seq_fields_t                   emit_load_fields;
  logic        [     TotalW-1:0] emit_load_total;
  logic        [       PosW-1:0] emit_load_pointer;

  // Chunk assembly
  logic                          lane_valid_q;
  logic                          lane_final_q;
  seq_fields_t                   lane_fields_q;
  logic        [     TotalW-1:4] lane_sent_q;
  logic        [ChunkCountW-1:0] lane_count_q;
  logic        [            2:0] lane_offset_q;

  mtc_fifo #(
      .Width($bits(sequence_t)),
      .Depth(SeqQueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .push_i (seq_valid_i),
      .data_i (seq_i),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o(backlog_o)
  );

  assign seq_ready_o = !queue_full;

  // Pipeline advance
  assign emit_go     = emit_valid_q && enable_i;
  assign emit_final  = emit_go && (emit_remaining_q <= TotalW'(SpanBytes));
  assign b_take      = b_valid_q && (!emit_valid_q || emit_final);
  assign a_take      = a_valid_q && (!b_valid_q || b_take);
  assign queue_pop   = !queue_empty && (!a_valid_q || a_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      b_valid_q    <= 1'b0;
      emit_valid_q <= 1'b0;
      lane_valid_q <= 1'b0;
    end else if (abort_i) begin
      a_valid_q    <= 1'b0;
      b_valid_q    <= 1'b0;
      emit_valid_q <= 1'b0;
      lane_valid_q <= 1'b0;
    end else begin
      if (queue_pop) a_valid_q <= 1'b1;
      else if (a_take) a_valid_q <= 1'b0;
      if (a_take) b_valid_q <= 1'b1;
      else if (b_take) b_valid_q <= 1'b0;
      if (b_take) emit_valid_q <= 1'b1;
      else if (emit_final) emit_valid_q <= 1'b0;
      lane_valid_q <= emit_go;
    end
  end

  // Lengths
  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      a_last_q     <= queue_head.last;
      a_head_q     <= queue_head.head;
      a_tail_q     <= queue_head.tail;
      a_anchor_q   <= queue_head.anchor;
      a_literals_q <= queue_head.head ? queue_head.start - {1'b0, queue_head.anchor} : '0;
      a_offset_q   <= queue_head.start[PosW-1:0] - queue_head.source;
      a_match_q    <= queue_head.finish - queue_head.start[PosW-1:0] - PosW'(MinMatch);
    end
  end

  // Extension counts use floor(v / 255) = (v + 1 + (v >> 8)) >> 8, which holds for
  // every length in a page.
  always_ff @(posedge clk_i) begin
    logic [PosCountW-1:0] lit_excess;
    logic [     PosW-1:0] match_excess;
    logic [PosCountW-1:0] lit_sum;
    logic [     PosW-1:0] match_sum;
    if (a_take) begin
      lit_excess   = a_literals_q - TokenMax;
      match_excess = a_match_q - PosW'(TokenMax);
      lit_sum      = lit_excess + PosCountW'(1) + (lit_excess >> 8);
      match_sum    = match_excess + PosW'(1) + (match_excess >> 8);

      b_last_q         <= a_last_q;
      b_head_q         <= a_head_q;
      b_tail_q         <= a_tail_q;
      b_anchor_q       <= a_anchor_q;
      b_literals_q     <= a_literals_q;
      b_offset_q       <= a_offset_q;
      b_match_q        <= a_match_q[3:0];
      b_lit_long_q     <= (a_literals_q >= TokenMax);
      b_match_long_q   <= !a_last_q && (!a_tail_q || (a_match_q >= PosW'(TokenMax)));
      b_lit_excess_q   <= lit_excess[7:0];
      b_match_excess_q <= match_excess[7:0];
      b_lit_ext_q      <= ExtW'(lit_sum >> 8);
      b_match_ext_q    <= ExtW'(match_sum >> 8);
    end
  end

  // Descriptor of the next sequence. A tail record skips the two offset bytes.
  always_comb begin
    logic [ExtW-1:0] offset_bytes;
    logic [ExtW-1:0] length_bytes;
    emit_load_fields.last       = b_last_q;
    emit_load_fields.token[7:4] = b_lit_long_q ? 4'hf : b_literals_q[3:0];
    emit_load_fields.token[3:0] = b_last_q ? 4'h0 : (b_match_long_q ? 4'hf : b_match_q[3:0]);
    emit_load_fields.lit_ext    = b_lit_ext_q;
    emit_load_fields.lit_rest   = b_lit_excess_q + 8'(b_lit_ext_q);
    emit_load_fields.match_ext  = b_match_ext_q;
    emit_load_fields.match_rest = b_match_excess_q + 8'(b_match_ext_q);
    emit_load_fields.offset     = b_offset_q;
    if (!b_head_q) emit_load_fields.head = '0;
    else if (b_lit_long_q) emit_load_fields.head = b_lit_ext_q + ExtW'(2);
    else emit_load_fields.head = ExtW'(1);
    emit_load_fields.head_lit = b_literals_q + TotalW'(emit_load_fields.head);
    emit_load_fields.tail_base = b_head_q ? emit_load_fields.head_lit : TotalW'(-2);
    offset_bytes = (b_head_q && !b_last_q) ? ExtW'(2) : ExtW'(0);
    length_bytes = (b_tail_q && b_match_long_q) ? b_match_ext_q + ExtW'(1) : ExtW'(0);
    emit_load_total = emit_load_fields.head_lit + TotalW'(offset_bytes) + TotalW'(length_bytes);
    emit_load_pointer = b_anchor_q - PosW'(emit_load_fields.head);
  end

  always_ff @(posedge clk_i) begin
    if (b_take) begin
      emit_fields_q    <= emit_load_fields;
      emit_sent_q      <= '0;
      emit_remaining_q <= emit_load_total;
      emit_pointer_q   <= emit_load_pointer;
    end else if (emit_go) begin
      emit_sent_q      <= emit_sent_q + TotalW'(SpanBytes);
      emit_remaining_q <= emit_remaining_q - TotalW'(SpanBytes);
      emit_pointer_q   <= emit_pointer_q + PosW'(SpanBytes);
    end
  end

  // Literal read for the chunk being emitted
  assign read_o      = emit_go;
  assign read_word_o = emit_pointer_q[PosW-1:3];

  always_ff @(posedge clk_i) begin
    if (emit_go) begin
      lane_final_q  <= emit_final;
      lane_fields_q <= emit_fields_q;
      lane_sent_q   <= emit_sent_q[TotalW-1:4];
      lane_count_q  <= emit_final ? ChunkCountW'(emit_remaining_q) : ChunkCountW'(SpanBytes);
      lane_offset_q <= emit_pointer_q[2:0];
    end
  end

  // Pick every lane from the header, the literals or the trailer
  always_comb begin
    logic [ SpanW-1:0] literals;
    logic [TotalW-1:0] place;
    logic [TotalW-1:0] trail;
    logic [       7:0] head_byte;
    logic [       7:0] tail_byte;
    literals      = wide_bytes(read_data_i, lane_offset_q);
    chunk_o.valid = lane_valid_q;
    chunk_o.last  = lane_final_q && lane_fields_q.last;
    chunk_o.count = lane_count_q;
    for (int lane = 0; lane < SpanBytes; lane++) begin
      place = {lane_sent_q, 4'(lane)};
      trail = place - lane_fields_q.tail_base;
      if (place == '0) head_byte = lane_fields_q.token;
      else if (place <= TotalW'(lane_fields_q.lit_ext)) head_byte = 8'hff;
      else head_byte = lane_fields_q.lit_rest;
      if (trail == '0) tail_byte = lane_fields_q.offset[7:0];
      else if (trail == TotalW'(1)) tail_byte = 8'(lane_fields_q.offset[PosW-1:8]);
      else if (trail <= TotalW'(lane_fields_q.match_ext) + TotalW'(1)) tail_byte = 8'hff;
      else tail_byte = lane_fields_q.match_rest;
      if (place < TotalW'(lane_fields_q.head)) chunk_o.data[lane*8+:8] = head_byte;
      else if (place < lane_fields_q.head_lit) chunk_o.data[lane*8+:8] = literals[lane*8+:8];
      else chunk_o.data[lane*8+:8] = tail_byte;
    end
  end

  // Checks
  `MTC_ASSERT(queue_no_overflow, seq_valid_i |-> !queue_full, clk_i, rst_ni)
  `MTC_ASSERT(chunk_not_empty,
              chunk_o.valid |-> chunk_o.count != '0 && chunk_o.count <= ChunkCountW'(SpanBytes),
              clk_i, rst_ni)
  `MTC_ASSERT(offset_in_window, b_take && b_head_q && !b_last_q |-> b_offset_q != '0, clk_i, rst_ni)
  `MTC_ASSERT(tail_record_has_length, b_take && !b_head_q |-> b_tail_q && b_match_long_q, clk_i,
              rst_ni)
endmodule
