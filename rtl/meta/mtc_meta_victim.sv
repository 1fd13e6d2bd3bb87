// Victim buffer and the near write path. A dirty victim waits in a slot, one
// slot per page, until its write-back has an OKAY B. A newer victim of the
// same page overwrites the slot data and is sent again once the write in
// flight answers, so the newest copy always lands last. A write-back that
// fails is resent with the newest data, and after four failures its table
// block joins the failed range list. The table initialization writes go out
// through the same AW register and W queue.
module mtc_meta_victim
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned VictimSlots = mtc_meta_pkg::VictimSlots,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    // lookup by the stage 1 operation
    input  logic         [PageW-1:0] page_i,
    output logic                     match_o,
    output meta_fields_t             match_fields_o,
    output logic                     full_o,
    output logic                     empty_o,

    // victims from stage 1
    input logic                     push_i,
    input logic         [PageW-1:0] push_page_i,
    input meta_fields_t             push_fields_i,

    // events
    output logic               slot_free_o,
    output logic               done_valid_o,
    output logic [SetBits-1:0] done_set_o,

    // flush completion
    input  logic flush_mark_i,
    output logic flush_pending_o,

    // table initialization
    input  logic init_start_i,
    output logic init_busy_o,
    output logic init_failed_o,

    // failed ranges
    output logic [BlockW-1:0] range_block_o,
    input  logic              range_hit_i,
    output logic              range_insert_o,
    output logic [BlockW-1:0] range_insert_block_o,
    input  logic              range_insert_new_i,

    // near writes
    output logic     aw_valid_o,
    output near_ax_t aw_o,
    input  logic     aw_ready_i,
    output logic     w_valid_o,
    output near_w_t  w_o,
    input  logic     w_ready_i,
    input  logic     b_valid_i,
    input  near_b_t  b_i,

    output err_report_t err_o
);
  `include "mtc_assert.svh"

  localparam int unsigned VictimW = $clog2(VictimSlots);
  localparam int unsigned AttemptW = $clog2(WbAttempts + 1);
  localparam int unsigned BeatCountW = LineW + 1;

  typedef struct packed {
    logic                  init;
    logic [BeatCountW-1:0] beats;
    meta_entry_t           entry;
    logic [1:0]            offset;
    logic [3:0]            first_entries;
    logic [3:0]            last_entries;
  } wdesc_t;

  // Slots
  logic         [VictimSlots-1:0]               valid_q;
  logic         [VictimSlots-1:0][   PageW-1:0] page_q;
  meta_fields_t [VictimSlots-1:0]               fields_q;
  logic         [VictimSlots-1:0]               pending_q;
  logic         [VictimSlots-1:0]               flight_q;
  logic         [VictimSlots-1:0]               again_q;
  logic         [VictimSlots-1:0]               flush_q;
  logic         [VictimSlots-1:0][AttemptW-1:0] failures_q;

  // Lookups
  logic         [    VictimW-1:0]               match_slot;
  logic                                         push_match;
  logic         [    VictimW-1:0]               push_slot;
  logic         [    VictimW-1:0]               free_slot;
  logic                                         send_valid;
  logic         [    VictimW-1:0]               send_slot;

  always_comb begin
    match_o    = 1'b0;
    match_slot = '0;
    push_match = 1'b0;
    push_slot  = '0;
    full_o     = 1'b1;
    free_slot  = '0;
    send_valid = 1'b0;
    send_slot  = '0;
    for (int slot = VictimSlots - 1; slot >= 0; slot--) begin
      if (valid_q[slot] && page_q[slot] == page_i) begin
        match_o    = 1'b1;
        match_slot = VictimW'(slot);
      end
      if (valid_q[slot] && page_q[slot] == push_page_i) begin
        push_match = 1'b1;
        push_slot  = VictimW'(slot);
      end
      if (!valid_q[slot]) begin
        full_o    = 1'b0;
        free_slot = VictimW'(slot);
      end
      if (valid_q[slot] && pending_q[slot] && !flight_q[slot]) begin
        send_valid = 1'b1;
        send_slot  = VictimW'(slot);
      end
    end
  end

  assign match_fields_o  = fields_q[match_slot];
  assign empty_o         = (valid_q == '0);
  assign flush_pending_o = (flush_q != '0);

  // Address stage
  logic                        aw_valid_q;
  near_ax_t                    aw_q;
  logic                        aw_free;
  logic        [NearAddrW-1:0] send_addr;
  logic                        send_load;
  logic                        send_drop;
  logic                        init_load;
  wdesc_t                      send_desc;
  wdesc_t                      init_desc;
  logic                        wq_full;
  logic                        wq_empty;
  wdesc_t                      wq_head;
  logic                        wq_pop;
  logic        [          2:0] wq_count;

  meta_entry_t                 send_entry;

  mtc_secded_enc u_enc (
      .fields_i(fields_q[send_slot]),
      .entry_o (send_entry)
  );

  assign aw_free = !aw_valid_q || aw_ready_i;
  assign send_addr = entry_addr(cfg_i.table_base, page_q[send_slot]);
  assign range_block_o = entry_block(send_addr);
  assign send_drop = send_valid && range_hit_i;
  assign send_load = send_valid && !range_hit_i && aw_free && !wq_full;

  assign send_desc = '{
          init: 1'b0,
          beats: BeatCountW'(1),
          entry: send_entry,
          offset: send_addr[5:4],
          first_entries: '0,
          last_entries: '0
      };

  // Table initialization. The table base is only 16-byte aligned, so the first
  // and last lines can both be partial, and the line count depends on the base.
  localparam int unsigned InitLeftW = PageCountW - 1;

  logic                            init_active_q;
  logic                            init_head_q;
  logic [           InitLeftW-1:0] init_left_q;
  logic [           NearAddrW-1:0] init_addr_q;
  logic [$clog2(InitBursts+1)-1:0] init_flight_q;
  logic                            init_failed_q;
  logic [          BeatCountW-1:0] init_room;
  logic [          BeatCountW-1:0] init_beats;
  logic                            init_final;
  logic [                     1:0] init_first_slot;
  logic [                     1:0] init_last_slot;
  logic [            PageCountW:0] init_entry_span;
  logic                            init_block_full;
  logic                            init_b;
  logic                            init_b_error;
  logic [              BlockW-1:0] init_b_block;

  assign init_first_slot = cfg_i.table_base[5:4];
  assign init_last_slot = init_first_slot + cfg_i.page_count[1:0] - 2'd1;
  assign init_entry_span = (PageCountW + 1)'(cfg_i.page_count) + (PageCountW + 1)'(init_first_slot);

  assign init_room = BeatCountW'(LinesPerPage) - BeatCountW'(init_addr_q[11:6]);
  assign init_final = (init_left_q <= InitLeftW'(init_room));
  assign init_beats = init_final ? BeatCountW'(init_left_q) : init_room;
  assign init_load  = init_active_q && (init_left_q != '0) && !send_valid && aw_free && !wq_full
      && (32'(init_flight_q) < InitBursts) && !init_block_full;

  assign init_desc = '{
          init: 1'b1,
          beats: init_beats,
          entry: '0,
          offset: '0,
          first_entries: init_head_q ? 4'hf << init_first_slot : 4'hf,
          last_entries: init_final ? 4'hf >> (2'd3 - init_last_slot) : 4'hf
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else if (send_load) begin
      aw_valid_q <= 1'b1;
      aw_q.id    <= NearIdW'({NearKindWb, (NearTagW - 2)'(send_slot)});
      aw_q.addr  <= {send_addr[NearAddrW-1:6], 6'd0};
      aw_q.len   <= '0;
      aw_q.size  <= SizeLine;
      aw_q.burst <= BurstIncr;
    end else if (init_load) begin
      aw_valid_q <= 1'b1;
      aw_q.id    <= NearIdW'({NearKindInit, 4'd0});
      aw_q.addr  <= init_addr_q;
      aw_q.len   <= 8'(init_beats - 1'b1);
      aw_q.size  <= SizeLine;
      aw_q.burst <= BurstIncr;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // Init bursts answer in order on their single ID, so a FIFO of their table
  // blocks names the block of each B.
  mtc_fifo #(
      .Width(BlockW),
      .Depth(InitBursts)
  ) u_init_blocks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (init_load),
      .data_i (entry_block(init_addr_q)),
      .full_o (init_block_full),
      .pop_i  (init_b),
      .data_o (init_b_block),
      .empty_o(),
      .count_o()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b0;
      init_head_q   <= 1'b0;
      init_left_q   <= '0;
      init_addr_q   <= '0;
      init_flight_q <= '0;
      init_failed_q <= 1'b0;
    end else begin
      if (init_start_i) begin
        init_active_q <= 1'b1;
        init_head_q <= 1'b1;
        init_left_q   <= (cfg_i.page_count == '0) ? '0 : InitLeftW'((init_entry_span + (PageCountW + 1)'(3)) >> 2);
        init_addr_q <= {cfg_i.table_base[NearAddrW-1:6], 6'd0};
        init_failed_q <= 1'b0;
      end else begin
        if (init_load) begin
          init_head_q <= 1'b0;
          init_left_q <= init_left_q - InitLeftW'(init_beats);
          init_addr_q <= init_addr_q + NearAddrW'({init_beats, 6'd0});
        end
        if (init_active_q && init_left_q == '0 && init_flight_q == '0) begin
          init_active_q <= 1'b0;
        end
        if (init_b_error) init_failed_q <= 1'b1;
      end
      init_flight_q <= init_flight_q + $bits(
          init_flight_q
      )'(init_load) - $bits(
          init_flight_q
      )'(init_b);
    end
  end

  assign init_busy_o   = init_active_q || init_start_i;
  assign init_failed_o = init_failed_q;

  // W queue
  mtc_fifo #(
      .Width($bits(wdesc_t)),
      .Depth(4)
  ) u_wq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (send_load || init_load),
      .data_i (send_load ? send_desc : init_desc),
      .full_o (wq_full),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .count_o(wq_count)
  );

  // W beats are offered from the cycle their AW is loaded, because the near
  // memory may wait for WVALID before it raises AWREADY. The beats of the AW
  // presented can then be taken before, with or after it.
  logic [BeatCountW-1:0] w_beat_q;
  logic                  w_last;

  assign w_valid_o = !wq_empty;
  assign w_last    = (w_beat_q == wq_head.beats - 1'b1);
  assign wq_pop    = w_valid_o && w_ready_i && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_beat_q <= '0;
    else if (w_valid_o && w_ready_i) w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
  end

  always_comb begin
    w_o      = '0;
    w_o.last = w_last;
    if (wq_head.init) begin
      for (int entry = 0; entry < 4; entry++) begin
        if ((w_beat_q != '0 || wq_head.first_entries[entry])
            && (!w_last || wq_head.last_entries[entry])) begin
          w_o.strb[entry*EntryBytes+:EntryBytes] = '1;
        end
      end
    end else begin
      w_o.data[{wq_head.offset, 7'd0}+:EntryW]     = wq_head.entry;
      w_o.strb[{wq_head.offset, 4'd0}+:EntryBytes] = '1;
    end
  end


  // Write responses
  logic               b_wb;
  logic [VictimW-1:0] b_slot;
  logic               b_error;
  logic               b_final;

  assign b_wb         = b_valid_i && (b_i.id[NearTagW-1:NearTagW-2] == NearKindWb);
  assign b_slot       = b_i.id[VictimW-1:0];
  assign b_error      = (b_i.resp == RespSlverr) || (b_i.resp == RespDecerr);
  assign b_final      = b_wb && b_error && (failures_q[b_slot] == AttemptW'(WbAttempts - 1));
  assign init_b       = b_valid_i && (b_i.id[NearTagW-1:NearTagW-2] == NearKindInit);
  assign init_b_error = init_b && b_error;

  // Range inserts are registered, so a failed block is covered two cycles
  // after its final B. That is still in time for a fill of a page just
  // dropped from its slot, because a fill checks the ranges when it issues
  // its read, which is later still.
  logic              insert_q;
  logic [BlockW-1:0] insert_block_q;
  logic [ PageW-1:0] insert_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= 1'b0;
    end else begin
      insert_q <= b_final || init_b_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_final || init_b_error) begin
      insert_block_q <= b_final ? entry_block(
          entry_addr(cfg_i.table_base, page_q[b_slot])
      ) : init_b_block;
      insert_page_q <= b_final ? page_q[b_slot] : '0;
    end
  end

  assign range_insert_o       = insert_q;
  assign range_insert_block_o = insert_block_q;

  assign done_valid_o         = b_wb && !b_error && !again_q[b_slot];
  assign done_set_o           = page_q[b_slot][SetBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid       <= insert_q && range_insert_new_i;
      err_o.code        <= ErrMetaWbSlverr;
      err_o.page        <= insert_page_q;
      err_o.syndrome    <= '0;
      err_o.quarantined <= 1'b1;
    end
  end

  // Slot state
  logic [VictimSlots-1:0] freed;

  always_comb begin
    freed = '0;
    if (b_wb && !b_error && !again_q[b_slot]) freed[b_slot] = 1'b1;
    if (b_final) freed[b_slot] = 1'b1;
    if (send_drop) freed[send_slot] = 1'b1;
    if (push_i && push_match) freed[push_slot] = 1'b0;
  end

  assign slot_free_o = (freed != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      page_q     <= '0;
      fields_q   <= '0;
      pending_q  <= '0;
      flight_q   <= '0;
      again_q    <= '0;
      flush_q    <= '0;
      failures_q <= '0;
    end else begin
      if (send_load) begin
        pending_q[send_slot] <= 1'b0;
        flight_q[send_slot]  <= 1'b1;
      end

      if (b_wb) begin
        flight_q[b_slot] <= 1'b0;
        again_q[b_slot]  <= 1'b0;
        if (b_error) begin
          pending_q[b_slot]  <= 1'b1;
          failures_q[b_slot] <= failures_q[b_slot] + 1'b1;
        end else if (again_q[b_slot]) begin
          pending_q[b_slot] <= 1'b1;
        end
      end

      for (int slot = 0; slot < VictimSlots; slot++) begin
        if (freed[slot]) begin
          valid_q[slot] <= 1'b0;
          flush_q[slot] <= 1'b0;
        end
      end

      if (flush_mark_i) flush_q <= valid_q & ~freed;

      // A victim of a page already held replaces the held data
      if (push_i) begin
        if (push_match) begin
          fields_q[push_slot] <= push_fields_i;
          if (flight_q[push_slot] && !(b_wb && b_slot == push_slot)) begin
            again_q[push_slot] <= 1'b1;
          end else begin
            pending_q[push_slot] <= 1'b1;
          end
        end else begin
          valid_q[free_slot]    <= 1'b1;
          page_q[free_slot]     <= push_page_i;
          fields_q[free_slot]   <= push_fields_i;
          pending_q[free_slot]  <= 1'b1;
          flight_q[free_slot]   <= 1'b0;
          again_q[free_slot]    <= 1'b0;
          flush_q[free_slot]    <= 1'b0;
          failures_q[free_slot] <= '0;
        end
      end
    end
  end

  // Invariants
  for (genvar first = 0; first < VictimSlots; first++) begin : g_unique
    for (genvar second = first + 1; second < VictimSlots; second++) begin : g_pair
      `MTC_ASSERT(OneWriteBackPerEntry,
                  !(valid_q[first] && valid_q[second] && page_q[first] == page_q[second]), clk_i,
                  rst_ni)
    end
  end

  `MTC_ASSERT(PushHasRoom, !(push_i && !push_match && full_o), clk_i, rst_ni)
  `MTC_ASSERT(BForFlight, !(b_wb && !flight_q[b_slot]), clk_i, rst_ni)
  `MTC_ASSERT(InitBExpected, !(init_b && init_flight_q == '0), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(AwStable, aw_valid_o, aw_ready_i, aw_o, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(WStable, w_valid_o, w_ready_i, w_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // AWs accepted whose last W beat is still to go. The count is -1 while the
  // AW presented has already had its last beat taken.
  int open_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_writes_q <= 0;
    else open_writes_q <= open_writes_q + int'(aw_valid_q && aw_ready_i) - int'(wq_pop);
  end

  // W queue in AW order
  logic head_presented;

  assign head_presented = aw_valid_q && open_writes_q == 0;

  `MTC_ASSERT(WQueueHoldsOpenWrites, int'(wq_count) == open_writes_q + int'(aw_valid_q), clk_i,
              rst_ni)
  `MTC_ASSERT(WHeadBeatsMatchAw, head_presented |-> int'(wq_head.beats) == int'(aw_q.len) + 1,
              clk_i, rst_ni)
  `MTC_ASSERT(WHeadKindMatchesAw,
              head_presented |-> wq_head.init == (aw_q.id[NearTagW-1-:2] == NearKindInit), clk_i,
              rst_ni)
  `MTC_ASSERT(WOfferedWithAw, aw_valid_o && open_writes_q >= 0 |-> w_valid_o, clk_i, rst_ni)
`endif
endmodule
