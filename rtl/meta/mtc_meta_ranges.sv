// List of table blocks whose write-backs failed for good, kept as up to eight
// runs of consecutive 4 KiB blocks (first and last block index). A failed block
// next to a run extends it, and one that touches no run takes a free slot. With
// every slot in use, it joins the run with the smallest gap, and the blocks in
// between count as failed too, so the list never forgets a failed block. Entries
// in a covered block read as QUARANTINED, even while cached, and are dropped
// instead of written back.
module mtc_meta_ranges
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic [BlockW-1:0] lookup_block_i,
    output logic              lookup_hit_o,
    input  logic [BlockW-1:0] fill_block_i,
    output logic              fill_hit_o,
    input  logic [BlockW-1:0] write_block_i,
    output logic              write_hit_o,

    input  logic              insert_i,
    input  logic [BlockW-1:0] insert_block_i,
    output logic              insert_new_o
);
  `include "mtc_assert.svh"

  localparam int unsigned RunW = $clog2(FailedRanges);

  logic [FailedRanges-1:0]             valid_q;
  logic [FailedRanges-1:0][BlockW-1:0] first_q;
  logic [FailedRanges-1:0][BlockW-1:0] last_q;

  localparam int unsigned CompareW = 2 ** $clog2(BlockW);

  // The membership compares sit on the fill and write-back paths, and the
  // flow maps a plain magnitude compare to a ripple chain of one cell a bit,
  // so we build it as a tree of greater and less flags, log2 levels deep
  function automatic logic greater(input logic [BlockW-1:0] left, input logic [BlockW-1:0] right);
    logic [CompareW-1:0] above_bits;
    logic [CompareW-1:0] below_bits;
    above_bits             = '0;
    below_bits             = '0;
    above_bits[BlockW-1:0] = left & ~right;
    below_bits[BlockW-1:0] = ~left & right;
    for (int span = 1; span < CompareW; span = span * 2) begin
      for (int low = 0; low + span < CompareW; low = low + 2 * span) begin
        above_bits[low] = above_bits[low+span] || (!below_bits[low+span] && above_bits[low]);
        below_bits[low] = below_bits[low+span] || (!above_bits[low+span] && below_bits[low]);
      end
    end
    return above_bits[0];
  endfunction

  function automatic logic covers(input logic valid, input logic [BlockW-1:0] first,
                                  input logic [BlockW-1:0] last, input logic [BlockW-1:0] block);
    return valid && !greater(first, block) && !greater(block, last);
  endfunction

  // Queries
  always_comb begin
    lookup_hit_o = 1'b0;
    fill_hit_o   = 1'b0;
    write_hit_o  = 1'b0;
    for (int run = 0; run < FailedRanges; run++) begin
      lookup_hit_o |= covers(valid_q[run], first_q[run], last_q[run], lookup_block_i);
      fill_hit_o |= covers(valid_q[run], first_q[run], last_q[run], fill_block_i);
      write_hit_o |= covers(valid_q[run], first_q[run], last_q[run], write_block_i);
    end
  end

  // Gap to each run
  logic [FailedRanges-1:0]             below;
  logic [FailedRanges-1:0]             above;
  logic [FailedRanges-1:0][BlockW-1:0] gap;
  logic                                covered;
  logic                                touching;
  logic                                free_valid;
  logic [        RunW-1:0]             free_run;

  always_comb begin
    covered    = 1'b0;
    touching   = 1'b0;
    free_valid = 1'b0;
    free_run   = '0;
    for (int run = FailedRanges - 1; run >= 0; run--) begin
      below[run] = insert_block_i < first_q[run];
      above[run] = insert_block_i > last_q[run];
      gap[run]   = below[run] ? first_q[run] - insert_block_i : insert_block_i - last_q[run];
      if (valid_q[run] && !below[run] && !above[run]) covered = 1'b1;
      if (valid_q[run] && gap[run] == BlockW'(1)) touching = 1'b1;
      if (!valid_q[run]) begin
        gap[run]   = '1;
        free_valid = 1'b1;
        free_run   = RunW'(run);
      end
    end
  end

  assign insert_new_o = insert_i && !covered;

  // Nearest run. A touching run has gap 1, so it is always the nearest. Two runs
  // can tie only with the block between them, and then the run below the block
  // wins, because its key has a zero in the low bit.
  logic [2*FailedRanges-1:1][BlockW:0] best_gap;
  logic [2*FailedRanges-1:1][RunW-1:0] best_run;
  logic                                extend;
  logic [          RunW-1:0]           near_run;

  always_comb begin
    for (int run = 0; run < FailedRanges; run++) begin
      best_gap[FailedRanges+run] = {gap[run], below[run]};
      best_run[FailedRanges+run] = RunW'(run);
    end
    for (int node = FailedRanges - 1; node >= 1; node--) begin
      if (best_gap[2*node+1] < best_gap[2*node]) begin
        best_gap[node] = best_gap[2*node+1];
        best_run[node] = best_run[2*node+1];
      end else begin
        best_gap[node] = best_gap[2*node];
        best_run[node] = best_run[2*node];
      end
    end
  end

  assign near_run = best_run[1];
  assign extend   = insert_new_o && (touching || !free_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (extend) begin
      if (below[near_run]) begin
        first_q[near_run] <= insert_block_i;
      end else begin
        last_q[near_run] <= insert_block_i;
      end
    end else if (insert_new_o) begin
      valid_q[free_run] <= 1'b1;
      first_q[free_run] <= insert_block_i;
      last_q[free_run]  <= insert_block_i;
    end
  end

  // Invariants
  logic              inserted_q;
  logic [BlockW-1:0] inserted_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inserted_q       <= 1'b0;
      inserted_block_q <= '0;
    end else begin
      inserted_q       <= insert_i && !clear_i;
      inserted_block_q <= insert_block_i;
    end
  end

  logic inserted_covered;

  always_comb begin
    inserted_covered = 1'b0;
    for (int run = 0; run < FailedRanges; run++) begin
      inserted_covered |= covers(valid_q[run], first_q[run], last_q[run], inserted_block_q);
    end
  end

  for (genvar run = 0; run < FailedRanges; run++) begin : g_run
    `MTC_ASSERT(RunOrdered, !valid_q[run] || first_q[run] <= last_q[run], clk_i, rst_ni)
    `MTC_ASSERT(RunOnlyGrows,
                valid_q[run] && !clear_i |=> valid_q[run] && first_q[run] <= $past(
                    first_q[run]
                ) && last_q[run] >= $past(
                    last_q[run]
                ),
                clk_i, rst_ni)
    for (genvar other = run + 1; other < FailedRanges; other++) begin : g_other
      `MTC_ASSERT(RunsApart,
                  !(valid_q[run] && valid_q[other])
                  || first_q[run] > last_q[other] || first_q[other] > last_q[run],
                  clk_i, rst_ni)
    end
  end

  `MTC_ASSERT(InsertKept, !inserted_q || inserted_covered, clk_i, rst_ni)
  `MTC_ASSERT(NearestIsValid, !extend || valid_q[near_run], clk_i, rst_ni)
endmodule
