// Greedy match finder of the compressor. It walks the window slots written by the
// scanner up to sixteen positions a cycle, takes the earliest verified hit, and extends that
// match sixteen bytes a cycle by comparing the source, read through the wide page buffer
// port, with the window bytes. The seek from every possible match end is prepared beside
// the compare, so the next match can start in the cycle the current one stops. When the
// finder falls behind the scan or the encoder queue fills up, hits are dropped until it
// catches up, so short matches never hold the scan back.
module mtc_comp_match
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic abort_i,
    input logic page_full_i,

    // window slots from the scanner
    input  logic                          slot_write_i,
    input  logic         [     WordW-1:0] slot_word_i,
    input  window_slot_t                  slot_i,
    output logic         [WordCountW-1:0] retire_o,
    output logic                          hopeless_o,
    output logic                          closed_o,

    // encoder queue fill
    input logic [SeqCountW-1:0] backlog_i,

    // page buffer wide port
    output logic             read_o,
    output logic [WordW-1:0] read_word_o,
    input  logic [WideW-1:0] read_data_i,

    // sequences to the encoder
    output logic      seq_valid_o,
    output sequence_t seq_o,
    input  logic      seq_ready_i
);
  `include "mtc_assert.svh"

  typedef enum logic [1:0] {
    MatchIdle,
    MatchSeek,
    MatchExtend
  } match_state_e;

  localparam int unsigned Step = SpanBytes;
  localparam int unsigned LeadW = $clog2(Step + 1);
  localparam int unsigned Ends = Step + 1;
  localparam int unsigned Near = 3;
  localparam logic [PosCountW-1:0] NearEnd = PosCountW'(MatchEndLimit - Step);

  match_state_e                  state_q;
  window_slot_t                  slots_q      [WindowSlots];
  logic         [WordCountW-1:0] written_q;
  logic         [ PosCountW-1:0] cur_q;
  logic         [      PosW-1:0] anchor_q;
  logic         [      PosW-1:0] start_q;
  logic         [      PosW-1:0] source_q;
  logic         [ PosCountW-1:0] issue_pos_q;
  logic         [      PosW-1:0] issue_src_q;
  logic                          cmp_valid_q;
  logic                          first_q;
  logic         [      PosW-1:0] cmp_pos_q;
  logic         [           2:0] cmp_offset_q;

  logic                          seek_go;
  logic                          extend_go;

  localparam int unsigned BoundW = PosCountW + 2;
  localparam int unsigned MatchCountW = PosW;

  logic [  PosCountW-1:0] literals_q;
  logic [MatchCountW-1:0] matches_q;
  logic                   hopeless_q;
  logic [     BoundW-1:0] bound;

  // A compare at a word reads that slot and the next one, which does not exist at the
  // end of the page. Its bytes lie past the match end limit there.
  function automatic logic compare_ready(input logic [WordCountW-1:0] written,
                                         input logic [WordCountW-1:0] word);
    return (written >= word + WordCountW'(2)) || (written == WordCountW'(PageWords));
  endfunction

  // Rate limit. The schedule follows the scanner's slot writes and keeps counting one
  // word a cycle once the page is written, so the lag also bounds the finder's tail.
  logic [ScheduleW-1:0] schedule_q;
  logic [ScheduleW-1:0] lag;
  logic                 crowded_q;

  // Literal deadline. The literals of a run are packed only once the run is closed, at
  // sixteen bytes a cycle, so a long run still open late in the page would be packed after
  // the scan. Once the rest of the page as literals would only just be packed by schedule
  // count LastRecordSchedule, we send the last record at once and take no more matches.
  // The schedule follows the scan, so a page loaded slowly gets a later deadline. This
  // costs compression only on pages with a long stretch of incompressible bytes near the
  // end.
  localparam int unsigned LastRecordSchedule = 536;
  localparam int unsigned DeadlineW = ScheduleW + 1;

  logic [ DeadlineW-1:0]           finish_cycle;
  logic                            close_run_q;

  // Seek on the head word. A miss skips the next word as well when that word has no
  // usable hit, so the seek covers sixteen positions a cycle while keeping the priority
  // pick to one word on the path to the page buffer address.
  logic [     WordW-1:0]           head_word;
  logic [WordCountW-1:0]           head_next;
  logic [ WordBytes-1:0]           head_hit;
  logic [ WordBytes-1:0][PosW-1:0] head_after_key;
  logic [ WordBytes-1:0]           next_hit;
  logic                            next_found;
  logic                            head_known;
  logic                            head_ready;
  logic                            page_done;
  logic                            found;
  logic [           2:0]           found_lane;
  logic [      PosW-1:0]           found_pos;
  logic [      PosW-1:0]           found_after_key;

  assign head_word      = cur_q[PosW-1:3];
  assign head_next      = WordCountW'(head_word) + 1'b1;
  assign head_hit       = slots_q[head_word[SlotW-1:0]].hit;
  assign head_after_key = slots_q[head_word[SlotW-1:0]].after_key;
  assign next_hit       = slots_q[head_next[SlotW-1:0]].hit;
  assign head_known     = (written_q > head_next) || (written_q == WordCountW'(PageWords));
  assign page_done      = (cur_q > PosCountW'(LastMatchStart)) || close_run_q;

  always_comb begin
    found      = 1'b0;
    found_lane = '0;
    for (int lane = WordBytes - 1; lane >= 0; lane--) begin
      if (head_hit[lane] && !crowded_q && (3'(lane) >= cur_q[2:0]) &&
          ({head_word, 3'(lane)} <= PosW'(LastMatchStart))) begin
        found      = 1'b1;
        found_lane = 3'(lane);
      end
    end
    found_pos       = {head_word, found_lane};
    found_after_key = head_after_key[found_lane];

    next_found      = 1'b0;
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (next_hit[lane] && !crowded_q &&
          ({head_next, 3'(lane)} <= PosCountW'(LastMatchStart))) begin
        next_found = 1'b1;
      end
    end
  end

  // The first compare of a found match reads the slot after the key and the one after it
  assign head_ready = head_known && (!found || compare_ready(
      written_q, (found_lane < 3'(WordBytes - MinMatch)) ? WordCountW'(head_word) : head_next
  ));

  assign seek_go = (state_q == MatchSeek) && seq_ready_i && (page_done || head_ready);
  assign extend_go = (state_q == MatchExtend) && seq_ready_i;

  // Compare the bytes of the read issued last cycle
  logic [SlotW-1:0] cmp_slot;
  logic [WideW-1:0] cmp_window;
  logic [SpanW-1:0] source_bytes;
  logic [SpanW-1:0] current_bytes;
  logic [ Step-1:0] equal;
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] room;
  logic [LeadW-1:0] matched;
  logic             near_end;
  logic             stop;
  logic [ PosW-1:0] finish;

  assign cmp_slot      = cmp_pos_q[SlotW+2:3];
  assign cmp_window    = {slots_q[cmp_slot+1'b1].data[PairW-1:WordDataW], slots_q[cmp_slot].data};
  assign source_bytes  = wide_bytes(read_data_i, cmp_offset_q);
  assign current_bytes = wide_bytes(cmp_window, cmp_pos_q[2:0]);

  // Lanes past the match end limit count as mismatches, so the limit needs no clip after
  // the priority encoder on this path. The match end is found as a one-hot lane from
  // balanced reductions, because it selects the next read address in the same cycle.
  logic [Step:0] through;
  logic [Step:0] end_lane;

  always_comb begin
    near_end = ({1'b0, cmp_pos_q} >= NearEnd);
    room     = LeadW'(PosW'(MatchEndLimit) - cmp_pos_q);
    for (int lane = 0; lane < Step; lane++) begin
      equal[lane] = (source_bytes[lane*8+:8] == current_bytes[lane*8+:8]) &&
                    (!near_end || (LeadW'(lane) < room));
    end
    for (int lane = 0; lane <= Step; lane++) begin
      through[lane] = &(equal | ~Step'((1 << lane) - 1));
    end
    for (int lane = 0; lane < Step; lane++) begin
      end_lane[lane] = through[lane] && !equal[lane];
    end
    end_lane[Step] = through[Step];

    lead           = '0;
    for (int lane = 0; lane <= Step; lane++) begin
      lead = lead | (end_lane[lane] ? LeadW'(lane) : '0);
    end
    matched = lead;
    stop    = near_end || !through[Step];
    finish  = cmp_pos_q + PosW'(matched);
  end

  // Seek from every possible match end, ahead of the compare result
  logic [     Near-1:0][WordBytes-1:0]           near_hit;
  logic [     Near-1:0][WordBytes-1:0][PosW-1:0] near_after_key;
  logic [     Near-1:0]                          near_known;
  logic [     Near-1:0]                          near_ready;
  logic [     Ends-1:0]                          resume_known;
  logic [     Ends-1:0]                          resume_hit;
  logic [     Ends-1:0]                          resume_start;
  logic [     Ends-1:0][     PosW-1:0]           resume_pos;
  logic [     Ends-1:0][     PosW-1:0]           resume_after_key;
  logic [     Ends-1:0][PosCountW-1:0]           resume_skip;
  logic                                          chain_known;
  logic                                          chain_hit;
  logic                                          chain_start;
  logic [     PosW-1:0]                          chain_pos;
  logic [     PosW-1:0]                          chain_after_key;
  logic [PosCountW-1:0]                          chain_skip;

  always_comb begin
    logic [WordCountW-1:0] word;
    logic [      Ends-1:0] pos_column;
    logic [      Ends-1:0] key_column;
    logic [      Ends-1:0] skip_column;
    logic [           4:0] place;
    logic [           1:0] side;
    logic [           2:0] lane;
    logic                  hit;
    for (int unsigned next = 0; next < Near; next++) begin
      word                 = WordCountW'(cmp_pos_q[PosW-1:3]) + WordCountW'(next);
      near_hit[next]       = slots_q[word[SlotW-1:0]].hit;
      near_after_key[next] = slots_q[word[SlotW-1:0]].after_key;
      near_known[next]     = (written_q > word);
      near_ready[next]     = compare_ready(written_q, word + 1'b1);
    end
    for (int unsigned count = 0; count < Ends; count++) begin
      place = {2'b0, cmp_pos_q[2:0]} + 5'(count);
      side  = place[4:3];
      word  = WordCountW'(cmp_pos_q[PosW-1:3]) + WordCountW'(side);
      hit   = 1'b0;
      lane  = '0;
      for (int candidate = WordBytes - 1; candidate >= 0; candidate--) begin
        if (near_hit[side][candidate] && (3'(candidate) >= place[2:0]) &&
            ({word, 3'(candidate)} <= PosCountW'(LastMatchStart))) begin
          hit  = 1'b1;
          lane = 3'(candidate);
        end
      end
      resume_known[count]     = near_known[side] &&
                                ({1'b0, cmp_pos_q} + PosCountW'(count) <= PosCountW'(LastMatchStart));
      resume_hit[count] = hit;
      resume_start[count] = hit && near_ready[side];
      resume_pos[count] = {word[WordW-1:0], lane};
      resume_after_key[count] = near_after_key[side][lane];
      resume_skip[count] = {word + 1'b1, 3'd0};
    end
    chain_known = |(end_lane & resume_known);
    chain_hit   = |(end_lane & resume_hit);
    chain_start = |(end_lane & resume_start) && !crowded_q;
    for (int bit_index = 0; bit_index < PosW; bit_index++) begin
      for (int count = 0; count < Ends; count++) begin
        pos_column[count] = resume_pos[count][bit_index];
        key_column[count] = resume_after_key[count][bit_index];
      end
      chain_pos[bit_index]       = |(end_lane & pos_column);
      chain_after_key[bit_index] = |(end_lane & key_column);
    end
    for (int bit_index = 0; bit_index < PosCountW; bit_index++) begin
      for (int count = 0; count < Ends; count++) begin
        skip_column[count] = resume_skip[count][bit_index];
      end
      chain_skip[bit_index] = |(end_lane & skip_column);
    end
  end

  // Next source read, one step ahead of the compare
  logic issue_ok;

  assign issue_ok = (issue_pos_q < PosCountW'(MatchEndLimit)) && compare_ready(
      written_q, WordCountW'(issue_pos_q[PosW-1:3])
  );

  always_comb begin
    read_o      = 1'b0;
    read_word_o = issue_src_q[PosW-1:3];
    if (seek_go && !page_done && found) begin
      read_o      = 1'b1;
      read_word_o = found_after_key[PosW-1:3];
    end else if (extend_go && cmp_valid_q && stop) begin
      read_o      = chain_known && chain_start;
      read_word_o = chain_after_key[PosW-1:3];
    end else if (extend_go && issue_ok) begin
      read_o = 1'b1;
    end
  end

  // Sequence out. A match still running after its first compare is at least 20 bytes
  // long, so its token is known then. Its head goes out at once and its length bytes
  // follow when it stops, so the encoder never waits for a long match to end before it
  // packs the literals in front of it.
  always_comb begin
    seq_valid_o  = 1'b0;
    seq_o.last   = 1'b0;
    seq_o.head   = first_q;
    seq_o.tail   = stop;
    seq_o.anchor = anchor_q;
    seq_o.start  = {1'b0, start_q};
    seq_o.source = source_q;
    seq_o.finish = finish;
    if (seek_go && page_done) begin
      seq_valid_o = 1'b1;
      seq_o.last  = 1'b1;
      seq_o.head  = 1'b1;
      seq_o.tail  = 1'b0;
      seq_o.start = PosCountW'(PageBytes);
    end else if (extend_go && cmp_valid_q && (stop || first_q)) begin
      seq_valid_o = 1'b1;
    end
  end

  // Every literal and at least three bytes per match reach the stream, so a page whose
  // count passes the output buffer is known to be incompressible before it is encoded
  always_comb begin
    logic [PosW-1:0] pending;
    pending = ((state_q == MatchExtend) ? start_q : cur_q[PosW-1:0]) - anchor_q;
    bound   = BoundW'(literals_q) + BoundW'(pending) + BoundW'(matches_q) + BoundW'({matches_q, 1'b0});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      literals_q <= '0;
      matches_q  <= '0;
      hopeless_q <= 1'b0;
    end else if (abort_i || start_i) begin
      literals_q <= '0;
      matches_q  <= '0;
      hopeless_q <= 1'b0;
    end else begin
      hopeless_q <= (state_q != MatchIdle) && (bound > BoundW'(StreamMaxBytes));
      if (extend_go && cmp_valid_q && stop) begin
        literals_q <= literals_q + PosCountW'(start_q - anchor_q);
        matches_q  <= matches_q + 1'b1;
      end
    end
  end

  assign hopeless_o = hopeless_q;

  // Retire point for the scanner
  always_comb begin
    if (state_q == MatchExtend) begin
      retire_o = cmp_valid_q ? {1'b0, cmp_pos_q[PosW-1:3]} : {1'b0, issue_pos_q[PosW-1:3]};
    end else begin
      retire_o = cur_q[PosCountW-1:3];
    end
  end

  assign lag = schedule_q - ScheduleW'(retire_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      schedule_q <= '0;
      crowded_q  <= 1'b0;
    end else if (abort_i || start_i) begin
      schedule_q <= '0;
      crowded_q  <= 1'b0;
    end else begin
      if (slot_write_i || (written_q == WordCountW'(PageWords) && schedule_q != '1)) begin
        schedule_q <= schedule_q + 1'b1;
      end
      crowded_q <= (lag >= ScheduleW'(LagLimit)) || (backlog_i >= SeqCountW'(BacklogLimit));
    end
  end

  // The scan stops with an early last record, because its remaining words feed no match
  // and the page can end before the scan would drain
  assign closed_o = close_run_q && seek_go;

  assign finish_cycle = DeadlineW'(schedule_q) +
                        DeadlineW'((PosCountW'(PageBytes) - PosCountW'(anchor_q)) >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_run_q <= 1'b0;
    end else if (abort_i || start_i) begin
      close_run_q <= 1'b0;
    end else begin
      close_run_q <= (state_q == MatchSeek) && page_full_i &&
                     (finish_cycle >= DeadlineW'(LastRecordSchedule));
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= MatchIdle;
      written_q    <= '0;
      cur_q        <= '0;
      anchor_q     <= '0;
      start_q      <= '0;
      source_q     <= '0;
      issue_pos_q  <= '0;
      issue_src_q  <= '0;
      cmp_valid_q  <= 1'b0;
      first_q      <= 1'b0;
      cmp_pos_q    <= '0;
      cmp_offset_q <= '0;
    end else if (abort_i) begin
      state_q     <= MatchIdle;
      cmp_valid_q <= 1'b0;
    end else if (start_i) begin
      state_q     <= MatchSeek;
      written_q   <= '0;
      cur_q       <= '0;
      anchor_q    <= '0;
      cmp_valid_q <= 1'b0;
    end else begin
      if (slot_write_i) written_q <= written_q + 1'b1;

      // Seek
      if (seek_go) begin
        if (page_done) begin
          state_q <= MatchIdle;
          cur_q   <= PosCountW'(PageBytes);
        end else if (found) begin
          state_q      <= MatchExtend;
          start_q      <= found_pos;
          source_q     <= found_after_key - PosW'(MinMatch);
          cmp_valid_q  <= 1'b1;
          first_q      <= 1'b1;
          cmp_pos_q    <= found_pos + PosW'(MinMatch);
          cmp_offset_q <= found_after_key[2:0];
          issue_pos_q  <= {1'b0, found_pos} + PosCountW'(MinMatch + Step);
          issue_src_q  <= found_after_key + PosW'(Step);
        end else begin
          cur_q <= next_found ? {head_next, 3'd0} : {head_next + 1'b1, 3'd0};
        end
      end

      // Extend, then chain into the next match or skip the rest of the end word
      if (extend_go) begin
        if (cmp_valid_q) first_q <= 1'b0;
        if (cmp_valid_q && stop) begin
          anchor_q <= finish;
          if (chain_known && chain_start) begin
            start_q      <= chain_pos;
            source_q     <= chain_after_key - PosW'(MinMatch);
            cmp_valid_q  <= 1'b1;
            first_q      <= 1'b1;
            cmp_pos_q    <= chain_pos + PosW'(MinMatch);
            cmp_offset_q <= chain_after_key[2:0];
            issue_pos_q  <= {1'b0, chain_pos} + PosCountW'(MinMatch + Step);
            issue_src_q  <= chain_after_key + PosW'(Step);
          end else begin
            state_q     <= MatchSeek;
            cmp_valid_q <= 1'b0;
            cur_q       <= (chain_known && !chain_hit) ? chain_skip : {1'b0, finish};
          end
        end else begin
          cmp_valid_q <= issue_ok;
          if (issue_ok) begin
            cmp_pos_q    <= issue_pos_q[PosW-1:0];
            cmp_offset_q <= issue_src_q[2:0];
            issue_pos_q  <= issue_pos_q + PosCountW'(Step);
            issue_src_q  <= issue_src_q + PosW'(Step);
          end
        end
      end
    end
  end

  // Window slots need no reset, the written count guards them
  always_ff @(posedge clk_i) begin
    if (slot_write_i) slots_q[slot_word_i[SlotW-1:0]] <= slot_i;
  end

  // Checks
  `MTC_ASSERT_INIT(window_covers_lag, LagLimit + LagOvershoot + ScanDepth < WindowSlots)
  `MTC_ASSERT(lag_bounded, state_q != MatchIdle |-> lag <= ScheduleW'(LagLimit + LagOvershoot),
              clk_i, rst_ni)
  `MTC_ASSERT(queue_has_room, state_q != MatchIdle |-> seq_ready_i, clk_i, rst_ni)
  `MTC_ASSERT(retire_behind_schedule, state_q != MatchIdle |-> ScheduleW'(retire_o) <= schedule_q,
              clk_i, rst_ni)
  `MTC_ASSERT(slot_in_order, slot_write_i |-> {1'b0, slot_word_i} == written_q, clk_i, rst_ni)
  `MTC_ASSERT(slot_not_live,
              slot_write_i |-> {1'b0, slot_word_i} < retire_o + WordCountW'(WindowSlots), clk_i,
              rst_ni)
  `MTC_ASSERT(source_before_start, state_q == MatchExtend |-> source_q < start_q, clk_i, rst_ni)
  `MTC_ASSERT(
      match_end_legal,
      seq_valid_o && seq_o.tail |-> seq_o.finish <= PosW'(MatchEndLimit) && seq_o.finish >= seq_o.start[PosW-1:0] + PosW'(MinMatch) && seq_o.start[PosW-1:0] <= PosW'(LastMatchStart),
      clk_i, rst_ni)
  `MTC_ASSERT(
      split_match_is_long,
      seq_valid_o && !seq_o.tail && !seq_o.last |-> seq_o.finish >= seq_o.start[PosW-1:0] + PosW'(MinMatch + Step),
      clk_i, rst_ni)
  `MTC_ASSERT(anchor_monotonic,
              seq_valid_o |-> seq_o.anchor <= seq_o.start[PosW-1:0] || seq_o.last, clk_i, rst_ni)
  `MTC_ASSERT(compare_slot_written, extend_go && cmp_valid_q |-> compare_ready(
                                    written_q, WordCountW'(cmp_pos_q[PosW-1:3])), clk_i, rst_ni)
  `MTC_ASSERT(
      chain_after_finish,
      extend_go && cmp_valid_q && stop && chain_known && chain_start |-> chain_pos >= finish,
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // A head record without its tail is followed by that tail and nothing else
  logic split_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_open_q <= 1'b0;
    end else if (abort_i || start_i) begin
      split_open_q <= 1'b0;
    end else if (seq_valid_o && seq_ready_i) begin
      split_open_q <= seq_o.head && !seq_o.tail && !seq_o.last;
    end
  end

  `MTC_ASSERT(tail_follows_head, seq_valid_o |-> (seq_o.head == !split_open_q), clk_i, rst_ni)
`endif
endmodule
