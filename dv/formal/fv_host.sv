// Formal harness of the host port at 4 read and 4 write trackers with 4 line
// slots each. Two watched reads, two watched writes and one watched
// write-read pair carry the ordering and hazard properties, and a model of
// the stage order checks when one stage may wait for the other. The
// metadata unit answers each lookup two cycles after its handshake, and the
// near memory answers only trackers waiting for it.
module fv_host
  import mtc_pkg::*;
#(
  parameter int unsigned ReadTrackers  = 4,
  parameter int unsigned WriteTrackers = 4,
  parameter int unsigned ReadSlots     = 4,
  parameter int unsigned WriteSlots    = 4,
  localparam int unsigned ReadTagW     = $clog2(ReadTrackers),
  localparam int unsigned WriteTagW    = $clog2(WriteTrackers)
) (
  input logic         clk_i,
  input logic         rst_ni,
  input mtc_cfg_t     cfg_i,
  input logic         ar_valid_i,
  input host_ax_t     ar_i,
  input logic         aw_valid_i,
  input host_ax_t     aw_i,
  input logic         w_valid_i,
  input host_w_t      w_i,
  input logic         r_ready_i,
  input logic         b_ready_i,
  input logic         meta_req_ready_i,
  input meta_rsp_t    meta_rsp_i,
  input meta_wake_t   meta_wake_i,
  input drain_query_t drain_query_i,
  input near_rsp_t    near_rsp_i,
  input logic         watch_i,
  input logic [HostIdW-1:0] watch_id_i
);
  logic         ar_ready;
  logic         aw_ready;
  logic         w_ready;
  logic         r_valid;
  host_r_t      r;
  logic         b_valid;
  host_b_t      b;
  meta_req_t    meta_req;
  logic         meta_stale;
  logic         drain_busy;
  near_req_t    near_req;
  err_report_t  err;
  fwd_line_t    fwd;

  assign fwd = '0;

  mtc_host #(
    .ReadTrackers (ReadTrackers),
    .WriteTrackers(WriteTrackers),
    .ReadSlots    (ReadSlots),
    .WriteSlots   (WriteSlots)
  ) u_host (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_early_ni    (rst_ni),
    .cfg_i           (cfg_i),
    .ar_valid_i      (ar_valid_i),
    .ar_i            (ar_i),
    .ar_ready_o      (ar_ready),
    .aw_valid_i      (aw_valid_i),
    .aw_i            (aw_i),
    .aw_ready_o      (aw_ready),
    .w_valid_i       (w_valid_i),
    .w_i             (w_i),
    .w_ready_o       (w_ready),
    .r_valid_o       (r_valid),
    .r_o             (r),
    .r_ready_i       (r_ready_i),
    .b_valid_o       (b_valid),
    .b_o             (b),
    .b_ready_i       (b_ready_i),
    .meta_req_o      (meta_req),
    .meta_req_ready_i(meta_req_ready_i),
    .meta_rsp_i      (meta_rsp_i),
    .meta_wake_i     (meta_wake_i),
    .meta_stale_o    (meta_stale),
    .fwd_i           (fwd),
    .drain_query_i   (drain_query_i),
    .drain_busy_o    (drain_busy),
    .near_req_o      (near_req),
    .near_rsp_i      (near_rsp_i),
    .frame_wait_o    (),
    .err_o           (err)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // Enabled block, fixed configuration, watched ID fixed
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (cfg_i == $past(cfg_i));
      assume (watch_id_i == $past(watch_id_i));
    end
  end
  always_comb begin
    assume (cfg_i.enable);
    assume (cfg_i.page_count == PageCountW'(4));
  end

  // Host master: two IDs, two pages of two lines, full-line single-beat or
  // two-beat INCR bursts, AXI stability, W beats after their AW
  always_comb begin
    assume (ar_i.id[HostIdW-1:1] == '0);
    assume (aw_i.id[HostIdW-1:1] == '0);
    assume (watch_id_i[HostIdW-1:1] == '0);
    assume (ar_i.addr[HostAddrW-1:13] == '0 && ar_i.addr[11:7] == '0 && ar_i.addr[5:0] == '0);
    assume (aw_i.addr[HostAddrW-1:13] == '0 && aw_i.addr[11:7] == '0 && aw_i.addr[5:0] == '0);
    assume (ar_i.len <= 8'd1 && aw_i.len == 8'd0);
    assume (ar_i.size == 3'd6 && aw_i.size == 3'd6);
    assume (ar_i.burst == BurstIncr && aw_i.burst == BurstIncr);
    assume (w_i.last);
  end

  logic [3:0] w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_owed_q <= '0;
    else w_owed_q <= w_owed_q + 4'(aw_valid_i && aw_ready) - 4'(w_valid_i && w_ready);
  end

  always_comb if (w_owed_q == '0) assume (!w_valid_i);

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(ar_valid_i && !ar_ready)) assume (ar_valid_i && ar_i == $past(ar_i));
      if ($past(aw_valid_i && !aw_ready)) assume (aw_valid_i && aw_i == $past(aw_i));
      if ($past(w_valid_i && !w_ready)) assume (w_valid_i && w_i == $past(w_i));
    end
  end

  // Metadata unit: one answer for every lookup, two cycles after it, with
  // its own tag and operation, and nothing else. A lookup is answered Aborted
  // when the host port flags it in its stage 1 cycle, or when the wake-up of
  // that cycle is the failed promotion of its page. The stage 1 cycle of a
  // lookup wakes nobody in the next one.
  logic [1:0]                meta_sent_q;
  logic [1:0][MetaTagW-1:0]  meta_tag_q;
  meta_op_e [1:0]            meta_op_q;
  logic [PageW-1:0]          meta_page_q;
  logic                      meta_drop;
  logic                      meta_drop_q;

  assign meta_drop = meta_sent_q[0] && (meta_stale
      || (meta_op_q[0] == MetaLookupWrite && meta_wake_i.unlock_valid
          && meta_wake_i.unlock_fail_writes && meta_wake_i.unlock_page == meta_page_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_sent_q <= '0;
      meta_tag_q  <= '0;
      meta_op_q   <= '{default: MetaLookupRead};
      meta_page_q <= '0;
      meta_drop_q <= 1'b0;
    end else begin
      meta_sent_q <= {meta_sent_q[0], meta_req.valid && meta_req_ready_i};
      meta_tag_q  <= {meta_tag_q[0], meta_req.tag};
      meta_op_q   <= {meta_op_q[0], meta_req.op};
      meta_page_q <= meta_req.page;
      meta_drop_q <= meta_drop;
    end
  end

  always_comb begin
    assume (meta_rsp_i.valid == meta_sent_q[1]);
    assume (meta_rsp_i.tag == meta_tag_q[1]);
    assume (meta_rsp_i.op == meta_op_q[1]);
    assume (meta_rsp_i.status inside {MetaStatOk, MetaStatRetry, MetaStatFailed, MetaStatAborted});
    if (meta_rsp_i.valid) assume ((meta_rsp_i.status == MetaStatAborted) == meta_drop_q);
    if (meta_sent_q[1]) assume (!meta_wake_i.unlock_valid);
    assume (!meta_wake_i.fill_job_valid);
  end

  // The host port flags only the lookup handshaken in the cycle before
  always_comb if (rst_ni && meta_stale) assert (meta_sent_q[0]);

  // A write answered Aborted answers SLVERR from its failed promotion, and a
  // write that answers from it was answered Aborted
  for (genvar i = 0; i < WriteTrackers; i++) begin : g_write_stale
    always_comb begin
      if (rst_ni && u_host.u_write.g_lookup[i].u_lookup.rsp_valid_i) begin
        assert ((meta_rsp_i.status == MetaStatAborted)
                == u_host.u_write.g_lookup[i].u_lookup.answer_failed);
      end
    end
  end

  // Near memory: R beats only for a read tracker waiting for near data, B
  // only for a write tracker whose burst has left
  always_comb begin
    if (near_rsp_i.r_valid) begin
      assume (near_rsp_i.r.id[NearIdW-1:ReadTagW] == '0);
      assume (u_host.u_read.entry_q[near_rsp_i.r.id[ReadTagW-1:0]].state == 3'd3);
    end
    if (near_rsp_i.b_valid) begin
      assume (near_rsp_i.b.id[NearIdW-1:WriteTagW] == '0);
      assume (u_host.u_write.entry_q[near_rsp_i.b.id[WriteTagW-1:0]].state == 3'd4);
    end
  end

  // R beats of one burst are never split by another
  logic              r_open_q;
  logic [HostIdW-1:0] r_open_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_open_q    <= 1'b0;
      r_open_id_q <= '0;
    end else if (r_valid && r_ready_i) begin
      r_open_q    <= !r.last;
      r_open_id_q <= r.id;
    end
  end

  // Watched reads of one ID: the older one sends its first beat, and is
  // released, before the younger one starts
  logic                read_alloc;
  logic [ReadTagW-1:0] read_tag;
  logic                read_start;
  logic [ReadTagW-1:0] read_start_tag;
  logic                read_release;
  logic [ReadTagW-1:0] read_release_tag;

  assign read_alloc       = u_host.u_read.alloc;
  assign read_tag         = u_host.u_read.alloc_tag;
  assign read_start       = u_host.u_read.u_data.pick_take_o;
  assign read_start_tag   = u_host.u_read.pick_tag;
  assign read_release     = u_host.u_read.release_valid;
  assign read_release_tag = u_host.u_read.release_tag;

  logic                older_read_q;
  logic [ReadTagW-1:0] older_read_tag_q;
  logic                younger_read_q;
  logic [ReadTagW-1:0] younger_read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_read_q       <= 1'b0;
      older_read_tag_q   <= '0;
      younger_read_q     <= 1'b0;
      younger_read_tag_q <= '0;
    end else begin
      if (read_release && older_read_q && read_release_tag == older_read_tag_q) begin
        older_read_q   <= 1'b0;
        younger_read_q <= 1'b0;
      end else if (read_alloc && u_host.u_read.stage_q.id == watch_id_i) begin
        if (!older_read_q && watch_i) begin
          older_read_q     <= 1'b1;
          older_read_tag_q <= read_tag;
        end else if (older_read_q && !younger_read_q) begin
          younger_read_q     <= 1'b1;
          younger_read_tag_q <= read_tag;
        end
      end
    end
  end

  // Watched writes of one ID, the same way for B
  logic                 write_alloc;
  logic [WriteTagW-1:0] write_tag;
  logic                 write_release;
  logic [WriteTagW-1:0] write_release_tag;

  assign write_alloc       = u_host.u_write.alloc;
  assign write_tag         = u_host.u_write.alloc_tag;
  assign write_release     = u_host.u_write.release_valid;
  assign write_release_tag = u_host.u_write.release_tag;

  logic                 older_write_q;
  logic [WriteTagW-1:0] older_write_tag_q;
  logic                 younger_write_q;
  logic [WriteTagW-1:0] younger_write_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_write_q       <= 1'b0;
      older_write_tag_q   <= '0;
      younger_write_q     <= 1'b0;
      younger_write_tag_q <= '0;
    end else begin
      if (write_release && older_write_q && write_release_tag == older_write_tag_q) begin
        older_write_q   <= 1'b0;
        younger_write_q <= 1'b0;
      end else if (write_alloc && u_host.u_write.stage_q.id == watch_id_i) begin
        if (!older_write_q && watch_i) begin
          older_write_q     <= 1'b1;
          older_write_tag_q <= write_tag;
        end else if (older_write_q && !younger_write_q) begin
          younger_write_q     <= 1'b1;
          younger_write_tag_q <= write_tag;
        end
      end
    end
  end

  // Stage order rebuilt from the handshakes, with an AW taken in the same
  // cycle as an AR counted first, and the line overlap of the two stages
  logic             ar_taken;
  logic             aw_taken;
  logic [7:0]       accept_serial_q;
  logic [7:0]       rd_serial_q;
  logic [7:0]       wr_serial_q;
  logic             both_staged;
  logic             read_first;
  logic             stages_touch;
  host_txn_t        rd_stage;
  host_txn_t        wr_stage;

  assign ar_taken = ar_valid_i && ar_ready;
  assign aw_taken = aw_valid_i && aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_serial_q <= '0;
      rd_serial_q     <= '0;
      wr_serial_q     <= '0;
    end else begin
      accept_serial_q <= accept_serial_q + 8'(aw_taken) + 8'(ar_taken);
      if (aw_taken) wr_serial_q <= accept_serial_q;
      if (ar_taken) rd_serial_q <= accept_serial_q + 8'(aw_taken);
    end
  end

  assign rd_stage     = u_host.u_read.stage_q;
  assign wr_stage     = u_host.u_write.stage_q;
  assign both_staged  = u_host.rd_stage_valid && u_host.wr_stage_valid;
  assign read_first   = 8'(wr_serial_q - rd_serial_q) < 8'd128;
  assign stages_touch = rd_stage.page == wr_stage.page && rd_stage.first <= wr_stage.last
                      && wr_stage.first <= rd_stage.last;

  // Watched hazard: a write and a read of the same line accepted with it or
  // after it, while the write waits in its stage or later. The read must not
  // be looked up until the write can no longer change memory.
  logic                 hazard_write_q;
  logic                 hazard_write_placed_q;
  logic [WriteTagW-1:0] hazard_write_tag_q;
  logic [PageW-1:0]     hazard_page_q;
  logic [LineW-1:0]     hazard_line_q;
  logic                 hazard_read_q;
  logic                 hazard_read_new;
  logic [ReadTagW-1:0]  hazard_read_tag_q;
  logic                 hazard_write_start;
  logic [PageW-1:0]     hazard_page;
  logic [LineW-1:0]     hazard_line;
  logic                 hazard_write_done;
  logic                 read_lookup_new;
  logic                 read_lookup_replay;

  assign hazard_write_start = !hazard_write_q && aw_taken && watch_i;
  assign hazard_page = hazard_write_q ? hazard_page_q : aw_i.addr[HostAddrW-1:12];
  assign hazard_line = hazard_write_q ? hazard_line_q : aw_i.addr[11:6];
  assign hazard_write_done = hazard_write_placed_q && u_host.wr_done[hazard_write_tag_q];
  assign hazard_read_new = ar_taken && (hazard_write_q || hazard_write_start)
                         && !hazard_read_q && ar_i.addr[HostAddrW-1:12] == hazard_page
                         && ar_i.addr[11:6] <= hazard_line
                         && ar_i.addr[11:6] + 6'(ar_i.len) >= hazard_line;
  logic hazard_read_staged_q;

  // A fresh lookup is shown in the cycle the read is allocated
  assign read_lookup_new = u_host.rd_new && ((hazard_read_q && u_host.rd_new_tag == hazard_read_tag_q)
                         || (hazard_read_staged_q && !hazard_read_q && read_alloc));
  assign read_lookup_replay = hazard_read_q && u_host.rd_issue
                            && u_host.issue_tag[ReadTagW-1:0] == hazard_read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_write_q        <= 1'b0;
      hazard_write_placed_q <= 1'b0;
      hazard_write_tag_q    <= '0;
      hazard_page_q         <= '0;
      hazard_line_q         <= '0;
      hazard_read_q         <= 1'b0;
      hazard_read_staged_q  <= 1'b0;
      hazard_read_tag_q     <= '0;
    end else begin
      if (hazard_write_done) begin
        hazard_write_q        <= 1'b0;
        hazard_write_placed_q <= 1'b0;
        hazard_read_q         <= 1'b0;
        hazard_read_staged_q  <= 1'b0;
      end else begin
        if (hazard_write_start) begin
          hazard_write_q <= 1'b1;
          hazard_page_q  <= aw_i.addr[HostAddrW-1:12];
          hazard_line_q  <= aw_i.addr[11:6];
        end
        if (hazard_write_q && !hazard_write_placed_q && u_host.wr_alloc) begin
          hazard_write_placed_q <= 1'b1;
          hazard_write_tag_q    <= write_tag;
        end
        if (hazard_read_new) hazard_read_staged_q <= 1'b1;
        if (hazard_read_staged_q && !hazard_read_q && read_alloc) begin
          hazard_read_q     <= 1'b1;
          hazard_read_tag_q <= read_tag;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      if (r_valid && r_open_q) assert (r.id == r_open_id_q);
      if (younger_read_q && read_start) assert (read_start_tag != younger_read_tag_q);
      if (younger_write_q && write_release) assert (write_release_tag != younger_write_tag_q);
      if (!hazard_write_done) assert (!read_lookup_new && !read_lookup_replay);
      if (both_staged) assert (u_host.read_older_q == read_first);
      if (both_staged) assert (u_host.stages_touch_q == stages_touch);
      if (u_host.rd_stage_valid && u_host.rd_hold) assert (u_host.wr_stage_valid && !read_first
                                                          && stages_touch);
      if (u_host.wr_stage_valid && u_host.wr_hold) assert (u_host.rd_stage_valid && read_first
                                                          && stages_touch);
      if (both_staged && !read_first && stages_touch && read_alloc) assert (write_alloc);
      if (both_staged && read_first && stages_touch) assert (!write_alloc);
    end
  end
endmodule
