// Sequence executor. Each cycle it plans one 16-byte output beat from the
// current sequence and, while each one ends inside the beat, up to three more.
// The next stage reads one 64-byte literal window and one match source per
// sequence and resolves every byte to a literal, a port or an earlier byte of
// the same beat, so a merged match may copy bytes the beat itself produces.
// The last stage assembles the beat into a 128-byte flop history, from which
// whole 16-byte words go into the page buffer (even and odd banks, one pair
// per match read port) while bytes not yet written are forwarded.
module mtc_decomp_exec
  import mtc_pkg::*;
  import mtc_decomp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          stop_i,
    input  logic        [   BeatSeqs-1:0] seq_valid_i,
    input  decomp_seq_t [   BeatSeqs-1:0] seq_i,
    output logic        [    SeqPopW-1:0] seq_pop_o,
    output logic                          lit_read_o,
    output logic        [StreamBeatW-1:0] lit_word_o,
    input  logic        [ 2*FarDataW-1:0] lit_data_i,
    input  logic        [  StreamBeatW:0] lit_words_i,
    output logic                          line_push_o,
    output logic        [      LineW-1:0] line_index_o,
    output logic        [  NearDataW-1:0] line_data_o,
    input  logic                          line_room_i,
    output logic        [ LineCountW-1:0] lines_o,
    output logic                          done_o
);
  `include "mtc_assert.svh"

  localparam int unsigned HistBytes = 128;
  localparam int unsigned SlotW = $clog2(HistBytes);
  localparam int unsigned WordBytes = BeatOut;
  localparam int unsigned PageWords = PageBytes / WordBytes;
  localparam int unsigned WordIdxW = $clog2(PageWords);
  localparam int unsigned BankDepth = PageWords / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned Merges = BeatSeqs - 1;
  localparam int unsigned Ports = BeatSeqs;

  localparam logic [PosW-1:0] PageEnd = PosW'(PageBytes);

  // Current sequence
  logic                  busy_q;
  logic [StreamLenW-1:0] lit_ptr_q;
  logic [      PosW-1:0] lit_left_q;
  logic [   OffsetW-1:0] offset_q;
  logic [      PosW-1:0] match_left_q;
  logic [      PosW-1:0] op_q;
  logic [LineCountW-1:0] lines_q;
  logic [      PosW-1:0] filled_q;
  logic [    WordIdxW:0] page_word_q;

  // Beat plan
  logic                  stall;
  logic                  plan;
  logic [BeatCountW-1:0] lit_count;
  logic [BeatCountW-1:0] match_count;
  logic [BeatCountW-1:0] room;
  logic [BeatCountW-1:0] used;
  logic [      PosW-1:0] base;
  logic                  finish;

  // A beat waits for the history to drain into lines and for both words of
  // its literal window to arrive. Literals can run ahead of the parser's
  // checks, because the parser sends a literal run before its offset.
  logic                  lit_ready;

  assign lit_ready = (32'(lit_ptr_q >> 5) + 32'd2) <= 32'(lit_words_i);
  assign stall     = (32'(op_q) + 32'(BeatOut)) > 32'({lines_q, 6'd0}) + 32'(2 * LineBytes);
  assign plan      = busy_q && !stall && lit_ready;

  always_comb begin
    lit_count   = (lit_left_q >= PosW'(BeatOut)) ? BeatCountW'(BeatOut) : BeatCountW'(lit_left_q);
    room        = BeatCountW'(BeatOut) - lit_count;
    match_count = (match_left_q >= PosW'(room)) ? room : BeatCountW'(match_left_q);
    used        = lit_count + match_count;
    base        = op_q + PosW'(lit_count) - PosW'(offset_q);
    finish      = (lit_left_q == PosW'(lit_count)) && (match_left_q == PosW'(match_count));
  end

  // Sequences merged behind the current one. Their literals must lie in the
  // same 64-byte literal window. A match may take its source from the beat
  // itself, which the select stage resolves.
  typedef struct packed {
    logic                  finish;
    logic [StreamLenW-1:0] rel;
    logic [BeatCountW-1:0] lit_count;
    logic [BeatCountW-1:0] match_count;
    logic [BeatCountW-1:0] match_start;
    logic [BeatCountW-1:0] stop;
    logic [PosW-1:0]       base;
    logic [StreamLenW-1:0] rest_src;
    logic [PosW-1:0]       rest_lit;
    logic [PosW-1:0]       rest_match;
  } merge_t;

  // The match base and what is left of the sequence are worked out here for
  // each start position, so no adder sits behind the pick
  function automatic merge_t merge_share(
      input logic [BeatCountW-1:0] start, input logic valid, input logic [StreamLenW-1:0] lit_src,
      input logic [PosW-1:0] lit_len, input logic [PosW-1:0] match_len,
      input logic [StreamLenW-1:0] window_base, input logic [PosW-1:0] origin);
    merge_t                  share;
    logic                    take;
    logic   [     LitIdxW:0] window;
    logic   [BeatCountW-1:0] room_left;

    take = valid && (start != BeatCountW'(BeatOut));
    share.rel = lit_src - window_base;
    window    = (share.rel >= StreamLenW'(LitWindow))
              ? '0 : (LitIdxW+1)'(LitWindow) - (LitIdxW+1)'(share.rel);
    room_left = BeatCountW'(BeatOut) - start;
    share.lit_count = room_left;
    if (lit_len < PosW'(share.lit_count)) share.lit_count = BeatCountW'(lit_len);
    if (window < (LitIdxW + 1)'(share.lit_count)) share.lit_count = BeatCountW'(window);
    if (!take) share.lit_count = '0;
    share.match_start = start + share.lit_count;
    share.match_count = room_left - share.lit_count;
    if (match_len < PosW'(share.match_count)) share.match_count = BeatCountW'(match_len);
    if (PosW'(share.lit_count) != lit_len || !take) share.match_count = '0;
    share.stop = share.match_start + share.match_count;
    share.base = origin + PosW'(share.match_start);
    share.finish = take && (PosW'(share.lit_count) == lit_len)
                && (PosW'(share.match_count) == match_len);
    share.rest_src = lit_src + StreamLenW'(share.lit_count);
    share.rest_lit = lit_len - PosW'(share.lit_count);
    share.rest_match = match_len - PosW'(share.match_count);
    return share;
  endfunction

  logic   [StreamLenW-1:0]                 window_base;
  merge_t [    Merges-1:0]                 merge;
  merge_t [    Merges-1:0][     BeatOut:0] option;
  logic   [    Merges-1:0][      PosW-1:0] origin;
  logic   [    Merges-1:0]                 merge_finish;
  logic   [    Merges-1:0][BeatCountW-1:0] merge_lit;
  logic   [    Merges-1:0][BeatCountW-1:0] merge_match;
  logic   [BeatCountW-1:0]                 total;

  assign window_base = {lit_ptr_q[StreamLenW-1:5], 5'd0};

  // Each merged sequence is worked out for every start position in parallel
  // and then picked by where the sequence before it stopped. This keeps the
  // four sequences of a beat from forming one long arithmetic chain.
  for (genvar m = 0; m < Merges; m++) begin : g_option
    assign origin[m] = op_q - PosW'(seq_i[m].offset);

    for (genvar start = 0; start <= BeatOut; start++) begin : g_start
      assign option[m][start] = merge_share(
          BeatCountW'(start),
          seq_valid_i[m],
          seq_i[m].lit_src,
          seq_i[m].lit_len,
          seq_i[m].match_len,
          window_base,
          origin[m]
      );
    end
  end

  always_comb begin
    logic [BeatCountW-1:0] start;
    logic                  open;

    start = used;
    open  = finish;
    for (int unsigned m = 0; m < Merges; m++) begin
      merge[m] = option[m][start];
      if (!open) begin
        merge[m].finish      = 1'b0;
        merge[m].lit_count   = '0;
        merge[m].match_count = '0;
        merge[m].match_start = start;
        merge[m].stop        = start;
        merge[m].rest_src    = seq_i[m].lit_src;
        merge[m].rest_lit    = seq_i[m].lit_len;
        merge[m].rest_match  = seq_i[m].match_len;
      end
      start = merge[m].stop;
      open  = merge[m].finish;
    end
  end

  for (genvar m = 0; m < Merges; m++) begin : g_merge_fields
    assign merge_finish[m] = merge[m].finish;
    assign merge_lit[m]    = merge[m].lit_count;
    assign merge_match[m]  = merge[m].match_count;
  end

  assign total = merge[Merges-1].stop;

  // Sequences used up this cycle, and the one left as current. The merged
  // ones finish in order, so the first unfinished one stays.
  decomp_seq_t rest;
  logic        rest_valid;

  always_comb begin
    seq_pop_o  = '0;
    rest       = seq_i[0];
    rest_valid = 1'b0;
    if (!busy_q) begin
      seq_pop_o  = SeqPopW'(seq_valid_i[0]);
      rest_valid = seq_valid_i[0];
    end else if (plan && finish) begin
      seq_pop_o  = SeqPopW'(Merges) + SeqPopW'(seq_valid_i[Merges]);
      rest       = seq_i[Merges];
      rest_valid = seq_valid_i[Merges];
      for (int m = Merges - 1; m >= 0; m--) begin
        if (!merge_finish[m]) begin
          seq_pop_o      = SeqPopW'(m) + SeqPopW'(seq_valid_i[m]);
          rest           = seq_i[m];
          rest_valid     = seq_valid_i[m];
          rest.lit_src   = merge[m].rest_src;
          rest.lit_len   = merge[m].rest_lit;
          rest.match_len = merge[m].rest_match;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      lit_ptr_q    <= '0;
      lit_left_q   <= '0;
      offset_q     <= '0;
      match_left_q <= '0;
      op_q         <= '0;
    end else if (start_i || stop_i) begin
      busy_q       <= 1'b0;
      lit_ptr_q    <= '0;
      lit_left_q   <= '0;
      offset_q     <= '0;
      match_left_q <= '0;
      op_q         <= '0;
    end else if (!busy_q || (plan && finish)) begin
      if (plan) op_q <= op_q + PosW'(total);
      busy_q       <= rest_valid;
      lit_ptr_q    <= rest.lit_src;
      lit_left_q   <= rest.lit_len;
      offset_q     <= rest.offset;
      match_left_q <= rest.match_len;
    end else if (plan) begin
      op_q         <= op_q + PosW'(lit_count) + PosW'(match_count);
      lit_ptr_q    <= lit_ptr_q + StreamLenW'(lit_count);
      lit_left_q   <= lit_left_q - PosW'(lit_count);
      match_left_q <= match_left_q - PosW'(match_count);
    end
  end

  // Spans of the planned beat
  beat_span_t [Ports-1:0]              span;
  logic       [Ports-1:0]              plan_read;
  logic       [Ports-1:0][   PosW-1:0] plan_base;
  logic       [Ports-1:0][OffsetW-1:0] span_offset;

  assign span[0].lit_start   = '0;
  assign span[0].match_start = lit_count;
  assign span[0].stop        = used;
  assign span[0].lit_index   = LitIdxW'(lit_ptr_q[4:0]);
  assign span_offset[0]      = offset_q;
  assign plan_read[0]        = (match_count != '0);
  assign plan_base[0]        = base;

  for (genvar m = 0; m < Merges; m++) begin : g_merge_span
    if (m == 0) begin : g_first
      assign span[m+1].lit_start = used;
    end else begin : g_later
      assign span[m+1].lit_start = merge[m-1].stop;
    end
    assign span[m+1].match_start = merge[m].match_start;
    assign span[m+1].stop        = merge[m].stop;
    assign span[m+1].lit_index   = LitIdxW'(merge[m].rel);
    assign span_offset[m+1]      = seq_i[m].offset;
    assign plan_read[m+1]        = (merge[m].match_count != '0);
    assign plan_base[m+1]        = merge[m].base;
  end

  for (genvar port = 0; port < Ports; port++) begin : g_span
    assign span[port].reach = (span_offset[port] >= OffsetW'(BeatOut))
                            ? BeatCountW'(BeatOut) : BeatCountW'(span_offset[port]);
  end

  // Select stage: literal and page reads, byte selects
  logic                                   s2_valid_q;
  logic                                   s2_lit_read_q;
  logic       [StreamBeatW-1:0]           s2_lit_word_q;
  logic       [       PosW-1:0]           s2_op_q;
  logic       [ BeatCountW-1:0]           s2_count_q;
  logic       [      Ports-1:0]           s2_read_q;
  logic       [      Ports-1:0][PosW-1:0] s2_base_q;
  beat_span_t [      Ports-1:0]           s2_span_q;
  byte_sel_t  [    BeatOut-1:0]           s2_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_lit_read_q <= 1'b0;
      s2_lit_word_q <= '0;
      s2_op_q       <= '0;
      s2_count_q    <= '0;
      s2_read_q     <= '0;
      s2_base_q     <= '0;
      s2_span_q     <= '0;
    end else begin
      s2_valid_q    <= plan && !start_i && !stop_i;
      s2_lit_read_q <= plan && ((lit_count != '0) || (merge_lit != '0));
      s2_lit_word_q <= StreamBeatW'(lit_ptr_q >> 5);
      s2_op_q       <= op_q;
      s2_count_q    <= total;
      s2_read_q     <= plan ? plan_read : '0;
      s2_base_q     <= plan_base;
      s2_span_q     <= span;
    end
  end

  assign lit_read_o = s2_valid_q && s2_lit_read_q;
  assign lit_word_o = s2_lit_word_q;

  mtc_decomp_select u_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s2_valid_q),
      .span_i (s2_span_q),
      .sel_o  (s2_sel)
  );

  // Page buffer, one even/odd bank pair per match read port
  logic [      Ports-1:0]                  port_read;
  logic [      Ports-1:0][WordBytes*8-1:0] even_data;
  logic [      Ports-1:0][WordBytes*8-1:0] odd_data;
  logic                                    write_page;
  logic [  BankAddrW-1:0]                  write_addr;
  logic [WordBytes*8-1:0]                  write_data;
  logic [            7:0]                  hist_q     [HistBytes];

  assign port_read = s2_valid_q ? s2_read_q : '0;

  assign write_page = (32'({page_word_q, 4'd0}) + 32'(WordBytes) <= 32'(filled_q))
                   && (page_word_q < (WordIdxW+1)'(PageWords));
  assign write_addr = BankAddrW'(page_word_q >> 1);

  for (genvar k = 0; k < WordBytes; k++) begin : g_write_data
    assign write_data[8*k+:8] = hist_q[{page_word_q[2:0], 4'(k)}];
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic [ WordIdxW-1:0] read_word;
    logic [ WordIdxW-1:0] read_half_even;
    logic [BankAddrW-1:0] read_addr_even;
    logic [BankAddrW-1:0] read_addr_odd;

    assign read_word = s2_base_q[port][PosW-2:BeatIdxW];
    assign read_half_even = WordIdxW'((read_word >> 1) + WordIdxW'(read_word[0]));
    // The word after the last one is never needed, so its read is clamped
    assign read_addr_even = (read_half_even >= WordIdxW'(BankDepth))
                          ? BankAddrW'(BankDepth - 1) : BankAddrW'(read_half_even);
    assign read_addr_odd = BankAddrW'(read_word >> 1);

    mtc_ram_1r1w #(
        .Width(WordBytes * 8),
        .Depth(BankDepth)
    ) u_page_even (
        .clk_i       (clk_i),
        .write_i     (write_page && !page_word_q[0]),
        .write_addr_i(write_addr),
        .write_data_i(write_data),
        .read_i      (port_read[port]),
        .read_addr_i (read_addr_even),
        .read_data_o (even_data[port])
    );

    mtc_ram_1r1w #(
        .Width(WordBytes * 8),
        .Depth(BankDepth)
    ) u_page_odd (
        .clk_i       (clk_i),
        .write_i     (write_page && page_word_q[0]),
        .write_addr_i(write_addr),
        .write_data_i(write_data),
        .read_i      (port_read[port]),
        .read_addr_i (read_addr_odd),
        .read_data_o (odd_data[port])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_word_q <= '0;
    end else if (start_i || stop_i) begin
      page_word_q <= '0;
    end else if (write_page) begin
      page_word_q <= page_word_q + 1'b1;
    end
  end

  // Assembly stage
  logic                                 x2_valid_q;
  logic      [      PosW-1:0]           x2_op_q;
  logic      [BeatCountW-1:0]           x2_count_q;
  logic      [     Ports-1:0][PosW-1:0] x2_base_q;
  logic      [    WordIdxW:0]           x2_ram_limit_q;
  byte_sel_t [   BeatOut-1:0]           x2_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_valid_q     <= 1'b0;
      x2_op_q        <= '0;
      x2_count_q     <= '0;
      x2_base_q      <= '0;
      x2_ram_limit_q <= '0;
      x2_sel_q       <= '0;
    end else begin
      x2_valid_q     <= s2_valid_q && !start_i && !stop_i;
      x2_op_q        <= s2_op_q;
      x2_count_q     <= s2_count_q;
      x2_base_q      <= s2_base_q;
      x2_ram_limit_q <= page_word_q;
      x2_sel_q       <= s2_sel;
    end
  end

  logic [LitWindow-1:0][        7:0]      lit_bytes;
  logic [    Ports-1:0][BeatOut-1:0][7:0] hist_bytes;
  logic [  BeatOut-1:0][        7:0]      out_bytes;

  assign lit_bytes = lit_data_i;

  for (genvar port = 0; port < Ports; port++) begin : g_gather
    logic [2*WordBytes-1:0][7:0] page_pair;

    assign page_pair = x2_base_q[port][BeatIdxW] ? {even_data[port], odd_data[port]}
                                                 : {odd_data[port], even_data[port]};

    for (genvar k = 0; k < BeatOut; k++) begin : g_byte
      logic [PosW-1:0] pos;
      logic [     4:0] page_at;
      logic            in_ram;
      logic            used_here;

      assign pos                 = x2_base_q[port] + PosW'(k);
      assign page_at             = 5'(x2_base_q[port][BeatIdxW-1:0]) + 5'(k);
      assign in_ram              = (WordIdxW + 1)'(pos[PosW-1:BeatIdxW]) < x2_ram_limit_q;
      assign hist_bytes[port][k] = in_ram ? page_pair[page_at] : hist_q[pos[SlotW-1:0]];

      // A history byte taken from the flops must still be held there
      always_comb begin
        used_here = 1'b0;
        for (int unsigned i = 0; i < BeatOut; i++) begin
          if (BeatCountW'(i) < x2_count_q && x2_sel_q[i].src == byte_src_e'(port + 1)
              && x2_sel_q[i].index == LitIdxW'(k)) begin
            used_here = 1'b1;
          end
        end
      end

      `MTC_ASSERT(FlopSourceHeld,
                  x2_valid_q && used_here && !in_ram |-> (pos < x2_op_q)
                  && (32'(x2_op_q) - 32'(pos) <= 32'(HistBytes)),
                  clk_i, rst_ni)
    end
  end

  for (genvar k = 0; k < BeatOut; k++) begin : g_assemble
    always_comb begin
      unique case (x2_sel_q[k].src)
        FromPortA: out_bytes[k] = hist_bytes[0][x2_sel_q[k].index[BeatIdxW-1:0]];
        FromPortB: out_bytes[k] = hist_bytes[1][x2_sel_q[k].index[BeatIdxW-1:0]];
        FromPortC: out_bytes[k] = hist_bytes[2][x2_sel_q[k].index[BeatIdxW-1:0]];
        FromPortD: out_bytes[k] = hist_bytes[3][x2_sel_q[k].index[BeatIdxW-1:0]];
        default:   out_bytes[k] = lit_bytes[x2_sel_q[k].index];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (x2_valid_q) begin
      for (int unsigned slot = 0; slot < HistBytes; slot++) begin
        logic [SlotW-1:0] rel;
        rel = SlotW'(slot) - x2_op_q[SlotW-1:0];
        if (rel < SlotW'(x2_count_q)) hist_q[slot] <= out_bytes[rel[BeatIdxW-1:0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (start_i || stop_i) begin
      filled_q <= '0;
    end else if (x2_valid_q) begin
      filled_q <= x2_op_q + PosW'(x2_count_q);
    end
  end

  // Completed lines
  assign line_push_o  = (32'({lines_q, 6'd0}) + 32'(LineBytes) <= 32'(filled_q))
                     && (lines_q < LineCountW'(LinesPerPage)) && line_room_i;
  assign line_index_o = lines_q[LineW-1:0];

  for (genvar k = 0; k < LineBytes; k++) begin : g_line
    assign line_data_o[8*k+:8] = hist_q[{lines_q[0], 6'(k)}];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
    end else if (start_i || stop_i) begin
      lines_q <= '0;
    end else if (line_push_o) begin
      lines_q <= lines_q + 1'b1;
    end
  end

  assign lines_o = lines_q;
  assign done_o  = (filled_q == PageEnd) && (lines_q == LineCountW'(LinesPerPage)) && !busy_q
                && !s2_valid_q && !x2_valid_q;

  // Checks
  `MTC_ASSERT(PageWriteInRange, write_page |-> (page_word_q < (WordIdxW + 1)'(PageWords)), clk_i,
              rst_ni)
  `MTC_ASSERT(BeatInPage, plan |-> (32'(op_q) + 32'(total) <= 32'(PageBytes)), clk_i, rst_ni)
  `MTC_ASSERT(
      MatchSourceInPage,
      plan && match_count != '0 |-> (32'(offset_q) <= 32'(op_q) + 32'(lit_count)) && (offset_q != '0),
      clk_i, rst_ni)
  `MTC_ASSERT(BeatMakesProgress, plan |-> (lit_count != '0) || (match_count != '0), clk_i, rst_ni)

  for (genvar m = 0; m < Merges; m++) begin : g_merge_check
    `MTC_ASSERT(MergedSourceInPage,
                plan && merge_match[m] != '0
                |-> (seq_i[m].offset != '0)
                && (32'(seq_i[m].offset) <= 32'(op_q) + 32'(merge[m].match_start)),
                clk_i, rst_ni)
    `MTC_ASSERT(
        MergedLiteralsInWindow,
        plan && merge_lit[m] != '0 |-> (32'(merge[m].rel) + 32'(merge_lit[m]) <= 32'(LitWindow)),
        clk_i, rst_ni)
  end
  `MTC_ASSERT(
      LineBeforeOverwrite,
      x2_valid_q |-> (32'(x2_op_q) + 32'(x2_count_q) <= 32'({lines_q, 6'd0}) + 32'(2 * LineBytes)),
      clk_i, rst_ni)
endmodule
