// Write trackers of the host port. An AW is accepted when a tracker is free,
// and the write takes its line slots in AW order when its W beats can start.
// It looks up its page once all its W beats are merged, every older
// overlapping read has its data and every older overlapping write its B. A
// write to a NEAR page then goes out as one full-line INCR burst with the
// merged strobes, and B answers follow the order of AWs per ID.
module mtc_host_write
  import mtc_pkg::*;
#(
    parameter int unsigned ReadTrackers = mtc_pkg::ReadTrackers,
    parameter int unsigned WriteTrackers = mtc_pkg::WriteTrackers,
    parameter int unsigned WriteSlots = mtc_pkg::WriteSlots,
    localparam int unsigned ReadTagW = $clog2(ReadTrackers),
    localparam int unsigned WriteTagW = $clog2(WriteTrackers)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mtc_cfg_t cfg_i,
    input  logic     active_i,
    input  logic     hold_i,
    output logic     stage_valid_o,

    input  logic     aw_valid_i,
    input  host_ax_t aw_i,
    output logic     aw_ready_o,
    input  logic     w_valid_i,
    input  host_w_t  w_i,
    output logic     w_ready_o,
    output logic     b_valid_o,
    output host_b_t  b_o,
    input  logic     b_ready_i,

    // read trackers, for the hazard check
    input logic [ReadTrackers-1:0]            rd_hazard_i,
    input logic [ReadTrackers-1:0][PageW-1:0] rd_page_i,
    input logic [ReadTrackers-1:0][LineW-1:0] rd_first_i,
    input logic [ReadTrackers-1:0][LineW-1:0] rd_last_i,
    input logic [ReadTrackers-1:0]            rd_done_i,
    input logic                               rd_alloc_i,
    input logic [    ReadTagW-1:0]            rd_alloc_tag_i,
    input logic [       PageW-1:0]            rd_alloc_page_i,
    input logic [       LineW-1:0]            rd_alloc_first_i,
    input logic [       LineW-1:0]            rd_alloc_last_i,

    // write trackers, for the read hazard check and the drain queries
    output logic [WriteTrackers-1:0]             hazard_o,
    output logic [WriteTrackers-1:0][ PageW-1:0] page_o,
    output logic [WriteTrackers-1:0][ LineW-1:0] first_o,
    output logic [WriteTrackers-1:0][ LineW-1:0] last_o,
    output logic [WriteTrackers-1:0]             done_o,
    output logic [WriteTrackers-1:0]             looked_o,
    output logic [WriteTrackers-1:0]             xlat_o,
    output logic [WriteTrackers-1:0][FrameW-1:0] frame_o,
    output logic                                 alloc_any_o,
    output logic                                 alloc_o,
    output logic [    WriteTagW-1:0]             alloc_tag_o,
    output logic [        PageW-1:0]             alloc_page_o,
    output logic [        LineW-1:0]             alloc_first_o,
    output logic [        LineW-1:0]             alloc_last_o,
    output logic [        PageW-1:0]             accept_page_o,
    output logic [        LineW-1:0]             accept_first_o,
    output logic [        LineW-1:0]             accept_last_o,

    // metadata lookups
    output logic                           new_lookup_o,
    output logic       [    WriteTagW-1:0] new_tag_o,
    output logic       [        PageW-1:0] new_page_o,
    output logic       [        LineW-1:0] new_first_o,
    output logic       [        LineW-1:0] new_last_o,
    output logic                           pending_valid_o,
    output logic       [    WriteTagW-1:0] pending_tag_o,
    output logic       [        PageW-1:0] pending_page_o,
    output logic       [        LineW-1:0] pending_first_o,
    output logic       [        LineW-1:0] pending_last_o,
    input  logic                           issue_i,
    input  logic                           queued_i,
    input  logic       [    WriteTagW-1:0] queued_tag_i,
    input  logic       [    WriteTagW-1:0] issue_tag_i,
    input  meta_rsp_t                      meta_rsp_i,
    input  meta_wake_t                     meta_wake_i,
    input  logic                           tick_i,
    output logic       [WriteTrackers-1:0] stale_o,
    output logic                           frame_wait_o,

    output logic     near_aw_valid_o,
    output near_ax_t near_aw_o,
    input  logic     near_aw_ready_i,
    output logic     near_w_valid_o,
    output near_w_t  near_w_o,
    input  logic     near_w_ready_i,
    input  logic     near_b_valid_i,
    input  near_b_t  near_b_i,

    output logic             err_slverr_o,
    output logic             err_capacity_o,
    output logic [PageW-1:0] err_slverr_page_o,
    output logic [PageW-1:0] err_capacity_page_o
);
  `include "mtc_assert.svh"

  localparam int unsigned SlotW = $clog2(WriteSlots);
  localparam int unsigned SlotCountW = SlotW + 1;

  typedef enum logic [2:0] {
    WrFree,
    WrWait,
    WrLookup,
    WrNear,
    WrIssued,
    WrDone,
    WrNoData
  } wr_state_e;

  typedef struct packed {
    wr_state_e                state;
    logic [FrameW-1:0]        frame;
    logic [SlotW-1:0]         base;
    axi_resp_e                resp;
    logic                     has_pred;
    logic [WriteTagW-1:0]     pred;
    logic                     is_tail;
    logic                     w_done;
    logic                     slots_freed;
    logic                     finished;
    logic [ReadTrackers-1:0]  read_deps;
    logic [WriteTrackers-1:0] write_deps;
  } wr_entry_t;

  // Burst fields are fixed at allocation and kept apart from the state
  host_txn_t [WriteTrackers-1:0] fixed_q;
  wr_entry_t [WriteTrackers-1:0] entry_q;
  wr_entry_t [WriteTrackers-1:0] entry_d;
  logic                          stage_valid_q;
  host_txn_t                     stage_q;
  host_txn_t                     decoded;

  mtc_host_decode u_decode (
      .ax_i (aw_i),
      .txn_o(decoded)
  );

  logic                     alloc;
  logic                     aw_taken;
  logic                     tracker_free;
  logic [    WriteTagW-1:0] alloc_tag;
  logic [        SlotW-1:0] slot_base;
  logic [   SlotCountW-1:0] slot_free_run;
  logic                     alloc_decerr;
  logic                     alloc_disabled;
  logic [ ReadTrackers-1:0] alloc_read_deps;
  logic [WriteTrackers-1:0] alloc_write_deps;
  logic                     pred_found;
  logic [    WriteTagW-1:0] pred_tag;
  logic [WriteTrackers-1:0] lookup_start;
  logic [WriteTrackers-1:0] lookup_busy;
  logic [WriteTrackers-1:0] lookup_pending;
  logic [WriteTrackers-1:0] lookup_ok;
  logic [WriteTrackers-1:0] lookup_job;
  logic [WriteTrackers-1:0] lookup_fail;
  logic [WriteTrackers-1:0] lookup_timeout;
  logic [WriteTrackers-1:0] finished_now;
  logic [WriteTrackers-1:0] released;
  logic [WriteTrackers-1:0] looking;
  logic [WriteTrackers-1:0] merged;
  logic                     release_valid;
  logic [    WriteTagW-1:0] release_tag;

  // Any free tracker, apart from the search for the lowest one, because the
  // lookup request waits on it
  logic [WriteTrackers-1:0] tracker_idle;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_idle
    assign tracker_idle[i] = entry_q[i].state == WrFree;
  end

  always_comb begin
    tracker_free = 1'b0;
    if (tracker_idle != '0) tracker_free = 1'b1;
  end

  always_comb begin
    alloc_tag = '0;
    for (int i = WriteTrackers - 1; i >= 0; i--) begin
      if (tracker_idle[i]) alloc_tag = WriteTagW'(i);
    end
  end

  assign alloc         = stage_valid_q && tracker_free && !hold_i;
  assign stage_valid_o = stage_valid_q;
  assign alloc_any_o   = alloc;
  assign aw_ready_o    = active_i && (!stage_valid_q || alloc);
  assign aw_taken      = aw_valid_i && aw_ready_o;

  // Page count, enable and older overlapping reads and writes. A read or
  // write allocated in the handshake cycle is older. A read allocated while
  // the AW waits is taken as older, and one allocated in the same cycle as
  // the write as younger. Either guess can be wrong only for a read that
  // shares no line with the AW, so it never becomes a dependency.
  mtc_host_stage #(
      .N         (ReadTrackers),
      .NewIsOlder(1'b0)
  ) u_read_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .taken_i      (aw_taken),
      .page_i       (decoded.page),
      .alloc_i      (alloc),
      .stage_page_i (stage_q.page),
      .stage_first_i(stage_q.first),
      .stage_last_i (stage_q.last),
      .hazard_i     (rd_hazard_i),
      .page_set_i   (rd_page_i),
      .first_set_i  (rd_first_i),
      .last_set_i   (rd_last_i),
      .done_i       (rd_done_i),
      .new_i        (rd_alloc_i),
      .new_tag_i    (rd_alloc_tag_i),
      .new_page_i   (rd_alloc_page_i),
      .new_first_i  (rd_alloc_first_i),
      .new_last_i   (rd_alloc_last_i),
      .decerr_o     (alloc_decerr),
      .disabled_o   (alloc_disabled),
      .waits_o      (),
      .deps_o       (alloc_read_deps)
  );

  // The only write allocated while the AW waits is the AW itself, so the
  // write set counts a new write in the handshake cycle alone
  mtc_host_stage #(
      .N         (WriteTrackers),
      .NewIsOlder(1'b0)
  ) u_write_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .taken_i      (aw_taken),
      .page_i       (decoded.page),
      .alloc_i      (alloc),
      .stage_page_i (stage_q.page),
      .stage_first_i(stage_q.first),
      .stage_last_i (stage_q.last),
      .hazard_i     (hazard_o),
      .page_set_i   (page_o),
      .first_set_i  (first_o),
      .last_set_i   (last_o),
      .done_i       (done_o),
      .new_i        (alloc_o),
      .new_tag_i    (alloc_tag),
      .new_page_i   (stage_q.page),
      .new_first_i  (stage_q.first),
      .new_last_i   (stage_q.last),
      .decerr_o     (),
      .disabled_o   (),
      .waits_o      (),
      .deps_o       (alloc_write_deps)
  );

  // Same-ID predecessor, found in the handshake cycle and dropped from the
  // stage when its B is sent
  logic                 accept_pred_found;
  logic [WriteTagW-1:0] accept_pred_tag;
  logic                 stage_pred_q;
  logic                 stage_pred_d;
  logic [WriteTagW-1:0] stage_pred_tag_q;
  logic [WriteTagW-1:0] stage_pred_tag_d;

  always_comb begin
    accept_pred_found = 1'b0;
    accept_pred_tag   = '0;
    for (int i = 0; i < WriteTrackers; i++) begin
      if (entry_q[i].state != WrFree && entry_q[i].is_tail && fixed_q[i].id == decoded.id) begin
        accept_pred_found = 1'b1;
        accept_pred_tag   = WriteTagW'(i);
      end
    end
    if (alloc && stage_q.id == decoded.id) begin
      accept_pred_found = 1'b1;
      accept_pred_tag   = alloc_tag;
    end
  end

  assign pred_found = stage_pred_q && !(release_valid && release_tag == stage_pred_tag_q);
  assign pred_tag = stage_pred_tag_q;
  assign stage_pred_tag_d = aw_taken ? accept_pred_tag : stage_pred_tag_q;
  assign stage_pred_d = aw_taken ?
      (accept_pred_found && !(release_valid && release_tag == accept_pred_tag)) :
      (pred_found && !alloc);

  // A write allocated this cycle counts as older than a read allocated with
  // it. When it is in fact younger, the two share no line.
  assign alloc_o = alloc && !alloc_decerr && !alloc_disabled;
  assign alloc_tag_o = alloc_tag;
  assign alloc_page_o = stage_q.page;
  assign alloc_first_o = stage_q.first;
  assign alloc_last_o = stage_q.last;
  assign accept_page_o = decoded.page;
  assign accept_first_o = decoded.first;
  assign accept_last_o = decoded.last;

  // Slots are taken when the W beats of a write can start, and go back after
  // the last near W beat, or once a write without memory access has all its W
  // beats
  logic                     near_release;
  logic                     slot_alloc;
  logic [    WriteTagW-1:0] head_tag;
  logic [    WriteTagW-1:0] near_release_tag;
  logic [WriteTrackers-1:0] drop_ready;
  logic                     drop_valid;
  logic [    WriteTagW-1:0] drop_tag;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_drop
    assign drop_ready[i] = entry_q[i].state == WrNoData && entry_q[i].w_done &&
                           !entry_q[i].slots_freed;
  end

  always_comb begin
    drop_valid = 1'b0;
    drop_tag   = '0;
    for (int i = WriteTrackers - 1; i >= 0; i--) begin
      if (drop_ready[i]) begin
        drop_valid = 1'b1;
        drop_tag   = WriteTagW'(i);
      end
    end
  end

  mtc_host_slots #(
      .Slots(WriteSlots),
      .Frees(2)
  ) u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(slot_alloc),
      .alloc_count_i(SlotCountW'(fixed_q[head_tag].count)),
      .base_o(slot_base),
      .free_run_o(slot_free_run),
      .free_i({drop_valid, near_release}),
      .free_base_i({entry_q[drop_tag].base, entry_q[near_release_tag].base}),
      .free_count_i({
        SlotCountW'(fixed_q[drop_tag].count), SlotCountW'(fixed_q[near_release_tag].count)
      })
  );

  // Frame waits of the trackers, counted below
  logic [WriteTrackers-1:0] wait_expired;
  logic [WriteTrackers-1:0] frame_waiting;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_lookup
    logic [PageW-1:0] lookup_page;

    assign lookup_page = fixed_q[i].page;

    mtc_host_lookup #(
        .IsWrite(1'b1)
    ) u_lookup (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .expired_i  (wait_expired[i]),
        .start_i    (lookup_start[i]),
        .issue_i    (issue_i && issue_tag_i == WriteTagW'(i)),
        .rsp_valid_i(meta_rsp_i.valid && meta_rsp_i.tag[WriteTagW-1:0] == WriteTagW'(i)),
        .status_i   (meta_rsp_i.status),
        .reason_i   (meta_rsp_i.reason),
        .page_i     (lookup_page),
        .tag_i      ({1'b1, (MetaTagW - 1)'(i)}),
        .wake_i     (meta_wake_i),
        .tick_i     (tick_i),
        .pending_o  (lookup_pending[i]),
        .busy_o     (lookup_busy[i]),
        .job_heard_o(),
        .ok_o       (lookup_ok[i]),
        .job_o      (lookup_job[i]),
        .fail_o     (lookup_fail[i]),
        .timeout_o  (lookup_timeout[i]),
        .no_frame_o (frame_waiting[i]),
        .stale_o    (stale_o[i])
    );
  end

  // Replayed lookups in turn. The pick is registered with its request fields
  // the same way as on the read side.
  logic [WriteTrackers-1:0] replay_request;
  logic                     replay_valid;
  logic [    WriteTagW-1:0] replay_tag;
  logic                     pending_valid_q;
  logic [    WriteTagW-1:0] pending_tag_q;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_replay
    assign replay_request[i] = lookup_pending[i] &&
                               !(pending_valid_q && pending_tag_q == WriteTagW'(i)) &&
                               !(queued_i && queued_tag_i == WriteTagW'(i));
  end

  mtc_host_pick #(
      .N(WriteTrackers)
  ) u_replay_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(replay_request),
      .take_i   (replay_valid),
      .valid_o  (replay_valid),
      .index_o  (replay_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_tag_q   <= '0;
      pending_page_o  <= '0;
      pending_first_o <= '0;
      pending_last_o  <= '0;
    end else begin
      pending_valid_q <= replay_valid;
      pending_tag_q   <= replay_tag;
      pending_page_o  <= fixed_q[replay_tag].page;
      pending_first_o <= fixed_q[replay_tag].first;
      pending_last_o  <= fixed_q[replay_tag].last;
    end
  end

  assign pending_valid_o = pending_valid_q && lookup_pending[pending_tag_q] &&
                           !(queued_i && queued_tag_i == pending_tag_q);
  assign pending_tag_o = pending_tag_q;

  // Near AW issue
  logic     [WriteTrackers-1:0] issue_ready;
  logic                         aw_pick_valid;
  logic     [    WriteTagW-1:0] aw_pick_tag;
  logic                         aw_load;
  logic                         near_aw_valid_q;
  near_ax_t                     near_aw_q;
  logic                         aw_issue;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_issue
    assign issue_ready[i] = entry_q[i].state == WrNear;
  end

  assign aw_load  = !near_aw_valid_q || near_aw_ready_i;
  assign aw_issue = aw_load && aw_pick_valid;

  mtc_host_pick #(
      .N(WriteTrackers)
  ) u_aw_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_ready),
      .take_i   (aw_issue),
      .valid_o  (aw_pick_valid),
      .index_o  (aw_pick_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_aw_valid_q <= 1'b0;
      near_aw_q       <= '0;
    end else if (aw_load) begin
      near_aw_valid_q <= aw_pick_valid;
      near_aw_q.id <= NearIdW'(aw_pick_tag);
      near_aw_q.addr <= frame_line_addr(
          cfg_i.frame_base, entry_q[aw_pick_tag].frame, fixed_q[aw_pick_tag].first
      );
      near_aw_q.len <= 8'(fixed_q[aw_pick_tag].count - LineCountW'(1));
      near_aw_q.size <= SizeLine;
      near_aw_q.burst <= BurstIncr;
    end
  end

  assign near_aw_valid_o = near_aw_valid_q;
  assign near_aw_o       = near_aw_q;

  // Data buffer
  logic [WriteTagW-1:0] near_head_tag;
  logic                 w_done;
  logic [WriteTagW-1:0] w_done_tag;

  mtc_host_write_data #(
      .WriteTrackers(WriteTrackers),
      .WriteSlots   (WriteSlots)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_i),
      .w_valid_i         (w_valid_i),
      .w_i               (w_i),
      .w_ready_o         (w_ready_o),
      .alloc_i           (alloc),
      .alloc_tag_i       (alloc_tag),
      .head_tag_o        (head_tag),
      .head_count_i      (fixed_q[head_tag].count),
      .slot_base_i       (slot_base),
      .slot_free_run_i   (slot_free_run),
      .slot_alloc_o      (slot_alloc),
      .head_addr_i       (fixed_q[head_tag].addr),
      .head_wrap_mask_i  (fixed_q[head_tag].wrap_mask),
      .head_size_i       (fixed_q[head_tag].size),
      .head_fixed_i      (fixed_q[head_tag].fixed),
      .head_len_i        (fixed_q[head_tag].len),
      .head_first_i      (fixed_q[head_tag].first),
      .w_done_o          (w_done),
      .w_done_tag_o      (w_done_tag),
      .aw_issue_i        (aw_issue),
      .aw_issue_tag_i    (aw_pick_tag),
      .near_head_tag_o   (near_head_tag),
      .near_head_base_i  (entry_q[near_head_tag].base),
      .near_head_count_i (fixed_q[near_head_tag].count),
      .near_w_valid_o    (near_w_valid_o),
      .near_w_o          (near_w_o),
      .near_w_ready_i    (near_w_ready_i),
      .near_release_o    (near_release),
      .near_release_tag_o(near_release_tag)
  );

  // Fresh lookups. A write looks its page up only once all its W beats are
  // merged. Until then it holds no frame, lock wait or translation, so a
  // demotion never waits on the host's W beats, and a freed frame goes to a
  // write that has its data. A write whose last beat arrives with no older
  // access to wait for is offered as a fresh lookup in the next cycle, from
  // registers, which keeps W out of the lookup request.
  logic                 fresh_q;
  logic [WriteTagW-1:0] fresh_tag_q;
  logic                 merged_clear;

  assign merged_clear = entry_q[w_done_tag].state == WrWait &&
                        entry_q[w_done_tag].read_deps == '0 && entry_q[w_done_tag].write_deps == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= 1'b0;
      fresh_tag_q <= '0;
      new_page_o  <= '0;
      new_first_o <= '0;
      new_last_o  <= '0;
    end else begin
      fresh_q     <= w_done && merged_clear;
      fresh_tag_q <= w_done_tag;
      new_page_o  <= fixed_q[w_done_tag].page;
      new_first_o <= fixed_q[w_done_tag].first;
      new_last_o  <= fixed_q[w_done_tag].last;
    end
  end

  assign new_lookup_o = fresh_q;
  assign new_tag_o    = fresh_tag_q;

  // B answers
  logic    [WriteTrackers-1:0] b_ready;
  logic                        b_pick_valid;
  logic    [    WriteTagW-1:0] b_pick_tag;
  logic                        b_load;
  logic                        b_valid_q;
  host_b_t                     b_q;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_b
    assign b_ready[i] = !entry_q[i].has_pred &&
                        (entry_q[i].state == WrDone ||
                         (entry_q[i].state == WrNoData && entry_q[i].slots_freed));
  end

  assign b_load        = !b_valid_q || b_ready_i;
  assign release_valid = b_load && b_pick_valid;
  assign release_tag   = b_pick_tag;

  mtc_host_pick #(
      .N(WriteTrackers)
  ) u_b_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(b_ready),
      .take_i   (release_valid),
      .valid_o  (b_pick_valid),
      .index_o  (b_pick_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else if (b_load) begin
      b_valid_q <= b_pick_valid;
      b_q.id    <= fixed_q[b_pick_tag].id;
      b_q.resp  <= entry_q[b_pick_tag].resp;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // Writes that can no longer change memory
  always_comb begin
    finished_now = (meta_rsp_i.fields.state == PageNear) ? '0 : lookup_ok;
    finished_now |= lookup_job | lookup_fail | lookup_timeout;
    if (near_b_valid_i) finished_now[near_b_i.id[WriteTagW-1:0]] = 1'b1;
  end

  // Error reports
  logic [WriteTagW-1:0] near_b_tag;

  assign near_b_tag        = near_b_i.id[WriteTagW-1:0];
  assign err_slverr_o      = near_b_valid_i && near_b_i.resp[1];
  assign err_slverr_page_o = fixed_q[near_b_tag].page;

  always_comb begin
    err_capacity_o      = 1'b0;
    err_capacity_page_o = '0;
    for (int i = 0; i < WriteTrackers; i++) begin
      if (lookup_timeout[i]) begin
        err_capacity_o      = 1'b1;
        err_capacity_page_o = fixed_q[i].page;
      end
    end
  end

  // Tracker state, one entry at a time
  for (genvar i = 0; i < WriteTrackers; i++) begin : g_entry
    logic b_hit;
    logic alloc_hit;

    assign b_hit     = near_b_valid_i && near_b_tag == WriteTagW'(i);
    assign alloc_hit = alloc && alloc_tag == WriteTagW'(i);

    always_comb begin
      entry_d[i]            = entry_q[i];
      lookup_start[i]       = 1'b0;

      entry_d[i].read_deps  = entry_q[i].read_deps & ~rd_done_i;
      entry_d[i].write_deps = entry_q[i].write_deps & ~done_o;
      if (entry_q[i].state == WrWait && entry_q[i].w_done && entry_d[i].read_deps == '0 &&
          entry_d[i].write_deps == '0) begin
        entry_d[i].state = WrLookup;
        lookup_start[i]  = 1'b1;
      end

      if (entry_q[i].has_pred && release_valid && entry_q[i].pred == release_tag) begin
        entry_d[i].has_pred = 1'b0;
      end
      if (alloc && pred_found && pred_tag == WriteTagW'(i)) entry_d[i].is_tail = 1'b0;

      if (lookup_ok[i]) begin
        if (meta_rsp_i.fields.state == PageNear) begin
          entry_d[i].state = WrNear;
          entry_d[i].frame = meta_rsp_i.fields.frame;
        end else begin
          entry_d[i].state    = WrNoData;
          entry_d[i].resp     = RespSlverr;
          entry_d[i].finished = 1'b1;
        end
      end
      if (lookup_job[i] || lookup_fail[i] || lookup_timeout[i]) begin
        entry_d[i].state    = WrNoData;
        entry_d[i].resp     = RespSlverr;
        entry_d[i].finished = 1'b1;
      end

      if (w_done && w_done_tag == WriteTagW'(i)) entry_d[i].w_done = 1'b1;
      if (slot_alloc && head_tag == WriteTagW'(i)) entry_d[i].base = slot_base;
      if (aw_issue && aw_pick_tag == WriteTagW'(i)) entry_d[i].state = WrIssued;
      if (drop_valid && drop_tag == WriteTagW'(i)) entry_d[i].slots_freed = 1'b1;

      // Near B
      if (b_hit) begin
        entry_d[i].state    = WrDone;
        entry_d[i].finished = 1'b1;
        if (near_b_i.resp[1]) entry_d[i].resp = RespSlverr;
      end

      // B sent. The other fields are set again on allocation.
      if (released[i]) entry_d[i].state = WrFree;

      if (alloc_hit) begin
        entry_d[i].resp        = RespOkay;
        entry_d[i].has_pred    = pred_found;
        entry_d[i].pred        = pred_tag;
        entry_d[i].is_tail     = 1'b1;
        entry_d[i].w_done      = 1'b0;
        entry_d[i].slots_freed = 1'b0;
        entry_d[i].finished    = 1'b0;
        entry_d[i].read_deps   = alloc_read_deps;
        entry_d[i].write_deps  = alloc_write_deps;
        if (alloc_decerr) begin
          entry_d[i].state    = WrNoData;
          entry_d[i].resp     = RespDecerr;
          entry_d[i].finished = 1'b1;
        end else if (alloc_disabled) begin
          entry_d[i].state    = WrNoData;
          entry_d[i].resp     = RespSlverr;
          entry_d[i].finished = 1'b1;
        end else begin
          entry_d[i].state = WrWait;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WriteTrackers; i++) begin
        entry_q[i] <= '0;
        fixed_q[i] <= '0;
      end
      stage_valid_q    <= 1'b0;
      stage_q          <= '0;
      stage_pred_q     <= 1'b0;
      stage_pred_tag_q <= '0;
    end else begin
      entry_q          <= entry_d;
      stage_valid_q    <= aw_taken || (stage_valid_q && !alloc);
      stage_pred_q     <= stage_pred_d;
      stage_pred_tag_q <= stage_pred_tag_d;
      if (aw_taken) stage_q <= decoded;
      for (int i = 0; i < WriteTrackers; i++) begin
        if (alloc && alloc_tag == WriteTagW'(i)) fixed_q[i] <= stage_q;
      end
    end
  end

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_export
    assign released[i] = release_valid && release_tag == WriteTagW'(i);
    assign looking[i]  = entry_q[i].state == WrLookup;
    assign merged[i]   = entry_q[i].w_done;
    assign hazard_o[i] = entry_q[i].state != WrFree && !entry_q[i].finished;
    assign page_o[i]   = fixed_q[i].page;
    assign first_o[i]  = fixed_q[i].first;
    assign last_o[i]   = fixed_q[i].last;
    assign looked_o[i] = entry_q[i].state == WrLookup || xlat_o[i];
    assign xlat_o[i]   = entry_q[i].state == WrNear || entry_q[i].state == WrIssued;
    assign frame_o[i]  = entry_q[i].frame;
  end

  // Finished writes clear hazards a cycle late, to keep near B and lookup
  // answers out of the lookup start of other trackers
  logic [WriteTrackers-1:0] finished_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) finished_q <= '0;
    else finished_q <= finished_now;
  end

  assign done_o = finished_q;

  // Writes waiting for a free frame, from their first RetryNoFrame answer
  // until they leave the lookup. The flag keeps read and background
  // promotions off the frames meanwhile, so it must not wait for a wake-up.
  logic [WriteTrackers-1:0] frame_wait_q;
  logic [WriteTrackers-1:0] frame_wait_d;
  logic                     frame_wait_any_q;
  logic                     no_frame_answer;

  assign no_frame_answer = meta_rsp_i.valid && meta_rsp_i.status == MetaStatRetry &&
                           meta_rsp_i.reason == RetryNoFrame;

  for (genvar i = 0; i < WriteTrackers; i++) begin : g_frame_wait
    assign frame_wait_d[i] = (frame_wait_q[i] && looking[i]) ||
                             (no_frame_answer && meta_rsp_i.tag[WriteTagW-1:0] == WriteTagW'(i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_wait_q     <= '0;
      frame_wait_any_q <= 1'b0;
    end else begin
      frame_wait_q     <= frame_wait_d;
      frame_wait_any_q <= |frame_wait_d;
    end
  end

  assign frame_wait_o = frame_wait_any_q;

  // Frame wait counts. A write queued behind one that waits for a frame
  // (for line slots, an older overlapping write or a tracker) waits for the
  // same frames, so from its AW on it counts every cycle in which any write
  // waits, not only its own wait. The AW stage counts for the write it
  // holds. Queued writes can pass the limit together, so only the lowest
  // waiting one gives up in a cycle, which leaves room for each capacity
  // report in its queue.
  logic [             31:0]       stage_wait_cycles_q;
  logic [             31:0]       stage_wait_cycles_next;
  logic [WriteTrackers-1:0][31:0] wait_cycles_q;
  logic [WriteTrackers-1:0][31:0] wait_cycles_d;
  logic [WriteTrackers-1:0]       over_limit_q;
  logic [WriteTrackers-1:0]       give_up;

  function automatic logic [31:0] count_up(input logic [31:0] count);
    return (count == '1) ? count : count + 32'd1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_wait_cycles_q <= '0;
    else if (aw_taken) stage_wait_cycles_q <= '0;
    else stage_wait_cycles_q <= stage_wait_cycles_next;
  end

  always_comb begin
    stage_wait_cycles_next = stage_wait_cycles_q;
    if (frame_wait_any_q) stage_wait_cycles_next = count_up(stage_wait_cycles_q);
  end

  // A free tracker follows the stage count, so it holds the count of the
  // write it takes without a load on the allocation. The allocation already
  // sits on the path from the read stage into the metadata RAM addresses.
  for (genvar i = 0; i < WriteTrackers; i++) begin : g_wait
    always_comb begin
      wait_cycles_d[i] = wait_cycles_q[i];
      if (tracker_idle[i]) begin
        wait_cycles_d[i] = stage_wait_cycles_next;
      end else if (frame_wait_any_q) begin
        wait_cycles_d[i] = count_up(wait_cycles_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q <= '0;
      over_limit_q  <= '0;
    end else begin
      wait_cycles_q <= wait_cycles_d;
      for (int i = 0; i < WriteTrackers; i++) begin
        over_limit_q[i] <= wait_cycles_q[i] >= cfg_i.write_wait_timeout;
      end
    end
  end

  assign give_up      = over_limit_q & frame_waiting;
  assign wait_expired = give_up & (~give_up + 1'b1);

  // Checks
  logic [$clog2(WriteTrackers+1)-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int i = 0; i < WriteTrackers; i++) begin
      busy_count += ($bits(busy_count))'(entry_q[i].state != WrFree);
    end
  end

  `MTC_ASSERT(TrackerCountInRange, busy_count <= ($bits(busy_count))'(WriteTrackers), clk_i, rst_ni)
  `MTC_ASSERT(BurstFitsSlots, stage_valid_q |-> stage_q.count <= LineCountW'(WriteSlots), clk_i,
              rst_ni)
  `MTC_ASSERT(AnswerWhileLooking,
              ((lookup_ok | lookup_job | lookup_fail | lookup_timeout) & ~looking) == '0, clk_i,
              rst_ni)
  `MTC_ASSERT(NearWOwned, near_release |-> entry_q[near_release_tag].state == WrIssued, clk_i,
              rst_ni)
  `MTC_ASSERT(NearBOwned, near_b_valid_i |-> entry_q[near_b_i.id[WriteTagW-1:0]].state == WrIssued,
              clk_i, rst_ni)
  `MTC_ASSERT(WriteLookupAnswer, meta_rsp_i.valid |-> meta_rsp_i.op == MetaLookupWrite, clk_i,
              rst_ni)
  `MTC_ASSERT(ReleaseBusy, release_valid |-> entry_q[release_tag].state != WrFree, clk_i, rst_ni)
  `MTC_ASSERT(AllocFree, alloc |-> !lookup_busy[alloc_tag], clk_i, rst_ni)
  `MTC_ASSERT(SlotsAfterAlloc, slot_alloc |-> entry_q[head_tag].state != WrFree, clk_i, rst_ni)
  `MTC_ASSERT(LookupAfterData, (looking & ~merged) == '0, clk_i, rst_ni)
  `MTC_ASSERT(FreshStarts, new_lookup_o |-> lookup_start[new_tag_o], clk_i, rst_ni)
  `MTC_ASSERT(OneTimeoutPerCycle, $onehot0(lookup_timeout), clk_i, rst_ni)
  `MTC_ASSERT(NoFrameWhileLooking, no_frame_answer |-> looking[meta_rsp_i.tag[WriteTagW-1:0]],
              clk_i, rst_ni)
  `MTC_ASSERT(StagedPredWaits, stage_pred_q |-> entry_q[stage_pred_tag_q].state != WrFree, clk_i,
              rst_ni)
  `MTC_ASSERT(OneFreePerSlotRun, !(drop_valid && near_release && drop_tag == near_release_tag),
              clk_i, rst_ni)
  `MTC_ASSERT_STABLE(NearAwStable, near_aw_valid_o, near_aw_ready_i, near_aw_o, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(BStable, b_valid_o, b_ready_i, b_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Each near AW gets a serial number when it is loaded. Bursts leave the
  // line slots in that order, every W beat belongs to an AW loaded, and an AW
  // held for a second cycle with every older burst written has its beats on
  // offer.
  logic [WriteTrackers-1:0][31:0] serial_q;
  logic [             31:0]       loaded_q;
  logic [             31:0]       released_q;
  logic [             31:0]       written_q;
  logic                           aw_held_q;
  logic                           aw_oldest_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q   <= '0;
      loaded_q   <= '0;
      released_q <= '0;
      written_q  <= '0;
      aw_held_q  <= 1'b0;
    end else begin
      if (aw_issue) begin
        serial_q[aw_pick_tag] <= loaded_q;
        loaded_q              <= loaded_q + 1;
      end
      if (near_release) released_q <= released_q + 1;
      if (near_w_valid_o && near_w_ready_i && near_w_o.last) written_q <= written_q + 1;
      aw_held_q <= near_aw_valid_q && !near_aw_ready_i;
    end
  end

  assign aw_oldest_held = near_aw_valid_q && aw_held_q &&
                          serial_q[near_aw_q.id[WriteTagW-1:0]] == written_q;

  `MTC_ASSERT(NearWInAwOrder,
              near_release |-> released_q < loaded_q && serial_q[near_release_tag] == released_q,
              clk_i, rst_ni)
  `MTC_ASSERT(NearWForAwLoaded, near_w_valid_o |-> written_q < loaded_q, clk_i, rst_ni)
  `MTC_ASSERT(NearWOfferedWithAw, aw_oldest_held |-> near_w_valid_o, clk_i, rst_ni)
`endif
endmodule
