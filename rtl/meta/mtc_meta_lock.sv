// Page lock table, one entry per job slot
module mtc_meta_lock
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned LockEntries = mtc_meta_pkg::LockEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // page and set of the stage 1 operation
    input  logic      [    PageW-1:0] page_i,
    output logic                      hit_o,
    output logic      [     JobW-1:0] hit_job_o,
    output job_kind_e                 hit_kind_o,
    output logic      [CacheWays-1:0] pinned_o,

    // lock named by a commit or unlock
    input  logic [ JobW-1:0] job_i,
    output logic             job_valid_o,
    output logic [PageW-1:0] job_page_o,
    output logic [ WayW-1:0] job_way_o,
    output logic             job_abort_o,

    // free entries
    input  logic [Jobs-1:0] job_slot_free_i,
    output logic            free_valid_o,
    output logic [JobW-1:0] free_job_o,
    output logic            free_spare_o,
    output logic            background_full_o,

    // updates from stage 1
    input logic                  take_i,
    input logic      [ JobW-1:0] take_job_i,
    input logic      [PageW-1:0] take_page_i,
    input logic      [ WayW-1:0] take_way_i,
    input job_kind_e             take_kind_i,
    input logic                  abort_i,
    input logic                  release_i,
    input logic      [ JobW-1:0] release_job_i,

    output logic [LockEntries-1:0]            valid_o,
    output logic [LockEntries-1:0][PageW-1:0] page_o,
    output logic [LockEntries-1:0][ WayW-1:0] way_o
);
  `include "mtc_assert.svh"

  localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays);
  localparam int unsigned EntryBits = $clog2(LockEntries);
  localparam int unsigned CountW = $clog2(LockEntries + 1);

  // Background jobs leave one entry for demand work. A reduced table lowers
  // the limit with it, to keep that entry.
  localparam int unsigned BackgroundLimit =
      (MaxBackgroundJobs < LockEntries) ? MaxBackgroundJobs : LockEntries - 1;

  logic      [LockEntries-1:0]            valid_q;
  logic      [LockEntries-1:0][PageW-1:0] page_q;
  logic      [LockEntries-1:0][ WayW-1:0] way_q;
  job_kind_e [LockEntries-1:0]            kind_q;
  logic      [LockEntries-1:0]            abort_q;

  // Lookups
  logic      [LockEntries-1:0]            page_match;
  logic      [     CountW-1:0]            background_count;
  logic      [     CountW-1:0]            free_count;

  always_comb begin
    hit_o            = 1'b0;
    hit_job_o        = '0;
    pinned_o         = '0;
    free_valid_o     = 1'b0;
    free_job_o       = '0;
    background_count = '0;
    free_count       = '0;
    for (int job = LockEntries - 1; job >= 0; job--) begin
      page_match[job] = valid_q[job] && (page_q[job] == page_i);
      if (page_match[job]) begin
        hit_o     = 1'b1;
        hit_job_o = JobW'(job);
      end
      if (valid_q[job] && (page_q[job][SetBits-1:0] == page_i[SetBits-1:0])) begin
        pinned_o[way_q[job]] = 1'b1;
      end
      if (!valid_q[job] && job_slot_free_i[job]) begin
        free_valid_o = 1'b1;
        free_job_o   = JobW'(job);
        free_count   = free_count + 1'b1;
      end
      if (valid_q[job] && (kind_q[job] == JobDemote || kind_q[job] == JobPromoteBg)) begin
        background_count = background_count + 1'b1;
      end
    end
  end

  // A job number past a reduced table names no lock
  logic [EntryBits-1:0] job_entry;
  logic [EntryBits-1:0] hit_entry;
  logic [EntryBits-1:0] take_entry;
  logic [EntryBits-1:0] release_entry;

  assign job_entry         = EntryBits'(job_i);
  assign hit_entry         = EntryBits'(hit_job_o);
  assign take_entry        = EntryBits'(take_job_i);
  assign release_entry     = EntryBits'(release_job_i);

  assign hit_kind_o        = kind_q[hit_entry];
  assign background_full_o = (32'(background_count) >= BackgroundLimit);
  assign free_spare_o      = (free_count > CountW'(1));
  assign job_valid_o       = valid_q[job_entry] && (32'(job_i) < LockEntries);
  assign job_page_o        = page_q[job_entry];
  assign job_way_o         = way_q[job_entry];
  assign job_abort_o       = abort_q[job_entry];
  assign valid_o           = valid_q;
  assign page_o            = page_q;
  assign way_o             = way_q;

  // Updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      page_q  <= '0;
      way_q   <= '0;
      kind_q  <= '{default: JobPromoteRead};
      abort_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      if (take_i) begin
        valid_q[take_entry] <= 1'b1;
        page_q[take_entry]  <= take_page_i;
        way_q[take_entry]   <= take_way_i;
        kind_q[take_entry]  <= take_kind_i;
        abort_q[take_entry] <= 1'b0;
      end
      if (abort_i) abort_q[hit_entry] <= 1'b1;
      if (release_i) valid_q[release_entry] <= 1'b0;
    end
  end

  // Invariants
  for (genvar first = 0; first < LockEntries; first++) begin : g_unique
    for (genvar second = first + 1; second < LockEntries; second++) begin : g_pair
      `MTC_ASSERT(PageLockedOnce,
                  !(valid_q[first] && valid_q[second] && (page_q[first] == page_q[second])), clk_i,
                  rst_ni)
    end
  end

  `MTC_ASSERT(TakeFreeEntry, !(take_i && valid_q[take_entry]), clk_i, rst_ni)
  `MTC_ASSERT(TakeInTable, !(take_i && 32'(take_job_i) >= LockEntries), clk_i, rst_ni)
  `MTC_ASSERT(TakeFreeSlot, !(take_i && !job_slot_free_i[take_job_i]), clk_i, rst_ni)
  `MTC_ASSERT(SpareIsFree, free_spare_o |-> free_valid_o, clk_i, rst_ni)
  `MTC_ASSERT(AbortNeedsLock, !(abort_i && !hit_o), clk_i, rst_ni)

  // Every lock stays, on its page, until its own release or a clear
  for (genvar job = 0; job < LockEntries; job++) begin : g_kept
    `MTC_ASSERT(LockKeptUntilRelease,
                valid_q[job] && !clear_i && !(release_i && release_job_i == JobW'(job))
                |=> valid_q[job] && $stable(
                    page_q[job]
                ),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(ReleaseHeldLock,
              release_i |-> valid_q[release_entry] && 32'(release_job_i) < LockEntries, clk_i,
              rst_ni)
  `MTC_ASSERT(TakeUnlockedPage, take_i && take_page_i == page_i |-> !hit_o, clk_i, rst_ni)
endmodule
