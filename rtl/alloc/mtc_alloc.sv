// Frame and far-slot allocator. Class 0 hands out near frames and classes 1
// to 7 far slots. Each class answers from a prefetch of slots that have
// already passed their range and bitmap checks, so a request is answered two
// cycles after its handshake. The prefetch is refilled from the free ring in
// the near tier and from the bump pointer, and frees are checked against the
// bitmap and against the prefetch of their class before they return.
module mtc_alloc
  import mtc_pkg::*;
#(
    parameter int unsigned PrefetchDepth = mtc_pkg::PrefetchDepth
) (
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
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth) + 1;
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
  logic [ NumClasses-1:0][        CountW-1:0] head;
  logic [ NumClasses-1:0][        CountW-1:0] tail;
  logic [ NumClasses-1:0][        CountW-1:0] ring_count;
  logic [ NumClasses-1:0][        CountW-1:0] bump;
  logic [ NumClasses-1:0][      TransitW-1:0] transit;
  logic [ NumClasses-1:0][      InboundW-1:0] refill_inbound;
  logic [ NumClasses-1:0][      InboundW-1:0] free_inbound;

  logic                                       cmd_active;

  // Prefetch queues, filled further down by the retire stage
  logic [ NumClasses-1:0][PrefetchCountW-1:0] prefetch_count;
  logic [ NumClasses-1:0][PrefetchCountW-1:0] prefetch_count_next;
  logic [ NumClasses-1:0]                     prefetch_pop;
  logic [     ClassW-1:0]                     pop_class;
  logic [    SectorW-1:0]                     pop_slot;

  // Prefetch level: entries held, plus entries on their way in from a refill
  // or a free
  logic                                       refill_active;
  logic [     ClassW-1:0]                     refill_class;
  logic [EntryCountW-1:0]                     refill_reserved;
  logic [EntryCountW-1:0]                     refill_held;
  logic [ NumClasses-1:0][        LevelW-1:0] settled_level;
  logic [ NumClasses-1:0][        LevelW-1:0] prefetch_level;

  always_comb begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      settled_level[size_class] = LevelW'(prefetch_count[size_class])
                                + LevelW'(refill_inbound[size_class])
                                + LevelW'(free_inbound[size_class]);
      prefetch_level[size_class] = settled_level[size_class];
      if (refill_active && refill_class == ClassW'(size_class)) begin
        prefetch_level[size_class] = settled_level[size_class] + LevelW'(refill_reserved);
      end
    end
  end

  // Requests. Whether a class holds a prefetched slot, and whether slots of
  // the class are elsewhere, is registered from the next state of each class,
  // so req_ready_o sees only a class select of flops.
  logic [NumClasses-1:0] stock;
  logic [NumClasses-1:0] waiting;
  logic [    ClassW-1:0] req_class;
  logic                  req_has_prefetch;
  logic                  req_pending;
  logic                  req_take;

  assign req_class = req_i.size_class;
  assign req_has_prefetch = stock[req_class];
  assign req_pending = waiting[req_class] || (refill_active && refill_class == req_class);
  assign req_take         = req_i.valid && layout_ready && !cmd_active
                          && (req_has_prefetch || !req_pending);
  assign req_ready_o = req_take;

  mtc_alloc_answer u_answer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (req_take),
      .ok_i         (req_has_prefetch),
      .class_i      (req_class),
      .index_i      (pop_slot),
      .sector_base_i(cfg_i.class_sector_base),
      .rsp_o        (rsp_o)
  );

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
    assign refill_busy[size_class] = refill_inbound[size_class] >= InboundW'(RefillOpsPerClass);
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
      .head_i       (head),
      .ring_count_i (ring_count),
      .bump_i       (bump),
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

  // Check stage
  logic                      stage_valid;
  logic                      stage_ready;
  logic                      stage_op_valid;
  logic                      stage_alloc;
  logic                      stage_keep;
  logic                      stage_drain;
  err_code_e                 stage_error;
  logic      [   ClassW-1:0] stage_class;
  logic      [  SectorW-1:0] stage_index;
  logic      [LineAddrW-1:0] stage_line;
  logic                      stage_in_prefetch;
  logic                      drain_take;
  logic      [   ClassW-1:0] drain_class;
  logic                      draining;
  logic                      bitmap_op_ready;
  logic                      bitmap_probe_hit;
  logic      [        OpW:0] bitmap_count;

  mtc_alloc_stage #(
      .LineAddrW(LineAddrW),
      .CountW   (CountW),
      .Ops      (Ops)
  ) u_stage (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (layout_ready && !cmd_active),
      .slots_i          (slots),
      .bump_i           (bump),
      .bitmap_line_i    (bitmap_line),
      .drain_take_i     (drain_take),
      .drain_class_i    (drain_class),
      .drain_slot_i     (pop_slot),
      .free_valid_i     (free_valid),
      .free_take_o      (free_take),
      .free_class_i     (free_class),
      .free_index_i     (free_index),
      .free_location_i  (free_location),
      .free_misaligned_i(free_misaligned),
      .free_keep_i      (free_keep),
      .entry_valid_i    (entry_valid),
      .entry_take_o     (entry_take),
      .entry_class_i    (entry_class),
      .entry_index_i    (entry_index),
      .entry_high_i     (entry_high),
      .ready_o          (stage_ready),
      .in_prefetch_i    (stage_in_prefetch),
      .in_buffer_i      (bitmap_probe_hit),
      .buffer_count_i   (bitmap_count),
      .valid_o          (stage_valid),
      .op_ready_i       (bitmap_op_ready),
      .op_valid_o       (stage_op_valid),
      .op_alloc_o       (stage_alloc),
      .op_keep_o        (stage_keep),
      .op_drain_o       (stage_drain),
      .op_error_o       (stage_error),
      .op_class_o       (stage_class),
      .op_index_o       (stage_index),
      .op_line_o        (stage_line)
  );

  assign pop_class = draining ? drain_class : req_class;

  always_comb begin
    prefetch_pop = '0;
    if (req_take && req_has_prefetch) prefetch_pop[req_class] = 1'b1;
    if (drain_take) prefetch_pop[drain_class] = 1'b1;
  end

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
      .op_valid_i     (stage_op_valid),
      .op_ready_o     (bitmap_op_ready),
      .op_alloc_i     (stage_alloc),
      .op_keep_i      (stage_keep),
      .op_drain_i     (stage_drain),
      .op_error_i     (stage_error),
      .op_class_i     (stage_class),
      .op_index_i     (stage_index),
      .op_line_i      (stage_line),
      .probe_class_i  (stage_class),
      .probe_index_i  (stage_index),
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
  logic restore_clear;

  assign retire_ok          = retire_error == ErrNone;
  assign retire_ready       = !(retire_ok && !retire_alloc && !retire_keep && spill_full);
  assign retire_take        = retire_valid && retire_ready;
  assign retire_to_prefetch = retire_take && retire_ok && (retire_alloc || retire_keep);
  assign retire_to_spill    = retire_take && retire_ok && !retire_alloc && !retire_keep;
  assign freed_ok           = retire_take && retire_ok && !retire_alloc && !retire_drain;

  mtc_alloc_prefetch #(
      .PrefetchDepth(PrefetchDepth)
  ) u_prefetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (restore_clear),
      .push_i       (retire_to_prefetch),
      .push_class_i (retire_class),
      .push_slot_i  (retire_index),
      .pop_i        (prefetch_pop),
      .pop_class_i  (pop_class),
      .pop_slot_o   (pop_slot),
      .probe_class_i(stage_class),
      .probe_index_i(stage_index),
      .probe_hit_o  (stage_in_prefetch),
      .count_o      (prefetch_count),
      .count_next_o (prefetch_count_next)
  );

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
  assign ring_aw_line = ring_line[spill_class] + LineAddrW'(tail[spill_class][CountW-1:4]);

  // Near port. Both save lines share one ID, so their responses come back in
  // line order and the response count names the line.
  logic       cmd_line;
  logic [1:0] cmd_responses;
  logic       restore_ar_valid;
  logic       restore_ar_take;
  logic       save_aw_valid;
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
      .restore_ar_valid_i    (restore_ar_valid),
      .restore_ar_index_i    (cmd_line),
      .restore_ar_take_o     (restore_ar_take),
      .bitmap_aw_valid_i     (bitmap_aw_valid),
      .bitmap_aw_line_i      (bitmap_aw_line),
      .bitmap_aw_op_i        (bitmap_aw_op),
      .bitmap_aw_byte_index_i(bitmap_aw_byte_index),
      .bitmap_aw_byte_i      (bitmap_aw_byte),
      .bitmap_aw_take_o      (bitmap_aw_take),
      .ring_aw_valid_i       (ring_aw_valid),
      .ring_aw_line_i        (ring_aw_line),
      .ring_aw_word_i        (tail[spill_class][3:0]),
      .ring_aw_index_i       (spill_index),
      .ring_aw_take_o        (spill_pop),
      .save_aw_valid_i       (save_aw_valid),
      .save_aw_index_i       (cmd_line),
      .save_aw_take_o        (save_aw_take),
      .head_i                (head),
      .tail_i                (tail),
      .count_i               (ring_count),
      .bump_i                (bump),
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
                                     : {ClassW'(0), SectorW'(cmd_responses)}),
      .write_valid_i(((ring_b_valid || save_b_valid) && b_error) || bitmap_late_error),
      .write_syndrome_i(bitmap_late_error ? bitmap_late_syndrome
                      : ring_b_valid ? {ring_write_class, SectorW'(0)}
                      : {ClassW'(0), SectorW'(cmd_responses)}),
      .read_count_o(read_error_count),
      .write_count_o(write_error_count),
      .idle_o(errors_idle),
      .err_o(err_o)
  );

  // Save and restore
  logic quiet;
  logic restore_load;

  assign quiet = !stage_valid && bitmap_empty && !refill_active && layout_ready && spill_empty
               && ring_write_empty && errors_idle;

  mtc_alloc_command #(
      .SaveLines(SaveLines),
      .CountW   (PrefetchCountW)
  ) u_command (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_i             (cmd_i),
      .done_o            (cmd_done_o),
      .quiet_i           (quiet),
      .active_o          (cmd_active),
      .prefetch_count_i  (prefetch_count),
      .stage_ready_i     (stage_ready),
      .stage_idle_i      (!stage_valid && bitmap_empty),
      .spill_idle_i      (spill_empty && ring_write_empty),
      .draining_o        (draining),
      .drain_take_o      (drain_take),
      .drain_class_o     (drain_class),
      .save_aw_valid_o   (save_aw_valid),
      .save_aw_take_i    (save_aw_take),
      .save_b_valid_i    (save_b_valid),
      .b_error_i         (b_error),
      .restore_ar_valid_o(restore_ar_valid),
      .restore_ar_take_i (restore_ar_take),
      .restore_r_valid_i (restore_r_valid),
      .r_error_i         (r_error),
      .line_o            (cmd_line),
      .responses_o       (cmd_responses),
      .restore_clear_o   (restore_clear),
      .restore_load_o    (restore_load)
  );

  // Per-class state
  mtc_alloc_classes #(
      .CountW        (CountW),
      .TransitW      (TransitW),
      .InboundW      (InboundW),
      .PrefetchCountW(PrefetchCountW),
      .EntryCountW   (EntryCountW)
  ) u_classes (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slots_i              (slots),
      .refill_take_i        (refill_take),
      .refill_class_i       (refill_class),
      .refill_take_count_i  (refill_take_count),
      .refill_head_next_i   (refill_head_next),
      .refill_active_i      (refill_active),
      .refill_held_i        (refill_held),
      .spill_push_i         (retire_to_spill),
      .spill_pop_i          (spill_pop),
      .spill_class_i        (spill_class),
      .ring_b_valid_i       (ring_b_valid),
      .ring_b_class_i       (ring_write_class),
      .entry_take_i         (entry_take),
      .entry_class_i        (entry_class),
      .entry_bump_i         (entry_bump),
      .keep_take_i          (free_take && free_keep),
      .keep_class_i         (free_class),
      .retire_take_i        (retire_take),
      .retire_alloc_i       (retire_alloc),
      .retire_keep_i        (retire_keep),
      .retire_class_i       (retire_class),
      .prefetch_count_i     (prefetch_count),
      .prefetch_count_next_i(prefetch_count_next),
      .restore_clear_i      (restore_clear),
      .restore_load_i       (restore_load),
      .restore_half_i       (cmd_responses[0]),
      .restore_data_i       (near_rsp_i.r.data),
      .head_o               (head),
      .tail_o               (tail),
      .ring_count_o         (ring_count),
      .bump_o               (bump),
      .transit_o            (transit),
      .refill_inbound_o     (refill_inbound),
      .free_inbound_o       (free_inbound),
      .stock_o              (stock),
      .waiting_o            (waiting),
      .frame_avail_o        (frame_avail_o),
      .free_frames_o        (free_frames_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
    end
  end

  // Freed slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_freed_o      <= 1'b0;
      slot_freed_o       <= 1'b0;
      slot_freed_class_o <= '0;
    end else begin
      frame_freed_o      <= freed_ok && retire_class == '0;

      // A slot is reported only once it retires, because until then a request
      // of its class can still be answered empty
      slot_freed_o       <= freed_ok && retire_class != '0;
      slot_freed_class_o <= retire_class;
    end
  end

  // Assertions
  for (genvar size_class = 0; size_class < NumClasses; size_class++) begin : g_checks
    `MTC_ASSERT(PrefetchLevelInRange, prefetch_level[size_class] <= LevelW'(PrefetchDepth), clk_i,
                rst_ni)
    `MTC_ASSERT(WaitingMatchesState,
                req_i.valid && layout_ready && !cmd_active |-> waiting[size_class]
                == (ring_count[size_class] != '0 || transit[size_class] != '0
                    || bump[size_class] < slots[size_class]
                    || refill_inbound[size_class] != '0 || free_inbound[size_class] != '0),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(ReadyOnlyWithValid, req_ready_o |-> req_i.valid, clk_i, rst_ni)
  `MTC_ASSERT(ReadErrorRoom, read_error_count <= 3'(ReadErrors), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(RequestStable, req_i.valid, req_ready_o, req_i, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(FreeStable, free_i.valid, free_ready_o, free_i, clk_i, rst_ni)
  `MTC_ASSERT(SpillPushHasRoom, !(retire_to_spill && spill_full), clk_i, rst_ni)
  `MTC_ASSERT(NoRequestWhileDraining, !(req_take && drain_take), clk_i, rst_ni)

  `MTC_COVER(FreeToRing, retire_to_spill && !retire_drain, clk_i, rst_ni)
  `MTC_COVER(RefillWithFreeWaiting, refill_active && free_valid && !free_take, clk_i, rst_ni)
  `MTC_COVER(RequestWaitsForRefill, req_i.valid && !req_take && layout_ready && !cmd_active, clk_i,
             rst_ni)
  `MTC_COVER(DoubleFreeCaught, retire_take && retire_error == ErrAllocDoubleFree, clk_i, rst_ni)
  `MTC_COVER(DoubleUseCaught, retire_take && retire_error == ErrAllocDoubleUse, clk_i, rst_ni)
  `MTC_COVER(BumpRefill, entry_take && entry_bump, clk_i, rst_ni)

`ifndef SYNTHESIS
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
