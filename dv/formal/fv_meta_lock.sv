// Formal harness of the page lock table, with one watched page and one
// watched lock entry. The stage 1 contract of the metadata pipeline is
// assumed at the ports.
module fv_meta_lock
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             clear_i,
  input logic [PageW-1:0] page_i,
  input logic [JobW-1:0]  job_i,
  input logic [Jobs-1:0]  job_slot_free_i,
  input logic             take_i,
  input logic [WayW-1:0]  take_way_i,
  input job_kind_e        take_kind_i,
  input logic             abort_i,
  input logic             release_i,
  input logic [PageW-1:0] watch_page_i,
  input logic [JobW-1:0]  watch_job_i
);
  // Reduced cache, full lock table
  localparam int unsigned CacheEntries = 256;
  localparam int unsigned LockEntries = mtc_meta_pkg::LockEntries;

  logic                       hit;
  logic [JobW-1:0]            hit_job;
  job_kind_e                  hit_kind;
  logic [CacheWays-1:0]       pinned;
  logic                       job_valid;
  logic [PageW-1:0]           job_page;
  logic [WayW-1:0]            job_way;
  logic                       job_abort;
  logic                       free_valid;
  logic [JobW-1:0]            free_job;
  logic                       free_spare;
  logic                       background_full;
  logic [LockEntries-1:0]            valid;
  logic [LockEntries-1:0][PageW-1:0] page;
  logic [LockEntries-1:0][WayW-1:0]  way;

  mtc_meta_lock #(
    .CacheEntries(CacheEntries),
    .CacheWays   (CacheWays),
    .LockEntries (LockEntries)
  ) u_lock (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .page_i           (page_i),
    .hit_o            (hit),
    .hit_job_o        (hit_job),
    .hit_kind_o       (hit_kind),
    .pinned_o         (pinned),
    .job_i            (job_i),
    .job_valid_o      (job_valid),
    .job_page_o       (job_page),
    .job_way_o        (job_way),
    .job_abort_o      (job_abort),
    .job_slot_free_i  (job_slot_free_i),
    .free_valid_o     (free_valid),
    .free_job_o       (free_job),
    .free_spare_o     (free_spare),
    .background_full_o(background_full),
    .take_i           (take_i),
    .take_job_i       (free_job),
    .take_page_i      (page_i),
    .take_way_i       (take_way_i),
    .take_kind_i      (take_kind_i),
    .abort_i          (abort_i),
    .release_i        (release_i),
    .release_job_i    (job_i),
    .valid_o          (valid),
    .page_o           (page),
    .way_o            (way)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // The watched page and entry are fixed
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (watch_page_i == $past(watch_page_i));
      assume (watch_job_i == $past(watch_job_i));
    end
  end

  // Four pages are enough to collide, so the upper page bits stay zero
  localparam int unsigned SmallPageW = 2;

  always_comb begin
    assume (page_i[PageW-1:SmallPageW] == '0);
    assume (watch_page_i[PageW-1:SmallPageW] == '0);
  end

  // Stage 1 contract: a take uses the free entry for a page that the same
  // lookup found unlocked, an abort names a locked page, and a commit or
  // unlock acts only on an entry it found held
  always_comb begin
    if (take_i) assume (free_valid && !hit);
    if (abort_i) assume (hit);
    if (release_i) assume (job_valid);
  end

  // Watched entry: held from its take until its own release or a clear
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (clear_i) held_q <= 1'b0;
    else if (release_i && job_i == watch_job_i) held_q <= 1'b0;
    else if (take_i && free_job == watch_job_i) held_q <= 1'b1;
  end

  // Locks on the watched page
  logic [2:0] page_locks;

  always_comb begin
    page_locks = '0;
    for (int job = 0; job < LockEntries; job++) begin
      if (valid[job] && page[job] == watch_page_i) page_locks = page_locks + 1'b1;
    end
  end

  // Entries a job could take
  logic [2:0] free_entries;

  always_comb begin
    free_entries = '0;
    for (int job = 0; job < LockEntries; job++) begin
      if (!valid[job] && job_slot_free_i[job]) free_entries = free_entries + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (free_spare == (free_entries >= 3'd2));
      assert (free_valid == (free_entries != 3'd0));
      if (free_valid) assert (!valid[free_job] && job_slot_free_i[free_job]);
      assert (page_locks <= 3'd1);
      assert (valid[watch_job_i] == held_q);
      if (take_i && free_job == watch_job_i) assert (!held_q);
      if (hit && page_i == watch_page_i) assert (page_locks == 3'd1);
    end
  end
endmodule
