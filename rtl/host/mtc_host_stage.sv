// Checks of a staged AR or AW against the page count, the enable and one set
// of trackers. Only pages are compared in the handshake cycle, because the
// line range depends on the burst size, which comes late on the port. The
// lines are compared from the staged range in the allocation cycle.
module mtc_host_stage
  import mtc_pkg::*;
#(
    parameter int unsigned N = 32,
    // A tracker of the set allocated in the stage's own allocation cycle is
    // older when set, and younger (left out of the waits) when clear
    parameter bit NewIsOlder = 1'b1,
    localparam int unsigned TagW = $clog2(N)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    input logic             taken_i,
    input logic [PageW-1:0] page_i,
    input logic             alloc_i,
    input logic [PageW-1:0] stage_page_i,
    input logic [LineW-1:0] stage_first_i,
    input logic [LineW-1:0] stage_last_i,

    input logic [    N-1:0]            hazard_i,
    input logic [    N-1:0][PageW-1:0] page_set_i,
    input logic [    N-1:0][LineW-1:0] first_set_i,
    input logic [    N-1:0][LineW-1:0] last_set_i,
    input logic [    N-1:0]            done_i,
    input logic                        new_i,
    input logic [ TagW-1:0]            new_tag_i,
    input logic [PageW-1:0]            new_page_i,
    input logic [LineW-1:0]            new_first_i,
    input logic [LineW-1:0]            new_last_i,

    output logic         decerr_o,
    output logic         disabled_o,
    output logic         waits_o,
    output logic [N-1:0] deps_o
);
  `include "mtc_assert.svh"

  function automatic logic overlaps(input logic [LineW-1:0] a_first, input logic [LineW-1:0] a_last,
                                    input logic [LineW-1:0] b_first,
                                    input logic [LineW-1:0] b_last);
    return !(a_last < b_first || b_last < a_first);
  endfunction

  // Page count and enable. A disabled block answers SLVERR even outside the
  // page count.
  logic decerr_q;
  logic disabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decerr_q   <= 1'b0;
      disabled_q <= 1'b0;
    end else if (taken_i) begin
      decerr_q   <= cfg_i.enable && ({1'b0, page_i} >= cfg_i.page_count);
      disabled_q <= !cfg_i.enable;
    end
  end

  assign decerr_o   = decerr_q;
  assign disabled_o = disabled_q;

  // Page matches, kept with the staged request
  logic [N-1:0] accept_pages;
  logic [N-1:0] stage_pages_q;
  logic [N-1:0] stage_pages_d;
  logic [N-1:0] staged_pages;
  logic [N-1:0] line_deps;
  logic [N-1:0] staged_deps;
  logic         new_page_match;
  logic         new_overlaps;
  logic         new_waits;

  always_comb begin
    accept_pages = hazard_i & ~done_i;
    for (int t = 0; t < N; t++) begin
      if (page_set_i[t] != page_i) accept_pages[t] = 1'b0;
    end
    if (new_i) accept_pages[new_tag_i] = new_page_i == page_i;
  end

  assign new_page_match = new_page_i == stage_page_i;
  assign new_overlaps   = overlaps(new_first_i, new_last_i, stage_first_i, stage_last_i);

  always_comb begin
    staged_pages = stage_pages_q;
    if (new_i) staged_pages[new_tag_i] = new_page_match;
  end

  assign stage_pages_d = taken_i ? accept_pages : (alloc_i ? '0 : staged_pages);

  // Line compare. A tracker whose done pulse comes in this cycle has already
  // dropped its hazard flag, so it no longer holds the stage back.
  always_comb begin
    line_deps = '0;
    for (int t = 0; t < N; t++) begin
      if (stage_pages_q[t] && hazard_i[t] && !done_i[t] && overlaps(
              first_set_i[t], last_set_i[t], stage_first_i, stage_last_i
          )) begin
        line_deps[t] = 1'b1;
      end
    end
  end

  // The new tracker's tag comes out of a free-tracker search, so it is kept
  // out of the wait decision, which feeds the lookup request
  assign new_waits = NewIsOlder && new_i && new_page_match && new_overlaps;
  assign waits_o   = (line_deps != '0) || new_waits;

  always_comb begin
    staged_deps = line_deps;
    if (new_waits) staged_deps[new_tag_i] = 1'b1;
  end
  assign deps_o = (decerr_q || disabled_q) ? '0 : staged_deps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_pages_q <= '0;
    else stage_pages_q <= stage_pages_d;
  end

  `MTC_ASSERT(NewTrackerWasFree, new_i |-> !hazard_i[new_tag_i], clk_i, rst_ni)
endmodule
