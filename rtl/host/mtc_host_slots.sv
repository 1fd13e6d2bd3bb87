// Line slot ring of a data buffer. Each transaction takes a contiguous run of
// slots at the tail. Slots are freed in any order, and the tail only moves
// into a run of free slots, so a slot freed ahead of an older one waits until
// the tail comes round to it.
module mtc_host_slots
  import mtc_pkg::*;
#(
    parameter int unsigned Slots = 64,
    parameter int unsigned Frees = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alloc_i,
    input  logic [  $clog2(Slots):0]                    alloc_count_i,
    output logic [$clog2(Slots)-1:0]                    base_o,
    output logic [  $clog2(Slots):0]                    free_run_o,
    input  logic [        Frees-1:0]                    free_i,
    input  logic [        Frees-1:0][$clog2(Slots)-1:0] free_base_i,
    input  logic [        Frees-1:0][  $clog2(Slots):0] free_count_i
);
  `include "mtc_assert.svh"

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = SlotW + 1;

  logic [ Slots-1:0]             busy_q;
  logic [ Slots-1:0]             busy_d;
  logic [ SlotW-1:0]             tail_q;
  logic [ SlotW-1:0]             tail_d;
  logic [CountW-1:0]             free_run_q;
  logic [CountW-1:0]             free_run_d;
  logic [ Slots-1:0]             alloc_mask;
  logic [ Slots-1:0]             free_mask;
  logic [ Slots-1:0]             rotated;
  logic [ Slots-1:0]             kept;
  logic [CountW-1:0]             run_from_tail;

  logic [ Frees-1:0]             free_q;
  logic [ Frees-1:0][ SlotW-1:0] free_base_q;
  logic [ Frees-1:0][CountW-1:0] free_count_q;

  function automatic logic [Slots-1:0] range_mask(input logic [SlotW-1:0] base,
                                                  input logic [CountW-1:0] count);
    logic [Slots-1:0] ones;
    ones = (count >= CountW'(Slots)) ? '1 : ((Slots'(1) << count) - Slots'(1));
    return (ones << base) | (ones >> (CountW'(Slots) - CountW'(base)));
  endfunction

  assign alloc_mask = alloc_i ? range_mask(tail_q, alloc_count_i) : '0;

  // Frees are registered and take effect one cycle late. This keeps the
  // release picks of the trackers out of the free-run search.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '0;
      free_base_q  <= '0;
      free_count_q <= '0;
    end else begin
      free_q       <= free_i;
      free_base_q  <= free_base_i;
      free_count_q <= free_count_i;
    end
  end

  always_comb begin
    free_mask = '0;
    for (int i = 0; i < Frees; i++) begin
      if (free_q[i]) free_mask |= range_mask(free_base_q[i], free_count_q[i]);
    end
  end

  assign kept    = busy_q & ~free_mask;
  assign busy_d  = kept | alloc_mask;
  assign tail_d  = alloc_i ? tail_q + alloc_count_i[SlotW-1:0] : tail_q;

  // Free run from the new tail, registered so that acceptance reads a flop.
  // The search runs from the old tail, and an allocation takes the front of
  // that run, so it only shortens the result and stays out of the search.
  assign rotated = (kept >> tail_q) | (kept << (CountW'(Slots) - {1'b0, tail_q}));

  always_comb begin
    run_from_tail = CountW'(Slots);
    for (int i = Slots - 1; i >= 0; i--) begin
      if (rotated[i]) run_from_tail = CountW'(i);
    end
  end

  assign free_run_d = alloc_i ? run_from_tail - alloc_count_i : run_from_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      tail_q     <= '0;
      free_run_q <= CountW'(Slots);
    end else begin
      busy_q     <= busy_d;
      tail_q     <= tail_d;
      free_run_q <= free_run_d;
    end
  end

  assign base_o     = tail_q;
  assign free_run_o = free_run_q;

  `MTC_ASSERT(AllocFits, alloc_i |-> alloc_count_i <= free_run_q && alloc_count_i != '0, clk_i,
              rst_ni)
  `MTC_ASSERT(AllocOnlyFree, (alloc_mask & busy_q & ~free_mask) == '0, clk_i, rst_ni)
  `MTC_ASSERT(FreeOnlyBusy, (free_mask & ~busy_q) == '0, clk_i, rst_ni)
  `MTC_ASSERT(NoDoubleFree, (Frees < 2) || !(free_q[0] && free_q[Frees-1]) || ((range_mask(
              free_base_q[0], free_count_q[0]) & range_mask(
              free_base_q[Frees-1], free_count_q[Frees-1])) == '0), clk_i, rst_ni)
endmodule
