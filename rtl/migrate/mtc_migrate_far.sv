// Far-tier port of the migration engine. Stream reads are issued only for
// jobs that hold a stream buffer, so R is always accepted and each beat is
// steered by its ID (the job) into that job's buffer. The demotion that holds
// the compressor writes its stream to its new slot, and pads the bursts it
// has opened with strobe-free beats when its watchdog fires.
module mtc_migrate_far
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctl_t [Jobs-1:0]                 ctl_i,
    input logic     [Jobs-1:0]                 holds_buffer_i,
    input logic     [Jobs-1:0][StreamBufW-1:0] buffer_i,
    input logic     [Jobs-1:0]                 read_start_i,

    // bursts for the bandwidth cap
    output logic               read_issue_o,
    output logic [   JobW-1:0] read_issue_job_o,
    output logic [ChargeW-1:0] read_issue_bytes_o,
    output logic               write_issue_o,
    output logic [   JobW-1:0] write_issue_job_o,
    output logic [ChargeW-1:0] write_issue_bytes_o,

    output stream_beat_t beat_o,

    input  comp_beat_t comp_beat_i,
    output logic       comp_beat_ready_o,

    output logic [Jobs-1:0] write_done_o,
    output logic [Jobs-1:0] write_error_o,
    output logic [Jobs-1:0] write_busy_o,
    output logic [Jobs-1:0] write_open_o,
    output logic [Jobs-1:0] busy_o,

    output far_req_t far_req_o,
    input  far_rsp_t far_rsp_i
);
  `include "mtc_assert.svh"

  localparam int unsigned BurstBeatW = 8;

  typedef enum logic [2:0] {
    WrIdle,
    WrIssue,
    WrWaitB,
    WrRelease
  } write_state_e;

  typedef struct packed {
    logic [BurstBeatW-1:0] first_beats;
    logic [BurstBeatW-1:0] second_beats;
    logic [FarAddrW-1:0]   first_addr;
    logic [FarAddrW-1:0]   second_addr;
  } burst_plan_t;

  // Split a stream at the first 4 KiB boundary. A sector run of at most
  // 3,584 bytes crosses at most one boundary, and the second burst then
  // starts exactly on it.
  function automatic burst_plan_t plan_bursts(input logic [SectorW-1:0] sector,
                                              input logic [StreamLenW-1:0] length);
    burst_plan_t                  plan;
    logic        [BurstBeatW-1:0] total;
    logic        [BurstBeatW-1:0] to_boundary;
    total             = BurstBeatW'((length + StreamLenW'(FarBeatBytes - 1)) >> 5);
    to_boundary       = {4'd8 - {1'b0, sector[2:0]}, 4'd0};
    plan.first_beats  = (total < to_boundary) ? total : to_boundary;
    plan.second_beats = (total < to_boundary) ? '0 : total - to_boundary;
    plan.first_addr   = {sector, 9'd0};
    plan.second_addr  = {sector[SectorW-1:3] + 1'b1, 12'd0};
    return plan;
  endfunction

  // ID bit 2 marks the traffic of a background job
  function automatic far_ax_t burst(input logic [JobW-1:0] job, input logic background,
                                    input logic [FarAddrW-1:0] addr,
                                    input logic [BurstBeatW-1:0] beats);
    far_ax_t value;
    value.id    = FarIdW'({background, job});
    value.addr  = addr;
    value.len   = beats - 1'b1;
    value.size  = SizeFarBeat;
    value.burst = BurstIncr;
    return value;
  endfunction

  function automatic logic [JobW:0] round_robin(input logic [Jobs-1:0] request,
                                                input logic [JobW-1:0] pointer);
    logic [JobW:0] pick;
    pick = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = pointer + JobW'(offset);
      if (request[index]) pick = {1'b1, index};
    end
    return pick;
  endfunction

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  burst_plan_t [      Jobs-1:0]                  read_plan_q;
  logic        [      Jobs-1:0][            1:0] read_bursts_q;
  logic        [      Jobs-1:0][  FarCountW-1:0] read_count_q;
  logic        [      Jobs-1:0][StreamBeatW-1:0] beat_index_q;
  logic        [      JobW-1:0]                  read_pointer_q;
  logic                                          ar_valid_q;
  far_ax_t                                       ar_q;
  logic        [      Jobs-1:0]                  read_request;
  logic        [        JobW:0]                  read_pick;
  logic                                          ar_load;
  logic        [      JobW-1:0]                  ar_job;
  logic        [BurstBeatW-1:0]                  ar_beats;

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      read_request[j] = (read_bursts_q[j] != '0) && holds_buffer_i[j];
    end
  end

  assign read_pick = round_robin(read_request, read_pointer_q);
  assign ar_load = read_pick[JobW] && (!ar_valid_q || far_rsp_i.ar_ready);
  assign ar_job = read_pick[JobW-1:0];
  assign ar_beats  = (read_bursts_q[ar_job] == 2'd2 || read_plan_q[ar_job].second_beats == '0) ?
                     read_plan_q[ar_job].first_beats : read_plan_q[ar_job].second_beats;

  // R steering
  logic                    r_fire;
  logic         [JobW-1:0] r_job;
  stream_beat_t            beat_q;

  assign r_fire = far_rsp_i.r_valid && ready_q;
  assign r_job  = far_rsp_i.r.id[JobW-1:0];

  logic [Jobs-1:0][FarCountW-1:0] read_count_next;

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      read_count_next[j] = read_count_q[j]
                         + ((ar_load && ar_job == JobW'(j)) ? FarCountW'(ar_beats) : '0)
                         - FarCountW'(r_fire && r_job == JobW'(j));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_plan_q    <= '0;
      read_bursts_q  <= '0;
      read_count_q   <= '0;
      beat_index_q   <= '0;
      read_pointer_q <= '0;
      ar_valid_q     <= 1'b0;
      ar_q           <= '0;
      beat_q         <= '0;
    end else begin
      if (ar_valid_q && far_rsp_i.ar_ready) ar_valid_q <= 1'b0;

      read_count_q <= read_count_next;
      for (int j = 0; j < Jobs; j++) begin

        if (read_start_i[j]) begin
          read_plan_q[j]   <= plan_bursts(ctl_i[j].far_sector, ctl_i[j].far_length);
          read_bursts_q[j] <= (ctl_i[j].far_length == '0) ? 2'd0 : 2'd2;
          beat_index_q[j]  <= '0;
        end else if (!holds_buffer_i[j]) begin
          read_bursts_q[j] <= '0;
        end else if (ar_load && ar_job == JobW'(j)) begin
          read_bursts_q[j] <= (read_bursts_q[j] == 2'd2 && read_plan_q[j].second_beats != '0) ?
                              2'd1 : 2'd0;
        end
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q <= burst(
            ar_job,
            ctl_i[ar_job].background,
            (read_bursts_q[ar_job] == 2'd2) ?
                                read_plan_q[ar_job].first_addr : read_plan_q[ar_job].second_addr,
            ar_beats
        );
        read_pointer_q <= ar_job + 1'b1;
      end

      // Beats of a job that no longer holds its buffer are dropped
      beat_q.valid <= 1'b0;
      if (r_fire && holds_buffer_i[r_job] && !read_start_i[r_job]) begin
        beat_q.valid        <= 1'b1;
        beat_q.buffer       <= buffer_i[r_job];
        beat_q.beat         <= beat_index_q[r_job];
        beat_q.data         <= far_rsp_i.r.data;
        beat_q.error        <= (far_rsp_i.r.resp != RespOkay);
        beat_index_q[r_job] <= beat_index_q[r_job] + 1'b1;
      end
    end
  end

  assign beat_o = beat_q;

  // ---------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------
  write_state_e                                      write_state_q;
  logic         [      JobW-1:0]                     writer_q;
  burst_plan_t                                       write_plan_q;
  logic         [           1:0]                     aw_issued_q;
  logic         [  BurstBeatW:0]                     w_needed_q;
  logic         [  BurstBeatW:0]                     w_sent_q;
  logic         [BurstBeatW-1:0]                     w_in_burst_q;
  logic                                              w_second_q;
  logic         [      Jobs-1:0][FarWriteCountW-1:0] write_count_q;
  logic         [      Jobs-1:0]                     write_error_q;
  logic         [      Jobs-1:0]                     write_done_q;
  logic                                              aw_valid_q;
  far_ax_t                                           aw_q;
  logic                                              w_full;
  logic                                              w_empty;
  far_w_t                                            w_in;
  far_w_t                                            w_out;

  logic                                              writer_found;
  logic         [      JobW-1:0]                     writer;
  logic                                              expired;
  logic         [           1:0]                     aw_wanted;
  logic                                              aw_load;
  logic                                              w_free;
  logic                                              w_load;
  logic                                              w_pad;
  logic         [BurstBeatW-1:0]                     w_burst_beats;
  logic                                              b_fire;
  logic         [      JobW-1:0]                     b_job;

  always_comb begin
    writer_found = 1'b0;
    writer       = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (ctl_i[j].far_write_req) begin
        writer_found = 1'b1;
        writer       = JobW'(j);
      end
    end
  end

  assign expired = ctl_i[writer_q].timeout;
  assign aw_wanted = (write_plan_q.second_beats != '0) ? 2'd2 : 2'd1;
  assign aw_load       = (write_state_q == WrIssue) && !expired && (aw_issued_q < aw_wanted) &&
                         (!aw_valid_q || far_rsp_i.aw_ready);
  assign w_free = !w_full;
  assign w_burst_beats = w_second_q ? write_plan_q.second_beats : write_plan_q.first_beats;
  assign w_pad = expired;
  assign w_load        = (write_state_q == WrIssue) && w_free && (w_sent_q < w_needed_q) &&
                         (w_pad || comp_beat_i.valid);
  assign comp_beat_ready_o = w_load && !w_pad;
  assign b_fire = far_rsp_i.b_valid && ready_q;
  assign b_job = far_rsp_i.b.id[JobW-1:0];

  // W beats leave through a two-entry FIFO, so the compressor never sees
  // the far W ready
  always_comb begin
    w_in.data = w_pad ? '0 : comp_beat_i.data;
    w_in.strb = w_pad ? '0 : '1;
    w_in.last = (w_in_burst_q == w_burst_beats - 1'b1);
  end

  mtc_fifo #(
      .Width($bits(far_w_t)),
      .Depth(2)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (w_load),
      .data_i (w_in),
      .full_o (w_full),
      .pop_i  (!w_empty && far_rsp_i.w_ready),
      .data_o (w_out),
      .empty_o(w_empty),
      .count_o()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WrIdle;
      writer_q      <= '0;
      write_plan_q  <= '0;
      aw_issued_q   <= '0;
      w_needed_q    <= '0;
      w_sent_q      <= '0;
      w_in_burst_q  <= '0;
      w_second_q    <= 1'b0;
      write_count_q <= '0;
      write_error_q <= '0;
      write_done_q  <= '0;
      aw_valid_q    <= 1'b0;
      aw_q          <= '0;
    end else begin
      write_done_q <= '0;
      if (aw_valid_q && far_rsp_i.aw_ready) aw_valid_q <= 1'b0;

      unique case (write_state_q)
        WrIdle: begin
          if (writer_found) begin
            writer_q <= writer;
            write_plan_q <= plan_bursts(ctl_i[writer].slot_sector, ctl_i[writer].far_length);
            aw_issued_q <= '0;
            w_needed_q <= '0;
            w_sent_q <= '0;
            w_in_burst_q <= '0;
            w_second_q <= 1'b0;
            write_error_q[writer] <= 1'b0;
            write_state_q <= WrIssue;
          end
        end

        WrIssue: begin
          if (aw_load) begin
            aw_valid_q <= 1'b1;
            aw_q <= burst(
                writer_q,
                ctl_i[writer_q].background,
                (aw_issued_q == '0) ? write_plan_q.first_addr : write_plan_q.second_addr,
                (aw_issued_q == '0) ? write_plan_q.first_beats : write_plan_q.second_beats
            );
            aw_issued_q <= aw_issued_q + 1'b1;
            w_needed_q  <= w_needed_q + ((aw_issued_q == '0) ? {1'b0, write_plan_q.first_beats} :
                                         {1'b0, write_plan_q.second_beats});
          end

          if (w_load) begin
            w_sent_q <= w_sent_q + 1'b1;
            if (w_in_burst_q == w_burst_beats - 1'b1) begin
              w_in_burst_q <= '0;
              w_second_q   <= 1'b1;
            end else begin
              w_in_burst_q <= w_in_burst_q + 1'b1;
            end
          end

          // Every opened burst has all its beats
          if (!aw_load && !w_load && (w_sent_q == w_needed_q) &&
              (expired || aw_issued_q == aw_wanted)) begin
            write_state_q <= WrWaitB;
          end
        end

        WrWaitB: begin
          if (write_count_q[writer_q] == '0 || expired) begin
            write_done_q[writer_q] <= 1'b1;
            write_state_q          <= WrRelease;
          end
        end

        WrRelease: begin
          if (!ctl_i[writer_q].far_write_req) write_state_q <= WrIdle;
        end

        default: write_state_q <= WrIdle;
      endcase

      for (int j = 0; j < Jobs; j++) begin
        write_count_q[j] <= write_count_q[j]
                          + FarWriteCountW'(aw_load && writer_q == JobW'(j))
                          - FarWriteCountW'(b_fire && b_job == JobW'(j));
        if (b_fire && b_job == JobW'(j) && far_rsp_i.b.resp != RespOkay) write_error_q[j] <= 1'b1;
      end
    end
  end

  assign write_done_o  = write_done_q;
  assign write_error_o = write_error_q;

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      write_busy_o[j] = (write_count_q[j] != '0);
      write_open_o[j] = (write_state_q != WrIdle) && (writer_q == JobW'(j));
      busy_o[j]       = (write_count_q[j] != '0) || (read_count_q[j] != '0);
    end
  end

  // Bandwidth cap
  logic [BurstBeatW-1:0] aw_beats;

  assign aw_beats = (aw_issued_q == '0) ? write_plan_q.first_beats : write_plan_q.second_beats;
  assign read_issue_o = ar_load;
  assign read_issue_job_o = ar_job;
  assign read_issue_bytes_o = ChargeW'({ar_beats, 5'd0});
  assign write_issue_o = aw_load;
  assign write_issue_job_o = writer_q;
  assign write_issue_bytes_o = ChargeW'({aw_beats, 5'd0});

  // Far port
  always_comb begin
    far_req_o          = '0;
    far_req_o.ar_valid = ar_valid_q;
    far_req_o.ar       = ar_q;
    far_req_o.aw_valid = aw_valid_q;
    far_req_o.aw       = aw_q;
    far_req_o.w_valid  = !w_empty;
    far_req_o.w        = w_out;
    far_req_o.r_ready  = ready_q;
    far_req_o.b_ready  = ready_q;
  end

  // Checks
  `MTC_ASSERT(FarReadReady, far_rsp_i.r_valid |-> far_req_o.r_ready, clk_i, rst_ni)
  `MTC_ASSERT(FarWriteReady, far_rsp_i.b_valid |-> far_req_o.b_ready, clk_i, rst_ni)
  logic [Jobs-1:0] write_request;

  always_comb begin
    for (int j = 0; j < Jobs; j++) write_request[j] = ctl_i[j].far_write_req;
  end

  `MTC_ASSERT(OneWriter, $onehot0(write_request), clk_i, rst_ni)
  `MTC_ASSERT(ReadOnlyOwnIds, r_fire |-> read_count_q[r_job] != '0, clk_i, rst_ni)
  `MTC_ASSERT(WriteOnlyOwnIds, b_fire |-> write_count_q[b_job] != '0, clk_i, rst_ni)
  `MTC_ASSERT(
      LastBeatMatchesStream,
      comp_beat_ready_o && comp_beat_i.valid && comp_beat_i.last |-> (w_sent_q + 1'b1 == {1'b0, write_plan_q.first_beats} + {1'b0, write_plan_q.second_beats}),
      clk_i, rst_ni)
  `MTC_ASSERT_STABLE(FarArStable, far_req_o.ar_valid, far_rsp_i.ar_ready, far_req_o.ar, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(FarAwStable, far_req_o.aw_valid, far_rsp_i.aw_ready, far_req_o.aw, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(FarWStable, far_req_o.w_valid, far_rsp_i.w_ready, far_req_o.w, clk_i, rst_ni)
  `MTC_ASSERT(
      FarBurstIn4k,
      far_req_o.ar_valid |-> ({1'b0, far_req_o.ar.addr[11:0]} + {far_req_o.ar.len, 5'd0} < 13'd4096),
      clk_i, rst_ni)

  logic unused;
  assign unused = ^{far_rsp_i.r.id[FarIdW-1:JobW], far_rsp_i.r.last, far_rsp_i.b.id[FarIdW-1:JobW],
                    comp_beat_i.beat, ctl_i};
endmodule
