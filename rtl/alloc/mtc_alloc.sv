// Frame and far-slot allocator. Class 0 hands out near frames and classes 1
// to 7 far slots. Each class answers from a 32-entry prefetch of slots that
// have already passed their range and bitmap checks, so a request is answered
// two cycles after its handshake. The prefetch is refilled from the free ring
// in the near tier and from the bump pointer, and frees are checked against
// the bitmap and against the prefetch of their class before they return.
module mtc_alloc
  import mtc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    input  alloc_req_t  req_i,
    output logic        req_ready_o,
    output alloc_rsp_t  rsp_o,
    input  alloc_free_t free_i,
    output logic        free_ready_o,

    output logic                   frame_avail_o,
    output logic                   frame_freed_o,
    output logic                   slot_freed_o,
    output logic [     ClassW-1:0] slot_freed_class_o,
    output logic [FrameCountW-1:0] free_frames_o,

    // save and restore from the control unit
    input  alloc_cmd_t      cmd_i,
    output alloc_cmd_done_t cmd_done_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i,

    output err_report_t err_o
);
  `include "mtc_assert.svh"

  localparam int unsigned LineAddrW = NearAddrW - 6;
  localparam int unsigned CountW = SectorCountW;
  localparam int unsigned PrefetchDepth = 32;
  localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountW = PrefetchPtrW + 1;
  localparam int unsigned LevelW = PrefetchCountW + 1;
  localparam int unsigned RingLineEntries = 16;
  localparam int unsigned EntryCountW = $clog2(RingLineEntries + 1);
  localparam int unsigned SaveLines = 2;
  localparam int unsigned Ops = 4;
  localparam int unsigned OpW = $clog2(Ops);
  localparam int unsigned InboundW = $clog2(Ops + 2);
  localparam int unsigned RefillOpsPerClass = 2;
  localparam int unsigned SpillDepth = 4;
  localparam int unsigned RingWrites = 8;
  localparam int unsigned RingWriteCountW = $clog2(RingWrites + 1);
  localparam int unsigned TransitW = $clog2(SpillDepth + RingWrites + 1);
  localparam int unsigned ReadErrors = 4;
  localparam int unsigned WriteErrors = 16;

  typedef enum logic [1:0] {
    OpRefill,
    OpFree,
    OpDrain
  } op_kind_e;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdQuiesce,
    CmdDrain,
    CmdSpillWait,
    CmdSaveWrite,
    CmdRestoreRead,
    CmdWait,
    CmdDone
  } cmd_state_e;

  // Layout
  logic [NumClasses-1:0][   CountW-1:0] slots;
  logic [NumClasses-1:0][LineAddrW-1:0] ring_line;
  logic [NumClasses-1:0][LineAddrW-1:0] bitmap_line;
  logic                                 layout_ready;
  logic                                 enable_q;

  mtc_alloc_layout #(
      .LineAddrW(LineAddrW),
      .SaveLines(SaveLines)
  ) u_layout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .restart_i    (cmd_i.valid || (cfg_i.enable && !enable_q)),
      .slots_o      (slots),
      .ring_line_o  (ring_line),
      .bitmap_line_o(bitmap_line),
      .ready_o      (layout_ready)
  );

  // Per-class state
  logic       [NumClasses-1:0][        CountW-1:0] head_q;
  logic       [NumClasses-1:0][        CountW-1:0] tail_q;
  logic       [NumClasses-1:0][        CountW-1:0] ring_count_q;
  logic       [NumClasses-1:0][        CountW-1:0] bump_q;
  logic       [NumClasses-1:0][      TransitW-1:0] transit_q;
  logic       [NumClasses-1:0][  PrefetchPtrW-1:0] prefetch_read_q;
  logic       [NumClasses-1:0][  PrefetchPtrW-1:0] prefetch_write_q;
  logic       [NumClasses-1:0][PrefetchCountW-1:0] prefetch_count_q;
  logic       [NumClasses-1:0][      InboundW-1:0] refill_inbound_q;
  logic       [NumClasses-1:0][      InboundW-1:0] free_inbound_q;

  cmd_state_e                                      cmd_state_q;
  logic                                            cmd_active;

  assign cmd_active = cmd_state_q != CmdIdle;

  // Prefetch storage. The entries sit in flops rather than a RAM, because a
  // free is compared against every entry of its class at once.
  logic [NumClasses-1:0][PrefetchDepth-1:0][SectorW-1:0] prefetch_slot_q;
  logic [NumClasses-1:0][PrefetchDepth-1:0]              prefetch_valid_q;
  logic [NumClasses-1:0]                                 prefetch_push;
  logic [NumClasses-1:0]                                 prefetch_pop;
  logic [    ClassW-1:0]                                 pop_class;
  logic [   SectorW-1:0]                                 pop_slot;

  assign pop_slot = prefetch_slot_q[pop_class][prefetch_read_q[pop_class]];

  // Prefetch level: entries held, plus entries on their way in from a refill
  // or a free
  logic                               refill_active;
  logic [     ClassW-1:0]             refill_class;
  logic [EntryCountW-1:0]             refill_reserved;
  logic [EntryCountW-1:0]             refill_held;
  logic [ NumClasses-1:0][LevelW-1:0] settled_level;
  logic [ NumClasses-1:0][LevelW-1:0] prefetch_level;

  always_comb begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      settled_level[size_class] = LevelW'(prefetch_count_q[size_class])
                                + LevelW'(refill_inbound_q[size_class])
                                + LevelW'(free_inbound_q[size_class]);
      prefetch_level[size_class] = settled_level[size_class];
      if (refill_active && refill_class == ClassW'(size_class)) begin
        prefetch_level[size_class] = settled_level[size_class] + LevelW'(refill_reserved);
      end
    end
  end

  // Requests. Whether a class holds a prefetched slot, and whether slots of
  // the class are elsewhere, is registered from the next state of each class,
  // so req_ready_o sees only a class select of flops.
  logic [NumClasses-1:0] stock_q;
  logic [NumClasses-1:0] waiting_q;
  logic [    ClassW-1:0] req_class;
  logic                  req_has_prefetch;
  logic                  req_pending;
  logic                  req_take;

  assign req_class = req_i.size_class;
  assign req_has_prefetch = stock_q[req_class];
  assign req_pending = waiting_q[req_class] || (refill_active && refill_class == req_class);
  assign req_take         = req_i.valid && layout_ready && !cmd_active
                          && (req_has_prefetch || !req_pending);
  assign req_ready_o = req_take;

  // Answer
  logic               answer_valid_q;
  logic               answer_ok_q;
  logic [ ClassW-1:0] answer_class_q;
  logic [SectorW-1:0] answer_index_q;
  logic [SectorW-1:0] answer_base_q;
  logic [SectorW-1:0] answer_sector;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= req_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      answer_ok_q    <= req_has_prefetch;
      answer_class_q <= req_class;
      answer_index_q <= pop_slot;
      answer_base_q  <= (req_class == '0) ? '0 : cfg_i.class_sector_base[req_class];
    end
  end

  // First sector of slot i is base + class * i, with the class size taken
  // apart into shifted copies of i. The four terms go through two carry-save
  // steps into a single adder, because four chained adders do not fit in a
  // cycle. Class 0 counts as size 1 with base 0, so its sector is the frame.
  logic [SectorW-1:0] term_one;
  logic [SectorW-1:0] term_two;
  logic [SectorW-1:0] term_four;
  logic [SectorW-1:0] term_base;
  logic [SectorW-1:0] save_sum;
  logic [SectorW-1:0] save_carry;
  logic [SectorW-1:0] final_sum;
  logic [SectorW-1:0] final_carry;

  assign term_one = (answer_class_q[0] || answer_class_q == '0) ? answer_index_q : '0;
  assign term_two = answer_class_q[1] ? (answer_index_q << 1) : '0;
  assign term_four = answer_class_q[2] ? (answer_index_q << 2) : '0;
  assign term_base = answer_base_q;

  assign save_sum = term_one ^ term_two ^ term_four;
  assign save_carry  = ((term_one & term_two) | (term_one & term_four) | (term_two & term_four)) << 1;
  assign final_sum = save_sum ^ save_carry ^ term_base;
  assign final_carry = ((save_sum & save_carry) | (save_sum & term_base) | (save_carry & term_base)) << 1;
  assign answer_sector = final_sum + final_carry;

  // Free-side division
  logic               free_valid;
  logic               free_take;
  logic [ ClassW-1:0] free_class;
  logic [SectorW-1:0] free_index;
  logic [SectorW-1:0] free_location;
  logic               free_misaligned;
  logic               free_keep;

  mtc_alloc_divide u_divide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .accept_i    (layout_ready),
      .free_i      (free_i),
      .free_ready_o(free_ready_o),
      .valid_o     (free_valid),
      .ready_i     (free_take),
      .class_o     (free_class),
      .index_o     (free_index),
      .location_o  (free_location),
      .misaligned_o(free_misaligned)
  );

  // A free reserves its place in the prefetch when it enters the checks, and
  // goes to the ring tail when there is none
  assign free_keep = prefetch_level[free_class] < LevelW'(PrefetchDepth);

  // Refill entries from the ring or the bump pointer
  logic                   refill_take;
  logic [EntryCountW-1:0] refill_take_count;
  logic [     CountW-1:0] refill_head_next;
  logic                   refill_ar_valid;
  logic [  LineAddrW-1:0] refill_ar_line;
  logic                   refill_ar_take;
  logic                   refill_r_valid;
  logic                   refill_allow;
  logic [ NumClasses-1:0] refill_busy;
  logic                   entry_valid;
  logic                   entry_take;
  logic [     ClassW-1:0] entry_class;
  logic [    SectorW-1:0] entry_index;
  logic                   entry_high;
  logic                   entry_bump;
  logic [            2:0] read_error_count;
  logic                   r_error;
  logic                   b_error;

  // Refills wait for the enable, because the layout and the bitmap may not be
  // set up before it. A job still running after a disable can pull them on.
  assign refill_allow = layout_ready && !cmd_active && read_error_count < 3'd3
                      && (enable_q || req_i.valid);

  // Entries of one line would only wait for each other in the bitmap buffer,
  // so a class keeps at most two checks in flight
  for (genvar size_class = 0; size_class < NumClasses; size_class++) begin : g_busy
    assign refill_busy[size_class] = refill_inbound_q[size_class] >= InboundW'(RefillOpsPerClass);
  end

  // The refill sees the level without its own reservation. It picks a ring
  // line only while idle and never bump-picks the class it is refilling, so
  // the reservation cannot change a pick, and leaving it out keeps the refill
  // class register off the path to the entry port.
  mtc_alloc_refill #(
      .LineAddrW      (LineAddrW),
      .CountW         (CountW),
      .LevelW         (LevelW),
      .PrefetchDepth  (PrefetchDepth),
      .RingLineEntries(RingLineEntries)
  ) u_refill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .allow_i      (refill_allow),
      .slots_i      (slots),
      .ring_line_i  (ring_line),
      .head_i       (head_q),
      .ring_count_i (ring_count_q),
      .bump_i       (bump_q),
      .level_i      (settled_level),
      .busy_i       (refill_busy),
      .take_o       (refill_take),
      .take_count_o (refill_take_count),
      .head_next_o  (refill_head_next),
      .ar_valid_o   (refill_ar_valid),
      .ar_line_o    (refill_ar_line),
      .ar_take_i    (refill_ar_take),
      .r_valid_i    (refill_r_valid),
      .r_data_i     (near_rsp_i.r.data),
      .r_error_i    (r_error),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_take),
      .entry_class_o(entry_class),
      .entry_index_o(entry_index),
      .entry_high_o (entry_high),
      .entry_bump_o (entry_bump),
      .active_o     (refill_active),
      .class_o      (refill_class),
      .reserved_o   (refill_reserved),
      .held_o       (refill_held)
  );

  // Check stage. Frees and refill entries take turns, and a save drains the
  // prefetch through the same stage.
  logic                   stage_valid_q;
  op_kind_e               stage_kind_q;
  logic     [ ClassW-1:0] stage_class_q;
  logic     [SectorW-1:0] stage_index_q;
  logic                   stage_high_q;
  logic                   stage_misaligned_q;
  logic                   stage_keep_q;
  logic                   stage_ready;
  logic                   stage_push;
  logic                   stage_hold;
  logic                   prefer_free_q;
  logic                   drain_take;
  logic     [ ClassW-1:0] drain_class;
  logic                   entry_allowed;
  logic                   bitmap_op_ready;
  logic                   bitmap_probe_hit;
  logic     [      OpW:0] bitmap_count;

  always_comb begin
    drain_class = '0;
    for (int unsigned size_class = NumClasses; size_class > 0; size_class--) begin
      if (prefetch_count_q[size_class-1] != '0) drain_class = ClassW'(size_class - 1);
    end
  end

  // One place in the bitmap buffer is left to frees
  assign entry_allowed = entry_valid && bitmap_count < (OpW + 1)'(Ops - 1);

  always_comb begin
    drain_take = 1'b0;
    free_take  = 1'b0;
    entry_take = 1'b0;
    if (cmd_state_q == CmdDrain) begin
      drain_take = stage_ready && prefetch_count_q[drain_class] != '0;
    end else if (layout_ready && !cmd_active && stage_ready) begin
      if (free_valid && (prefer_free_q || !entry_allowed)) begin
        free_take = 1'b1;
      end else if (entry_allowed) begin
        entry_take = 1'b1;
      end
    end
  end

  assign pop_class = (cmd_state_q == CmdDrain) ? drain_class : req_class;

  always_comb begin
    prefetch_pop = '0;
    if (req_take && req_has_prefetch) prefetch_pop[req_class] = 1'b1;
    if (drain_take) prefetch_pop[drain_class] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      prefer_free_q <= 1'b0;
    end else begin
      if (stage_ready) stage_valid_q <= drain_take || free_take || entry_take;
      if (free_take || entry_take) prefer_free_q <= entry_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_take) begin
      stage_kind_q       <= OpDrain;
      stage_class_q      <= drain_class;
      stage_index_q      <= pop_slot;
      stage_high_q       <= 1'b0;
      stage_misaligned_q <= 1'b0;
      stage_keep_q       <= 1'b0;
    end else if (free_take) begin
      stage_kind_q       <= OpFree;
      stage_class_q      <= free_class;
      stage_index_q      <= free_misaligned ? free_location : free_index;
      stage_high_q       <= 1'b0;
      stage_misaligned_q <= free_misaligned;
      stage_keep_q       <= free_keep;
    end else if (entry_take) begin
      stage_kind_q       <= OpRefill;
      stage_class_q      <= entry_class;
      stage_index_q      <= entry_index;
      stage_high_q       <= entry_high;
      stage_misaligned_q <= 1'b0;
      stage_keep_q       <= 1'b0;
    end
  end

  // Prefetch compare. A free of a slot that sits in the prefetch is a double
  // free, although its bitmap bit is set.
  logic [PrefetchDepth-1:0][SectorW-1:0] stage_class_slots;
  logic [PrefetchDepth-1:0]              stage_class_valid;
  logic                                  stage_in_prefetch;

  assign stage_class_slots = prefetch_slot_q[stage_class_q];
  assign stage_class_valid = prefetch_valid_q[stage_class_q];

  always_comb begin
    stage_in_prefetch = 1'b0;
    for (int unsigned entry = 0; entry < PrefetchDepth; entry++) begin
      if (stage_class_valid[entry] && stage_class_slots[entry] == stage_index_q) begin
        stage_in_prefetch = 1'b1;
      end
    end
  end

  // Range checks
  logic                      stage_out_of_range;
  logic      [LineAddrW-1:0] stage_line;
  err_code_e                 stage_error;

  always_comb begin
    case (stage_kind_q)
      OpRefill: begin
        stage_out_of_range = stage_high_q
                           || CountW'(stage_index_q) >= slots[stage_class_q]
                           || CountW'(stage_index_q) >= bump_q[stage_class_q];
      end
      OpFree: begin
        stage_out_of_range = stage_misaligned_q
                           || CountW'(stage_index_q) >= slots[stage_class_q]
                           || CountW'(stage_index_q) >= bump_q[stage_class_q];
      end
      default: stage_out_of_range = 1'b0;
    endcase
  end

  always_comb begin
    if (stage_out_of_range) begin
      stage_error = ErrAllocRange;
    end else if (stage_kind_q == OpFree && stage_in_prefetch) begin
      stage_error = ErrAllocDoubleFree;
    end else begin
      stage_error = ErrNone;
    end
  end

  assign stage_line  = bitmap_line[stage_class_q] + LineAddrW'(stage_index_q[SectorW-1:9]);

  // A free waits while an older check of the same slot is in the buffer, so
  // the prefetch compare never misses a slot that is about to land there
  assign stage_hold  = stage_kind_q == OpFree && bitmap_probe_hit;
  assign stage_push  = stage_valid_q && !stage_hold && bitmap_op_ready;
  assign stage_ready = !stage_valid_q || stage_push;

  // Bitmap checks
  logic                      retire_valid;
  logic                      retire_ready;
  logic                      retire_alloc;
  logic                      retire_keep;
  logic                      retire_drain;
  err_code_e                 retire_error;
  logic      [   ClassW-1:0] retire_class;
  logic      [  SectorW-1:0] retire_index;
  logic                      bitmap_ar_valid;
  logic      [LineAddrW-1:0] bitmap_ar_line;
  logic      [      OpW-1:0] bitmap_ar_op;
  logic                      bitmap_ar_take;
  logic                      bitmap_r_valid;
  logic                      bitmap_aw_valid;
  logic      [LineAddrW-1:0] bitmap_aw_line;
  logic      [      OpW-1:0] bitmap_aw_op;
  logic      [          5:0] bitmap_aw_byte_index;
  logic      [          7:0] bitmap_aw_byte;
  logic                      bitmap_aw_take;
  logic                      bitmap_b_valid;
  logic                      bitmap_empty;
  logic                      bitmap_late_error;
  logic      [SyndromeW-1:0] bitmap_late_syndrome;

  mtc_alloc_bitmap #(
      .Ops      (Ops),
      .LineAddrW(LineAddrW)
  ) u_bitmap (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_valid_i     (stage_valid_q && !stage_hold),
      .op_ready_o     (bitmap_op_ready),
      .op_alloc_i     (stage_kind_q == OpRefill),
      .op_keep_i      (stage_kind_q == OpFree && stage_keep_q),
      .op_drain_i     (stage_kind_q == OpDrain),
      .op_error_i     (stage_error),
      .op_class_i     (stage_class_q),
      .op_index_i     (stage_index_q),
      .op_line_i      (stage_line),
      .probe_class_i  (stage_class_q),
      .probe_index_i  (stage_index_q),
      .probe_hit_o    (bitmap_probe_hit),
      .retire_valid_o (retire_valid),
      .retire_ready_i (retire_ready),
      .retire_alloc_o (retire_alloc),
      .retire_keep_o  (retire_keep),
      .retire_drain_o (retire_drain),
      .retire_error_o (retire_error),
      .retire_class_o (retire_class),
      .retire_index_o (retire_index),
      .ar_valid_o     (bitmap_ar_valid),
      .ar_line_o      (bitmap_ar_line),
      .ar_op_o        (bitmap_ar_op),
      .ar_take_i      (bitmap_ar_take),
      .r_valid_i      (bitmap_r_valid),
      .r_op_i         (near_rsp_i.r.id[OpW-1:0]),
      .r_data_i       (near_rsp_i.r.data),
      .r_error_i      (r_error),
      .aw_valid_o     (bitmap_aw_valid),
      .aw_line_o      (bitmap_aw_line),
      .aw_op_o        (bitmap_aw_op),
      .aw_byte_index_o(bitmap_aw_byte_index),
      .aw_byte_o      (bitmap_aw_byte),
      .aw_take_i      (bitmap_aw_take),
      .b_valid_i      (bitmap_b_valid),
      .b_op_i         (near_rsp_i.b.id[OpW-1:0]),
      .b_error_i      (b_error),
      .late_error_o   (bitmap_late_error),
      .late_syndrome_o(bitmap_late_syndrome),
      .count_o        (bitmap_count),
      .empty_o        (bitmap_empty)
  );

  // Retire: checked refill entries and kept frees go into the prefetch, and
  // the other frees and drained slots to the ring tail
  logic retire_take;
  logic retire_ok;
  logic retire_to_prefetch;
  logic retire_to_spill;
  logic freed_ok;
  logic spill_full;
  logic spill_empty;

  assign retire_ok          = retire_error == ErrNone;
  assign retire_ready       = !(retire_ok && !retire_alloc && !retire_keep && spill_full);
  assign retire_take        = retire_valid && retire_ready;
  assign retire_to_prefetch = retire_take && retire_ok && (retire_alloc || retire_keep);
  assign retire_to_spill    = retire_take && retire_ok && !retire_alloc && !retire_keep;
  assign freed_ok           = retire_take && retire_ok && !retire_alloc && !retire_drain;

  always_comb begin
    prefetch_push = '0;
    if (retire_to_prefetch) prefetch_push[retire_class] = 1'b1;
  end

  // Spill queue of slots bound for a ring tail
  logic               spill_pop;
  logic [ ClassW-1:0] spill_class;
  logic [SectorW-1:0] spill_index;

  mtc_fifo #(
      .Width(ClassW + SectorW),
      .Depth(SpillDepth)
  ) u_spill (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (retire_to_spill),
      .data_i ({retire_class, retire_index}),
      .full_o (spill_full),
      .pop_i  (spill_pop),
      .data_o ({spill_class, spill_index}),
      .empty_o(spill_empty),
      .count_o()
  );

  // Ring writes in flight. They share one ID, so their B responses come back
  // in issue order.
  logic                       ring_write_full;
  logic                       ring_write_empty;
  logic                       ring_b_valid;
  logic [         ClassW-1:0] ring_write_class;
  logic [RingWriteCountW-1:0] ring_write_count;
  logic [                4:0] write_error_count;
  logic                       ring_aw_valid;
  logic [      LineAddrW-1:0] ring_aw_line;

  mtc_fifo #(
      .Width(ClassW),
      .Depth(RingWrites)
  ) u_ring_writes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (spill_pop),
      .data_i (spill_class),
      .full_o (ring_write_full),
      .pop_i  (ring_b_valid),
      .data_o (ring_write_class),
      .empty_o(ring_write_empty),
      .count_o(ring_write_count)
  );

  // Every ring, save or bitmap write in flight keeps a slot free in the error
  // queue
  assign ring_aw_valid = !spill_empty && !ring_write_full
                       && 32'(write_error_count) + 32'(ring_write_count) + SaveLines + Ops
                          < WriteErrors;
  assign ring_aw_line = ring_line[spill_class] + LineAddrW'(tail_q[spill_class][CountW-1:4]);

  // Near port. Both save lines share one ID, so their responses come back in
  // line order and the response count names the line.
  logic [1:0] cmd_lines_q;
  logic [1:0] cmd_responses_q;
  logic       restore_ar_take;
  logic       save_aw_take;
  logic       restore_r_valid;
  logic       save_b_valid;

  mtc_alloc_port #(
      .LineAddrW(LineAddrW),
      .CountW   (CountW),
      .OpW      (OpW)
  ) u_port (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .save_line_i           (cfg_i.ring_base[NearAddrW-1:6]),
      .bitmap_ar_valid_i     (bitmap_ar_valid),
      .bitmap_ar_line_i      (bitmap_ar_line),
      .bitmap_ar_op_i        (bitmap_ar_op),
      .bitmap_ar_take_o      (bitmap_ar_take),
      .refill_ar_valid_i     (refill_ar_valid),
      .refill_ar_line_i      (refill_ar_line),
      .refill_ar_take_o      (refill_ar_take),
      .restore_ar_valid_i    (cmd_state_q == CmdRestoreRead && cmd_lines_q != 2'(SaveLines)),
      .restore_ar_index_i    (cmd_lines_q[0]),
      .restore_ar_take_o     (restore_ar_take),
      .bitmap_aw_valid_i     (bitmap_aw_valid),
      .bitmap_aw_line_i      (bitmap_aw_line),
      .bitmap_aw_op_i        (bitmap_aw_op),
      .bitmap_aw_byte_index_i(bitmap_aw_byte_index),
      .bitmap_aw_byte_i      (bitmap_aw_byte),
      .bitmap_aw_take_o      (bitmap_aw_take),
      .ring_aw_valid_i       (ring_aw_valid),
      .ring_aw_line_i        (ring_aw_line),
      .ring_aw_word_i        (tail_q[spill_class][3:0]),
      .ring_aw_index_i       (spill_index),
      .ring_aw_take_o        (spill_pop),
      .save_aw_valid_i       (cmd_state_q == CmdSaveWrite && cmd_lines_q != 2'(SaveLines)),
      .save_aw_index_i       (cmd_lines_q[0]),
      .save_aw_take_o        (save_aw_take),
      .head_i                (head_q),
      .tail_i                (tail_q),
      .count_i               (ring_count_q),
      .bump_i                (bump_q),
      .bitmap_r_valid_o      (bitmap_r_valid),
      .refill_r_valid_o      (refill_r_valid),
      .restore_r_valid_o     (restore_r_valid),
      .bitmap_b_valid_o      (bitmap_b_valid),
      .ring_b_valid_o        (ring_b_valid),
      .save_b_valid_o        (save_b_valid),
      .r_error_o             (r_error),
      .b_error_o             (b_error),
      .near_req_o            (near_req_o),
      .near_rsp_i            (near_rsp_i)
  );

  // Error reports
  logic errors_idle;

  mtc_alloc_errors #(
      .ReadErrors (ReadErrors),
      .WriteErrors(WriteErrors)
  ) u_errors (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_valid_i(retire_take && retire_error != ErrNone),
      .slot_code_i(retire_error),
      .slot_syndrome_i({retire_class, retire_index}),
      .read_valid_i((refill_r_valid || restore_r_valid) && r_error),
      .read_syndrome_i (refill_r_valid ? {refill_class, SectorW'(refill_ar_line)}
                                     : {ClassW'(0), SectorW'(cmd_responses_q)}),
      .write_valid_i(((ring_b_valid || save_b_valid) && b_error) || bitmap_late_error),
      .write_syndrome_i(bitmap_late_error ? bitmap_late_syndrome
                      : ring_b_valid ? {ring_write_class, SectorW'(0)}
                      : {ClassW'(0), SectorW'(cmd_responses_q)}),
      .read_count_o(read_error_count),
      .write_count_o(write_error_count),
      .idle_o(errors_idle),
      .err_o(err_o)
  );


  // Save and restore
  logic cmd_restore_q;
  logic cmd_error_q;
  logic quiet;

  assign quiet = !stage_valid_q && bitmap_empty && !refill_active && layout_ready && spill_empty
               && ring_write_empty && errors_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q     <= CmdIdle;
      cmd_lines_q     <= '0;
      cmd_responses_q <= '0;
      cmd_restore_q   <= 1'b0;
      cmd_error_q     <= 1'b0;
    end else begin
      if (save_aw_take || restore_ar_take) cmd_lines_q <= cmd_lines_q + 1'b1;
      if (save_b_valid || restore_r_valid) begin
        cmd_responses_q <= cmd_responses_q + 1'b1;
        if ((save_b_valid && b_error) || (restore_r_valid && r_error)) cmd_error_q <= 1'b1;
      end

      case (cmd_state_q)
        CmdIdle: begin
          if (cmd_i.valid) begin
            cmd_state_q     <= CmdQuiesce;
            cmd_restore_q   <= cmd_i.op == AllocCmdRestore;
            cmd_error_q     <= 1'b0;
            cmd_lines_q     <= '0;
            cmd_responses_q <= '0;
          end
        end
        CmdQuiesce: begin
          if (quiet) cmd_state_q <= cmd_restore_q ? CmdRestoreRead : CmdDrain;
        end
        CmdDrain: begin
          if (!drain_take && prefetch_count_q[drain_class] == '0 && !stage_valid_q
              && bitmap_empty) begin
            cmd_state_q <= CmdSpillWait;
          end
        end
        CmdSpillWait: begin
          if (spill_empty && ring_write_empty) cmd_state_q <= CmdSaveWrite;
        end
        CmdSaveWrite, CmdRestoreRead: begin
          if (cmd_lines_q == 2'(SaveLines)) cmd_state_q <= CmdWait;
        end
        CmdWait: begin
          if (cmd_responses_q == 2'(SaveLines)) cmd_state_q <= CmdDone;
        end
        CmdDone: cmd_state_q <= CmdIdle;
        default: cmd_state_q <= CmdIdle;
      endcase
    end
  end

  assign cmd_done_o = '{valid: cmd_state_q == CmdDone, error: cmd_error_q};

  // Per-class state updates
  logic                                      restore_load;
  logic                                      restore_clear;
  logic [NumClasses-1:0][        CountW-1:0] ring_count_next;
  logic [NumClasses-1:0][        CountW-1:0] tail_next;
  logic [NumClasses-1:0][      TransitW-1:0] transit_next;
  logic [NumClasses-1:0][      InboundW-1:0] refill_inbound_next;
  logic [NumClasses-1:0][      InboundW-1:0] free_inbound_next;
  logic [NumClasses-1:0][PrefetchCountW-1:0] prefetch_count_next;
  logic [NumClasses-1:0]                     bump_step;
  logic [NumClasses-1:0]                     bump_room_next;
  logic [NumClasses-1:0][        CountW-1:0] slots_last_q;

  assign restore_load  = restore_r_valid && !r_error;
  assign restore_clear = cmd_state_q == CmdQuiesce && cmd_restore_q && quiet;

  always_comb begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      ring_count_next[size_class] = ring_count_q[size_class];
      if (refill_take && refill_class == ClassW'(size_class)) begin
        ring_count_next[size_class] = ring_count_next[size_class] - CountW'(refill_take_count);
      end
      if (ring_b_valid && ring_write_class == ClassW'(size_class)) begin
        ring_count_next[size_class] = ring_count_next[size_class] + 1'b1;
      end
      tail_next[size_class] = tail_q[size_class] + 1'b1;
      if (tail_next[size_class] == slots[size_class]) tail_next[size_class] = '0;

      transit_next[size_class] = transit_q[size_class]
        + TransitW'(retire_to_spill && retire_class == ClassW'(size_class))
        - TransitW'(ring_b_valid && ring_write_class == ClassW'(size_class));
      refill_inbound_next[size_class] = refill_inbound_q[size_class]
        + InboundW'(entry_take && entry_class == ClassW'(size_class))
        - InboundW'(retire_take && retire_alloc && retire_class == ClassW'(size_class));
      free_inbound_next[size_class] = free_inbound_q[size_class]
        + InboundW'(free_take && free_keep && free_class == ClassW'(size_class))
        - InboundW'(retire_take && retire_keep && retire_class == ClassW'(size_class));
      prefetch_count_next[size_class] = prefetch_count_q[size_class]
                                      + PrefetchCountW'(prefetch_push[size_class])
                                      - PrefetchCountW'(prefetch_pop[size_class]);
      if (restore_clear) begin
        transit_next[size_class]        = '0;
        prefetch_count_next[size_class] = '0;
      end

      // The bump pointer moves by one at most, so room after the step is
      // room now unless the pointer sits on the last slot
      bump_step[size_class] = entry_take && entry_bump && entry_class == ClassW'(size_class);
      bump_room_next[size_class] = bump_q[size_class] < slots[size_class]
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
        slots_last_q[size_class] <= slots[size_class] - 1'b1;
        stock_q[size_class] <= prefetch_count_next[size_class] != '0;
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
      enable_q         <= 1'b0;
      head_q           <= '0;
      tail_q           <= '0;
      ring_count_q     <= '0;
      bump_q           <= '0;
      transit_q        <= '0;
      prefetch_read_q  <= '0;
      prefetch_write_q <= '0;
      prefetch_count_q <= '0;
      prefetch_valid_q <= '0;
      refill_inbound_q <= '0;
      free_inbound_q   <= '0;
    end else begin
      enable_q     <= cfg_i.enable;
      ring_count_q <= ring_count_next;
      for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
        // ring
        if (refill_take && refill_class == ClassW'(size_class)) begin
          head_q[size_class] <= refill_head_next;
        end
        if (spill_pop && spill_class == ClassW'(size_class)) begin
          tail_q[size_class] <= tail_next[size_class];
        end
        transit_q[size_class] <= transit_next[size_class];

        // bump
        if (bump_step[size_class]) begin
          bump_q[size_class] <= bump_q[size_class] + 1'b1;
        end

        // checks on their way into the prefetch
        refill_inbound_q[size_class] <= refill_inbound_next[size_class];
        free_inbound_q[size_class]   <= free_inbound_next[size_class];

        // prefetch
        if (prefetch_push[size_class]) begin
          prefetch_valid_q[size_class][prefetch_write_q[size_class]] <= 1'b1;
          prefetch_write_q[size_class] <= prefetch_write_q[size_class] + 1'b1;
        end
        if (prefetch_pop[size_class]) begin
          prefetch_valid_q[size_class][prefetch_read_q[size_class]] <= 1'b0;
          prefetch_read_q[size_class] <= prefetch_read_q[size_class] + 1'b1;
        end
        prefetch_count_q[size_class] <= prefetch_count_next[size_class];

        // restore
        if (restore_clear) begin
          prefetch_read_q[size_class]  <= '0;
          prefetch_write_q[size_class] <= '0;
          prefetch_valid_q[size_class] <= '0;
        end
        if (restore_load && (size_class / 4) == 32'(cmd_responses_q[0])) begin
          head_q[size_class]       <= CountW'(near_rsp_i.r.data[128*(size_class%4)+:32]);
          tail_q[size_class]       <= CountW'(near_rsp_i.r.data[128*(size_class%4)+32+:32]);
          ring_count_q[size_class] <= CountW'(near_rsp_i.r.data[128*(size_class%4)+64+:32]);
          bump_q[size_class]       <= CountW'(near_rsp_i.r.data[128*(size_class%4)+96+:32]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      if (prefetch_push[size_class]) begin
        prefetch_slot_q[size_class][prefetch_write_q[size_class]] <= retire_index;
      end
    end
  end

  // Answers and frame supply
  logic [FrameCountW-1:0] frames_unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o              <= '0;
      frame_freed_o      <= 1'b0;
      slot_freed_o       <= 1'b0;
      slot_freed_class_o <= '0;
    end else begin
      rsp_o.valid        <= answer_valid_q;
      rsp_o.ok           <= answer_ok_q;
      rsp_o.size_class   <= answer_class_q;
      rsp_o.index        <= answer_index_q;
      rsp_o.sector       <= answer_sector;
      frame_freed_o      <= freed_ok && retire_class == '0;

      // A slot is reported only once it retires, because until then a request
      // of its class can still be answered empty
      slot_freed_o       <= freed_ok && retire_class != '0;
      slot_freed_class_o <= retire_class;
    end
  end

  // The free-frame sum has two wide terms (the ring count and the unused
  // frames) and four narrow ones. The narrow ones are added first, in
  // parallel with the subtract, and the three results meet in one carry-save
  // step ahead of the last adder.
  localparam int unsigned NarrowW = 8;

  logic [    NarrowW-1:0] frames_refilling;
  logic [    NarrowW-1:0] narrow_sum;
  logic [FrameCountW-1:0] frames_narrow;
  logic [FrameCountW-1:0] frames_sum;
  logic [FrameCountW-1:0] frames_carry;

  assign frames_unused = (bump_q[0] < slots[0]) ? FrameCountW'(slots[0] - bump_q[0]) : '0;
  assign frames_refilling = NarrowW'(refill_inbound_q[0])
                          + ((refill_active && refill_class == '0) ? NarrowW'(refill_held) : '0);
  assign narrow_sum = NarrowW'(prefetch_count_q[0]) + frames_refilling + NarrowW'(transit_q[0]);
  assign frames_narrow = FrameCountW'(narrow_sum);
  assign frames_sum = frames_narrow ^ FrameCountW'(ring_count_q[0]) ^ frames_unused;
  assign frames_carry     = ((frames_narrow & FrameCountW'(ring_count_q[0]))
                             | (frames_narrow & frames_unused)
                             | (FrameCountW'(ring_count_q[0]) & frames_unused)) << 1;

  assign frame_avail_o = prefetch_count_q[0] != '0 || bump_q[0] < slots[0]
                       || ring_count_q[0] != '0 || transit_q[0] != '0
                       || refill_inbound_q[0] != '0 || (refill_active && refill_class == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_frames_o <= '0;
    end else begin
      free_frames_o <= frames_sum + frames_carry;
    end
  end

  // Assertions
  for (genvar size_class = 0; size_class < NumClasses; size_class++) begin : g_checks
    `MTC_ASSERT(PrefetchInRange, prefetch_count_q[size_class] <= PrefetchCountW'(PrefetchDepth),
                clk_i, rst_ni)
    `MTC_ASSERT(PrefetchNoUnderflow,
                !(prefetch_pop[size_class] && prefetch_count_q[size_class] == '0), clk_i, rst_ni)
    `MTC_ASSERT(PrefetchNoOverflow,
                !(prefetch_push[size_class] && !prefetch_pop[size_class]
                && prefetch_count_q[size_class] == PrefetchCountW'(PrefetchDepth)),
                clk_i, rst_ni)
    `MTC_ASSERT(PrefetchLevelInRange, prefetch_level[size_class] <= LevelW'(PrefetchDepth), clk_i,
                rst_ni)
    `MTC_ASSERT(PrefetchValidCount, $countones(prefetch_valid_q[size_class]
                ) == 32'(prefetch_count_q[size_class]), clk_i, rst_ni)
    `MTC_ASSERT(RefillInboundNoUnderflow,
                !(retire_take && retire_alloc
                && retire_class == ClassW'(size_class) && refill_inbound_q[size_class] == '0),
                clk_i, rst_ni)
    `MTC_ASSERT(StockMatchesCount, stock_q[size_class] == (prefetch_count_q[size_class] != '0),
                clk_i, rst_ni)
    `MTC_ASSERT(WaitingMatchesState,
                req_i.valid && layout_ready && !cmd_active |-> waiting_q[size_class]
                == (ring_count_q[size_class] != '0 || transit_q[size_class] != '0
                    || bump_q[size_class] < slots[size_class]
                    || refill_inbound_q[size_class] != '0 || free_inbound_q[size_class] != '0),
                clk_i, rst_ni)
    `MTC_ASSERT(FreeInboundNoUnderflow,
                !(retire_take && retire_keep
                && retire_class == ClassW'(size_class) && free_inbound_q[size_class] == '0),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(CommandOnlyWhenIdle, cmd_i.valid |-> cmd_state_q == CmdIdle, clk_i, rst_ni)
  `MTC_ASSERT(ReadyOnlyWithValid, req_ready_o |-> req_i.valid, clk_i, rst_ni)
  `MTC_ASSERT(ReadErrorRoom, read_error_count <= 3'(ReadErrors), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(RequestStable, req_i.valid, req_ready_o, req_i, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(FreeStable, free_i.valid, free_ready_o, free_i, clk_i, rst_ni)
  `MTC_ASSERT(SpillPushHasRoom, !(retire_to_spill && spill_full), clk_i, rst_ni)
  `MTC_ASSERT(AnswerTwoCyclesAfterTake, rsp_o.valid == $past(req_take, 2), clk_i, rst_ni)
  `MTC_ASSERT(OneStageSource, $onehot0({drain_take, free_take, entry_take}), clk_i, rst_ni)
  `MTC_ASSERT(NoRequestWhileDraining, !(req_take && drain_take), clk_i, rst_ni)

  `MTC_COVER(FreeToRing, retire_to_spill && !retire_drain, clk_i, rst_ni)
  `MTC_COVER(RefillWithFreeWaiting, refill_active && free_valid && !free_take, clk_i, rst_ni)
  `MTC_COVER(RequestWaitsForRefill, req_i.valid && !req_take && layout_ready && !cmd_active, clk_i,
             rst_ni)
  `MTC_COVER(DoubleFreeCaught, retire_take && retire_error == ErrAllocDoubleFree, clk_i, rst_ni)
  `MTC_COVER(DoubleFreeInPrefetch, stage_push && stage_kind_q == OpFree && stage_in_prefetch,
             clk_i, rst_ni)
  `MTC_COVER(FreeHeldBySameSlot, stage_valid_q && stage_hold, clk_i, rst_ni)
  `MTC_COVER(DoubleUseCaught, retire_take && retire_error == ErrAllocDoubleUse, clk_i, rst_ni)
  `MTC_COVER(BumpRefill, entry_take && entry_bump, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The carry-save sum is the base plus the product
  logic [SectorW-1:0] answer_product;

  assign answer_product = term_base + SectorW'(answer_index_q * ((answer_class_q == '0) ? SectorW'(1)
                                                                 : SectorW'(answer_class_q)));

  `MTC_ASSERT(SectorIsBasePlusProduct, answer_valid_q |-> answer_sector == answer_product, clk_i,
              rst_ni)

  // A slot never sits in a prefetch twice
  logic push_in_prefetch;

  always_comb begin
    push_in_prefetch = 1'b0;
    for (int unsigned entry = 0; entry < PrefetchDepth; entry++) begin
      if (prefetch_valid_q[retire_class][entry]
          && prefetch_slot_q[retire_class][entry] == retire_index
          && !(prefetch_pop[retire_class] && PrefetchPtrW'(entry) == prefetch_read_q[retire_class])) begin
        push_in_prefetch = 1'b1;
      end
    end
  end

  `MTC_ASSERT(NoSlotTwiceInPrefetch, !(retire_to_prefetch && push_in_prefetch), clk_i, rst_ni)

  // A slot handed out must come back through a free before it is handed out
  // again. The check keeps the last slot of each class.
  logic [NumClasses-1:0]              last_valid_q;
  logic [NumClasses-1:0][SectorW-1:0] last_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_index_q <= '0;
    end else begin
      if (freed_ok && retire_index == last_index_q[retire_class]) begin
        last_valid_q[retire_class] <= 1'b0;
      end
      if (rsp_o.valid && rsp_o.ok) begin
        last_valid_q[rsp_o.size_class] <= 1'b1;
        last_index_q[rsp_o.size_class] <= rsp_o.index;
      end
    end
  end

  `MTC_ASSERT(
      NoSecondHandOut,
      rsp_o.valid && rsp_o.ok && last_valid_q[rsp_o.size_class] |-> rsp_o.index != last_index_q[rsp_o.size_class],
      clk_i, rst_ni)
`endif
endmodule
