// Host port and request tracker. Reads and writes each have their own
// trackers, line slot buffers and near channels, and share the metadata
// request port. A fresh transaction goes to the metadata unit straight from
// its accept stage, so a hit reaches near AR four cycles after the AR
// handshake, and retried or hazard-delayed lookups are replayed from here.
module mtc_host
  import mtc_pkg::*;
#(
    parameter int unsigned ReadTrackers = mtc_pkg::ReadTrackers,
    parameter int unsigned WriteTrackers = mtc_pkg::WriteTrackers,
    parameter int unsigned ReadSlots = mtc_pkg::ReadSlots,
    parameter int unsigned WriteSlots = mtc_pkg::WriteSlots,
    localparam int unsigned ReadTagW = $clog2(ReadTrackers),
    localparam int unsigned WriteTagW = $clog2(WriteTrackers),
    localparam int unsigned TagW = (ReadTagW > WriteTagW) ? ReadTagW : WriteTagW
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     rst_early_ni,
    input mtc_cfg_t cfg_i,

    // host AXI4 slave
    input  logic     ar_valid_i,
    input  host_ax_t ar_i,
    output logic     ar_ready_o,
    input  logic     aw_valid_i,
    input  host_ax_t aw_i,
    output logic     aw_ready_o,
    input  logic     w_valid_i,
    input  host_w_t  w_i,
    output logic     w_ready_o,
    output logic     r_valid_o,
    output host_r_t  r_o,
    input  logic     r_ready_i,
    output logic     b_valid_o,
    output host_b_t  b_o,
    input  logic     b_ready_i,

    // metadata lookups
    output meta_req_t  meta_req_o,
    input  logic       meta_req_ready_i,
    input  meta_rsp_t  meta_rsp_i,
    input  meta_wake_t meta_wake_i,
    output logic       meta_stale_o,

    // lines forwarded by demand jobs
    input fwd_line_t fwd_i,

    // drain queries of the delayed free path and the demotion write drain
    input  drain_query_t drain_query_i,
    output logic         drain_busy_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i,

    // a write is waiting for a free near frame
    output logic frame_wait_o,

    output err_report_t err_o
);
  `include "mtc_assert.svh"

  // Size checks
  // A tracker tag travels in the 6-bit tag field of a near ID and of a
  // forwarded line, and a burst never touches more lines than a page has, so
  // no count goes above 64. Slot indexes wrap by truncation, and the pick
  // trees are balanced, so every count is a power of two.
  function automatic bit legal_count(input int unsigned count);
    return count >= 2 && count <= 64 && (count & (count - 1)) == 0;
  endfunction

  if (!legal_count(ReadTrackers)) begin : g_bad_read_trackers
    $error("ReadTrackers must be a power of two from 2 to 64, not %0d", ReadTrackers);
  end
  if (!legal_count(WriteTrackers)) begin : g_bad_write_trackers
    $error("WriteTrackers must be a power of two from 2 to 64, not %0d", WriteTrackers);
  end
  if (!legal_count(ReadSlots)) begin : g_bad_read_slots
    $error("ReadSlots must be a power of two from 2 to 64, not %0d", ReadSlots);
  end
  if (!legal_count(WriteSlots)) begin : g_bad_write_slots
    $error("WriteSlots must be a power of two from 2 to 64, not %0d", WriteSlots);
  end

  // Every ready and valid output is gated by a port enable flop. Its reset
  // is released one edge ahead of rst_ni and it is set on the next edge, so
  // it rises on the same edge that releases rst_ni, and the ports accept a
  // transfer in the first cycle after release without a path from that net.
  logic active;
  logic active_q;
  logic r_valid;
  logic b_valid;
  logic near_ar_valid;
  logic near_aw_valid;
  logic near_w_valid;

  always_ff @(posedge clk_i or negedge rst_early_ni) begin
    if (!rst_early_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign active              = active_q;
  assign r_valid_o           = active && r_valid;
  assign b_valid_o           = active && b_valid;
  assign near_req_o.ar_valid = active && near_ar_valid;
  assign near_req_o.aw_valid = active && near_aw_valid;
  assign near_req_o.w_valid  = active && near_w_valid;

  // The configuration is registered to keep the configuration port out of the
  // allocation and lookup paths, and it does not change in operation. The
  // copy is reset with the port enable, so it already holds the configuration
  // when an AR arrives in the first cycle after reset.
  mtc_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_early_ni) begin
    if (!rst_early_ni) cfg_q <= '0;
    else cfg_q <= cfg_i;
  end

  // Read side
  logic      [ ReadTrackers-1:0]             rd_hazard;
  logic      [ ReadTrackers-1:0][ PageW-1:0] rd_page;
  logic      [ ReadTrackers-1:0][ LineW-1:0] rd_first;
  logic      [ ReadTrackers-1:0][ LineW-1:0] rd_last;
  logic      [ ReadTrackers-1:0]             rd_done;
  logic      [ ReadTrackers-1:0]             rd_xlat;
  logic      [ ReadTrackers-1:0][FrameW-1:0] rd_frame;
  logic                                      rd_alloc;
  logic      [     ReadTagW-1:0]             rd_alloc_tag;
  logic      [        PageW-1:0]             rd_alloc_page;
  logic      [        LineW-1:0]             rd_alloc_first;
  logic      [        LineW-1:0]             rd_alloc_last;
  logic      [        PageW-1:0]             rd_accept_page;
  logic      [        LineW-1:0]             rd_accept_first;
  logic      [        LineW-1:0]             rd_accept_last;
  logic                                      rd_new;
  logic      [     ReadTagW-1:0]             rd_new_tag;
  logic      [        PageW-1:0]             rd_new_page;
  logic      [        LineW-1:0]             rd_new_first;
  logic      [        LineW-1:0]             rd_new_last;
  logic                                      rd_pending_valid;
  logic      [     ReadTagW-1:0]             rd_pending_tag;
  logic      [        PageW-1:0]             rd_pending_page;
  logic      [        LineW-1:0]             rd_pending_first;
  logic      [        LineW-1:0]             rd_pending_last;
  logic                                      rd_issue;
  meta_rsp_t                                 rd_rsp;
  logic      [ ReadTrackers-1:0]             rd_stale;
  logic                                      rd_err;
  logic      [        PageW-1:0]             rd_err_page;

  // Write side
  logic      [WriteTrackers-1:0]             wr_hazard;
  logic      [WriteTrackers-1:0][ PageW-1:0] wr_page;
  logic      [WriteTrackers-1:0][ LineW-1:0] wr_first;
  logic      [WriteTrackers-1:0][ LineW-1:0] wr_last;
  logic      [WriteTrackers-1:0]             wr_done;
  logic      [WriteTrackers-1:0]             wr_looked;
  logic      [WriteTrackers-1:0]             wr_xlat;
  logic      [WriteTrackers-1:0][FrameW-1:0] wr_frame;
  logic                                      wr_alloc;
  logic      [    WriteTagW-1:0]             wr_alloc_tag;
  logic      [        PageW-1:0]             wr_alloc_page;
  logic      [        LineW-1:0]             wr_alloc_first;
  logic      [        LineW-1:0]             wr_alloc_last;
  logic      [        PageW-1:0]             wr_accept_page;
  logic      [        LineW-1:0]             wr_accept_first;
  logic      [        LineW-1:0]             wr_accept_last;
  logic                                      wr_new;
  logic      [    WriteTagW-1:0]             wr_new_tag;
  logic      [        PageW-1:0]             wr_new_page;
  logic      [        LineW-1:0]             wr_new_first;
  logic      [        LineW-1:0]             wr_new_last;
  logic                                      wr_pending_valid;
  logic      [    WriteTagW-1:0]             wr_pending_tag;
  logic      [        PageW-1:0]             wr_pending_page;
  logic      [        LineW-1:0]             wr_pending_first;
  logic      [        LineW-1:0]             wr_pending_last;
  logic                                      wr_issue;
  meta_rsp_t                                 wr_rsp;
  logic      [WriteTrackers-1:0]             wr_stale;
  logic                                      wr_err_slverr;
  logic                                      wr_err_capacity;
  logic      [        PageW-1:0]             wr_err_slverr_page;
  logic      [        PageW-1:0]             wr_err_capacity_page;

  logic                                      tick;
  logic                                      rd_hold;
  logic                                      rd_stage_valid;
  logic                                      wr_hold;
  logic                                      wr_stage_valid;
  logic                                      wr_alloc_any;
  logic                                      read_older_q;
  logic                                      stages_touch_q;
  logic      [         TagW-1:0]             issue_tag;
  logic                                      rd_queued;
  logic                                      wr_queued;
  logic      [         TagW-1:0]             queued_tag;

  always_comb begin
    rd_rsp       = meta_rsp_i;
    rd_rsp.valid = meta_rsp_i.valid && !meta_rsp_i.tag[MetaTagW-1];
    wr_rsp       = meta_rsp_i;
    wr_rsp.valid = meta_rsp_i.valid && meta_rsp_i.tag[MetaTagW-1];
  end

  mtc_host_read #(
      .ReadTrackers (ReadTrackers),
      .WriteTrackers(WriteTrackers),
      .ReadSlots    (ReadSlots)
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_q),
      .active_i        (active),
      .hold_i          (rd_hold),
      .stage_valid_o   (rd_stage_valid),
      .ar_valid_i      (ar_valid_i),
      .ar_i            (ar_i),
      .ar_ready_o      (ar_ready_o),
      .r_valid_o       (r_valid),
      .r_o             (r_o),
      .r_ready_i       (r_ready_i),
      .wr_hazard_i     (wr_hazard),
      .wr_page_i       (wr_page),
      .wr_first_i      (wr_first),
      .wr_last_i       (wr_last),
      .wr_done_i       (wr_done),
      .wr_alloc_i      (wr_alloc),
      .wr_alloc_tag_i  (wr_alloc_tag),
      .wr_alloc_page_i (wr_alloc_page),
      .wr_alloc_first_i(wr_alloc_first),
      .wr_alloc_last_i (wr_alloc_last),
      .hazard_o        (rd_hazard),
      .page_o          (rd_page),
      .first_o         (rd_first),
      .last_o          (rd_last),
      .done_o          (rd_done),
      .xlat_o          (rd_xlat),
      .frame_o         (rd_frame),
      .alloc_o         (rd_alloc),
      .alloc_tag_o     (rd_alloc_tag),
      .alloc_page_o    (rd_alloc_page),
      .alloc_first_o   (rd_alloc_first),
      .alloc_last_o    (rd_alloc_last),
      .accept_page_o   (rd_accept_page),
      .accept_first_o  (rd_accept_first),
      .accept_last_o   (rd_accept_last),
      .new_lookup_o    (rd_new),
      .new_tag_o       (rd_new_tag),
      .new_page_o      (rd_new_page),
      .new_first_o     (rd_new_first),
      .new_last_o      (rd_new_last),
      .pending_valid_o (rd_pending_valid),
      .pending_tag_o   (rd_pending_tag),
      .pending_page_o  (rd_pending_page),
      .pending_first_o (rd_pending_first),
      .pending_last_o  (rd_pending_last),
      .issue_i         (rd_issue),
      .issue_tag_i     (issue_tag[ReadTagW-1:0]),
      .queued_i        (rd_queued),
      .queued_tag_i    (queued_tag[ReadTagW-1:0]),
      .meta_rsp_i      (rd_rsp),
      .meta_wake_i     (meta_wake_i),
      .tick_i          (tick),
      .stale_o         (rd_stale),
      .fwd_i           (fwd_i),
      .near_ar_valid_o (near_ar_valid),
      .near_ar_o       (near_req_o.ar),
      .near_ar_ready_i (near_rsp_i.ar_ready),
      .near_r_valid_i  (near_rsp_i.r_valid && active),
      .near_r_i        (near_rsp_i.r),
      .err_o           (rd_err),
      .err_page_o      (rd_err_page)
  );

  mtc_host_write #(
      .ReadTrackers (ReadTrackers),
      .WriteTrackers(WriteTrackers),
      .WriteSlots   (WriteSlots)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_q),
      .active_i           (active),
      .hold_i             (wr_hold),
      .stage_valid_o      (wr_stage_valid),
      .aw_valid_i         (aw_valid_i),
      .aw_i               (aw_i),
      .aw_ready_o         (aw_ready_o),
      .w_valid_i          (w_valid_i),
      .w_i                (w_i),
      .w_ready_o          (w_ready_o),
      .b_valid_o          (b_valid),
      .b_o                (b_o),
      .b_ready_i          (b_ready_i),
      .rd_hazard_i        (rd_hazard),
      .rd_page_i          (rd_page),
      .rd_first_i         (rd_first),
      .rd_last_i          (rd_last),
      .rd_done_i          (rd_done),
      .rd_alloc_i         (rd_alloc),
      .rd_alloc_tag_i     (rd_alloc_tag),
      .rd_alloc_page_i    (rd_alloc_page),
      .rd_alloc_first_i   (rd_alloc_first),
      .rd_alloc_last_i    (rd_alloc_last),
      .hazard_o           (wr_hazard),
      .page_o             (wr_page),
      .first_o            (wr_first),
      .last_o             (wr_last),
      .done_o             (wr_done),
      .looked_o           (wr_looked),
      .xlat_o             (wr_xlat),
      .frame_o            (wr_frame),
      .alloc_any_o        (wr_alloc_any),
      .alloc_o            (wr_alloc),
      .alloc_tag_o        (wr_alloc_tag),
      .alloc_page_o       (wr_alloc_page),
      .alloc_first_o      (wr_alloc_first),
      .alloc_last_o       (wr_alloc_last),
      .accept_page_o      (wr_accept_page),
      .accept_first_o     (wr_accept_first),
      .accept_last_o      (wr_accept_last),
      .new_lookup_o       (wr_new),
      .new_tag_o          (wr_new_tag),
      .new_page_o         (wr_new_page),
      .new_first_o        (wr_new_first),
      .new_last_o         (wr_new_last),
      .pending_valid_o    (wr_pending_valid),
      .pending_tag_o      (wr_pending_tag),
      .pending_page_o     (wr_pending_page),
      .pending_first_o    (wr_pending_first),
      .pending_last_o     (wr_pending_last),
      .issue_i            (wr_issue),
      .issue_tag_i        (issue_tag[WriteTagW-1:0]),
      .queued_i           (wr_queued),
      .queued_tag_i       (queued_tag[WriteTagW-1:0]),
      .meta_rsp_i         (wr_rsp),
      .meta_wake_i        (meta_wake_i),
      .tick_i             (tick),
      .stale_o            (wr_stale),
      .frame_wait_o       (frame_wait_o),
      .near_aw_valid_o    (near_aw_valid),
      .near_aw_o          (near_req_o.aw),
      .near_aw_ready_i    (near_rsp_i.aw_ready),
      .near_w_valid_o     (near_w_valid),
      .near_w_o           (near_req_o.w),
      .near_w_ready_i     (near_rsp_i.w_ready),
      .near_b_valid_i     (near_rsp_i.b_valid && active),
      .near_b_i           (near_rsp_i.b),
      .err_slverr_o       (wr_err_slverr),
      .err_capacity_o     (wr_err_capacity),
      .err_slverr_page_o  (wr_err_slverr_page),
      .err_capacity_page_o(wr_err_capacity_page)
  );

  // Acceptance order between the AR and AW stages. Hazards are resolved in
  // handshake order, so a stage waits for an older one in the other stage
  // when the two share a line, and either may allocate first otherwise. An
  // AR and an AW taken in the same cycle count as write first, and may then
  // allocate together.
  //
  // The line compare is made when a stage loads, against the request taken
  // with it or the content of the other stage, and kept in a flop. This
  // keeps it out of the allocation path, which already sets the lookup
  // request timing.
  logic ar_taken;
  logic aw_taken;
  logic rd_stays;
  logic wr_stays;
  logic touch_both;
  logic touch_ar;
  logic touch_aw;

  function automatic logic touches(input logic [PageW-1:0] a_page, input logic [LineW-1:0] a_first,
                                   input logic [LineW-1:0] a_last, input logic [PageW-1:0] b_page,
                                   input logic [LineW-1:0] b_first, input logic [LineW-1:0] b_last);
    return a_page == b_page && !(a_last < b_first || b_last < a_first);
  endfunction

  assign ar_taken = ar_valid_i && ar_ready_o;
  assign aw_taken = aw_valid_i && aw_ready_o;
  assign rd_stays = rd_stage_valid && !ar_ready_o;
  assign wr_stays = wr_stage_valid && !aw_ready_o;
  assign rd_hold = wr_stage_valid && !read_older_q && stages_touch_q && !wr_alloc_any;
  assign wr_hold = rd_stage_valid && read_older_q && stages_touch_q;

  assign touch_both = touches(
      rd_accept_page,
      rd_accept_first,
      rd_accept_last,
      wr_accept_page,
      wr_accept_first,
      wr_accept_last
  );
  assign touch_ar = touches(
      rd_accept_page, rd_accept_first, rd_accept_last, wr_alloc_page, wr_alloc_first, wr_alloc_last
  );
  assign touch_aw = touches(
      wr_accept_page, wr_accept_first, wr_accept_last, rd_alloc_page, rd_alloc_first, rd_alloc_last
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_older_q   <= 1'b0;
      stages_touch_q <= 1'b0;
    end else if (ar_taken && aw_taken) begin
      read_older_q   <= 1'b0;
      stages_touch_q <= touch_both;
    end else if (ar_taken) begin
      read_older_q   <= !wr_stays;
      stages_touch_q <= touch_ar;
    end else if (aw_taken) begin
      read_older_q   <= rd_stays;
      stages_touch_q <= touch_aw;
    end
  end

  assign near_req_o.ar_background = 1'b0;
  assign near_req_o.aw_background = 1'b0;
  assign near_req_o.r_ready       = active;
  assign near_req_o.b_ready       = active;

  // Backstop tick for waiting lookups
  logic [15:0] tick_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_count_q <= '0;
    else if (tick) tick_count_q <= '0;
    else tick_count_q <= tick_count_q + 16'd1;
  end

  assign tick = tick_count_q >= cfg_q.retry_backstop;

  // Lookup request selection. Replays and hazard-delayed lookups are older
  // than a fresh transaction, so they go first, and reads and writes take
  // turns within each group. A request that was shown and not taken is
  // registered and shown again until it is, so the payload stays stable.
  logic                     held_q;
  meta_req_t                held_req_q;
  logic                     write_turn_q;
  logic                     pick_write;
  logic                     issue_write;
  logic                     handshake;

  // Replay register. A replay is picked from the two trackers' pending
  // outputs into a register here and shown a cycle later. This costs a
  // replay one cycle and keeps the tracker picks out of the metadata unit's
  // stage 0. The tracker in the register stays pending until it is issued,
  // so both trackers leave it out of their picks.
  //
  // A fresh request that was not taken is held and goes pending meanwhile,
  // so its tracker can reach the register while the held copy is issued. The
  // register therefore drops any entry whose tag is issued, and never loads
  // the tag issued in the same cycle.
  logic                     replay_valid_q;
  meta_req_t                replay_req_q;
  logic                     replay_turn_q;
  logic                     replay_write;
  logic                     replay_any;
  logic      [MetaTagW-1:0] replay_tag;
  logic                     replay_taken;
  logic                     replay_load;

  assign replay_any = rd_pending_valid || wr_pending_valid;
  assign replay_write = wr_pending_valid && (replay_turn_q || !rd_pending_valid);
  assign replay_tag   = replay_write ? {1'b1, (MetaTagW - 1)'(wr_pending_tag)}
                                     : {1'b0, (MetaTagW - 1)'(rd_pending_tag)};
  assign replay_taken = handshake && meta_req_o.tag == replay_req_q.tag;
  assign replay_load = !replay_valid_q || replay_taken;

  assign rd_queued = replay_valid_q && !replay_req_q.tag[MetaTagW-1];
  assign wr_queued = replay_valid_q && replay_req_q.tag[MetaTagW-1];
  assign queued_tag = replay_req_q.tag[TagW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_req_q   <= '0;
      replay_turn_q  <= 1'b0;
    end else if (replay_load) begin
      replay_valid_q     <= replay_any && !(handshake && meta_req_o.tag == replay_tag);
      replay_req_q       <= '0;
      replay_req_q.valid <= 1'b1;
      replay_req_q.tag   <= replay_tag;
      if (replay_write) begin
        replay_req_q.op         <= MetaLookupWrite;
        replay_req_q.page       <= wr_pending_page;
        replay_req_q.first_line <= wr_pending_first;
        replay_req_q.last_line  <= wr_pending_last;
      end else begin
        replay_req_q.op         <= MetaLookupRead;
        replay_req_q.page       <= rd_pending_page;
        replay_req_q.first_line <= rd_pending_first;
        replay_req_q.last_line  <= rd_pending_last;
      end
      if (replay_any) replay_turn_q <= !replay_write;
    end
  end

  assign pick_write = wr_new && (write_turn_q || !rd_new);

  always_comb begin
    meta_req_o = '0;
    if (replay_valid_q) begin
      meta_req_o = replay_req_q;
    end else begin
      meta_req_o.valid = rd_new || wr_new;
      if (pick_write) begin
        meta_req_o.op         = MetaLookupWrite;
        meta_req_o.tag        = {1'b1, (MetaTagW - 1)'(wr_new_tag)};
        meta_req_o.page       = wr_new_page;
        meta_req_o.first_line = wr_new_first;
        meta_req_o.last_line  = wr_new_last;
      end else begin
        meta_req_o.op         = MetaLookupRead;
        meta_req_o.tag        = {1'b0, (MetaTagW - 1)'(rd_new_tag)};
        meta_req_o.page       = rd_new_page;
        meta_req_o.first_line = rd_new_first;
        meta_req_o.last_line  = rd_new_last;
      end
    end
    if (held_q) meta_req_o = held_req_q;
    meta_req_o.valid = active && meta_req_o.valid;
  end

  assign issue_write = meta_req_o.tag[MetaTagW-1];
  assign issue_tag   = meta_req_o.tag[TagW-1:0];
  assign handshake   = meta_req_o.valid && meta_req_ready_i;
  assign rd_issue    = handshake && !issue_write;
  assign wr_issue    = handshake && issue_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_req_q   <= '0;
      write_turn_q <= 1'b0;
    end else begin
      held_q     <= meta_req_o.valid && !meta_req_ready_i;
      held_req_q <= meta_req_o;
      if (handshake && !held_q && !replay_valid_q) write_turn_q <= !issue_write;
    end
  end

  // Lookup in stage 1 of the metadata unit, which drops it if its tracker
  // already knows the outcome
  logic                lookup_s1_q;
  logic [MetaTagW-1:0] lookup_s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_s1_q     <= 1'b0;
      lookup_s1_tag_q <= '0;
    end else begin
      lookup_s1_q     <= handshake;
      lookup_s1_tag_q <= meta_req_o.tag;
    end
  end

  assign meta_stale_o = lookup_s1_q && (lookup_s1_tag_q[MetaTagW-1] ?
      wr_stale[lookup_s1_tag_q[WriteTagW-1:0]] : rd_stale[lookup_s1_tag_q[ReadTagW-1:0]]);

  // Error reports, queued per kind and sent one per cycle
  localparam int unsigned ErrKinds = 3;

  logic        [ErrKinds-1:0]            err_push;
  logic        [ErrKinds-1:0][PageW-1:0] err_push_page;
  logic        [ErrKinds-1:0]            err_empty;
  logic        [ErrKinds-1:0]            err_pop;
  logic        [ErrKinds-1:0][PageW-1:0] err_head_page;
  err_code_e   [ErrKinds-1:0]            err_kind_code;
  logic        [         1:0]            err_turn_q;
  err_report_t                           err_q;

  function automatic logic [1:0] rotate_kind(input logic [1:0] turn, input logic [1:0] k);
    logic [2:0] sum;
    sum = 3'(turn) + 3'(k);
    return (sum >= 3'(ErrKinds)) ? 2'(sum - 3'(ErrKinds)) : sum[1:0];
  endfunction

  assign err_push      = {wr_err_capacity, wr_err_slverr, rd_err};
  assign err_push_page = {wr_err_capacity_page, wr_err_slverr_page, rd_err_page};
  assign err_kind_code = {ErrCapacity, ErrHostNearSlverr, ErrHostNearSlverr};

  for (genvar k = 0; k < ErrKinds; k++) begin : g_err_queue
    logic full;

    // Each queue holds one report per tracker of its kind, because near R
    // errors and B errors can each arrive every cycle while only one report
    // leaves. A full queue would still drop the report, and the check below
    // makes that visible.
    mtc_fifo #(
        .Width(PageW),
        .Depth(k == 0 ? ReadTrackers : WriteTrackers)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (err_push[k] && !full),
        .data_i (err_push_page[k]),
        .full_o (full),
        .pop_i  (err_pop[k]),
        .data_o (err_head_page[k]),
        .empty_o(err_empty[k]),
        .count_o()
    );

    `MTC_ASSERT(ErrorReportKept, !(err_push[k] && full), clk_i, rst_ni)
  end

  always_comb begin
    err_pop = '0;
    for (int k = ErrKinds - 1; k >= 0; k--) begin
      if (!err_empty[rotate_kind(err_turn_q, 2'(k))]) begin
        err_pop                                 = '0;
        err_pop[rotate_kind(err_turn_q, 2'(k))] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_turn_q <= '0;
    end else begin
      err_q <= '0;
      for (int k = 0; k < ErrKinds; k++) begin
        if (err_pop[k]) begin
          err_q.valid <= 1'b1;
          err_q.code  <= err_kind_code[k];
          err_q.page  <= err_head_page[k];
          err_turn_q  <= (k == ErrKinds - 1) ? 2'd0 : 2'(k + 1);
        end
      end
    end
  end

  always_comb begin
    err_o       = err_q;
    err_o.valid = active && err_q.valid;
  end

  // Drain queries, answered two cycles later. A demotion waits only for the
  // writes that had started their lookup when it locked the page, because a
  // later lookup of the page aborts it.
  drain_query_t query_q;
  logic         drain_busy_q;
  logic         drain_busy_d;

  always_comb begin
    drain_busy_d = 1'b0;
    for (int i = 0; i < ReadTrackers; i++) begin
      if (rd_xlat[i] && query_q.kind == DrainXlatToFrame && rd_frame[i] == query_q.frame) begin
        drain_busy_d = 1'b1;
      end
      if (rd_xlat[i] && query_q.kind == DrainXlatToPage && rd_page[i] == query_q.page) begin
        drain_busy_d = 1'b1;
      end
    end
    for (int i = 0; i < WriteTrackers; i++) begin
      if (wr_looked[i] && query_q.kind == DrainWritesToPage && wr_page[i] == query_q.page) begin
        drain_busy_d = 1'b1;
      end
      if (wr_xlat[i] && query_q.kind == DrainXlatToFrame && wr_frame[i] == query_q.frame) begin
        drain_busy_d = 1'b1;
      end
      if (wr_xlat[i] && query_q.kind == DrainXlatToPage && wr_page[i] == query_q.page) begin
        drain_busy_d = 1'b1;
      end
    end
    if (!query_q.valid) drain_busy_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q      <= '0;
      drain_busy_q <= 1'b0;
    end else begin
      query_q      <= drain_query_i;
      drain_busy_q <= drain_busy_d;
    end
  end

  assign drain_busy_o = active && drain_busy_q;

  `MTC_ASSERT_STABLE(MetaReqStable, meta_req_o.valid, meta_req_ready_i, meta_req_o, clk_i, rst_ni)
  `MTC_ASSERT(OneAnswerKind, !(rd_rsp.valid && wr_rsp.valid), clk_i, rst_ni)
  `MTC_ASSERT(EnabledOutOfReset, active_q, clk_i, rst_ni)
  `MTC_ASSERT(ReplayKeptUntilTaken, replay_valid_q && !replay_taken |=> replay_valid_q && $stable
                                    (replay_req_q), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Ordering. R beats of one burst are never split by another burst, a read
  // starts its beats only when no older read of its ID is left, and a write
  // answers only when no older write of its ID is left. Trackers of one kind
  // are stamped in allocation order, which is the order of their handshakes.
  localparam int unsigned StampW = 16;

  logic                                 r_open_q;
  logic [      HostIdW-1:0]             r_open_id_q;
  logic [       StampW-1:0]             stamp_q;
  logic [ ReadTrackers-1:0][StampW-1:0] rd_stamp_q;
  logic [WriteTrackers-1:0][StampW-1:0] wr_stamp_q;
  logic                                 rd_older_same_id;
  logic                                 wr_older_same_id;
  logic [     ReadTagW-1:0]             rd_start_tag;
  logic [    WriteTagW-1:0]             wr_answer_tag;

  assign rd_start_tag  = u_read.pick_tag;
  assign wr_answer_tag = u_write.release_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_open_q    <= 1'b0;
      r_open_id_q <= '0;
      stamp_q     <= '0;
      rd_stamp_q  <= '0;
      wr_stamp_q  <= '0;
    end else begin
      if (r_valid_o && r_ready_i) begin
        r_open_q    <= !r_o.last;
        r_open_id_q <= r_o.id;
      end
      stamp_q <= stamp_q + StampW'(u_read.alloc) + StampW'(u_write.alloc);
      if (u_read.alloc) rd_stamp_q[u_read.alloc_tag] <= stamp_q;
      if (u_write.alloc) wr_stamp_q[u_write.alloc_tag] <= stamp_q + StampW'(u_read.alloc);
    end
  end

  always_comb begin
    rd_older_same_id = 1'b0;
    for (int i = 0; i < ReadTrackers; i++) begin
      if (!u_read.tracker_idle[i] && ReadTagW'(i) != rd_start_tag
          && u_read.fixed_q[i].txn.id == u_read.fixed_q[rd_start_tag].txn.id
          && StampW'(rd_stamp_q[rd_start_tag] - rd_stamp_q[i]) < StampW'(1 << (StampW - 1))) begin
        rd_older_same_id = 1'b1;
      end
    end
    wr_older_same_id = 1'b0;
    for (int i = 0; i < WriteTrackers; i++) begin
      if (!u_write.tracker_idle[i] && WriteTagW'(i) != wr_answer_tag
          && u_write.fixed_q[i].id == u_write.fixed_q[wr_answer_tag].id
          && StampW'(wr_stamp_q[wr_answer_tag] - wr_stamp_q[i]) < StampW'(1 << (StampW - 1))) begin
        wr_older_same_id = 1'b1;
      end
    end
  end

  `MTC_ASSERT(BurstNotSplit, r_valid_o && r_open_q |-> r_o.id == r_open_id_q, clk_i, rst_ni)
  `MTC_ASSERT(ReadIdOrder, u_read.u_data.pick_take_o |-> !rd_older_same_id, clk_i, rst_ni)
  `MTC_ASSERT(WriteIdOrder, u_write.release_valid |-> !wr_older_same_id, clk_i, rst_ni)

  // Stage order and overlap, rebuilt from the handshakes and the staged
  // lines. An AW taken in the same cycle as an AR gets the lower serial. A
  // stage is held only by an older stage that shares a line with it, and it
  // never allocates ahead of one.
  logic [31:0] accept_serial_q;
  logic [31:0] rd_serial_q;
  logic [31:0] wr_serial_q;
  logic        both_staged;
  logic        read_first;
  logic        stages_touch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_serial_q <= '0;
      rd_serial_q     <= '0;
      wr_serial_q     <= '0;
    end else begin
      accept_serial_q <= accept_serial_q + 32'(aw_taken) + 32'(ar_taken);
      if (aw_taken) wr_serial_q <= accept_serial_q;
      if (ar_taken) rd_serial_q <= accept_serial_q + 32'(aw_taken);
    end
  end

  assign both_staged = rd_stage_valid && wr_stage_valid;
  assign read_first = 32'(wr_serial_q - rd_serial_q) < 32'h8000_0000;
  assign stages_touch = touches(
      rd_alloc_page, rd_alloc_first, rd_alloc_last, wr_alloc_page, wr_alloc_first, wr_alloc_last
  );

  `MTC_ASSERT(StageOrderKept, both_staged |-> read_older_q == read_first, clk_i, rst_ni)
  `MTC_ASSERT(StageTouchKept, both_staged |-> stages_touch_q == stages_touch, clk_i, rst_ni)
  `MTC_ASSERT(ReadHeldByOlderTouch,
              rd_stage_valid && rd_hold |-> wr_stage_valid && !read_first && stages_touch, clk_i,
              rst_ni)
  `MTC_ASSERT(WriteHeldByOlderTouch,
              wr_stage_valid && wr_hold |-> rd_stage_valid && read_first && stages_touch, clk_i,
              rst_ni)
  `MTC_ASSERT(ReadNotAheadOfTouch,
              both_staged && !read_first && stages_touch && u_read.alloc |-> u_write.alloc, clk_i,
              rst_ni)
  `MTC_ASSERT(WriteNotAheadOfTouch, !(both_staged && read_first && stages_touch && u_write.alloc),
              clk_i, rst_ni)

  // Hazard. One write is watched at a time from its handshake, and so is the
  // first read of its first line accepted with it or after it, which may be
  // taken while the write still waits in its stage. That read is not looked
  // up before the write can no longer change memory.
  logic                 hazard_write_q;
  logic                 hazard_write_placed_q;
  logic [WriteTagW-1:0] hazard_write_tag_q;
  logic [    PageW-1:0] hazard_page_q;
  logic [    LineW-1:0] hazard_line_q;
  logic                 hazard_read_staged_q;
  logic                 hazard_read_q;
  logic [ ReadTagW-1:0] hazard_read_tag_q;
  logic                 hazard_write_start;
  logic [    PageW-1:0] hazard_page;
  logic [    LineW-1:0] hazard_line;
  logic                 hazard_write_done;
  logic                 hazard_read_new;
  logic                 hazard_lookup;

  assign hazard_write_start = !hazard_write_q && aw_taken && cfg_q.enable
                            && {1'b0, wr_accept_page} < cfg_q.page_count;
  assign hazard_page = hazard_write_q ? hazard_page_q : wr_accept_page;
  assign hazard_line = hazard_write_q ? hazard_line_q : wr_accept_first;
  assign hazard_write_done = hazard_write_placed_q && wr_done[hazard_write_tag_q];
  assign hazard_read_new    = ar_taken && (hazard_write_q || hazard_write_start)
                            && !hazard_read_staged_q && rd_accept_page == hazard_page
                            && rd_accept_first <= hazard_line && rd_accept_last >= hazard_line;
  assign hazard_lookup      = (hazard_read_q && ((rd_new && rd_new_tag == hazard_read_tag_q)
                            || (rd_issue && issue_tag[ReadTagW-1:0] == hazard_read_tag_q)))
                            || (hazard_read_staged_q && !hazard_read_q && u_read.alloc && rd_new);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_write_q        <= 1'b0;
      hazard_write_placed_q <= 1'b0;
      hazard_write_tag_q    <= '0;
      hazard_page_q         <= '0;
      hazard_line_q         <= '0;
      hazard_read_staged_q  <= 1'b0;
      hazard_read_q         <= 1'b0;
      hazard_read_tag_q     <= '0;
    end else if (hazard_write_done) begin
      hazard_write_q        <= 1'b0;
      hazard_write_placed_q <= 1'b0;
      hazard_read_staged_q  <= 1'b0;
      hazard_read_q         <= 1'b0;
    end else begin
      if (hazard_write_start) begin
        hazard_write_q <= 1'b1;
        hazard_page_q  <= wr_accept_page;
        hazard_line_q  <= wr_accept_first;
      end
      if (hazard_write_q && !hazard_write_placed_q && wr_alloc) begin
        hazard_write_placed_q <= 1'b1;
        hazard_write_tag_q    <= wr_alloc_tag;
      end
      if (hazard_read_new) hazard_read_staged_q <= 1'b1;
      if (hazard_read_staged_q && !hazard_read_q && u_read.alloc) begin
        hazard_read_q     <= 1'b1;
        hazard_read_tag_q <= u_read.alloc_tag;
      end
    end
  end

  `MTC_ASSERT(ReadWaitsForOlderWrite, !(hazard_lookup && !hazard_write_done), clk_i, rst_ni)

  // The reverse hazard, watched the same way. The first write to the first
  // line of a watched read, accepted after it, is not looked up before the
  // read has all its data.
  logic                 war_read_q;
  logic                 war_read_placed_q;
  logic [ ReadTagW-1:0] war_read_tag_q;
  logic [    PageW-1:0] war_page_q;
  logic [    LineW-1:0] war_line_q;
  logic                 war_write_staged_q;
  logic                 war_write_q;
  logic [WriteTagW-1:0] war_write_tag_q;
  logic                 war_read_done;
  logic                 war_write_new;
  logic                 war_lookup;

  assign war_read_done = war_read_placed_q && rd_done[war_read_tag_q];
  assign war_write_new = aw_taken && war_read_q && !war_write_staged_q
                       && wr_accept_page == war_page_q
                       && wr_accept_first <= war_line_q && wr_accept_last >= war_line_q;
  assign war_lookup    = war_write_q && ((wr_new && wr_new_tag == war_write_tag_q)
                       || (wr_issue && issue_tag[WriteTagW-1:0] == war_write_tag_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_read_q         <= 1'b0;
      war_read_placed_q  <= 1'b0;
      war_read_tag_q     <= '0;
      war_page_q         <= '0;
      war_line_q         <= '0;
      war_write_staged_q <= 1'b0;
      war_write_q        <= 1'b0;
      war_write_tag_q    <= '0;
    end else if (war_read_done) begin
      war_read_q         <= 1'b0;
      war_read_placed_q  <= 1'b0;
      war_write_staged_q <= 1'b0;
      war_write_q        <= 1'b0;
    end else begin
      if (!war_read_q && ar_taken && cfg_q.enable && {1'b0, rd_accept_page} < cfg_q.page_count)
      begin
        war_read_q <= 1'b1;
        war_page_q <= rd_accept_page;
        war_line_q <= rd_accept_first;
      end
      if (war_read_q && !war_read_placed_q && rd_alloc) begin
        war_read_placed_q <= 1'b1;
        war_read_tag_q    <= rd_alloc_tag;
      end
      if (war_write_new) war_write_staged_q <= 1'b1;
      if (war_write_staged_q && !war_write_q && u_write.alloc) begin
        war_write_q     <= 1'b1;
        war_write_tag_q <= u_write.alloc_tag;
      end
    end
  end

  `MTC_ASSERT(WriteWaitsForOlderRead, !(war_lookup && !war_read_done), clk_i, rst_ni)
`endif
endmodule
