// Read trackers of the host port. An AR is accepted when a tracker and a
// contiguous run of read buffer slots for every line it touches are free.
// It looks up its page at once, or after every older overlapping write has
// its B, and then reads its lines with one full-line INCR burst on the near
// port or takes them forwarded from a demand job. R beats are built from the
// slots by mtc_host_read_data.
module mtc_host_read
  import mtc_pkg::*;
#(
    parameter int unsigned ReadTrackers = mtc_pkg::ReadTrackers,
    parameter int unsigned WriteTrackers = mtc_pkg::WriteTrackers,
    parameter int unsigned ReadSlots = mtc_pkg::ReadSlots,
    localparam int unsigned ReadTagW = $clog2(ReadTrackers),
    localparam int unsigned WriteTagW = $clog2(WriteTrackers)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mtc_cfg_t cfg_i,
    input  logic     active_i,
    input  logic     hold_i,
    output logic     stage_valid_o,

    input  logic     ar_valid_i,
    input  host_ax_t ar_i,
    output logic     ar_ready_o,
    output logic     r_valid_o,
    output host_r_t  r_o,
    input  logic     r_ready_i,

    // write trackers, for the hazard check
    input logic [WriteTrackers-1:0]            wr_hazard_i,
    input logic [WriteTrackers-1:0][PageW-1:0] wr_page_i,
    input logic [WriteTrackers-1:0][LineW-1:0] wr_first_i,
    input logic [WriteTrackers-1:0][LineW-1:0] wr_last_i,
    input logic [WriteTrackers-1:0]            wr_done_i,
    input logic                                wr_alloc_i,
    input logic [    WriteTagW-1:0]            wr_alloc_tag_i,
    input logic [        PageW-1:0]            wr_alloc_page_i,
    input logic [        LineW-1:0]            wr_alloc_first_i,
    input logic [        LineW-1:0]            wr_alloc_last_i,

    // read trackers, for the write hazard check and the drain queries
    output logic [ReadTrackers-1:0]             hazard_o,
    output logic [ReadTrackers-1:0][ PageW-1:0] page_o,
    output logic [ReadTrackers-1:0][ LineW-1:0] first_o,
    output logic [ReadTrackers-1:0][ LineW-1:0] last_o,
    output logic [ReadTrackers-1:0]             done_o,
    output logic [ReadTrackers-1:0]             xlat_o,
    output logic [ReadTrackers-1:0][FrameW-1:0] frame_o,
    output logic                                alloc_o,
    output logic [    ReadTagW-1:0]             alloc_tag_o,
    output logic [       PageW-1:0]             alloc_page_o,
    output logic [       LineW-1:0]             alloc_first_o,
    output logic [       LineW-1:0]             alloc_last_o,
    output logic [       PageW-1:0]             accept_page_o,
    output logic [       LineW-1:0]             accept_first_o,
    output logic [       LineW-1:0]             accept_last_o,

    // metadata lookups
    output logic                          new_lookup_o,
    output logic       [    ReadTagW-1:0] new_tag_o,
    output logic       [       PageW-1:0] new_page_o,
    output logic       [       LineW-1:0] new_first_o,
    output logic       [       LineW-1:0] new_last_o,
    output logic                          pending_valid_o,
    output logic       [    ReadTagW-1:0] pending_tag_o,
    output logic       [       PageW-1:0] pending_page_o,
    output logic       [       LineW-1:0] pending_first_o,
    output logic       [       LineW-1:0] pending_last_o,
    input  logic                          issue_i,
    input  logic                          queued_i,
    input  logic       [    ReadTagW-1:0] queued_tag_i,
    input  logic       [    ReadTagW-1:0] issue_tag_i,
    input  meta_rsp_t                     meta_rsp_i,
    input  meta_wake_t                    meta_wake_i,
    input  logic                          tick_i,
    output logic       [ReadTrackers-1:0] stale_o,

    input fwd_line_t fwd_i,

    output logic     near_ar_valid_o,
    output near_ax_t near_ar_o,
    input  logic     near_ar_ready_i,
    input  logic     near_r_valid_i,
    input  near_r_t  near_r_i,

    output logic             err_o,
    output logic [PageW-1:0] err_page_o
);
  `include "mtc_assert.svh"

  localparam int unsigned SlotW = $clog2(ReadSlots);
  localparam int unsigned SlotCountW = SlotW + 1;

  typedef enum logic [2:0] {
    RdFree,
    RdHazard,
    RdLookup,
    RdNear,
    RdJob,
    RdNoData
  } rd_state_e;

  // Fields fixed at allocation
  typedef struct packed {
    host_txn_t        txn;
    logic [SlotW-1:0] base;
    logic [SlotW-1:0] start_slot;
  } rd_fixed_t;

  typedef struct packed {
    rd_state_e                state;
    logic [FrameW-1:0]        frame;
    logic [SlotW-1:0]         near_slot;
    logic [LineCountW-1:0]    lines_in;
    axi_resp_e                resp;
    logic                     poison;
    logic                     has_pred;
    logic [ReadTagW-1:0]      pred;
    logic                     is_tail;
    logic                     started;
    logic                     start_in;
    logic                     data_done;
    logic                     err_sent;
    logic [WriteTrackers-1:0] deps;
  } rd_entry_t;

  rd_fixed_t [ReadTrackers-1:0] fixed_q;
  rd_entry_t [ReadTrackers-1:0] entry_q;
  rd_entry_t [ReadTrackers-1:0] entry_d;
  logic                         stage_valid_q;
  host_txn_t                    stage_q;
  host_txn_t                    decoded;

  mtc_host_decode u_decode (
      .ax_i (ar_i),
      .txn_o(decoded)
  );

  // Allocation
  logic                         alloc;
  logic                         ar_taken;
  logic                         tracker_free;
  logic     [     ReadTagW-1:0] alloc_tag;
  logic     [        SlotW-1:0] slot_base;
  logic     [   SlotCountW-1:0] slot_free_run;
  logic                         alloc_decerr;
  logic                         alloc_disabled;
  logic                         alloc_waits;
  logic     [WriteTrackers-1:0] alloc_deps;
  logic                         pred_found;
  logic     [     ReadTagW-1:0] pred_tag;
  logic     [ ReadTrackers-1:0] lookup_start;
  logic     [ ReadTrackers-1:0] lookup_busy;
  logic     [ ReadTrackers-1:0] lookup_ok;
  logic     [ ReadTrackers-1:0] lookup_job;
  logic     [ ReadTrackers-1:0] lookup_fail;
  logic     [ ReadTrackers-1:0] lookup_timeout;
  logic     [ ReadTrackers-1:0] lookup_job_heard;
  logic     [ ReadTrackers-1:0] fwd_owned;
  logic     [ ReadTrackers-1:0] released;
  logic     [ ReadTrackers-1:0] data_done_now;
  logic     [ ReadTrackers-1:0] looking;
  logic     [ ReadTrackers-1:0] lookup_pending;

  // Near AR
  logic                         near_push;
  logic     [     ReadTagW-1:0] near_push_tag;
  logic                         near_queue_full;
  logic                         near_queue_empty;
  logic     [     ReadTagW-1:0] near_queue_tag;
  logic                         near_queue_pop;
  logic                         near_queue_push;
  logic                         near_ar_load;
  logic                         near_ar_valid_q;
  near_ax_t                     near_ar_q;
  logic     [     ReadTagW-1:0] near_ar_tag;
  logic     [       FrameW-1:0] near_ar_frame;

  // Read data side
  logic                         release_valid;
  logic     [     ReadTagW-1:0] release_tag;
  logic     [ ReadTrackers-1:0] r_eligible;
  logic                         pick_take;
  logic                         slot_write;
  logic     [        SlotW-1:0] slot_write_index;
  logic                         slot_write_poison;
  logic                         fwd_write;
  logic     [        SlotW-1:0] fwd_write_index;
  logic     [        SlotW-1:0] near_tag_slot;

  // Any free tracker, apart from the search for the lowest one, because the
  // lookup request waits on it
  logic     [ ReadTrackers-1:0] tracker_idle;

  for (genvar i = 0; i < ReadTrackers; i++) begin : g_idle
    assign tracker_idle[i] = entry_q[i].state == RdFree;
  end

  always_comb begin
    tracker_free = 1'b0;
    if (tracker_idle != '0) tracker_free = 1'b1;
  end

  always_comb begin
    alloc_tag = '0;
    for (int i = ReadTrackers - 1; i >= 0; i--) begin
      if (tracker_idle[i]) alloc_tag = ReadTagW'(i);
    end
  end

  assign alloc = stage_valid_q && tracker_free && (stage_q.count <= LineCountW'(slot_free_run)) &&
      !hold_i;
  assign stage_valid_o = stage_valid_q;
  assign ar_ready_o = active_i && (!stage_valid_q || alloc);
  assign ar_taken = ar_valid_i && ar_ready_o;

  // Page count, enable and older overlapping writes. A write allocated while
  // the AR waits is taken as older. A younger one can allocate ahead of the
  // AR only when the two share no line, so it never becomes a dependency.
  mtc_host_stage #(
      .N         (WriteTrackers),
      .NewIsOlder(1'b1)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .taken_i      (ar_taken),
      .page_i       (decoded.page),
      .alloc_i      (alloc),
      .stage_page_i (stage_q.page),
      .stage_first_i(stage_q.first),
      .stage_last_i (stage_q.last),
      .hazard_i     (wr_hazard_i),
      .page_set_i   (wr_page_i),
      .first_set_i  (wr_first_i),
      .last_set_i   (wr_last_i),
      .done_i       (wr_done_i),
      .new_i        (wr_alloc_i),
      .new_tag_i    (wr_alloc_tag_i),
      .new_page_i   (wr_alloc_page_i),
      .new_first_i  (wr_alloc_first_i),
      .new_last_i   (wr_alloc_last_i),
      .decerr_o     (alloc_decerr),
      .disabled_o   (alloc_disabled),
      .waits_o      (alloc_waits),
      .deps_o       (alloc_deps)
  );

  // Same-ID predecessor. A read waits for the youngest older read of its ID
  // only until that one starts its beats, because the beat builder sends one
  // burst at a time. The predecessor is found in the handshake cycle and
  // dropped from the stage once it starts.
  logic                accept_pred_found;
  logic [ReadTagW-1:0] accept_pred_tag;
  logic                stage_pred_q;
  logic                stage_pred_d;
  logic [ReadTagW-1:0] stage_pred_tag_q;
  logic [ReadTagW-1:0] stage_pred_tag_d;
  logic [ReadTagW-1:0] pick_tag;

  always_comb begin
    accept_pred_found = 1'b0;
    accept_pred_tag   = '0;
    for (int i = 0; i < ReadTrackers; i++) begin
      if (entry_q[i].state != RdFree && entry_q[i].is_tail && !entry_q[i].started &&
          fixed_q[i].txn.id == decoded.id) begin
        accept_pred_found = 1'b1;
        accept_pred_tag   = ReadTagW'(i);
      end
    end
    if (alloc && stage_q.id == decoded.id) begin
      accept_pred_found = 1'b1;
      accept_pred_tag   = alloc_tag;
    end
  end

  assign pred_found = stage_pred_q && !(pick_take && pick_tag == stage_pred_tag_q);
  assign pred_tag = stage_pred_tag_q;
  assign stage_pred_tag_d = ar_taken ? accept_pred_tag : stage_pred_tag_q;
  assign stage_pred_d = ar_taken ? (accept_pred_found && !(pick_take && pick_tag == accept_pred_tag))
                                 : (pred_found && !alloc);

  assign new_lookup_o = alloc && !alloc_decerr && !alloc_disabled && !alloc_waits;

  // A read allocated this cycle, for the write stage
  assign alloc_o = alloc && !alloc_decerr && !alloc_disabled;
  assign alloc_tag_o = alloc_tag;
  assign alloc_page_o = stage_q.page;
  assign alloc_first_o = stage_q.first;
  assign alloc_last_o = stage_q.last;
  assign accept_page_o = decoded.page;
  assign accept_first_o = decoded.first;
  assign accept_last_o = decoded.last;
  assign new_tag_o = alloc_tag;
  assign new_page_o = stage_q.page;
  assign new_first_o = stage_q.first;
  assign new_last_o = stage_q.last;

  mtc_host_slots #(
      .Slots(ReadSlots),
      .Frees(1)
  ) u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc),
      .alloc_count_i(SlotCountW'(stage_q.count)),
      .base_o       (slot_base),
      .free_run_o   (slot_free_run),
      .free_i       (release_valid),
      .free_base_i  (fixed_q[release_tag].base),
      .free_count_i (SlotCountW'(fixed_q[release_tag].txn.count))
  );

  // Lookup of each tracker
  for (genvar i = 0; i < ReadTrackers; i++) begin : g_lookup
    logic [PageW-1:0] lookup_page;

    assign lookup_page = (alloc && alloc_tag == ReadTagW'(i)) ? stage_q.page : fixed_q[i].txn.page;

    mtc_host_lookup #(
        .IsWrite(1'b0)
    ) u_lookup (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .expired_i  (1'b0),
        .start_i    (lookup_start[i]),
        .issue_i    (issue_i && issue_tag_i == ReadTagW'(i)),
        .rsp_valid_i(meta_rsp_i.valid && meta_rsp_i.tag[ReadTagW-1:0] == ReadTagW'(i)),
        .status_i   (meta_rsp_i.status),
        .reason_i   (meta_rsp_i.reason),
        .page_i     (lookup_page),
        .tag_i      (MetaTagW'(i)),
        .wake_i     (meta_wake_i),
        .tick_i     (tick_i),
        .pending_o  (lookup_pending[i]),
        .busy_o     (lookup_busy[i]),
        .job_heard_o(lookup_job_heard[i]),
        .ok_o       (lookup_ok[i]),
        .job_o      (lookup_job[i]),
        .fail_o     (lookup_fail[i]),
        .timeout_o  (lookup_timeout[i]),
        .no_frame_o (),
        .stale_o    (stale_o[i])
    );
  end

  // Forwarded lines are registered before they are counted and written. The
  // tag picks one of the trackers' line ranges and slot bases, and that mux
  // with the checks behind it does not fit after a port's input delay.
  fwd_line_t fwd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fwd_q <= '0;
    else fwd_q <= fwd_i;
  end

  // Shared events, decoded once
  logic [ReadTagW-1:0] near_tag;
  logic [ReadTagW-1:0] fwd_tag;
  logic                near_error;
  logic                fwd_in_range;

  assign near_tag = near_r_i.id[ReadTagW-1:0];
  assign fwd_tag = fwd_q.tag[ReadTagW-1:0];
  assign near_tag_slot = entry_q[near_tag].near_slot;
  assign near_error = near_r_i.resp[1];
  assign fwd_in_range = fwd_q.line >= fixed_q[fwd_tag].txn.first &&
                        fwd_q.line <= fixed_q[fwd_tag].txn.last;
  assign slot_write = near_r_valid_i && entry_q[near_tag].state == RdNear;
  assign slot_write_index = near_tag_slot;
  assign slot_write_poison = near_error;
  assign fwd_write = fwd_q.valid && fwd_owned[fwd_tag] && fwd_in_range;
  assign fwd_write_index = fixed_q[fwd_tag].base + SlotW'(fwd_q.line - fixed_q[fwd_tag].txn.first);
  assign err_o = near_r_valid_i && near_error && !entry_q[near_tag].err_sent;
  assign err_page_o = fixed_q[near_tag].txn.page;

  // An answer carries the tag of its tracker, so the one that goes to near AR
  // needs no search
  assign near_push = (lookup_ok != '0) && meta_rsp_i.fields.state == PageNear;
  assign near_push_tag = meta_rsp_i.tag[ReadTagW-1:0];

  // Tracker state, one entry at a time
  for (genvar i = 0; i < ReadTrackers; i++) begin : g_entry
    logic near_hit;
    logic fwd_hit;
    logic alloc_hit;

    assign near_hit  = near_r_valid_i && near_tag == ReadTagW'(i);
    assign fwd_hit   = fwd_write && fwd_tag == ReadTagW'(i);
    assign alloc_hit = alloc && alloc_tag == ReadTagW'(i);

    always_comb begin
      entry_d[i]       = entry_q[i];
      lookup_start[i]  = 1'b0;
      data_done_now[i] = 1'b0;

      // Hazards clear as older writes finish
      entry_d[i].deps  = entry_q[i].deps & ~wr_done_i;
      if (entry_q[i].state == RdHazard && entry_d[i].deps == '0) begin
        entry_d[i].state = RdLookup;
        lookup_start[i]  = 1'b1;
      end

      // Same-ID predecessor started
      if (entry_q[i].has_pred && pick_take && entry_q[i].pred == pick_tag) begin
        entry_d[i].has_pred = 1'b0;
      end
      if (alloc && pred_found && pred_tag == ReadTagW'(i)) entry_d[i].is_tail = 1'b0;
      if (pick_take && pick_tag == ReadTagW'(i)) entry_d[i].started = 1'b1;

      // Lookup answers
      if (lookup_ok[i]) begin
        entry_d[i].state     = RdNoData;
        entry_d[i].data_done = 1'b1;
        data_done_now[i]     = 1'b1;
        unique case (meta_rsp_i.fields.state)
          PageNear: begin
            entry_d[i].state     = RdNear;
            entry_d[i].frame     = meta_rsp_i.fields.frame;
            entry_d[i].data_done = 1'b0;
            data_done_now[i]     = 1'b0;
          end
          PageZero: begin
            entry_d[i].resp   = RespOkay;
            entry_d[i].poison = 1'b0;
          end
          default: begin
            entry_d[i].resp   = RespSlverr;
            entry_d[i].poison = 1'b1;
          end
        endcase
      end
      if (lookup_job[i]) entry_d[i].state = RdJob;
      if (lookup_fail[i] || lookup_timeout[i]) begin
        entry_d[i].state     = RdNoData;
        entry_d[i].resp      = RespSlverr;
        entry_d[i].poison    = 1'b1;
        entry_d[i].data_done = 1'b1;
        data_done_now[i]     = 1'b1;
      end

      // Near R beats land in the next slot
      if (near_hit) begin
        entry_d[i].near_slot = entry_q[i].near_slot + SlotW'(1);
        if (entry_q[i].near_slot == fixed_q[i].start_slot) entry_d[i].start_in = 1'b1;
        if (near_r_i.last) begin
          entry_d[i].data_done = 1'b1;
          data_done_now[i]     = 1'b1;
        end
        if (near_error) entry_d[i].err_sent = 1'b1;
      end

      // Forwarded lines land in the slot of their line
      if (fwd_hit) begin
        entry_d[i].lines_in = entry_q[i].lines_in + LineCountW'(1);
        if (fwd_write_index == fixed_q[i].start_slot) entry_d[i].start_in = 1'b1;
        if (entry_q[i].lines_in + LineCountW'(1) == fixed_q[i].txn.count) begin
          entry_d[i].data_done = 1'b1;
          data_done_now[i]     = 1'b1;
        end
      end

      // Last R beat handed on. The other fields are set again on allocation.
      if (released[i]) entry_d[i].state = RdFree;

      // New transaction
      if (alloc_hit) begin
        entry_d[i].near_slot = slot_base;
        entry_d[i].lines_in  = '0;
        entry_d[i].resp      = RespOkay;
        entry_d[i].poison    = 1'b0;
        entry_d[i].has_pred  = pred_found;
        entry_d[i].pred      = pred_tag;
        entry_d[i].is_tail   = 1'b1;
        entry_d[i].started   = 1'b0;
        entry_d[i].start_in  = 1'b0;
        entry_d[i].data_done = 1'b0;
        entry_d[i].err_sent  = 1'b0;
        entry_d[i].deps      = alloc_deps;
        if (alloc_decerr) begin
          entry_d[i].state     = RdNoData;
          entry_d[i].resp      = RespDecerr;
          entry_d[i].data_done = 1'b1;
        end else if (alloc_disabled) begin
          entry_d[i].state     = RdNoData;
          entry_d[i].resp      = RespSlverr;
          entry_d[i].poison    = 1'b1;
          entry_d[i].data_done = 1'b1;
        end else if (alloc_waits) begin
          entry_d[i].state = RdHazard;
        end else begin
          entry_d[i].state = RdLookup;
          lookup_start[i]  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ReadTrackers; i++) begin
        entry_q[i] <= '0;
        fixed_q[i] <= '0;
      end
      stage_valid_q    <= 1'b0;
      stage_q          <= '0;
      stage_pred_q     <= 1'b0;
      stage_pred_tag_q <= '0;
    end else begin
      entry_q          <= entry_d;
      stage_valid_q    <= ar_taken || (stage_valid_q && !alloc);
      stage_pred_q     <= stage_pred_d;
      stage_pred_tag_q <= stage_pred_tag_d;
      if (ar_taken) stage_q <= decoded;
      for (int i = 0; i < ReadTrackers; i++) begin
        if (alloc && alloc_tag == ReadTagW'(i)) begin
          fixed_q[i].txn        <= stage_q;
          fixed_q[i].base       <= slot_base;
          fixed_q[i].start_slot <= slot_base + SlotW'(stage_q.start - stage_q.first);
        end
      end
    end
  end

  // Near AR issue. A fresh hit goes straight to the AR register when
  // nothing older is queued, to keep the hit latency.
  assign near_ar_load = !near_ar_valid_q || near_ar_ready_i;
  assign near_queue_pop = near_ar_load && !near_queue_empty;
  assign near_queue_push = near_push && !(near_ar_load && near_queue_empty);
  assign near_ar_tag = near_queue_empty ? near_push_tag : near_queue_tag;
  assign near_ar_frame = near_queue_empty ? meta_rsp_i.fields.frame : entry_q[near_queue_tag].frame;

  mtc_fifo #(
      .Width(ReadTagW),
      .Depth(ReadTrackers)
  ) u_near_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (near_queue_push),
      .data_i (near_push_tag),
      .full_o (near_queue_full),
      .pop_i  (near_queue_pop),
      .data_o (near_queue_tag),
      .empty_o(near_queue_empty),
      .count_o()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_ar_valid_q <= 1'b0;
      near_ar_q       <= '0;
    end else if (near_ar_load) begin
      near_ar_valid_q <= near_queue_pop || near_push;
      near_ar_q.id <= NearIdW'(near_ar_tag);
      near_ar_q.addr <= frame_line_addr(
          cfg_i.frame_base, near_ar_frame, fixed_q[near_ar_tag].txn.first
      );
      near_ar_q.len <= 8'(fixed_q[near_ar_tag].txn.count - LineCountW'(1));
      near_ar_q.size <= SizeLine;
      near_ar_q.burst <= BurstIncr;
    end
  end

  assign near_ar_valid_o = near_ar_valid_q;
  assign near_ar_o       = near_ar_q;

  // R beats, oldest ready transaction first. Picking by age keeps the slot
  // ring draining in order, which a round robin over tracker numbers does not.
  // Ages count allocations since each tracker's own, kept in registers so
  // the two oldest-first picks start from flops instead of subtractors
  logic [ReadTrackers-1:0][ReadTagW:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (alloc) begin
      for (int i = 0; i < ReadTrackers; i++) begin
        if (alloc_tag == ReadTagW'(i)) age_q[i] <= (ReadTagW + 1)'(1);
        else age_q[i] <= age_q[i] + (ReadTagW + 1)'(1);
      end
    end
  end

  for (genvar i = 0; i < ReadTrackers; i++) begin : g_eligible
    assign r_eligible[i] = !entry_q[i].has_pred && !entry_q[i].started &&
                           ((entry_q[i].state == RdNoData) ||
                            ((entry_q[i].state == RdNear || entry_q[i].state == RdJob) &&
                             entry_q[i].start_in));
  end

  logic                 pick_valid;
  logic [ReadSlots-1:0] slot_filled;

  mtc_host_read_data #(
      .ReadTrackers(ReadTrackers),
      .ReadSlots   (ReadSlots)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .r_valid_o        (r_valid_o),
      .r_o              (r_o),
      .r_ready_i        (r_ready_i),
      .pick_valid_i     (pick_valid),
      .pick_tag_i       (pick_tag),
      .pick_take_o      (pick_take),
      .pick_id_i        (fixed_q[pick_tag].txn.id),
      .pick_addr_i      (fixed_q[pick_tag].txn.addr),
      .pick_wrap_mask_i (fixed_q[pick_tag].txn.wrap_mask),
      .pick_size_i      (fixed_q[pick_tag].txn.size),
      .pick_fixed_i     (fixed_q[pick_tag].txn.fixed),
      .pick_len_i       (fixed_q[pick_tag].txn.len),
      .pick_base_i      (fixed_q[pick_tag].base),
      .pick_first_i     (fixed_q[pick_tag].txn.first),
      .pick_start_slot_i(fixed_q[pick_tag].start_slot),
      .pick_no_data_i   (entry_q[pick_tag].state == RdNoData),
      .pick_resp_i      (entry_q[pick_tag].resp),
      .pick_poison_i    (entry_q[pick_tag].poison),
      .release_o        (release_valid),
      .release_tag_o    (release_tag),
      .alloc_i          (alloc),
      .alloc_base_i     (slot_base),
      .alloc_count_i    (stage_q.count),
      .near_write_i     (slot_write),
      .near_index_i     (slot_write_index),
      .near_data_i      (near_r_i.data),
      .near_poison_i    (slot_write_poison),
      .fwd_write_i      (fwd_write),
      .fwd_index_i      (fwd_write_index),
      .fwd_data_i       (fwd_q.data),
      .fwd_poison_i     (fwd_q.poison),
      .filled_o         (slot_filled)
  );

  // The oldest ready transaction is picked a cycle ahead, and a ready entry
  // stays ready until it is taken. When no pick is waiting, the lowest ready
  // tracker goes at once, so a read that becomes ready on an idle port does
  // not lose a cycle.
  logic                oldest_valid;
  logic [ReadTagW-1:0] oldest_tag;
  logic                ahead_q;
  logic [ReadTagW-1:0] ahead_tag_q;
  logic                first_valid;
  logic [ReadTagW-1:0] first_tag;

  mtc_host_oldest #(
      .N   (ReadTrackers),
      .AgeW(ReadTagW + 1)
  ) u_pick (
      .request_i(r_eligible),
      .age_i    (age_q),
      .valid_o  (oldest_valid),
      .index_o  (oldest_tag)
  );

  always_comb begin
    first_valid = 1'b0;
    first_tag   = '0;
    for (int i = ReadTrackers - 1; i >= 0; i--) begin
      if (r_eligible[i]) begin
        first_valid = 1'b1;
        first_tag   = ReadTagW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q     <= 1'b0;
      ahead_tag_q <= '0;
    end else begin
      ahead_q     <= oldest_valid && !(pick_take && pick_tag == oldest_tag);
      ahead_tag_q <= oldest_tag;
    end
  end

  assign pick_valid = ahead_q || first_valid;
  assign pick_tag   = ahead_q ? ahead_tag_q : first_tag;

  // Replayed lookups go oldest first too, so near reads leave in about the
  // order the ARs came. The pick is registered, and the request fields are
  // read behind it, as a waiting tracker is never allocated. The pick leaves
  // out the tracker it shows now, and a shown tracker that was issued in the
  // cycle before is dropped at the output.
  logic [ReadTrackers-1:0] replay_request;
  logic                    replay_valid;
  logic [    ReadTagW-1:0] replay_tag;
  logic                    pending_valid_q;
  logic [    ReadTagW-1:0] pending_tag_q;

  for (genvar i = 0; i < ReadTrackers; i++) begin : g_replay
    assign replay_request[i] = lookup_pending[i] &&
                               !(pending_valid_q && pending_tag_q == ReadTagW'(i)) &&
                               !(queued_i && queued_tag_i == ReadTagW'(i));
  end

  mtc_host_oldest #(
      .N   (ReadTrackers),
      .AgeW(ReadTagW + 1)
  ) u_pending_pick (
      .request_i(replay_request),
      .age_i    (age_q),
      .valid_o  (replay_valid),
      .index_o  (replay_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_tag_q   <= '0;
    end else begin
      pending_valid_q <= replay_valid;
      pending_tag_q   <= replay_tag;
    end
  end

  assign pending_valid_o = pending_valid_q && lookup_pending[pending_tag_q] &&
                           !(queued_i && queued_tag_i == pending_tag_q);
  assign pending_tag_o = pending_tag_q;
  assign pending_page_o = fixed_q[pending_tag_q].txn.page;
  assign pending_first_o = fixed_q[pending_tag_q].txn.first;
  assign pending_last_o = fixed_q[pending_tag_q].txn.last;

  // A read takes forwarded lines as soon as its lookup has heard that the
  // fill started its job. The answer that moves it to RdJob can come later,
  // behind a replay queue, and the job does not wait for it.
  for (genvar i = 0; i < ReadTrackers; i++) begin : g_fwd_owned
    assign fwd_owned[i] = entry_q[i].state == RdJob ||
                          (entry_q[i].state == RdLookup && lookup_job_heard[i]);
  end

  for (genvar i = 0; i < ReadTrackers; i++) begin : g_export
    assign released[i] = release_valid && release_tag == ReadTagW'(i);
    assign hazard_o[i] = entry_q[i].state != RdFree && !entry_q[i].data_done;
    assign page_o[i]   = fixed_q[i].txn.page;
    assign first_o[i]  = fixed_q[i].txn.first;
    assign last_o[i]   = fixed_q[i].txn.last;
    assign xlat_o[i]   = entry_q[i].state == RdNear && !entry_q[i].data_done;
    assign frame_o[i]  = entry_q[i].frame;
    assign looking[i]  = entry_q[i].state == RdLookup;
  end

  // Finished reads are told to the write side a cycle late, to keep near R
  // beats and forwarded lines out of the write lookup start
  logic [ReadTrackers-1:0] data_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_done_q <= '0;
    else data_done_q <= data_done_now;
  end

  assign done_o = data_done_q;

  // Checks
  logic [$clog2(ReadTrackers+1)-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int i = 0; i < ReadTrackers; i++) begin
      busy_count += ($bits(busy_count))'(entry_q[i].state != RdFree);
    end
  end

  `MTC_ASSERT(TrackerCountInRange, busy_count <= ($bits(busy_count))'(ReadTrackers), clk_i, rst_ni)
  // A burst with more lines than there are slots is never allocated. Only a
  // reduced ReadSlots allows one, and its traffic must stay within that many
  // lines per burst.
  `MTC_ASSERT(BurstFitsSlots, stage_valid_q |-> stage_q.count <= LineCountW'(ReadSlots), clk_i,
              rst_ni)
  `MTC_ASSERT(NearQueueNeverFull, !(near_queue_push && near_queue_full), clk_i, rst_ni)
  `MTC_ASSERT(NearBeatOwned, near_r_valid_i |-> entry_q[near_r_i.id[ReadTagW-1:0]].state == RdNear,
              clk_i, rst_ni)
  `MTC_ASSERT(ForwardOwned, fwd_q.valid |-> fwd_write, clk_i, rst_ni)
  `MTC_ASSERT(ForwardSlotEmpty, fwd_write |-> !slot_filled[fwd_write_index], clk_i, rst_ni)
  `MTC_ASSERT(NearSlotEmpty, slot_write |-> !slot_filled[slot_write_index], clk_i, rst_ni)
  `MTC_ASSERT(AnswerWhileLooking, ((lookup_ok | lookup_job | lookup_fail) & ~looking) == '0, clk_i,
              rst_ni)
  `MTC_ASSERT(ReadLookupAnswer, meta_rsp_i.valid |-> meta_rsp_i.op == MetaLookupRead, clk_i, rst_ni)
  `MTC_ASSERT(ReleaseBusy, release_valid |-> entry_q[release_tag].state != RdFree, clk_i, rst_ni)
  `MTC_ASSERT(ReleaseStarted, release_valid |-> entry_q[release_tag].started || pick_take, clk_i,
              rst_ni)
  `MTC_ASSERT(AllocFree, alloc |-> !lookup_busy[alloc_tag], clk_i, rst_ni)
  `MTC_ASSERT(PickAheadReady, ahead_q |-> r_eligible[ahead_tag_q], clk_i, rst_ni)
  `MTC_ASSERT(
      StagedPredWaits,
      stage_pred_q |-> entry_q[stage_pred_tag_q].state != RdFree && !entry_q[stage_pred_tag_q].started,
      clk_i, rst_ni)
  `MTC_ASSERT_STABLE(NearArStable, near_ar_valid_o, near_ar_ready_i, near_ar_o, clk_i, rst_ni)
endmodule
