// Check stage ahead of the bitmap buffer. Frees and refill entries take turns
// into one register, and a save drains the prefetch through it as well. The
// stage finds range errors and frees of prefetched slots before the bitmap
// access is queued.
module mtc_alloc_stage
  import mtc_pkg::*;
#(
    parameter  int unsigned LineAddrW = NearAddrW - 6,
    parameter  int unsigned CountW    = SectorCountW,
    parameter  int unsigned Ops       = 4,
    localparam int unsigned OpW       = $clog2(Ops)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,

    input logic [NumClasses-1:0][   CountW-1:0] slots_i,
    input logic [NumClasses-1:0][   CountW-1:0] bump_i,
    input logic [NumClasses-1:0][LineAddrW-1:0] bitmap_line_i,

    // sources
    input  logic               drain_take_i,
    input  logic [ ClassW-1:0] drain_class_i,
    input  logic [SectorW-1:0] drain_slot_i,
    input  logic               free_valid_i,
    output logic               free_take_o,
    input  logic [ ClassW-1:0] free_class_i,
    input  logic [SectorW-1:0] free_index_i,
    input  logic [SectorW-1:0] free_location_i,
    input  logic               free_misaligned_i,
    input  logic               free_keep_i,
    input  logic               entry_valid_i,
    output logic               entry_take_o,
    input  logic [ ClassW-1:0] entry_class_i,
    input  logic [SectorW-1:0] entry_index_i,
    input  logic               entry_high_i,
    output logic               ready_o,

    // prefetch and bitmap buffer probes
    input logic         in_prefetch_i,
    input logic         in_buffer_i,
    input logic [OpW:0] buffer_count_i,

    // towards the bitmap buffer
    output logic                      valid_o,
    input  logic                      op_ready_i,
    output logic                      op_valid_o,
    output logic                      op_alloc_o,
    output logic                      op_keep_o,
    output logic                      op_drain_o,
    output err_code_e                 op_error_o,
    output logic      [   ClassW-1:0] op_class_o,
    output logic      [  SectorW-1:0] op_index_o,
    output logic      [LineAddrW-1:0] op_line_o
);
  `include "mtc_assert.svh"

  typedef enum logic [1:0] {
    OpRefill,
    OpFree,
    OpDrain
  } op_kind_e;

  logic                   valid_q;
  op_kind_e               kind_q;
  logic     [ ClassW-1:0] class_q;
  logic     [SectorW-1:0] index_q;
  logic                   high_q;
  logic                   misaligned_q;
  logic                   keep_q;
  logic                   prefer_free_q;
  logic                   entry_allowed;
  logic                   hold;
  logic                   push;

  // One place in the bitmap buffer is left to frees
  assign entry_allowed = entry_valid_i && buffer_count_i < (OpW + 1)'(Ops - 1);

  always_comb begin
    free_take_o  = 1'b0;
    entry_take_o = 1'b0;
    if (accept_i && ready_o) begin
      if (free_valid_i && (prefer_free_q || !entry_allowed)) begin
        free_take_o = 1'b1;
      end else if (entry_allowed) begin
        entry_take_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      prefer_free_q <= 1'b0;
    end else begin
      if (ready_o) valid_q <= drain_take_i || free_take_o || entry_take_o;
      if (free_take_o || entry_take_o) prefer_free_q <= entry_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_take_i) begin
      kind_q       <= OpDrain;
      class_q      <= drain_class_i;
      index_q      <= drain_slot_i;
      high_q       <= 1'b0;
      misaligned_q <= 1'b0;
      keep_q       <= 1'b0;
    end else if (free_take_o) begin
      kind_q       <= OpFree;
      class_q      <= free_class_i;
      index_q      <= free_misaligned_i ? free_location_i : free_index_i;
      high_q       <= 1'b0;
      misaligned_q <= free_misaligned_i;
      keep_q       <= free_keep_i;
    end else if (entry_take_o) begin
      kind_q       <= OpRefill;
      class_q      <= entry_class_i;
      index_q      <= entry_index_i;
      high_q       <= entry_high_i;
      misaligned_q <= 1'b0;
      keep_q       <= 1'b0;
    end
  end

  // Range checks. A free of a slot that sits in the prefetch is a double
  // free, although its bitmap bit is set.
  logic out_of_range;

  always_comb begin
    case (kind_q)
      OpRefill: begin
        out_of_range = high_q || CountW'(index_q) >= slots_i[class_q]
                     || CountW'(index_q) >= bump_i[class_q];
      end
      OpFree: begin
        out_of_range = misaligned_q || CountW'(index_q) >= slots_i[class_q]
                     || CountW'(index_q) >= bump_i[class_q];
      end
      default: out_of_range = 1'b0;
    endcase
  end

  always_comb begin
    if (out_of_range) begin
      op_error_o = ErrAllocRange;
    end else if (kind_q == OpFree && in_prefetch_i) begin
      op_error_o = ErrAllocDoubleFree;
    end else begin
      op_error_o = ErrNone;
    end
  end

  // A free waits while an older check of the same slot is in the buffer, so
  // the prefetch compare never misses a slot that is about to land there
  assign hold       = kind_q == OpFree && in_buffer_i;
  assign push       = valid_q && !hold && op_ready_i;
  assign ready_o    = !valid_q || push;

  assign valid_o    = valid_q;
  assign op_valid_o = valid_q && !hold;
  assign op_alloc_o = kind_q == OpRefill;
  assign op_keep_o  = kind_q == OpFree && keep_q;
  assign op_drain_o = kind_q == OpDrain;
  assign op_class_o = class_q;
  assign op_index_o = index_q;
  assign op_line_o  = bitmap_line_i[class_q] + LineAddrW'(index_q[SectorW-1:9]);

  `MTC_ASSERT(OneStageSource, $onehot0({drain_take_i, free_take_o, entry_take_o}), clk_i, rst_ni)

  `MTC_COVER(DoubleFreeInPrefetch, push && kind_q == OpFree && in_prefetch_i, clk_i, rst_ni)
  `MTC_COVER(FreeHeldBySameSlot, valid_q && hold, clk_i, rst_ni)
endmodule
