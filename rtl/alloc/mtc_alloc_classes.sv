// Ring, bump and in-flight counts of every class. The request flags and the
// free-frame figure are registered here from the next state, so the request
// path and the frame supply see flops only.
module mtc_alloc_classes
  import mtc_pkg::*;
#(
    parameter int unsigned CountW         = SectorCountW,
    parameter int unsigned TransitW       = 4,
    parameter int unsigned InboundW       = 3,
    parameter int unsigned PrefetchCountW = 6,
    parameter int unsigned EntryCountW    = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumClasses-1:0][CountW-1:0] slots_i,

    // ring head and tail
    input logic                   refill_take_i,
    input logic [     ClassW-1:0] refill_class_i,
    input logic [EntryCountW-1:0] refill_take_count_i,
    input logic [     CountW-1:0] refill_head_next_i,
    input logic                   refill_active_i,
    input logic [EntryCountW-1:0] refill_held_i,
    input logic                   spill_push_i,
    input logic                   spill_pop_i,
    input logic [     ClassW-1:0] spill_class_i,
    input logic                   ring_b_valid_i,
    input logic [     ClassW-1:0] ring_b_class_i,

    // checks on their way into the prefetch
    input logic              entry_take_i,
    input logic [ClassW-1:0] entry_class_i,
    input logic              entry_bump_i,
    input logic              keep_take_i,
    input logic [ClassW-1:0] keep_class_i,
    input logic              retire_take_i,
    input logic              retire_alloc_i,
    input logic              retire_keep_i,
    input logic [ClassW-1:0] retire_class_i,

    input logic [NumClasses-1:0][PrefetchCountW-1:0] prefetch_count_i,
    input logic [NumClasses-1:0][PrefetchCountW-1:0] prefetch_count_next_i,

    input logic                 restore_clear_i,
    input logic                 restore_load_i,
    input logic                 restore_half_i,
    input logic [NearDataW-1:0] restore_data_i,

    output logic [NumClasses-1:0][  CountW-1:0] head_o,
    output logic [NumClasses-1:0][  CountW-1:0] tail_o,
    output logic [NumClasses-1:0][  CountW-1:0] ring_count_o,
    output logic [NumClasses-1:0][  CountW-1:0] bump_o,
    output logic [NumClasses-1:0][TransitW-1:0] transit_o,
    output logic [NumClasses-1:0][InboundW-1:0] refill_inbound_o,
    output logic [NumClasses-1:0][InboundW-1:0] free_inbound_o,
    output logic [NumClasses-1:0]               stock_o,
    output logic [NumClasses-1:0]               waiting_o,

    output logic                   frame_avail_o,
    output logic [FrameCountW-1:0] free_frames_o
);
  `include "mtc_assert.svh"

  logic [NumClasses-1:0][  CountW-1:0] head_q;
  logic [NumClasses-1:0][  CountW-1:0] tail_q;
  logic [NumClasses-1:0][  CountW-1:0] ring_count_q;
  logic [NumClasses-1:0][  CountW-1:0] bump_q;
  logic [NumClasses-1:0][TransitW-1:0] transit_q;
  logic [NumClasses-1:0][InboundW-1:0] refill_inbound_q;
  logic [NumClasses-1:0][InboundW-1:0] free_inbound_q;
  logic [NumClasses-1:0]               stock_q;
  logic [NumClasses-1:0]               waiting_q;

  assign head_o           = head_q;
  assign tail_o           = tail_q;
  assign ring_count_o     = ring_count_q;
  assign bump_o           = bump_q;
  assign transit_o        = transit_q;
  assign refill_inbound_o = refill_inbound_q;
  assign free_inbound_o   = free_inbound_q;
  assign stock_o          = stock_q;
  assign waiting_o        = waiting_q;

  // Next state
  logic [NumClasses-1:0][  CountW-1:0] ring_count_next;
  logic [NumClasses-1:0][  CountW-1:0] tail_next;
  logic [NumClasses-1:0][TransitW-1:0] transit_next;
  logic [NumClasses-1:0][InboundW-1:0] refill_inbound_next;
  logic [NumClasses-1:0][InboundW-1:0] free_inbound_next;
  logic [NumClasses-1:0]               bump_step;
  logic [NumClasses-1:0]               bump_room_next;
  logic [NumClasses-1:0][  CountW-1:0] slots_last_q;

  always_comb begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      ring_count_next[size_class] = ring_count_q[size_class];
      if (refill_take_i && refill_class_i == ClassW'(size_class)) begin
        ring_count_next[size_class] = ring_count_next[size_class] - CountW'(refill_take_count_i);
      end
      if (ring_b_valid_i && ring_b_class_i == ClassW'(size_class)) begin
        ring_count_next[size_class] = ring_count_next[size_class] + 1'b1;
      end
      tail_next[size_class] = tail_q[size_class] + 1'b1;
      if (tail_next[size_class] == slots_i[size_class]) tail_next[size_class] = '0;

      transit_next[size_class] = transit_q[size_class]
        + TransitW'(spill_push_i && retire_class_i == ClassW'(size_class))
        - TransitW'(ring_b_valid_i && ring_b_class_i == ClassW'(size_class));
      refill_inbound_next[size_class] = refill_inbound_q[size_class]
        + InboundW'(entry_take_i && entry_class_i == ClassW'(size_class))
        - InboundW'(retire_take_i && retire_alloc_i && retire_class_i == ClassW'(size_class));
      free_inbound_next[size_class] = free_inbound_q[size_class]
        + InboundW'(keep_take_i && keep_class_i == ClassW'(size_class))
        - InboundW'(retire_take_i && retire_keep_i && retire_class_i == ClassW'(size_class));
      if (restore_clear_i) transit_next[size_class] = '0;

      // The bump pointer moves by one at most, so room after the step is
      // room now unless the pointer sits on the last slot
      bump_step[size_class] = entry_take_i && entry_bump_i && entry_class_i == ClassW'(size_class);
      bump_room_next[size_class] = bump_q[size_class] < slots_i[size_class]
                                 && !(bump_step[size_class] && bump_q[size_class] == slots_last_q[size_class]);
    end
  end

  // Class flags for the next request. A restore loads the ring count and the
  // bump pointer without them, so the flags are right again one cycle later,
  // which is before the command ends and requests are taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_last_q <= '0;
      stock_q      <= '0;
      waiting_q    <= '0;
    end else begin
      for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
        slots_last_q[size_class] <= slots_i[size_class] - 1'b1;
        stock_q[size_class] <= prefetch_count_next_i[size_class] != '0;
        waiting_q[size_class]    <= ring_count_next[size_class] != '0
                                 || transit_next[size_class] != '0
                                 || bump_room_next[size_class]
                                 || refill_inbound_next[size_class] != '0
                                 || free_inbound_next[size_class] != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q           <= '0;
      tail_q           <= '0;
      ring_count_q     <= '0;
      bump_q           <= '0;
      transit_q        <= '0;
      refill_inbound_q <= '0;
      free_inbound_q   <= '0;
    end else begin
      ring_count_q     <= ring_count_next;
      transit_q        <= transit_next;
      refill_inbound_q <= refill_inbound_next;
      free_inbound_q   <= free_inbound_next;
      for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
        if (refill_take_i && refill_class_i == ClassW'(size_class)) begin
          head_q[size_class] <= refill_head_next_i;
        end
        if (spill_pop_i && spill_class_i == ClassW'(size_class)) begin
          tail_q[size_class] <= tail_next[size_class];
        end
        if (bump_step[size_class]) begin
          bump_q[size_class] <= bump_q[size_class] + 1'b1;
        end

        // restore
        if (restore_load_i && (size_class / 4) == 32'(restore_half_i)) begin
          head_q[size_class]       <= CountW'(restore_data_i[128*(size_class%4)+:32]);
          tail_q[size_class]       <= CountW'(restore_data_i[128*(size_class%4)+32+:32]);
          ring_count_q[size_class] <= CountW'(restore_data_i[128*(size_class%4)+64+:32]);
          bump_q[size_class]       <= CountW'(restore_data_i[128*(size_class%4)+96+:32]);
        end
      end
    end
  end

  // The free-frame sum has two wide terms (the ring count and the unused
  // frames) and four narrow ones. The narrow ones are added first, in
  // parallel with the subtract, and the three results meet in one carry-save
  // step ahead of the last adder.
  localparam int unsigned NarrowW = 8;

  logic [FrameCountW-1:0] frames_unused;
  logic [    NarrowW-1:0] frames_refilling;
  logic [    NarrowW-1:0] narrow_sum;
  logic [FrameCountW-1:0] frames_narrow;
  logic [FrameCountW-1:0] frames_sum;
  logic [FrameCountW-1:0] frames_carry;
  logic                   refilling_frames;

  assign refilling_frames = refill_active_i && refill_class_i == '0;
  assign frames_unused = (bump_q[0] < slots_i[0]) ? FrameCountW'(slots_i[0] - bump_q[0]) : '0;
  assign frames_refilling = NarrowW'(refill_inbound_q[0])
                          + (refilling_frames ? NarrowW'(refill_held_i) : '0);
  assign narrow_sum = NarrowW'(prefetch_count_i[0]) + frames_refilling + NarrowW'(transit_q[0]);
  assign frames_narrow = FrameCountW'(narrow_sum);
  assign frames_sum = frames_narrow ^ FrameCountW'(ring_count_q[0]) ^ frames_unused;
  assign frames_carry     = ((frames_narrow & FrameCountW'(ring_count_q[0]))
                             | (frames_narrow & frames_unused)
                             | (FrameCountW'(ring_count_q[0]) & frames_unused)) << 1;

  assign frame_avail_o = prefetch_count_i[0] != '0 || bump_q[0] < slots_i[0]
                       || ring_count_q[0] != '0 || transit_q[0] != '0
                       || refill_inbound_q[0] != '0 || refilling_frames;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_frames_o <= '0;
    end else begin
      free_frames_o <= frames_sum + frames_carry;
    end
  end

  for (genvar size_class = 0; size_class < NumClasses; size_class++) begin : g_checks
    `MTC_ASSERT(RefillInboundNoUnderflow,
                !(retire_take_i && retire_alloc_i
                && retire_class_i == ClassW'(size_class) && refill_inbound_q[size_class] == '0),
                clk_i, rst_ni)
    `MTC_ASSERT(FreeInboundNoUnderflow,
                !(retire_take_i && retire_keep_i
                && retire_class_i == ClassW'(size_class) && free_inbound_q[size_class] == '0),
                clk_i, rst_ni)
    `MTC_ASSERT(StockMatchesCount, stock_q[size_class] == (prefetch_count_i[size_class] != '0),
                clk_i, rst_ni)
  end
endmodule
