// Allocation bitmap checks. Every slot that enters the prefetch, every free
// and every slot drained by a save becomes one operation in a small in-order
// buffer. An operation reads its bitmap line, checks the bit and writes back
// the one byte that holds it, or writes nothing when the bit is to stay set.
// An operation waits to read until every older operation on the same line has
// its write response. Results leave in order as soon as the bit has been
// checked, and the operation keeps its slot until the write response, so a
// later operation on the line still waits for it.
module mtc_alloc_bitmap
  import mtc_pkg::*;
#(
    parameter int unsigned Ops = 4,
    parameter int unsigned LineAddrW = NearAddrW - 6,
    localparam int unsigned OpW = $clog2(Ops)
) (
    input logic clk_i,
    input logic rst_ni,

    // new operation
    input  logic                      op_valid_i,
    output logic                      op_ready_o,
    input  logic                      op_alloc_i,
    input  logic                      op_keep_i,
    input  logic                      op_drain_i,
    input  err_code_e                 op_error_i,
    input  logic      [   ClassW-1:0] op_class_i,
    input  logic      [  SectorW-1:0] op_index_i,
    input  logic      [LineAddrW-1:0] op_line_i,

    // any operation on this slot still in the buffer
    input  logic [ ClassW-1:0] probe_class_i,
    input  logic [SectorW-1:0] probe_index_i,
    output logic               probe_hit_o,

    // finished operation, oldest first
    output logic                    retire_valid_o,
    input  logic                    retire_ready_i,
    output logic                    retire_alloc_o,
    output logic                    retire_keep_o,
    output logic                    retire_drain_o,
    output err_code_e               retire_error_o,
    output logic      [ ClassW-1:0] retire_class_o,
    output logic      [SectorW-1:0] retire_index_o,

    // line reads
    output logic                 ar_valid_o,
    output logic [LineAddrW-1:0] ar_line_o,
    output logic [      OpW-1:0] ar_op_o,
    input  logic                 ar_take_i,
    input  logic                 r_valid_i,
    input  logic [      OpW-1:0] r_op_i,
    input  logic [NearDataW-1:0] r_data_i,
    input  logic                 r_error_i,

    // byte writes
    output logic                 aw_valid_o,
    output logic [LineAddrW-1:0] aw_line_o,
    output logic [      OpW-1:0] aw_op_o,
    output logic [          5:0] aw_byte_index_o,
    output logic [          7:0] aw_byte_o,
    input  logic                 aw_take_i,
    input  logic                 b_valid_i,
    input  logic [      OpW-1:0] b_op_i,
    input  logic                 b_error_i,

    // write errors of operations already answered
    output logic                 late_error_o,
    output logic [SyndromeW-1:0] late_syndrome_o,

    output logic [OpW:0] count_o,
    output logic         empty_o
);
  `include "mtc_assert.svh"

  typedef enum logic [2:0] {
    OpFree,
    OpNeedRead,
    OpReading,
    OpNeedWrite,
    OpWriting,
    OpDone
  } op_state_e;

  op_state_e [Ops-1:0]                state_q;
  logic      [Ops-1:0]                alloc_q;
  logic      [Ops-1:0]                keep_q;
  logic      [Ops-1:0]                drain_q;
  err_code_e [Ops-1:0]                error_q;
  logic      [Ops-1:0][   ClassW-1:0] class_q;
  logic      [Ops-1:0][  SectorW-1:0] index_q;
  logic      [Ops-1:0][LineAddrW-1:0] line_q;
  logic      [Ops-1:0][          7:0] byte_q;
  logic      [Ops-1:0]                answered_q;
  logic      [OpW-1:0]                head_q;
  logic      [OpW-1:0]                answer_q;
  logic      [OpW-1:0]                tail_q;
  logic      [  OpW:0]                count_q;
  logic      [  OpW:0]                waiting_q;

  logic                               push;
  logic                               pop;
  logic                               release_slot;

  assign op_ready_o   = count_q != (OpW + 1)'(Ops);
  assign push         = op_valid_i && op_ready_o;
  assign pop          = retire_valid_o && retire_ready_i;
  assign release_slot = count_q != '0 && answered_q[head_q] && state_q[head_q] == OpDone;

  // Same-line hazards against older operations
  logic [Ops-1:0] blocked;

  always_comb begin
    for (int unsigned slot = 0; slot < Ops; slot++) begin
      logic [OpW-1:0] age;
      age           = OpW'(slot) - head_q;
      blocked[slot] = 1'b0;
      for (int unsigned other = 0; other < Ops; other++) begin
        logic [OpW-1:0] other_age;
        other_age = OpW'(other) - head_q;
        if (other_age < age && state_q[other] != OpFree && state_q[other] != OpDone
            && line_q[other] == line_q[slot]) begin
          blocked[slot] = 1'b1;
        end
      end
    end
  end

  // Oldest read and oldest write
  always_comb begin
    ar_valid_o = 1'b0;
    ar_op_o    = '0;
    aw_valid_o = 1'b0;
    aw_op_o    = '0;
    for (int unsigned rank = Ops; rank > 0; rank--) begin
      logic [OpW-1:0] slot;
      slot = head_q + OpW'(rank - 1);
      if (state_q[slot] == OpNeedRead && !blocked[slot]) begin
        ar_valid_o = 1'b1;
        ar_op_o    = slot;
      end
      if (state_q[slot] == OpNeedWrite) begin
        aw_valid_o = 1'b1;
        aw_op_o    = slot;
      end
    end
  end

  assign ar_line_o       = line_q[ar_op_o];
  assign aw_line_o       = line_q[aw_op_o];
  assign aw_byte_index_o = index_q[aw_op_o][8:3];
  assign aw_byte_o       = byte_q[aw_op_o];

  // Bit check on the returned line
  logic [8:0] r_index;
  logic [7:0] r_byte;
  logic [7:0] r_mask;
  logic       r_bit;

  assign r_index = index_q[r_op_i][8:0];
  assign r_byte  = r_data_i[{r_index[8:3], 3'b000}+:8];
  assign r_mask  = 8'd1 << r_index[2:0];
  assign r_bit   = |(r_byte & r_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= '{default: OpFree};
      answered_q <= '0;
      head_q     <= '0;
      answer_q   <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      waiting_q  <= '0;
    end else begin
      if (push) begin
        state_q[tail_q]    <= (op_error_i != ErrNone) ? OpDone : OpNeedRead;
        answered_q[tail_q] <= 1'b0;
        tail_q             <= tail_q + 1'b1;
      end

      if (ar_valid_o && ar_take_i) state_q[ar_op_o] <= OpReading;
      if (aw_valid_o && aw_take_i) state_q[aw_op_o] <= OpWriting;

      if (r_valid_i) begin
        if (r_error_i || r_bit == alloc_q[r_op_i] || keep_q[r_op_i]) begin
          state_q[r_op_i] <= OpDone;
        end else begin
          state_q[r_op_i] <= OpNeedWrite;
        end
      end

      if (b_valid_i) state_q[b_op_i] <= OpDone;

      if (pop) begin
        answered_q[answer_q] <= 1'b1;
        answer_q             <= answer_q + 1'b1;
      end

      if (release_slot) begin
        state_q[head_q] <= OpFree;
        head_q          <= head_q + 1'b1;
      end

      count_q   <= count_q + (OpW + 1)'(push) - (OpW + 1)'(release_slot);
      waiting_q <= waiting_q + (OpW + 1)'(push) - (OpW + 1)'(pop);
    end
  end

  // Operation fields
  always_ff @(posedge clk_i) begin
    if (push) begin
      alloc_q[tail_q] <= op_alloc_i;
      keep_q[tail_q]  <= op_keep_i;
      drain_q[tail_q] <= op_drain_i;
      error_q[tail_q] <= op_error_i;
      class_q[tail_q] <= op_class_i;
      index_q[tail_q] <= op_index_i;
      line_q[tail_q]  <= op_line_i;
    end

    if (r_valid_i) begin
      byte_q[r_op_i] <= alloc_q[r_op_i] ? (r_byte | r_mask) : (r_byte & ~r_mask);
      if (r_error_i) begin
        error_q[r_op_i] <= ErrNearSlverr;
      end else if (r_bit == alloc_q[r_op_i]) begin
        error_q[r_op_i] <= alloc_q[r_op_i] ? ErrAllocDoubleUse : ErrAllocDoubleFree;
      end
    end

    if (b_valid_i && b_error_i) error_q[b_op_i] <= ErrNearSlverr;
  end

  assign count_o = count_q;
  assign empty_o = count_q == '0;

  // Slot probe
  always_comb begin
    probe_hit_o = 1'b0;
    for (int unsigned slot = 0; slot < Ops; slot++) begin
      if (state_q[slot] != OpFree && class_q[slot] == probe_class_i
          && index_q[slot] == probe_index_i) begin
        probe_hit_o = 1'b1;
      end
    end
  end

  // Retire
  // An operation is answered once its bit has been checked
  assign retire_valid_o  = waiting_q != '0
                         && (state_q[answer_q] == OpNeedWrite || state_q[answer_q] == OpWriting
                             || state_q[answer_q] == OpDone);
  assign retire_alloc_o = alloc_q[answer_q];
  assign retire_keep_o = keep_q[answer_q];
  assign retire_drain_o = drain_q[answer_q];
  assign retire_error_o = error_q[answer_q];
  assign retire_class_o = class_q[answer_q];
  assign retire_index_o = index_q[answer_q];

  assign late_error_o = b_valid_i && b_error_i && answered_q[b_op_i];
  assign late_syndrome_o = {class_q[b_op_i], index_q[b_op_i]};

  `MTC_ASSERT(CountInRange, count_q <= (OpW + 1)'(Ops), clk_i, rst_ni)
  `MTC_ASSERT(AnsweredWithinBuffer, waiting_q <= count_q, clk_i, rst_ni)
  `MTC_ASSERT(AnswerBeforeRelease, release_slot |-> answered_q[head_q], clk_i, rst_ni)
  `MTC_ASSERT(ReadExpected, r_valid_i |-> state_q[r_op_i] == OpReading, clk_i, rst_ni)
  `MTC_ASSERT(WriteResponseExpected, b_valid_i |-> state_q[b_op_i] == OpWriting, clk_i, rst_ni)
  `MTC_ASSERT(PushIntoFreeSlot, push |-> state_q[tail_q] == OpFree, clk_i, rst_ni)
  `MTC_ASSERT(OneReadPerLine, ar_valid_o |-> !blocked[ar_op_o], clk_i, rst_ni)
  `MTC_ASSERT(KeepOnlyOnFree, push |-> !(op_keep_i && (op_alloc_i || op_drain_i)), clk_i, rst_ni)
  `MTC_ASSERT(NoWriteForKeep, aw_valid_o |-> !keep_q[aw_op_o], clk_i, rst_ni)
endmodule
