// Miss status holding registers. A miss either copies its entry from the
// victim buffer or reads the 64-byte table line that holds it. The line comes
// back through the fill checker, and the MSHR then waits for the pipeline to
// take its fill. A fill that finds no usable way parks until an unlock or a
// victim buffer slot frees.
module mtc_meta_mshr
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    localparam int unsigned MshrBits = $clog2(Mshrs)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,
    input logic     clear_i,

    // lookups by the stage 1 operation
    input  logic [ PageW-1:0] page_i,
    output logic              match_o,
    output logic [MshrBits:0] set_count_o,
    output logic              free_valid_o,

    // allocation by stage 1
    input logic                         alloc_i,
    input logic         [NearAddrW-1:0] alloc_addr_i,
    input requester_t                   alloc_requester_i,
    input logic                         alloc_copy_i,
    input meta_fields_t                 alloc_fields_i,

    // fills offered to stage 0
    output logic                ready_o,
    output logic [MshrBits-1:0] ready_index_o,
    output logic [   PageW-1:0] ready_page_o,
    input  logic                inject_i,

    // the fill in stage 1
    input  logic         [MshrBits-1:0] fill_index_i,
    output meta_fields_t                fill_fields_o,
    output logic                        fill_dirty_o,
    output requester_t                  fill_requester_o,
    input  logic                        fill_done_i,
    input  logic                        fill_park_i,
    input  logic                        unpark_i,

    output logic idle_o,

    // failed table ranges
    output logic [BlockW-1:0] range_block_o,
    input  logic              range_hit_i,

    // near reads
    output logic     ar_valid_o,
    output near_ax_t ar_o,
    input  logic     ar_ready_i,
    input  logic     r_valid_i,
    input  near_r_t  r_i,

    output err_report_t err_o
);
  `include "mtc_assert.svh"

  localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays);

  mshr_state_e  [   Mshrs-1:0]                state_q;
  logic         [   Mshrs-1:0][    PageW-1:0] page_q;
  logic         [   Mshrs-1:0][NearAddrW-1:0] addr_q;
  requester_t   [   Mshrs-1:0]                requester_q;
  meta_fields_t [   Mshrs-1:0]                fields_q;
  logic         [   Mshrs-1:0]                dirty_q;

  // Free entry and lookups
  logic         [MshrBits-1:0]                free_index;
  logic         [MshrBits-1:0]                read_index;
  logic                                       read_valid;

  always_comb begin
    match_o       = 1'b0;
    set_count_o   = '0;
    free_valid_o  = 1'b0;
    free_index    = '0;
    ready_o       = 1'b0;
    ready_index_o = '0;
    read_valid    = 1'b0;
    read_index    = '0;
    idle_o        = 1'b1;
    for (int index = Mshrs - 1; index >= 0; index--) begin
      if (state_q[index] == MshrFree) begin
        free_valid_o = 1'b1;
        free_index   = MshrBits'(index);
      end else begin
        if (page_q[index] == page_i) match_o = 1'b1;
        if (page_q[index][SetBits-1:0] == page_i[SetBits-1:0]) set_count_o = set_count_o + 1'b1;
      end
      if (state_q[index] == MshrReady) begin
        ready_o       = 1'b1;
        ready_index_o = MshrBits'(index);
      end
      if (state_q[index] == MshrNeedRead) begin
        read_valid = 1'b1;
        read_index = MshrBits'(index);
      end
      if (state_q[index] != MshrFree && state_q[index] != MshrParked) idle_o = 1'b0;
    end
  end

  assign ready_page_o     = page_q[ready_index_o];
  assign fill_fields_o    = fields_q[fill_index_i];
  assign fill_dirty_o     = dirty_q[fill_index_i];
  assign fill_requester_o = requester_q[fill_index_i];

  // Read issue
  logic     ar_valid_q;
  near_ax_t ar_q;
  logic     ar_load;
  logic     ar_skip;

  assign range_block_o = entry_block(addr_q[read_index]);
  assign ar_load       = read_valid && !range_hit_i && (!ar_valid_q || ar_ready_i);
  assign ar_skip       = read_valid && range_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q.id    <= NearIdW'({NearKindFill, (NearTagW - 2)'(read_index)});
      ar_q.addr  <= {addr_q[read_index][NearAddrW-1:6], 6'd0};
      ar_q.len   <= '0;
      ar_q.size  <= SizeLine;
      ar_q.burst <= BurstIncr;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // Returned line
  logic                       beat_valid_q;
  logic        [MshrBits-1:0] beat_index_q;
  meta_entry_t                beat_entry_q;
  logic                       beat_slverr_q;
  logic        [MshrBits-1:0] r_index;
  logic                       r_fill;

  assign r_index = r_i.id[MshrBits-1:0];
  assign r_fill  = r_valid_i && (r_i.id[NearTagW-1:NearTagW-2] == NearKindFill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= r_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fill) begin
      beat_index_q  <= r_index;
      beat_entry_q  <= r_i.data[{addr_q[r_index][5:4], 7'd0}+:EntryW];
      beat_slverr_q <= (r_i.resp == RespSlverr) || (r_i.resp == RespDecerr);
    end
  end

  logic                         checked_valid;
  logic         [ MshrBits-1:0] checked_index;
  meta_fields_t                 checked_fields;
  logic                         checked_dirty;
  err_code_e                    checked_code;
  logic         [SyndromeW-1:0] checked_syndrome;

  mtc_meta_check #(
      .Mshrs(Mshrs)
  ) u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .valid_i   (beat_valid_q),
      .index_i   (beat_index_q),
      .entry_i   (beat_entry_q),
      .slverr_i  (beat_slverr_q),
      .valid_o   (checked_valid),
      .index_o   (checked_index),
      .fields_o  (checked_fields),
      .dirty_o   (checked_dirty),
      .code_o    (checked_code),
      .syndrome_o(checked_syndrome)
  );

  // Error report of a checked fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid       <= checked_valid && (checked_code != ErrNone);
      err_o.code        <= checked_code;
      err_o.page        <= page_q[checked_index];
      err_o.syndrome    <= checked_syndrome;
      err_o.quarantined <= (checked_code != ErrMetaCorrected);
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: MshrFree};
      page_q      <= '0;
      addr_q      <= '0;
      requester_q <= '0;
      fields_q    <= '0;
      dirty_q     <= '0;
    end else begin
      if (alloc_i) begin
        state_q[free_index]     <= alloc_copy_i ? MshrReady : MshrNeedRead;
        page_q[free_index]      <= page_i;
        addr_q[free_index]      <= alloc_addr_i;
        requester_q[free_index] <= alloc_requester_i;
        fields_q[free_index]    <= alloc_fields_i;
        dirty_q[free_index]     <= 1'b0;
      end

      if (ar_load) state_q[read_index] <= MshrWaitRead;
      if (ar_skip) begin
        state_q[read_index]  <= MshrReady;
        fields_q[read_index] <= quarantined_fields();
        dirty_q[read_index]  <= 1'b0;
      end

      if (checked_valid) begin
        state_q[checked_index]  <= MshrReady;
        fields_q[checked_index] <= checked_fields;
        dirty_q[checked_index]  <= checked_dirty;
      end

      if (inject_i) state_q[ready_index_o] <= MshrFilling;

      if (unpark_i) begin
        for (int index = 0; index < Mshrs; index++) begin
          if (state_q[index] == MshrParked) state_q[index] <= MshrReady;
        end
      end

      if (fill_done_i) state_q[fill_index_i] <= MshrFree;
      if (fill_park_i) state_q[fill_index_i] <= unpark_i ? MshrReady : MshrParked;

      if (clear_i) begin
        for (int index = 0; index < Mshrs; index++) begin
          if (state_q[index] == MshrParked) state_q[index] <= MshrFree;
        end
      end
    end
  end

  // Invariants
  `MTC_ASSERT(AllocFree, !(alloc_i && !free_valid_o), clk_i, rst_ni)
  `MTC_ASSERT(AllocNew, !(alloc_i && match_o), clk_i, rst_ni)
  `MTC_ASSERT(BeatExpected, !(r_fill && state_q[r_index] != MshrWaitRead), clk_i, rst_ni)
  `MTC_ASSERT(FillFromFilling,
              !((fill_done_i || fill_park_i) && state_q[fill_index_i] != MshrFilling), clk_i,
              rst_ni)
  `MTC_ASSERT(FillSingleBeat, !r_fill || r_i.last, clk_i, rst_ni)
  `MTC_ASSERT(SetCountInRange, set_count_o <= (MshrBits + 1)'(SetMshrLimit), clk_i, rst_ni)
  `MTC_ASSERT(StateKnown, !$isunknown(state_q), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(ArStable, ar_valid_o, ar_ready_i, ar_o, clk_i, rst_ni)

  for (genvar first = 0; first < Mshrs; first++) begin : g_unique
    for (genvar second = first + 1; second < Mshrs; second++) begin : g_pair
      `MTC_ASSERT(PageMissedOnce,
                  !(state_q[first] != MshrFree && state_q[second] != MshrFree
                    && page_q[first] == page_q[second]),
                  clk_i, rst_ni)
    end
  end
endmodule
