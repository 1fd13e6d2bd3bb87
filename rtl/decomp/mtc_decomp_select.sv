// Byte selects of one planned beat. Each byte is first named by its own
// sequence: a literal, a match byte whose source lies before the beat (read
// through that sequence's port) or a match byte whose source is an earlier
// byte of the beat. Four rounds of pointer jumping then replace every
// in-beat source by the select of the byte it points to, which covers the
// longest chain, 15 hops at offset 1.
module mtc_decomp_select
  import mtc_pkg::*;
  import mtc_decomp_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  beat_span_t [BeatSeqs-1:0] span_i,
    output byte_sel_t  [ BeatOut-1:0] sel_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Rounds = BeatIdxW;
  localparam int unsigned OwnerW = $clog2(BeatSeqs);

  logic      [BeatCountW-1:0] total;
  byte_sel_t [   BeatOut-1:0] first;

  assign total = span_i[BeatSeqs-1].stop;

  // Own select of each byte
  for (genvar k = 0; k < BeatOut; k++) begin : g_first
    localparam logic [BeatCountW-1:0] Position = BeatCountW'(k);

    logic [OwnerW-1:0] owner;

    always_comb begin
      owner = OwnerW'(BeatSeqs - 1);
      for (int s = BeatSeqs - 2; s >= 0; s--) begin
        if (Position < span_i[s].stop) owner = OwnerW'(s);
      end

      if (Position < span_i[owner].match_start) begin
        first[k].src   = FromLit;
        first[k].index = span_i[owner].lit_index + LitIdxW'(Position - span_i[owner].lit_start);
      end else if (Position < span_i[owner].reach) begin
        first[k].src   = byte_src_e'(3'(owner) + 3'd1);
        first[k].index = LitIdxW'(Position - span_i[owner].match_start);
      end else begin
        first[k].src   = FromBeat;
        first[k].index = LitIdxW'(Position - span_i[owner].reach);
      end
    end

    if (k == 0) begin : g_head
      `MTC_ASSERT(HeadNotInBeat, valid_i && total != '0 |-> first[k].src != FromBeat, clk_i, rst_ni)
    end else begin : g_rest
      `MTC_ASSERT(
          BeatSourceEarlier,
          valid_i && Position < total && first[k].src == FromBeat |-> 32'(first[k].index) < 32'(k),
          clk_i, rst_ni)
    end
  end

  // Pointer jumping
  always_comb begin
    byte_sel_t [BeatOut-1:0] now;
    byte_sel_t [BeatOut-1:0] next;

    now = first;
    for (int unsigned round = 0; round < Rounds; round++) begin
      for (int unsigned k = 0; k < BeatOut; k++) begin
        next[k] = (now[k].src == FromBeat) ? now[now[k].index[BeatIdxW-1:0]] : now[k];
      end
      now = next;
    end
    sel_o = now;
  end

  for (genvar k = 0; k < BeatOut; k++) begin : g_check
    `MTC_ASSERT(EveryByteResolved, valid_i && BeatCountW'(k) < total |-> sel_o[k].src != FromBeat,
                clk_i, rst_ni)
  end
  `MTC_ASSERT(
      SpansInOrder,
      valid_i |-> (span_i[0].stop <= span_i[1].stop) && (span_i[1].stop <= span_i[2].stop) && (span_i[2].stop <= span_i[3].stop) && (total <= BeatCountW'(BeatOut)),
      clk_i, rst_ni)
endmodule
