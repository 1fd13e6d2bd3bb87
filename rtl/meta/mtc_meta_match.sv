// Tag compare and replacement choice of stage 1
module mtc_meta_match
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays),
    localparam int unsigned MshrBits = $clog2(Mshrs),
    localparam int unsigned TagW = PageW - SetBits
) (
    input logic       [     TagW-1:0] tag_i,
    input logic       [  SetBits-1:0] set_i,
    input way_row_t   [CacheWays-1:0] row_i,
    input way_flags_t [CacheWays-1:0] flags_i,
    input logic       [    PlruW-1:0] plru_i,
    input logic       [CacheWays-1:0] pinned_i,
    input logic                       failed_block_i,

    output logic                      hit_o,
    output logic         [  WayW-1:0] hit_way_o,
    output meta_fields_t              current_o,
    output logic         [MshrBits:0] set_limit_o,
    output logic                      victim_ok_o,
    output logic         [  WayW-1:0] victim_way_o,
    output logic                      victim_dirty_o,
    output logic         [ PageW-1:0] victim_page_o,
    output meta_fields_t              victim_fields_o
);
  logic [CacheWays-1:0] valid_ways;
  logic [          2:0] unpinned_count;

  // Hit
  always_comb begin
    hit_o          = 1'b0;
    hit_way_o      = '0;
    unpinned_count = '0;
    for (int way = CacheWays - 1; way >= 0; way--) begin
      valid_ways[way] = flags_i[way].valid;
      if (flags_i[way].valid && (row_i[way].tag[TagW-1:0] == tag_i)) begin
        hit_o     = 1'b1;
        hit_way_o = WayW'(way);
      end
      if (!pinned_i[way]) unpinned_count = unpinned_count + 1'b1;
    end
    current_o                = row_i[hit_way_o].fields;
    current_o.referenced     = flags_i[hit_way_o].referenced;
    current_o.incompressible = flags_i[hit_way_o].incompressible;

    // An entry whose table block can no longer be written reads as
    // QUARANTINED even while it is still cached
    if (failed_block_i) current_o = quarantined_fields();
    set_limit_o = (32'(unpinned_count) < SetMshrLimit) ? (MshrBits + 1)'(unpinned_count)
        : (MshrBits + 1)'(SetMshrLimit);
  end

  // Replacement: an empty way, else the pseudo-LRU way, else any unpinned way.
  // Locked ways are always valid, so an empty way is never pinned.
  always_comb begin
    victim_ok_o  = 1'b0;
    victim_way_o = '0;
    if (valid_ways != '1) begin
      victim_ok_o = 1'b1;
      for (int way = CacheWays - 1; way >= 0; way--) begin
        if (!valid_ways[way]) victim_way_o = WayW'(way);
      end
    end else if (!pinned_i[plru_victim(plru_i)]) begin
      victim_ok_o  = 1'b1;
      victim_way_o = plru_victim(plru_i);
    end else begin
      for (int way = CacheWays - 1; way >= 0; way--) begin
        if (!pinned_i[way]) begin
          victim_ok_o  = 1'b1;
          victim_way_o = WayW'(way);
        end
      end
    end
    victim_dirty_o                 = flags_i[victim_way_o].valid && flags_i[victim_way_o].dirty;
    victim_page_o                  = {row_i[victim_way_o].tag[TagW-1:0], set_i};
    victim_fields_o                = row_i[victim_way_o].fields;
    victim_fields_o.referenced     = flags_i[victim_way_o].referenced;
    victim_fields_o.incompressible = flags_i[victim_way_o].incompressible;
  end
endmodule
