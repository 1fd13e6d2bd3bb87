// Prefetch refill. A class with room for a refill reads the ring line at its
// ring head and hands the entries out one a cycle. A class whose ring is empty
// takes fresh slots from its bump pointer instead, one at a time, until its
// prefetch reaches the bump depth. Every entry still has its bitmap check
// ahead of it.
module mtc_alloc_refill
  import mtc_pkg::*;
#(
    parameter int unsigned LineAddrW = NearAddrW - 6,
    parameter int unsigned CountW = SectorCountW,
    parameter int unsigned LevelW = 7,
    parameter int unsigned PrefetchDepth = mtc_pkg::PrefetchDepth,
    parameter int unsigned RingLineEntries = 16,
    parameter int unsigned FrameBumpDepth = 8,
    parameter int unsigned SlotBumpDepth = 4,
    localparam int unsigned EntryCountW = $clog2(RingLineEntries + 1),
    // A refill, from the ring or the bump pointer, fills at most half the
    // prefetch. At the full depth this is a whole ring line.
    localparam int unsigned RefillEntries = (PrefetchDepth / 2 < RingLineEntries)
                                          ? PrefetchDepth / 2 : RingLineEntries,
    localparam int unsigned RefillW = $clog2(RefillEntries),
    localparam int unsigned FrameBump = (PrefetchDepth / 2 < FrameBumpDepth)
                                      ? PrefetchDepth / 2 : FrameBumpDepth,
    localparam int unsigned SlotBump = (PrefetchDepth / 2 < SlotBumpDepth)
                                     ? PrefetchDepth / 2 : SlotBumpDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic allow_i,

    input logic [NumClasses-1:0][   CountW-1:0] slots_i,
    input logic [NumClasses-1:0][LineAddrW-1:0] ring_line_i,
    input logic [NumClasses-1:0][   CountW-1:0] head_i,
    input logic [NumClasses-1:0][   CountW-1:0] ring_count_i,
    input logic [NumClasses-1:0][   CountW-1:0] bump_i,
    input logic [NumClasses-1:0][   LevelW-1:0] level_i,
    input logic [NumClasses-1:0]                busy_i,

    // entries taken off the ring
    output logic                   take_o,
    output logic [EntryCountW-1:0] take_count_o,
    output logic [     CountW-1:0] head_next_o,

    // the ring line read
    output logic                 ar_valid_o,
    output logic [LineAddrW-1:0] ar_line_o,
    input  logic                 ar_take_i,
    input  logic                 r_valid_i,
    input  logic [NearDataW-1:0] r_data_i,
    input  logic                 r_error_i,

    // entries towards the bitmap check
    output logic               entry_valid_o,
    input  logic               entry_ready_i,
    output logic [ ClassW-1:0] entry_class_o,
    output logic [SectorW-1:0] entry_index_o,
    output logic               entry_high_o,
    output logic               entry_bump_o,

    output logic                   active_o,
    output logic [     ClassW-1:0] class_o,
    output logic [EntryCountW-1:0] reserved_o,
    output logic [EntryCountW-1:0] held_o
);
  `include "mtc_assert.svh"

  typedef enum logic [2:0] {
    RefillIdle,
    RefillSize,
    RefillRead,
    RefillWait,
    RefillDrain
  } refill_state_e;

  refill_state_e                   state_q;
  logic          [     ClassW-1:0] class_q;
  logic          [EntryCountW-1:0] remaining_q;
  logic          [            3:0] slot_q;
  logic          [  LineAddrW-1:0] line_q;
  logic          [  NearDataW-1:0] data_q;

  // Ring pick: the lowest class with ring entries and room for a refill. We
  // leave one more place than a refill needs, because a free can reserve a
  // place in the cycle the pick is made.
  logic                            pick;
  logic          [     ClassW-1:0] pick_class;

  always_comb begin
    pick       = 1'b0;
    pick_class = '0;
    for (int unsigned size_class = NumClasses; size_class > 0; size_class--) begin
      if (ring_count_i[size_class-1] != '0
          && level_i[size_class-1] < LevelW'(PrefetchDepth - RefillEntries)) begin
        pick       = 1'b1;
        pick_class = ClassW'(size_class - 1);
      end
    end
  end

  // Bump pick: the lowest class with an empty ring, unused slots and a short
  // prefetch. A class whose ring line is still being handed out waits, so its
  // ring entries go first. Bump refills are kept shallow, because every one
  // is a bitmap access that competes with host traffic on the near port.
  logic              bump_pick;
  logic [ClassW-1:0] bump_class;

  always_comb begin
    bump_pick  = 1'b0;
    bump_class = '0;
    for (int unsigned size_class = NumClasses; size_class > 0; size_class--) begin
      logic [LevelW-1:0] depth;
      depth = (size_class == 1) ? LevelW'(FrameBump) : LevelW'(SlotBump);
      if (bump_i[size_class-1] < slots_i[size_class-1] && ring_count_i[size_class-1] == '0
          && level_i[size_class-1] < depth && !busy_i[size_class-1]
          && !(state_q != RefillIdle && class_q == ClassW'(size_class - 1))) begin
        bump_pick  = 1'b1;
        bump_class = ClassW'(size_class - 1);
      end
    end
  end

  // Entries up to the end of the refill block, the end of the ring or the
  // last entry. A block is a ring line at the full depth and an aligned part
  // of one below it. The three candidate heads are formed in parallel with
  // the compares, so the path holds one subtract and one compare rather than
  // a subtract, an add and a compare in a row.
  logic [     CountW-1:0] head;
  logic [     CountW-1:0] to_wrap;
  logic [     CountW-1:0] ring_count;
  logic [EntryCountW-1:0] line_rest;
  logic [     CountW-1:0] line_end;
  logic [     CountW-1:0] ring_end;
  logic                   wrap_first;
  logic                   count_first;
  logic [EntryCountW-1:0] size;

  assign head        = head_i[class_q];
  assign to_wrap     = slots_i[class_q] - head;
  assign ring_count  = ring_count_i[class_q];
  assign line_rest   = EntryCountW'(RefillEntries) - EntryCountW'(head[RefillW-1:0]);
  assign line_end    = {head[CountW-1:RefillW] + 1'b1, RefillW'(0)};
  assign ring_end    = head + ring_count;
  assign wrap_first  = to_wrap < CountW'(line_rest) || to_wrap == CountW'(line_rest);
  assign count_first = ring_count < CountW'(line_rest) && ring_count < to_wrap;

  always_comb begin
    if (count_first) begin
      size        = EntryCountW'(ring_count);
      head_next_o = ring_end;
    end else if (wrap_first) begin
      size        = EntryCountW'(to_wrap);
      head_next_o = '0;
    end else begin
      size        = line_rest;
      head_next_o = line_end;
    end
  end

  assign take_o       = state_q == RefillSize;
  assign take_count_o = size;

  // Entry port: ring entries first, then the bump pointer
  logic [31:0] word;
  logic        ring_entry;
  logic        ring_take;

  assign word          = data_q[{slot_q, 5'd0}+:32];
  assign ring_entry    = state_q == RefillDrain && remaining_q != '0 && !busy_i[class_q];
  assign ring_take     = ring_entry && entry_ready_i;

  assign entry_valid_o = ring_entry || (bump_pick && allow_i);
  assign entry_class_o = ring_entry ? class_q : bump_class;
  assign entry_index_o = ring_entry ? word[SectorW-1:0] : SectorW'(bump_i[bump_class]);
  assign entry_high_o  = ring_entry && |word[31:SectorW];
  assign entry_bump_o  = !ring_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RefillIdle;
      class_q     <= '0;
      remaining_q <= '0;
      slot_q      <= '0;
      line_q      <= '0;
    end else begin
      case (state_q)
        RefillIdle: begin
          if (pick && allow_i) begin
            state_q <= RefillSize;
            class_q <= pick_class;
          end
        end
        RefillSize: begin
          state_q     <= RefillRead;
          remaining_q <= size;
          slot_q      <= head[3:0];
          line_q      <= ring_line_i[class_q] + LineAddrW'(head[CountW-1:4]);
        end
        RefillRead: begin
          if (ar_take_i) state_q <= RefillWait;
        end
        RefillWait: begin
          if (r_valid_i) begin
            if (r_error_i) begin
              state_q     <= RefillIdle;
              remaining_q <= '0;
            end else begin
              state_q <= RefillDrain;
            end
          end
        end
        RefillDrain: begin
          if (ring_take) begin
            slot_q      <= slot_q + 1'b1;
            remaining_q <= remaining_q - 1'b1;
          end
          if (remaining_q == '0 || (remaining_q == EntryCountW'(1'b1) && ring_take)) begin
            state_q <= RefillIdle;
          end
        end
        default: state_q <= RefillIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && !r_error_i) data_q <= r_data_i;
  end

  assign ar_valid_o = state_q == RefillRead;
  assign ar_line_o  = line_q;
  assign active_o   = state_q != RefillIdle;
  assign class_o    = class_q;

  // The ring count still holds the entries during the size cycle
  assign reserved_o = (state_q == RefillSize) ? size : remaining_q;
  assign held_o     = (state_q == RefillSize) ? '0 : remaining_q;

  `MTC_ASSERT(ResponseExpected, r_valid_i |-> state_q == RefillWait, clk_i, rst_ni)
  `MTC_ASSERT(TakeWithinRing, take_o |-> CountW'(size) <= ring_count && size != '0, clk_i, rst_ni)
  `MTC_ASSERT(BumpWithinSlots,
              entry_valid_o && entry_bump_o |-> bump_i[entry_class_o] < slots_i[entry_class_o],
              clk_i, rst_ni)

  // A bump pick never takes the class being refilled. The parent relies on
  // this when it leaves the reservation out of level_i.
  `MTC_ASSERT(BumpSkipsRefillClass,
              entry_valid_o && entry_bump_o && active_o |-> entry_class_o != class_q, clk_i, rst_ni)
endmodule
