// LZ4 sequence parser. It keeps a 128-byte window of the stream in flops,
// refilled one 32-byte word a cycle ahead of the read position, and retires
// up to three tokens a cycle while their lengths are not extended, with the
// offset and end checks of the second and third in a register stage behind
// the token chain. A single extension byte costs no extra cycle. Longer
// extension runs are summed eight bytes a cycle and stop the job as soon as
// the running length passes the page, so the executor only ever sees
// sequences that fit in the page.
//
// End-of-block rules, as LZ4_decompress_safe applies them at a capacity of
// 4,096 bytes. Positions are stream bytes (ip), output bytes (op) and the
// stored length L:
//   - a literal extension byte must sit at or below L-16, and a match
//     extension byte at or below L-5
//   - a literal run that ends exactly at L is the last sequence, and the page
//     must then be exactly full
//   - otherwise a literal run that ends past op 4,084 (MFLIMIT, 12 bytes) or
//     leaves fewer than 8 stream bytes after it is an error
//   - a match must end at or below op 4,091 (LASTLITERALS, 5 bytes)
// We reject an offset of zero, which the library accepts. We also do not copy
// the library's shortcut path, which lets a match with a token length below
// 15 end in the last 5 bytes when it started at or below op 4,064 and the
// decoder had already left its fast loop.
module mtc_decomp_parser
  import mtc_pkg::*;
  import mtc_decomp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          stop_i,
    input  logic        [ StreamLenW-1:0] length_i,
    input  logic        [StreamBeatW-1:0] arrived_i,
    output logic                          read_o,
    output logic        [StreamBeatW-1:0] read_word_o,
    input  logic        [   FarDataW-1:0] read_data_i,
    output logic        [            1:0] seq_count_o,
    output decomp_seq_t [            2:0] seq_o,
    input  logic        [   SeqFreeW-1:0] seq_free_i,
    output logic                          err_valid_o,
    output err_code_e                     err_code_o,
    output logic                          last_o
);
  `include "mtc_assert.svh"

  localparam int unsigned WindowBytes = 128;
  localparam int unsigned WindowWords = WindowBytes / FarBeatBytes;
  localparam int unsigned SlotW = $clog2(WindowBytes);
  localparam int unsigned PeekBytes = 51;
  localparam int unsigned TokenBytes = 17;
  localparam int unsigned ExtBytes = 8;
  localparam int unsigned ExtCountW = $clog2(ExtBytes + 1);
  localparam int unsigned WordW = PosW - 5;

  localparam logic [PosW-1:0] PageEnd = PosW'(PageBytes);
  localparam logic [PosW-1:0] MatchLimit = PosW'(PageBytes - 12);
  localparam logic [PosW-1:0] LastLiteralLimit = PosW'(PageBytes - 5);

  typedef enum logic [2:0] {
    ParseIdle,
    ParseToken,
    ParseLitExt,
    ParseLitEnd,
    ParseMatchExt,
    ParseDone,
    ParseError
  } parse_state_e;

  parse_state_e state_q, state_d;
  logic [1:0] check_count_q;
  logic [PosW-1:0] ip_q, ip_d;
  logic [PosW-1:0] op_q, op_d;
  logic [PosW-1:0] lit_q, lit_d;
  logic [PosW-1:0] lit_src_q, lit_src_d;
  logic [7:0] token_q, token_d;
  logic [PosW-1:0] match_len_q, match_len_d;
  logic [OffsetW-1:0] offset_q, offset_d;
  logic [PosW+1:0] match_end_q, match_end_d;
  err_code_e err_q, err_d;

  // Stream limits. The stored length is registered, because it heads every
  // bound compare of the token path and comes from outside the parser. The
  // job reads the register from its first token on.
  logic [ PosW-1:0] start_length;
  logic [ PosW-1:0] length_q;
  logic [WordW-1:0] total_words;
  logic             all_arrived;

  assign start_length = PosW'(length_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else begin
      length_q <= start_length;
    end
  end

  assign total_words = WordW'((length_q + PosW'(31)) >> 5);
  assign all_arrived = WordW'(arrived_i) >= total_words;

  // Window fill
  logic [WindowBytes-1:0][7:0] window_q;
  logic [      WordW-1:0]      ready_q;
  logic [      WordW-1:0]      fetch_q;
  logic                        back_valid_q;
  logic [      WordW-1:0]      back_word_q;
  logic [      WordW-1:0]      base_word;
  logic [      WordW-1:0]      ready_eff;
  logic [      WordW-1:0]      fetch_eff;
  logic                        fetch_go;
  logic                        fetch_on;

  // The fetch compares take the read word from their own copy of ip_q,
  // kept inverted so that synthesis does not merge it with ip_q. The low
  // bits of ip_q select the window rotation and carry a fan-out of
  // thousands, which made the read_o path miss.
  logic [      WordW-1:0]      base_word_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_word_n_q <= '1;
    end else begin
      base_word_n_q <= ~ip_d[PosW-1:5];
    end
  end

  assign fetch_on = (state_q != ParseIdle) && (state_q != ParseDone) && (state_q != ParseError);
  assign base_word = ~base_word_n_q;
  assign ready_eff = (ready_q > base_word) ? ready_q : base_word;
  assign fetch_eff = (fetch_q > base_word) ? fetch_q : base_word;
  assign fetch_go  = fetch_on
                  && (fetch_eff < base_word + WordW'(WindowWords))
                  && (fetch_eff < WordW'(arrived_i))
                  && (fetch_eff < total_words);

  assign read_o = fetch_go;
  assign read_word_o = StreamBeatW'(fetch_eff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      fetch_q      <= '0;
      back_valid_q <= 1'b0;
      back_word_q  <= '0;
    end else if (start_i || stop_i) begin
      ready_q      <= '0;
      fetch_q      <= '0;
      back_valid_q <= 1'b0;
      back_word_q  <= '0;
    end else begin
      fetch_q      <= fetch_go ? fetch_eff + 1'b1 : fetch_eff;
      back_valid_q <= fetch_go;
      back_word_q  <= fetch_eff;
      if (back_valid_q && back_word_q == ready_eff) ready_q <= ready_eff + 1'b1;
      else ready_q <= ready_eff;
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_valid_q && back_word_q == ready_eff) begin
      for (int unsigned k = 0; k < FarBeatBytes; k++) begin
        window_q[{back_word_q[1:0], 5'(k)}] <= read_data_i[8*k+:8];
      end
    end
  end

  // Bytes from the read position on. We rotate the window by the read
  // position and compare every bound with one distance from ip_q, to keep
  // per-byte adders off the token path. The arrived limit uses ready_q rather
  // than ready_eff, as the two differ only below the read position.
  logic [WindowBytes-1:0][7:0] turned;
  logic                        turned_unused;
  logic [       PosW-1:0]      fill_end;
  logic [         PosW:0]      fill_room;
  logic [         PosW:0]      rem;
  logic                        rem_ok;
  logic [  PeekBytes-1:0][7:0] peek;
  logic [  PeekBytes-1:0]      peek_avail;

  always_comb begin
    turned = window_q;
    for (int unsigned stage = 0; stage < SlotW; stage++) begin
      if (ip_q[stage]) turned = (8 * WindowBytes)'({turned, turned} >> (8 << stage));
    end
  end

  assign turned_unused = ^turned[WindowBytes-1:PeekBytes];
  assign fill_end      = ({ready_q, 5'd0} < length_q) ? {ready_q, 5'd0} : length_q;
  assign fill_room     = {1'b0, fill_end} - {1'b0, ip_q};
  assign rem           = {1'b0, length_q} - {1'b0, ip_q};
  assign rem_ok        = !rem[PosW];

  for (genvar k = 0; k < PeekBytes; k++) begin : g_peek
    assign peek[k]       = turned[k];
    assign peek_avail[k] = !fill_room[PosW] && (fill_room[PosW-1:0] > PosW'(k));
  end

  // Token fields
  logic [     3:0] lit_nibble;
  logic [     3:0] match_nibble;
  logic [PosW-1:0] token_q_pos;
  logic [     5:0] after_rel;

  assign lit_nibble   = peek[0][7:4];
  assign match_nibble = (state_q == ParseToken) ? peek[0][3:0] : token_q[3:0];
  assign token_q_pos  = ip_q + PosW'(1) + PosW'(lit_nibble);

  // After the literal run: offset position, run length, offset bytes
  logic [   PosW-1:0] after_pos;
  logic               after_past;
  logic               after_end;
  logic               after_tight;
  logic [   PosW-1:0] after_lit;
  logic [   PosW-1:0] after_lit_src;
  logic [OffsetW-1:0] after_offset;
  logic               after_offset_avail;
  logic [   PosW-1:0] after_match_start;
  logic [   PosW+1:0] after_match_end;

  always_comb begin
    if (state_q == ParseToken) begin
      after_pos          = token_q_pos;
      after_rel          = 6'd1 + 6'(lit_nibble);
      after_lit          = PosW'(lit_nibble);
      after_lit_src      = ip_q + PosW'(1);
      after_offset       = {peek[6'(lit_nibble)+6'd2], peek[6'(lit_nibble)+6'd1]};
      after_offset_avail = peek_avail[6'(lit_nibble)+6'd2];
    end else begin
      after_pos          = ip_q;
      after_rel          = '0;
      after_lit          = lit_q;
      after_lit_src      = lit_src_q;
      after_offset       = {peek[1], peek[0]};
      after_offset_avail = peek_avail[1];
    end
    after_past = !rem_ok || (rem[PosW-1:0] < PosW'(after_rel));
    after_end = rem_ok && (rem[PosW-1:0] == PosW'(after_rel));
    after_tight = !rem_ok || (rem[PosW-1:0] < PosW'(after_rel) + PosW'(8));
    after_match_start = op_q + after_lit;
    after_match_end   = (PosW + 2)'(after_match_start) + (PosW + 2)'(match_nibble) + (PosW + 2)'(MinMatch);
  end

  // Extension run: leading 255 bytes, then the terminator
  logic [     PosW-1:0] ext_margin;
  logic [ ExtBytes-1:0] ext_ok;
  logic [ExtCountW-1:0] ext_run;
  logic                 ext_end_ok;
  logic                 ext_end_legal;
  logic [          7:0] ext_end_byte;
  logic [     PosW+1:0] ext_sum;

  assign ext_margin = (state_q == ParseLitExt) ? PosW'(16) : PosW'(5);

  // Each 255 byte of a literal extension moves the next token 256 bytes on
  logic [PosW-1:0] ip_lit_next;

  assign ip_lit_next = ip_q + lit_q + PosW'(1);

  logic [ExtBytes-1:0] ext_legal;

  for (genvar k = 0; k < ExtBytes; k++) begin : g_ext
    assign ext_legal[k] = rem_ok && (rem[PosW-1:0] >= PosW'(k) + ext_margin);
    assign ext_ok[k]    = ext_legal[k] && peek_avail[k];
  end

  always_comb begin
    ext_run = ExtCountW'(ExtBytes);
    for (int k = ExtBytes - 1; k >= 0; k--) begin
      if (!(ext_ok[k] && peek[k] == 8'hFF)) ext_run = ExtCountW'(k);
    end
    ext_end_byte  = peek[ext_run[ExtCountW-2:0]];
    ext_end_ok    = (ext_run != ExtCountW'(ExtBytes)) && ext_ok[ext_run[ExtCountW-2:0]];
    ext_end_legal = (ext_run == ExtCountW'(ExtBytes)) || ext_legal[ext_run[ExtCountW-2:0]];
    ext_sum       = (PosW + 2)'({ext_run, 8'd0}) - (PosW + 2)'(ext_run);
  end

  // A length extension of a single byte is taken in the cycle that finds it:
  // the literal one in the token cycle and the match one with its offset.
  // Longer runs go through the extension states.
  logic            lit_ext_fast;
  logic [PosW-1:0] lit_ext_len;
  logic [     5:0] match_ext_at;
  logic [     7:0] match_ext_byte;
  logic            match_ext_fast;
  logic [PosW+1:0] match_ext_end;

  assign lit_ext_fast = peek_avail[1] && (peek[1] != 8'hFF) && rem_ok && (rem[PosW-1:0] >= PosW'(17));
  assign lit_ext_len = PosW'(15) + PosW'(peek[1]);
  assign match_ext_at = (state_q == ParseToken) ? 6'(lit_nibble) + 6'd3 : 6'd2;
  assign match_ext_byte = peek[match_ext_at];
  assign match_ext_fast = peek_avail[match_ext_at] && (match_ext_byte != 8'hFF)
                       && rem_ok && (rem[PosW-1:0] >= PosW'(after_rel) + PosW'(7));
  assign match_ext_end = after_match_end + (PosW + 2)'(match_ext_byte);

  // Further sequences of a cycle, each taken when it and every one before
  // it are short and need no extension byte. Their offsets and end rules are
  // checked in the next stage, so only the token chain sets the next read
  // position.
  typedef struct packed {
    logic            ok;
    decomp_seq_t     seq;
    logic [PosW-1:0] ip_next;
    logic [PosW-1:0] match_start;
    logic [PosW+1:0] match_end;
    logic [7:0]      gain;
  } lane_t;

  // Output positions are summed as small gains over op_q, and stream
  // positions as small steps over ip_q, so each lane ends in one wide adder
  // rather than a chain of them.
  function automatic lane_t lane_eval(
      input logic open, input logic space, input logic [5:0] at, input logic [PosW-1:0] op,
      input logic [7:0] gain, input logic [PeekBytes-1:0][7:0] bytes,
      input logic [PeekBytes-1:0] avail, input logic [PosW-1:0] ip, input logic [PosW:0] room);
    lane_t       lane;
    logic  [3:0] lit;
    logic  [3:0] match;
    logic  [5:0] offset_at;
    logic  [7:0] start_gain;

    lit = bytes[at][7:4];
    match = bytes[at][3:0];
    offset_at = at + 6'd1 + 6'(lit);
    start_gain = gain + 8'(lit);
    lane.gain = start_gain + 8'(match) + 8'(MinMatch);
    lane.match_start = op + PosW'(start_gain);
    lane.match_end = (PosW + 2)'(op) + (PosW + 2)'(lane.gain);
    lane.ok          = open && space && avail[at] && lit != 4'hF && match != 4'hF
                    && !room[PosW] && (PosW'(offset_at) + PosW'(8) <= room[PosW-1:0])
                    && avail[offset_at+6'd1];
    lane.seq = '{
        lit_src: StreamLenW'(ip + PosW'(at + 6'd1)),
        lit_len: PosW'(lit),
        offset: {bytes[offset_at+6'd1], bytes[offset_at]},
        match_len: PosW'(match) + PosW'(MinMatch)
    };
    lane.ip_next = ip + PosW'(7'(offset_at) + 7'd2);
    return lane;
  endfunction

  // Offset and end rules of a sequence taken without the full checks
  function automatic err_code_e lane_check(input logic [PosW-1:0] match_start,
                                           input logic [OffsetW-1:0] offset,
                                           input logic [PosW+1:0] match_end);
    err_code_e code;
    if (match_start > PageEnd) code = ErrFmtLiteralOver;
    else if (match_start > MatchLimit) code = ErrFmtEndRule;
    else if (offset == '0) code = ErrFmtZeroOffset;
    else if (32'(offset) > 32'(match_start)) code = ErrFmtOffsetRange;
    else if (match_end > (PosW + 2)'(PageEnd)) code = ErrFmtMatchOver;
    else if (match_end > (PosW + 2)'(LastLiteralLimit)) code = ErrFmtEndRule;
    else code = ErrNone;
    return code;
  endfunction

  logic                       seq_ready;
  logic        [SeqFreeW-1:0] lane_free;
  decomp_seq_t                first;
  logic        [         5:0] at_b;
  logic        [         5:0] at_c;
  logic        [         7:0] gain_a;
  lane_t                      lane_b;
  lane_t                      lane_c;

  // Room in the queue behind what the check stage holds
  assign lane_free = seq_free_i - SeqFreeW'(check_count_q);
  assign seq_ready = (lane_free != '0);
  assign at_b = 6'd3 + 6'(lit_nibble);
  assign at_c = at_b + 6'd3 + 6'(peek[at_b][7:4]);
  assign gain_a = 8'(lit_nibble) + 8'(match_nibble) + 8'(MinMatch);
  assign lane_b = lane_eval(
      1'b1, lane_free >= SeqFreeW'(2), at_b, op_q, gain_a, peek, peek_avail, ip_q, rem
  );
  assign lane_c = lane_eval(
      lane_b.ok, lane_free >= SeqFreeW'(3), at_c, op_q, lane_b.gain, peek, peek_avail, ip_q, rem
  );

  // Next state
  logic       emit;
  logic       emit_last;
  logic [1:0] emit_extra;

  always_comb begin
    state_d     = state_q;
    ip_d        = ip_q;
    op_d        = op_q;
    lit_d       = lit_q;
    lit_src_d   = lit_src_q;
    token_d     = token_q;
    match_len_d = match_len_q;
    offset_d    = offset_q;
    match_end_d = match_end_q;
    err_d       = err_q;
    emit        = 1'b0;
    emit_last   = 1'b0;
    first       = '0;

    unique case (state_q)
      ParseIdle, ParseDone, ParseError: begin
      end

      ParseToken: begin
        if (!rem_ok || rem[PosW-1:0] == '0) begin
          state_d = ParseError;
          err_d   = ErrFmtInputOver;
        end else if (peek_avail[0] && lit_nibble == 4'hF && lit_ext_fast) begin
          token_d   = peek[0];
          lit_d     = lit_ext_len;
          lit_src_d = ip_q + PosW'(2);
          ip_d      = ip_q + PosW'(2) + lit_ext_len;
          if ((PosW + 2)'(op_q) + (PosW + 2)'(lit_ext_len) > (PosW + 2)'(PageEnd)) begin
            state_d = ParseError;
            err_d   = ErrFmtLiteralOver;
          end else if (!rem_ok || (PosW + 1)'(2) + (PosW + 1)'(lit_ext_len)
                       > (PosW + 1)'(rem[PosW-1:0])) begin
            state_d = ParseError;
            err_d   = ErrFmtInputOver;
          end else begin
            state_d = ParseLitEnd;
          end
        end else if (peek_avail[0] && lit_nibble == 4'hF) begin
          state_d = ParseLitExt;
          ip_d    = ip_q + PosW'(1);
          lit_d   = PosW'(15);
          token_d = peek[0];
        end else if (peek_avail[0]) begin
          token_d = peek[0];
          state_d = ParseLitEnd;
        end
      end

      ParseLitExt: begin
        if (ext_end_ok) begin
          lit_d     = lit_q + PosW'(ext_sum) + PosW'(ext_end_byte);
          lit_src_d = ip_q + PosW'(ext_run) + PosW'(1);
          ip_d      = ip_lit_next + PosW'({ext_run, ext_end_byte});
          if ((PosW+2)'(op_q) + (PosW+2)'(lit_q) + ext_sum + (PosW+2)'(ext_end_byte)
              > (PosW+2)'(PageEnd)) begin
            state_d = ParseError;
            err_d   = ErrFmtLiteralOver;
          end else if (!rem_ok || (PosW + 2)'(lit_q) + (PosW + 2)'(1)
                       + (PosW + 2)'({ext_run, ext_end_byte}) > (PosW + 2)'(rem[PosW-1:0])) begin
            state_d = ParseError;
            err_d   = ErrFmtInputOver;
          end else begin
            state_d = ParseLitEnd;
          end
        end else begin
          lit_d = lit_q + PosW'(ext_sum);
          ip_d  = ip_q + PosW'(ext_run);
          if (ext_run != '0
              && (PosW+2)'(op_q) + (PosW+2)'(lit_q) + ext_sum > (PosW+2)'(PageEnd)) begin
            state_d = ParseError;
            err_d   = ErrFmtLiteralOver;
          end else if (!ext_end_legal) begin
            state_d = ParseError;
            err_d   = ErrFmtInputOver;
          end
        end
      end

      ParseMatchExt: begin
        if (ext_end_ok) begin
          match_end_d = match_end_q + ext_sum + (PosW + 2)'(ext_end_byte);
          if (match_end_d > (PosW + 2)'(PageEnd)) begin
            state_d = ParseError;
            err_d   = ErrFmtMatchOver;
          end else if (match_end_d > (PosW + 2)'(LastLiteralLimit)) begin
            state_d = ParseError;
            err_d   = ErrFmtEndRule;
          end else if (seq_ready) begin
            emit    = 1'b1;
            state_d = ParseToken;
            ip_d    = ip_q + PosW'(ext_run) + PosW'(1);
            op_d    = PosW'(match_end_d);
          end else begin
            match_end_d = match_end_q;
          end
          first.lit_src   = StreamLenW'(lit_src_q);
          first.lit_len   = lit_q;
          first.offset    = offset_q;
          first.match_len = match_len_q + PosW'(ext_sum) + PosW'(ext_end_byte);
        end else begin
          match_end_d = match_end_q + ext_sum;
          match_len_d = match_len_q + PosW'(ext_sum);
          ip_d        = ip_q + PosW'(ext_run);
          if (ext_run != '0 && match_end_d > (PosW + 2)'(PageEnd)) begin
            state_d = ParseError;
            err_d   = ErrFmtMatchOver;
          end else if (!ext_end_legal) begin
            state_d = ParseError;
            err_d   = ErrFmtInputOver;
          end
        end
      end

      default: begin
      end
    endcase

    // Literal run done: last sequence, end rules, offset and match
    if (state_q == ParseLitEnd || (state_q == ParseToken && peek_avail[0]
                                   && rem_ok && rem[PosW-1:0] != '0 && lit_nibble != 4'hF)) begin
      first.lit_src = StreamLenW'(after_lit_src);
      first.lit_len = after_lit;
      first.offset  = after_offset;
      if (after_past) begin
        state_d = ParseError;
        err_d   = ErrFmtInputOver;
      end else if (after_match_start > PageEnd) begin
        state_d = ParseError;
        err_d   = ErrFmtLiteralOver;
      end else if (after_end) begin
        if (after_match_start != PageEnd) begin
          state_d = ParseError;
          err_d   = ErrFmtShort;
        end else if (all_arrived && seq_ready) begin
          emit         = (after_lit != '0);
          emit_last    = 1'b1;
          state_d      = ParseDone;
          op_d         = after_match_start;
          first.offset = '0;
        end else if (state_q == ParseLitEnd && after_lit != '0 && seq_ready) begin
          emit         = 1'b1;
          op_d         = after_match_start;
          lit_d        = '0;
          lit_src_d    = after_pos;
          first.offset = '0;
        end else begin
          state_d = state_q;
        end
      end else if (after_match_start > MatchLimit || after_tight) begin
        state_d = ParseError;
        err_d   = ErrFmtEndRule;
      end else if (!after_offset_avail) begin
        state_d   = ParseLitEnd;
        ip_d      = after_pos;
        lit_d     = after_lit;
        lit_src_d = after_lit_src;

        // Literals waiting for their offset go ahead as a sequence of their
        // own, so a long literal run is decoded while the stream still arrives
        if (state_q == ParseLitEnd && after_lit != '0 && seq_ready) begin
          emit         = 1'b1;
          op_d         = after_match_start;
          lit_d        = '0;
          lit_src_d    = after_pos;
          first.offset = '0;
        end
      end else if (after_offset == '0) begin
        state_d = ParseError;
        err_d   = ErrFmtZeroOffset;
      end else if (PosW'(after_offset) > after_match_start || after_offset[OffsetW-1:PosW] != '0) begin
        state_d = ParseError;
        err_d   = ErrFmtOffsetRange;
      end else if (match_nibble == 4'hF && match_ext_fast && seq_ready) begin
        if (match_ext_end > (PosW + 2)'(PageEnd)) begin
          state_d = ParseError;
          err_d   = ErrFmtMatchOver;
        end else if (match_ext_end > (PosW + 2)'(LastLiteralLimit)) begin
          state_d = ParseError;
          err_d   = ErrFmtEndRule;
        end else begin
          emit            = 1'b1;
          state_d         = ParseToken;
          ip_d            = after_pos + PosW'(3);
          op_d            = PosW'(match_ext_end);
          first.match_len = PosW'(match_nibble) + PosW'(MinMatch) + PosW'(match_ext_byte);
        end
      end else if (match_nibble == 4'hF) begin
        state_d     = ParseMatchExt;
        ip_d        = after_pos + PosW'(2);
        lit_d       = after_lit;
        lit_src_d   = after_lit_src;
        match_len_d = PosW'(match_nibble) + PosW'(MinMatch);
        offset_d    = after_offset;
        match_end_d = after_match_end;
      end else if (after_match_end > (PosW + 2)'(PageEnd)) begin
        state_d = ParseError;
        err_d   = ErrFmtMatchOver;
      end else if (after_match_end > (PosW + 2)'(LastLiteralLimit)) begin
        state_d = ParseError;
        err_d   = ErrFmtEndRule;
      end else if (seq_ready) begin
        emit            = 1'b1;
        state_d         = ParseToken;
        ip_d            = after_pos + PosW'(2);
        op_d            = PosW'(after_match_end);
        first.match_len = PosW'(match_nibble) + PosW'(MinMatch);
      end else begin
        state_d   = ParseLitEnd;
        ip_d      = after_pos;
        lit_d     = after_lit;
        lit_src_d = after_lit_src;
      end
    end

    emit_extra = 2'd0;
    if (state_q == ParseToken && emit && !emit_last && match_nibble != 4'hF && lane_c.ok) begin
      emit_extra = 2'd2;
      ip_d       = lane_c.ip_next;
      op_d       = op_q + PosW'(lane_c.gain);
    end else if (state_q == ParseToken && emit && !emit_last && match_nibble != 4'hF && lane_b.ok) begin
      emit_extra = 2'd1;
      ip_d       = lane_b.ip_next;
      op_d       = op_q + PosW'(lane_b.gain);
    end

    if (start_i) begin
      emit_extra = 2'd0;
      state_d    = ParseToken;
      err_d      = ErrNone;
      ip_d       = '0;
      op_d       = '0;
      emit       = 1'b0;
    end else if (stop_i) begin
      state_d = ParseIdle;
      emit    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ParseIdle;
      ip_q        <= '0;
      op_q        <= '0;
      lit_q       <= '0;
      lit_src_q   <= '0;
      token_q     <= '0;
      match_len_q <= '0;
      offset_q    <= '0;
      match_end_q <= '0;
      err_q       <= ErrNone;
    end else begin
      state_q     <= state_d;
      ip_q        <= ip_d;
      op_q        <= op_d;
      lit_q       <= lit_d;
      lit_src_q   <= lit_src_d;
      token_q     <= token_d;
      match_len_q <= match_len_d;
      offset_q    <= offset_d;
      match_end_q <= match_end_d;
      err_q       <= err_d;
    end
  end

  // Check stage. The first sequence of a cycle has passed every rule; the
  // others are pushed only up to the first that fails, and that failure ends
  // the job ahead of any later one from the token stage.
  decomp_seq_t [2:0]           check_seq_q;
  logic        [2:1][PosW-1:0] check_start_q;
  logic        [2:1][PosW+1:0] check_end_q;
  logic                        check_err_q;
  err_code_e                   check_code_q;
  err_code_e                   code_b;
  err_code_e                   code_c;
  logic        [1:0]           check_pass;

  always_comb begin
    code_b     = lane_check(check_start_q[1], check_seq_q[1].offset, check_end_q[1]);
    code_c     = lane_check(check_start_q[2], check_seq_q[2].offset, check_end_q[2]);
    check_pass = check_count_q;
    if (check_count_q == 2'd3 && code_c != ErrNone) check_pass = 2'd2;
    if (check_count_q >= 2'd2 && code_b != ErrNone) check_pass = 2'd1;
    if (check_err_q) check_pass = 2'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
      check_err_q   <= 1'b0;
      check_code_q  <= ErrNone;
    end else if (start_i || stop_i) begin
      check_count_q <= '0;
      check_err_q   <= 1'b0;
      check_code_q  <= ErrNone;
    end else begin
      check_count_q <= emit ? 2'd1 + emit_extra : 2'd0;
      if (!check_err_q && check_pass != check_count_q) begin
        check_err_q  <= 1'b1;
        check_code_q <= (check_pass == 2'd1) ? code_b : code_c;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    check_seq_q   <= {lane_c.seq, lane_b.seq, first};
    check_start_q <= {lane_c.match_start, lane_b.match_start};
    check_end_q   <= {lane_c.match_end, lane_b.match_end};
  end

  assign seq_count_o = check_pass;
  assign seq_o       = check_seq_q;
  assign err_valid_o = check_err_q || (state_q == ParseError);
  assign err_code_o  = check_err_q ? check_code_q : err_q;
  assign last_o      = (state_q == ParseDone) && (check_count_q == '0);

  // A token is retired every cycle once its bytes are in the window
  logic progress;
  logic token_fed;

  assign progress = (state_d != state_q) || (ip_d != ip_q) || emit;

  always_comb begin
    token_fed = (state_q == ParseToken) && seq_ready && all_arrived && !start_i && !stop_i;
    for (int unsigned k = 0; k < PeekBytes; k++) begin
      if (k < TokenBytes && !peek_avail[k] && (ip_q + PosW'(k) < length_q)) token_fed = 1'b0;
    end
  end

  // Checks
  `MTC_ASSERT(EmitOnlyWhenReady, emit |-> seq_ready, clk_i, rst_ni)
  `MTC_ASSERT(
      SeqFitsPage,
      emit |-> (32'(op_q) + 32'(first.lit_len) <= 32'(PageBytes)) && (32'(first.offset) <= 32'(op_q) + 32'(first.lit_len)),
      clk_i, rst_ni)
  `MTC_ASSERT(
      PushedFitsPage,
      check_pass >= 2'd2 |-> (32'(check_end_q[1]) <= 32'(PageBytes) - 32'd5) && (check_seq_q[1].offset != '0),
      clk_i, rst_ni)
  `MTC_ASSERT(PushFitsQueue, 32'(seq_count_o) <= 32'(seq_free_i), clk_i, rst_ni)
  `MTC_ASSERT(LastEndsPage, emit_last |-> op_d == PageEnd, clk_i, rst_ni)
  `MTC_ASSERT(TokenRetired, token_fed |-> progress, clk_i, rst_ni)
  `MTC_ASSERT(FetchCopyTracks, base_word == ip_q[PosW-1:5], clk_i, rst_ni)
  `MTC_ASSERT(ReadInBuffer, read_o |-> read_word_o < StreamBeatW'(StreamBeats), clk_i, rst_ni)
  `MTC_ASSERT(LengthFitsBuffer, start_i |-> start_length <= PosW'(StreamMaxBytes), clk_i, rst_ni)
endmodule
