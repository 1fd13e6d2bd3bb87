// Two stream buffers with their beat counts, CRC-32 and SLVERR flags.
// Each beat is written into a parser copy and an even/odd literal copy of
// the buffer, so the parser and the executor read without conflict. The CRC
// folds a full beat in one step, using the linearity of the register
// (crc(s, d) = crc(s, 0) ^ crc(0, d)), so only a 32x32 matrix sits in the
// feedback loop. A partial last beat is finished 8 bytes a cycle afterwards.
module mtc_decomp_stream
  import mtc_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  stream_setup_t                                      setup_i,
    input  stream_beat_t                                       beat_i,
    output logic          [StreamBuffers-1:0][ StreamLenW-1:0] length_o,
    output logic          [StreamBuffers-1:0][StreamBeatW-1:0] arrived_o,
    output logic          [StreamBuffers-1:0]                  crc_done_o,
    output logic          [StreamBuffers-1:0]                  crc_ok_o,
    output logic          [StreamBuffers-1:0]                  slverr_o,
    input  logic                                               parse_read_i,
    input  logic          [   StreamBufW-1:0]                  parse_buffer_i,
    input  logic          [  StreamBeatW-1:0]                  parse_word_i,
    output logic          [     FarDataW-1:0]                  parse_data_o,
    input  logic                                               lit_read_i,
    input  logic          [   StreamBufW-1:0]                  lit_buffer_i,
    input  logic          [  StreamBeatW-1:0]                  lit_word_i,
    output logic          [   2*FarDataW-1:0]                  lit_data_o
);
  `include "mtc_assert.svh"

  localparam int unsigned BeatBytes = FarBeatBytes;
  localparam int unsigned ByteCountW = $clog2(BeatBytes + 1);
  localparam int unsigned ParseDepth = StreamBuffers * (1 << StreamBeatW);
  localparam int unsigned ParseAddrW = $clog2(ParseDepth);
  localparam int unsigned LitDepth = ParseDepth / 2;
  localparam int unsigned LitAddrW = $clog2(LitDepth);
  localparam int unsigned TailBytes = 8;
  localparam int unsigned TailCountW = $clog2(TailBytes + 1);
  localparam int unsigned BeatCountW = StreamBeatW + 1;
  localparam int unsigned BeatBits = 8 * BeatBytes;
  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;

  // The full-beat folds are written as XOR matrices. Row j of a map marks the
  // input bits that reach CRC bit j, so every bit is one balanced XOR tree.
  // The 256-step shift chain of the bit-serial form does not meet timing.
  typedef logic [CrcW-1:0][BeatBits-1:0] beat_map_t;
  typedef logic [CrcW-1:0][CrcW-1:0] shift_map_t;

  function automatic logic [CrcW-1:0] zero_step(input logic [CrcW-1:0] crc);
    return crc[0] ? ((crc >> 1) ^ Poly) : (crc >> 1);
  endfunction

  // A one in data bit i, from a zero state, leaves the polynomial shifted by
  // the zero bits after it
  function automatic beat_map_t build_beat_map();
    beat_map_t            map;
    logic      [CrcW-1:0] column;
    column = Poly;
    for (int i = BeatBits - 1; i >= 0; i--) begin
      for (int j = 0; j < CrcW; j++) map[j][i] = column[j];
      column = zero_step(column);
    end
    return map;
  endfunction

  function automatic shift_map_t build_shift_map();
    shift_map_t            map;
    logic       [CrcW-1:0] column;
    for (int i = 0; i < CrcW; i++) begin
      column = CrcW'(1) << i;
      for (int k = 0; k < BeatBits; k++) column = zero_step(column);
      for (int j = 0; j < CrcW; j++) map[j][i] = column[j];
    end
    return map;
  endfunction

  localparam beat_map_t BeatMap = build_beat_map();
  localparam shift_map_t ShiftMap = build_shift_map();

  typedef struct packed {
    logic [StreamLenW-1:0] length;
    logic [CrcW-1:0]       crc;
  } setup_t;

  setup_t [StreamBuffers-1:0]                  setup_q;
  logic   [StreamBuffers-1:0][StreamBeatW-1:0] arrived_q;
  logic   [StreamBuffers-1:0][StreamBeatW-1:0] folded_q;
  logic   [StreamBuffers-1:0][       CrcW-1:0] state_q;
  logic   [StreamBuffers-1:0]                  slverr_q;

  // Beat acceptance
  logic   [StreamBuffers-1:0][ BeatCountW-1:0] beat_total;
  logic                                        beat_take;
  logic   [   ParseAddrW-1:0]                  parse_waddr;
  logic   [     LitAddrW-1:0]                  lit_waddr;
  logic   [   ByteCountW-1:0]                  beat_bytes;
  logic   [   StreamLenW-1:0]                  beat_left;

  for (genvar b = 0; b < StreamBuffers; b++) begin : g_total
    assign beat_total[b] = BeatCountW'((13'(setup_q[b].length) + 13'd31) >> 5);
  end

  assign beat_take = beat_i.valid
                  && (BeatCountW'(beat_i.beat) < beat_total[beat_i.buffer])
                  && (beat_i.beat < StreamBeatW'(StreamBeats))
                  && (beat_i.beat == arrived_q[beat_i.buffer])
                  && !(setup_i.valid && setup_i.buffer == beat_i.buffer);

  assign parse_waddr = {beat_i.buffer, beat_i.beat};
  assign lit_waddr = {beat_i.buffer, beat_i.beat[StreamBeatW-1:1]};
  assign beat_left = setup_q[beat_i.buffer].length - {beat_i.beat, 5'd0};
  assign beat_bytes  = (beat_left >= StreamLenW'(BeatBytes))
                     ? ByteCountW'(BeatBytes) : ByteCountW'(beat_left);

  // Storage copies
  logic [ ParseAddrW-1:0] parse_raddr;
  logic [   LitAddrW-1:0] lit_raddr_even;
  logic [   LitAddrW-1:0] lit_raddr_odd;
  logic [   FarDataW-1:0] lit_even_data;
  logic [   FarDataW-1:0] lit_odd_data;
  logic                   lit_odd_first_q;
  logic [StreamBeatW-2:0] lit_half_even;

  // Each buffer has a power-of-two region, so its unused top words are never
  // shared with the other buffer
  assign parse_raddr    = {parse_buffer_i, parse_word_i};
  assign lit_half_even  = lit_word_i[StreamBeatW-1:1] + (StreamBeatW - 1)'(lit_word_i[0]);
  assign lit_raddr_even = {lit_buffer_i, lit_half_even};
  assign lit_raddr_odd  = {lit_buffer_i, lit_word_i[StreamBeatW-1:1]};

  mtc_ram_1r1w #(
      .Width(FarDataW),
      .Depth(ParseDepth)
  ) u_parse_ram (
      .clk_i       (clk_i),
      .write_i     (beat_take),
      .write_addr_i(parse_waddr),
      .write_data_i(beat_i.data),
      .read_i      (parse_read_i),
      .read_addr_i (parse_raddr),
      .read_data_o (parse_data_o)
  );

  mtc_ram_1r1w #(
      .Width(FarDataW),
      .Depth(LitDepth)
  ) u_lit_even_ram (
      .clk_i       (clk_i),
      .write_i     (beat_take && !beat_i.beat[0]),
      .write_addr_i(lit_waddr),
      .write_data_i(beat_i.data),
      .read_i      (lit_read_i),
      .read_addr_i (lit_raddr_even),
      .read_data_o (lit_even_data)
  );

  mtc_ram_1r1w #(
      .Width(FarDataW),
      .Depth(LitDepth)
  ) u_lit_odd_ram (
      .clk_i       (clk_i),
      .write_i     (beat_take && beat_i.beat[0]),
      .write_addr_i(lit_waddr),
      .write_data_i(beat_i.data),
      .read_i      (lit_read_i),
      .read_addr_i (lit_raddr_odd),
      .read_data_o (lit_odd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lit_odd_first_q <= 1'b0;
    end else if (lit_read_i) begin
      lit_odd_first_q <= lit_word_i[0];
    end
  end

  assign lit_data_o = lit_odd_first_q ? {lit_even_data, lit_odd_data}
                                      : {lit_odd_data, lit_even_data};

  // CRC of a beat from a zero state
  logic                  crc_valid_q;
  logic [StreamBufW-1:0] crc_buffer_q;
  logic [ByteCountW-1:0] crc_bytes_q;
  logic [  FarDataW-1:0] crc_data_q;
  logic [      CrcW-1:0] beat_crc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_valid_q  <= 1'b0;
      crc_buffer_q <= '0;
      crc_bytes_q  <= '0;
    end else begin
      crc_valid_q  <= beat_take;
      crc_buffer_q <= beat_i.buffer;
      crc_bytes_q  <= beat_bytes;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) crc_data_q <= beat_i.data;
  end

  for (genvar j = 0; j < CrcW; j++) begin : g_beat_crc
    assign beat_crc[j] = ^(crc_data_q & BeatMap[j]);
  end

  logic                  fold_valid_q;
  logic [StreamBufW-1:0] fold_buffer_q;
  logic                  fold_full_q;
  logic [ByteCountW-1:0] fold_bytes_q;
  logic [  FarDataW-1:0] fold_data_q;
  logic [      CrcW-1:0] fold_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q  <= 1'b0;
      fold_buffer_q <= '0;
      fold_full_q   <= 1'b0;
      fold_bytes_q  <= '0;
    end else begin
      fold_valid_q  <= crc_valid_q && !(setup_i.valid && setup_i.buffer == crc_buffer_q);
      fold_buffer_q <= crc_buffer_q;
      fold_full_q   <= (crc_bytes_q == ByteCountW'(BeatBytes));
      fold_bytes_q  <= crc_bytes_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_valid_q) begin
      fold_data_q <= crc_data_q;
      fold_crc_q  <= beat_crc;
    end
  end

  // Per-buffer fold, with a tail engine for a partial last beat
  for (genvar b = 0; b < StreamBuffers; b++) begin : g_buffer
    logic                  setup_hit;
    logic                  fold_hit;
    logic [      CrcW-1:0] state_shifted;
    logic                  tail_busy_q;
    logic [ByteCountW-1:0] tail_left_q;
    logic [  FarDataW-1:0] tail_data_q;
    logic [TailCountW-1:0] tail_count;
    logic [      CrcW-1:0] tail_state;

    assign setup_hit = setup_i.valid && (setup_i.buffer == StreamBufW'(b));
    assign fold_hit  = fold_valid_q && (fold_buffer_q == StreamBufW'(b));

    for (genvar j = 0; j < CrcW; j++) begin : g_shift
      assign state_shifted[j] = ^(state_q[b] & ShiftMap[j]);
    end

    assign tail_count = (tail_left_q >= ByteCountW'(TailBytes))
                      ? TailCountW'(TailBytes) : TailCountW'(tail_left_q);

    mtc_crc32 #(
        .Bytes(TailBytes)
    ) u_tail (
        .state_i(state_q[b]),
        .data_i (tail_data_q[TailBytes*8-1:0]),
        .count_i(tail_count),
        .state_o(tail_state)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        setup_q[b]   <= '0;
        arrived_q[b] <= '0;
        folded_q[b]  <= '0;
        state_q[b]   <= '1;
        slverr_q[b]  <= 1'b0;
        tail_busy_q  <= 1'b0;
        tail_left_q  <= '0;
      end else if (setup_hit) begin
        setup_q[b].length <= setup_i.length;
        setup_q[b].crc    <= setup_i.crc;
        arrived_q[b]      <= '0;
        folded_q[b]       <= '0;
        state_q[b]        <= '1;
        slverr_q[b]       <= 1'b0;
        tail_busy_q       <= 1'b0;
        tail_left_q       <= '0;
      end else begin
        if (beat_take && beat_i.buffer == StreamBufW'(b)) begin
          arrived_q[b] <= arrived_q[b] + 1'b1;
          if (beat_i.error) slverr_q[b] <= 1'b1;
        end

        if (fold_hit && fold_full_q) begin
          state_q[b]  <= state_shifted ^ fold_crc_q;
          folded_q[b] <= folded_q[b] + 1'b1;
        end else if (fold_hit) begin
          tail_busy_q <= 1'b1;
          tail_left_q <= fold_bytes_q;
        end else if (tail_busy_q) begin
          state_q[b] <= tail_state;
          if (tail_left_q <= ByteCountW'(TailBytes)) begin
            tail_busy_q <= 1'b0;
            tail_left_q <= '0;
            folded_q[b] <= folded_q[b] + 1'b1;
          end else begin
            tail_left_q <= tail_left_q - ByteCountW'(TailBytes);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fold_hit && !fold_full_q) begin
        tail_data_q <= fold_data_q;
      end else if (tail_busy_q) begin
        tail_data_q <= tail_data_q >> (TailBytes * 8);
      end
    end

    assign length_o[b]   = setup_q[b].length;
    assign arrived_o[b]  = arrived_q[b];
    assign slverr_o[b]   = slverr_q[b];
    assign crc_done_o[b] = (BeatCountW'(folded_q[b]) == beat_total[b]) && !tail_busy_q;
    assign crc_ok_o[b]   = crc_done_o[b] && ((~state_q[b]) == setup_q[b].crc);

    `MTC_ASSERT(TailOnlyOnLastBeat, tail_busy_q |-> !fold_hit, clk_i, rst_ni)
  end

  // Checks
  `MTC_ASSERT(BeatWriteInBuffer, beat_take |-> beat_i.beat < StreamBeatW'(StreamBeats), clk_i,
              rst_ni)
  `MTC_ASSERT(
      BeatsInOrder,
      beat_i.valid && BeatCountW'(beat_i.beat) < beat_total[beat_i.buffer] && !(setup_i.valid && setup_i.buffer == beat_i.buffer) |-> beat_i.beat == arrived_q[beat_i.buffer],
      clk_i, rst_ni)
  `MTC_ASSERT(ParseReadInBuffer, parse_read_i |-> parse_word_i < StreamBeatW'(StreamBeats), clk_i,
              rst_ni)
  `MTC_ASSERT(LitReadInBuffer, lit_read_i |-> lit_word_i < StreamBeatW'(StreamBeats), clk_i, rst_ni)
endmodule
