// Per-class prefetch of checked slots. Each class has its own circular queue
// of PrefetchDepth entries, popped by requests and by the save drain and
// pushed by the retire stage. A probe compares one slot against every valid
// entry of its class, which is how a free of a prefetched slot is caught.
module mtc_alloc_prefetch
  import mtc_pkg::*;
#(
    parameter  int unsigned PrefetchDepth = mtc_pkg::PrefetchDepth,
    localparam int unsigned PtrW          = $clog2(PrefetchDepth),
    localparam int unsigned CountW        = PtrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic               push_i,
    input logic [ ClassW-1:0] push_class_i,
    input logic [SectorW-1:0] push_slot_i,

    input  logic [NumClasses-1:0] pop_i,
    input  logic [    ClassW-1:0] pop_class_i,
    output logic [   SectorW-1:0] pop_slot_o,

    input  logic [ ClassW-1:0] probe_class_i,
    input  logic [SectorW-1:0] probe_index_i,
    output logic               probe_hit_o,

    output logic [NumClasses-1:0][CountW-1:0] count_o,
    output logic [NumClasses-1:0][CountW-1:0] count_next_o
);
  `include "mtc_assert.svh"

  if (PrefetchDepth < 4 || PrefetchDepth > 32 || (1 << PtrW) != PrefetchDepth) begin : g_depth
    $error("PrefetchDepth must be a power of two from 4 to 32");
  end

  // The entries sit in flops rather than a RAM, because a probe reads every
  // entry of its class at once
  logic [NumClasses-1:0][PrefetchDepth-1:0][SectorW-1:0] slot_q;
  logic [NumClasses-1:0][PrefetchDepth-1:0]              valid_q;
  logic [NumClasses-1:0][         PtrW-1:0]              read_q;
  logic [NumClasses-1:0][         PtrW-1:0]              write_q;
  logic [NumClasses-1:0][       CountW-1:0]              count_q;
  logic [NumClasses-1:0]                                 push;

  assign pop_slot_o = slot_q[pop_class_i][read_q[pop_class_i]];
  assign count_o    = count_q;

  always_comb begin
    push = '0;
    if (push_i) push[push_class_i] = 1'b1;
  end

  always_comb begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      count_next_o[size_class] = count_q[size_class] + CountW'(push[size_class])
                               - CountW'(pop_i[size_class]);
      if (clear_i) count_next_o[size_class] = '0;
    end
  end

  // Pointers and valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      valid_q <= '0;
    end else begin
      count_q <= count_next_o;
      for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
        if (push[size_class]) begin
          valid_q[size_class][write_q[size_class]] <= 1'b1;
          write_q[size_class]                      <= write_q[size_class] + 1'b1;
        end
        if (pop_i[size_class]) begin
          valid_q[size_class][read_q[size_class]] <= 1'b0;
          read_q[size_class]                      <= read_q[size_class] + 1'b1;
        end
        if (clear_i) begin
          read_q[size_class]  <= '0;
          write_q[size_class] <= '0;
          valid_q[size_class] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
      if (push[size_class]) slot_q[size_class][write_q[size_class]] <= push_slot_i;
    end
  end

  // Probe
  logic [PrefetchDepth-1:0][SectorW-1:0] probe_slots;
  logic [PrefetchDepth-1:0]              probe_valid;

  assign probe_slots = slot_q[probe_class_i];
  assign probe_valid = valid_q[probe_class_i];

  always_comb begin
    probe_hit_o = 1'b0;
    for (int unsigned entry = 0; entry < PrefetchDepth; entry++) begin
      if (probe_valid[entry] && probe_slots[entry] == probe_index_i) probe_hit_o = 1'b1;
    end
  end

  // Assertions
  for (genvar size_class = 0; size_class < NumClasses; size_class++) begin : g_checks
    `MTC_ASSERT(PrefetchInRange, count_q[size_class] <= CountW'(PrefetchDepth), clk_i, rst_ni)
    `MTC_ASSERT(PrefetchNoUnderflow, !(pop_i[size_class] && count_q[size_class] == '0), clk_i,
                rst_ni)
    `MTC_ASSERT(
        PrefetchNoOverflow,
        !(push[size_class] && !pop_i[size_class] && count_q[size_class] == CountW'(PrefetchDepth)),
        clk_i, rst_ni)
    `MTC_ASSERT(PrefetchValidCount, $countones(valid_q[size_class]) == 32'(count_q[size_class]),
                clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // A slot never sits in a prefetch twice
  logic push_twice;

  always_comb begin
    push_twice = 1'b0;
    for (int unsigned entry = 0; entry < PrefetchDepth; entry++) begin
      if (valid_q[push_class_i][entry] && slot_q[push_class_i][entry] == push_slot_i
          && !(pop_i[push_class_i] && PtrW'(entry) == read_q[push_class_i])) begin
        push_twice = 1'b1;
      end
    end
  end

  `MTC_ASSERT(NoSlotTwiceInPrefetch, !(push_i && push_twice), clk_i, rst_ni)
`endif
endmodule
