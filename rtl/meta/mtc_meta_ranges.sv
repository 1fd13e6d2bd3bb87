// List of table ranges whose write-backs failed for good. Each range is an
// aligned power-of-two run of 4 KiB table blocks (a base and a mask). When the
// list is full, a new block is merged into the range that grows least, so the
// list can only cover more of the table, never forget a failed block. Entries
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

  logic [FailedRanges-1:0]             valid_q;
  logic [FailedRanges-1:0][BlockW-1:0] base_q;
  logic [FailedRanges-1:0][BlockW-1:0] mask_q;

  function automatic logic covers(input logic valid, input logic [BlockW-1:0] base,
                                  input logic [BlockW-1:0] mask, input logic [BlockW-1:0] block);
    return valid && (((base ^ block) & mask) == '0);
  endfunction

  // Queries
  always_comb begin
    lookup_hit_o = 1'b0;
    fill_hit_o   = 1'b0;
    write_hit_o  = 1'b0;
    insert_new_o = 1'b0;
    for (int range = 0; range < FailedRanges; range++) begin
      lookup_hit_o |= covers(valid_q[range], base_q[range], mask_q[range], lookup_block_i);
      fill_hit_o |= covers(valid_q[range], base_q[range], mask_q[range], fill_block_i);
      write_hit_o |= covers(valid_q[range], base_q[range], mask_q[range], write_block_i);
    end
    insert_new_o = insert_i;
    for (int range = 0; range < FailedRanges; range++) begin
      if (covers(valid_q[range], base_q[range], mask_q[range], insert_block_i)) begin
        insert_new_o = 1'b0;
      end
    end
  end

  // Merge choice. The spread of each range is smeared down in log steps, and
  // the widest merged mask is picked by a tree in which ties keep the lower
  // range.
  localparam int unsigned RangeW = $clog2(FailedRanges);

  logic [  FailedRanges-1:0][BlockW-1:0] merged_mask;
  logic                                  free_valid;
  logic [        RangeW-1:0]             free_range;
  logic [        RangeW-1:0]             merge_range;
  logic [2*FailedRanges-1:1][BlockW-1:0] best_mask;
  logic [2*FailedRanges-1:1][RangeW-1:0] best_range;

  always_comb begin
    free_valid = 1'b0;
    free_range = '0;
    for (int range = FailedRanges - 1; range >= 0; range--) begin
      logic [BlockW-1:0] spread;
      spread = (base_q[range] ^ insert_block_i) & mask_q[range];
      for (int shift = 1; shift < BlockW; shift *= 2) begin
        spread = spread | (spread >> shift);
      end
      merged_mask[range] = mask_q[range] & ~spread;
      if (!valid_q[range]) begin
        free_valid = 1'b1;
        free_range = RangeW'(range);
      end
    end
  end

  always_comb begin
    for (int range = 0; range < FailedRanges; range++) begin
      best_mask[FailedRanges+range]  = merged_mask[range];
      best_range[FailedRanges+range] = RangeW'(range);
    end
    for (int node = FailedRanges - 1; node >= 1; node--) begin
      if (best_mask[2*node+1] > best_mask[2*node]) begin
        best_mask[node]  = best_mask[2*node+1];
        best_range[node] = best_range[2*node+1];
      end else begin
        best_mask[node]  = best_mask[2*node];
        best_range[node] = best_range[2*node];
      end
    end
  end

  assign merge_range = best_range[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      base_q  <= '0;
      mask_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (insert_new_o) begin
      if (free_valid) begin
        valid_q[free_range] <= 1'b1;
        base_q[free_range]  <= insert_block_i;
        mask_q[free_range]  <= '1;
      end else begin
        base_q[merge_range] <= base_q[merge_range] & merged_mask[merge_range];
        mask_q[merge_range] <= merged_mask[merge_range];
      end
    end
  end

  `MTC_ASSERT_INIT(RangesPowerOfTwo, (1 << RangeW) == FailedRanges)
  `MTC_ASSERT(BaseAligned, (base_q[0] & ~mask_q[0]) == '0 || !valid_q[0], clk_i, rst_ni)
endmodule
