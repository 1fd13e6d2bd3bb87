// Near-port traffic of the migration engine: one-line frame writes from the
// frame writer, and the frame reads of the demotion that holds the compressor.
// Reads are issued against credits in a small line FIFO, so R is always
// accepted while the compressor takes its 8 bytes per cycle.
module mtc_migrate_near
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NearAddrW-1:0] frame_base_i,
    input logic                 frames_short_i,

    // frame writes
    input  logic                 write_valid_i,
    input  logic [     JobW-1:0] write_job_i,
    input  logic [   FrameW-1:0] write_frame_i,
    input  logic [    LineW-1:0] write_line_i,
    input  logic [NearDataW-1:0] write_data_i,
    input  logic                 write_background_i,
    output logic                 write_ready_o,

    // frame reads for the compressor
    input  logic                    read_go_i,
    input  logic                    read_stop_i,
    input  logic       [  JobW-1:0] read_job_i,
    input  logic       [FrameW-1:0] read_frame_i,
    output comp_line_t              comp_line_o,
    input  logic                    comp_line_ready_i,

    // per job
    input  logic [Jobs-1:0] clear_i,
    output logic [Jobs-1:0] write_busy_o,
    output logic [Jobs-1:0] error_o,
    output logic [Jobs-1:0] busy_o,

    // bursts for the bandwidth cap
    output logic               read_issue_o,
    output logic [   JobW-1:0] read_issue_job_o,
    output logic [ChargeW-1:0] read_issue_bytes_o,
    output logic               write_issue_o,
    output logic [   JobW-1:0] write_issue_job_o,
    output logic [ChargeW-1:0] write_issue_bytes_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i
);
  `include "mtc_assert.svh"

  localparam int unsigned CreditW = $clog2(ReadFifoLines + 1);

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Tag bit 2 marks the traffic of a background job
  function automatic logic [NearTagW-1:0] tag(input logic [1:0] kind, input logic background,
                                              input logic [JobW-1:0] job);
    return {kind, (NearTagW - 3 - JobW)'(0), background, job};
  endfunction

  // ---------------------------------------------------------------------------
  // Frame writes
  // ---------------------------------------------------------------------------
  logic                     aw_valid_q;
  near_ax_t                 aw_q;
  logic                     w_full;
  logic                     w_empty;
  logic     [NearDataW-1:0] w_data;
  logic                     write_accept;

  assign write_ready_o = ready_q && (!aw_valid_q || near_rsp_i.aw_ready) && !w_full;
  assign write_accept  = write_valid_i && write_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else if (write_accept) begin
      aw_valid_q <= 1'b1;
      aw_q.id    <= NearIdW'(tag(NearKindWrite, write_background_i, write_job_i));
      aw_q.addr  <= frame_line_addr(frame_base_i, write_frame_i, write_line_i);
      aw_q.len   <= '0;
      aw_q.size  <= SizeLine;
      aw_q.burst <= BurstIncr;
    end else if (near_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // W data goes in with its AW, so the beats leave in AW order
  mtc_fifo #(
      .Width(NearDataW),
      .Depth(2)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (write_accept),
      .data_i (write_data_i),
      .full_o (w_full),
      .pop_i  (!w_empty && near_rsp_i.w_ready),
      .data_o (w_data),
      .empty_o(w_empty),
      .count_o()
  );

  // ---------------------------------------------------------------------------
  // Frame reads
  // ---------------------------------------------------------------------------
  logic                      read_active_q;
  logic                      read_failed_q;
  logic     [      JobW-1:0] read_job_q;
  logic     [    FrameW-1:0] read_frame_q;
  logic     [LineCountW-1:0] lines_requested_q;
  logic     [   CreditW-1:0] in_flight_q;
  logic     [     LineW-1:0] line_out_q;
  logic                      ar_valid_q;
  near_ax_t                  ar_q;
  logic                      ar_background_q;
  logic                      ar_load;
  logic     [   CreditW-1:0] fifo_count;
  logic                      fifo_empty;
  logic                      fifo_push;
  logic                      fifo_pop;
  logic     [ NearDataW-1:0] fifo_data;
  logic                      r_fire;
  logic     [      JobW-1:0] r_job;
  logic                      r_is_read;
  logic                      r_owned;

  assign r_fire = near_rsp_i.r_valid && ready_q;
  assign r_job = near_rsp_i.r.id[JobW-1:0];
  assign r_is_read = (near_rsp_i.r.id[NearTagW-1-:2] == NearKindRead);
  assign r_owned = r_fire && r_is_read && read_active_q && (r_job == read_job_q);
  assign fifo_push = r_owned && !read_failed_q && (near_rsp_i.r.resp == RespOkay);
  assign fifo_pop = comp_line_o.valid && comp_line_ready_i;

  assign ar_load = read_active_q && !read_failed_q && !read_stop_i &&
                   (lines_requested_q < LineCountW'(LinesPerPage)) &&
                   (CreditW'(ReadFifoLines) - fifo_count - in_flight_q >= CreditW'(ReadChunkLines)) &&
                   (!ar_valid_q || near_rsp_i.ar_ready);

  mtc_fifo #(
      .Width(NearDataW),
      .Depth(ReadFifoLines)
  ) u_read_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(read_stop_i || read_go_i),
      .push_i (fifo_push),
      .data_i (near_rsp_i.r.data),
      .full_o (),
      .pop_i  (fifo_pop),
      .data_o (fifo_data),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q     <= 1'b0;
      read_failed_q     <= 1'b0;
      read_job_q        <= '0;
      read_frame_q      <= '0;
      lines_requested_q <= '0;
      in_flight_q       <= '0;
      line_out_q        <= '0;
      ar_valid_q        <= 1'b0;
      ar_q              <= '0;
      ar_background_q   <= 1'b0;
    end else begin
      if (ar_valid_q && near_rsp_i.ar_ready) ar_valid_q <= 1'b0;

      if (read_go_i) begin
        read_active_q     <= 1'b1;
        read_failed_q     <= 1'b0;
        read_job_q        <= read_job_i;
        read_frame_q      <= read_frame_i;
        lines_requested_q <= '0;
        in_flight_q       <= '0;
        line_out_q        <= '0;
      end else if (read_stop_i) begin
        read_active_q <= 1'b0;
      end else begin
        if (r_owned && near_rsp_i.r.resp != RespOkay) read_failed_q <= 1'b1;
        in_flight_q <= in_flight_q + (ar_load ? CreditW'(ReadChunkLines) : '0) - CreditW'(r_owned);
        if (ar_load) lines_requested_q <= lines_requested_q + LineCountW'(ReadChunkLines);
        if (fifo_pop) line_out_q <= line_out_q + 1'b1;
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= NearIdW'(tag(NearKindRead, 1'b1, read_job_q));
        ar_q.addr <= frame_line_addr(frame_base_i, read_frame_q, lines_requested_q[LineW-1:0]);
        ar_q.len <= 8'(ReadChunkLines - 1);
        ar_q.size <= SizeLine;
        ar_q.burst <= BurstIncr;
        // While frames are short the demotion shares the port round robin,
        // so a stream of host traffic cannot hold back the frame it frees
        ar_background_q <= !frames_short_i;
      end
    end
  end

  always_comb begin
    comp_line_o       = '0;
    comp_line_o.valid = read_active_q && !read_failed_q && !fifo_empty;
    comp_line_o.line  = line_out_q;
    comp_line_o.data  = fifo_data;
  end

  // ---------------------------------------------------------------------------
  // Outstanding traffic per job
  // ---------------------------------------------------------------------------
  logic [Jobs-1:0][NearCountW-1:0] write_count_q;
  logic [Jobs-1:0][NearCountW-1:0] read_count_q;
  logic [Jobs-1:0]                 error_q;
  logic                            b_fire;
  logic [JobW-1:0]                 b_job;

  assign b_fire = near_rsp_i.b_valid && ready_q;
  assign b_job  = near_rsp_i.b.id[JobW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
      read_count_q  <= '0;
      error_q       <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        write_count_q[j] <= write_count_q[j]
                          + NearCountW'(write_accept && write_job_i == JobW'(j))
                          - NearCountW'(b_fire && b_job == JobW'(j));
        read_count_q[j] <= read_count_q[j]
                         + ((ar_load && read_job_q == JobW'(j)) ? NearCountW'(ReadChunkLines) : '0)
                         - NearCountW'(r_fire && r_job == JobW'(j));
        if (clear_i[j]) begin
          error_q[j] <= 1'b0;
        end else if ((b_fire && b_job == JobW'(j) && near_rsp_i.b.resp != RespOkay) ||
                     (r_fire && r_is_read && r_job == JobW'(j) &&
                      near_rsp_i.r.resp != RespOkay)) begin
          error_q[j] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      write_busy_o[j] = (write_count_q[j] != '0);
      busy_o[j]       = (write_count_q[j] != '0) || (read_count_q[j] != '0);
    end
  end

  assign error_o             = error_q;

  assign read_issue_o        = ar_load;
  assign read_issue_job_o    = read_job_q;
  assign read_issue_bytes_o  = ChargeW'(ReadChunkLines * LineBytes);
  assign write_issue_o       = write_accept;
  assign write_issue_job_o   = write_job_i;
  assign write_issue_bytes_o = ChargeW'(LineBytes);

  // Near port
  always_comb begin
    near_req_o               = '0;
    near_req_o.ar_valid      = ar_valid_q;
    near_req_o.ar            = ar_q;
    near_req_o.ar_background = ar_background_q;
    near_req_o.aw_valid      = aw_valid_q;
    near_req_o.aw            = aw_q;
    // Frame writes join the round robin also for a background promotion,
    // because the decoder holds its history until each line is sent and
    // would otherwise wait out the background age on every line. ID bit 2
    // still counts their bytes against the cap.
    near_req_o.aw_background = 1'b0;
    near_req_o.w_valid       = !w_empty;
    near_req_o.w.data        = w_data;
    near_req_o.w.strb        = '1;
    near_req_o.w.last        = 1'b1;
    near_req_o.r_ready       = ready_q;
    near_req_o.b_ready       = ready_q;
  end

  // Checks
  `MTC_ASSERT(NearReadReady, near_rsp_i.r_valid |-> near_req_o.r_ready, clk_i, rst_ni)
  `MTC_ASSERT(NearWriteReady, near_rsp_i.b_valid |-> near_req_o.b_ready, clk_i, rst_ni)
  `MTC_ASSERT(ReadFifoHasRoom, fifo_push |-> fifo_count < CreditW'(ReadFifoLines), clk_i, rst_ni)
  `MTC_ASSERT(ReadOnlyOwnIds, r_fire |-> read_count_q[r_job] != '0, clk_i, rst_ni)
  `MTC_ASSERT(WriteOnlyOwnIds, b_fire |-> write_count_q[b_job] != '0, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(NearArStable, near_req_o.ar_valid, near_rsp_i.ar_ready, near_req_o.ar, clk_i,
                     rst_ni)
  `MTC_ASSERT_STABLE(NearAwStable, near_req_o.aw_valid, near_rsp_i.aw_ready, near_req_o.aw, clk_i,
                     rst_ni)

  logic unused;
  assign unused = ^{near_rsp_i.r.id[NearIdW-1:NearTagW], near_rsp_i.r.id[NearTagW-3:JobW],
                    near_rsp_i.r.last, near_rsp_i.b.id[NearIdW-1:JobW]};
endmodule
