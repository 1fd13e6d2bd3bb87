// Near-port arbiter. Each address channel has a grant register chosen a
// cycle ahead, so a source's request reaches the near port through a 4:1 mux
// with a registered select, and only a fresh host read may cut in on the AR
// grant. Metadata goes first, host, allocator and demand jobs share a round
// robin, and background traffic goes last until it has waited BackgroundAge
// cycles. W beats follow the AW order and start while their AW is presented,
// never waiting for AWREADY, and R and B return by the source field of the ID.
module mtc_near_arb
  import mtc_pkg::*;
#(
    parameter int unsigned WriteOrderDepth = 16,
    parameter int unsigned BackgroundAge   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  near_req_t [3:0] src_req_i,
    output near_rsp_t [3:0] src_rsp_o,

    output near_req_t near_req_o,
    input  near_rsp_t near_rsp_i
);
  `include "mtc_assert.svh"

  localparam int unsigned Sources = 4;
  localparam int unsigned OrderCountW = $clog2(WriteOrderDepth + 1);

  // Address channel requests
  logic [Sources-1:0] ar_request;
  logic [Sources-1:0] aw_request;
  logic [        3:0] ar_background;
  logic [        3:0] aw_background;
  logic               running_q;

  for (genvar source = 0; source < Sources; source++) begin : g_requests
    assign ar_request[source]    = src_req_i[source].ar_valid;
    assign aw_request[source]    = src_req_i[source].aw_valid;
    assign ar_background[source] = src_req_i[source].ar_background && (source != NearSrcMeta);
    assign aw_background[source] = src_req_i[source].aw_background && (source != NearSrcMeta);
  end

  // RREADY and BREADY stay low until the cycle after reset, whatever the
  // sources drive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  logic                   write_order_full;
  logic                   write_order_empty;
  logic [   NearSrcW-1:0] write_order_head;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   w_done;
  logic                   write_order_push;
  logic                   write_order_pop;
  logic [OrderCountW-1:0] write_order_count;
  logic [   NearSrcW-1:0] w_source;
  logic                   w_source_valid;
  logic                   w_ahead_q;

  // Address channel grants
  logic [   NearSrcW-1:0] ar_grant;
  logic                   ar_grant_valid;
  logic [   NearSrcW-1:0] aw_grant;
  logic                   aw_grant_valid;

  mtc_near_arb_pick #(
      .BackgroundAge(BackgroundAge),
      .HostFirst    (1'b1)
  ) u_ar_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (ar_request),
      .background_i(ar_background),
      .ready_i     (near_rsp_i.ar_ready),
      .grant_o     (ar_grant),
      .valid_o     (ar_grant_valid)
  );

  mtc_near_arb_pick #(
      .BackgroundAge(BackgroundAge),
      .HostFirst    (1'b0)
  ) u_aw_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (aw_request),
      .background_i(aw_background),
      .ready_i     (near_rsp_i.aw_ready && !write_order_full),
      .grant_o     (aw_grant),
      .valid_o     (aw_grant_valid)
  );

  // Write order

  assign aw_fire          = aw_grant_valid && near_rsp_i.aw_ready && !write_order_full;
  assign w_done           = w_fire && near_req_o.w.last;

  // With no write open, W serves the presented AW, whose last beat can go
  // before or with it. Such a write is over once its AW is taken, so it is
  // never queued, and the FIFO is popped only for a beat it routed.
  assign write_order_push = aw_fire && !(write_order_empty && (w_done || w_ahead_q));
  assign write_order_pop  = w_done && !write_order_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_ahead_q <= 1'b0;
    else if (aw_fire) w_ahead_q <= 1'b0;
    else if (w_done && write_order_empty) w_ahead_q <= 1'b1;
  end

  mtc_fifo #(
      .Width(NearSrcW),
      .Depth(WriteOrderDepth)
  ) u_write_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (write_order_push),
      .data_i (aw_grant),
      .full_o (write_order_full),
      .pop_i  (write_order_pop),
      .data_o (write_order_head),
      .empty_o(write_order_empty),
      .count_o(write_order_count)
  );

  // W source
  always_comb begin
    if (!write_order_empty) begin
      w_source       = write_order_head;
      w_source_valid = 1'b1;
    end else begin
      w_source       = aw_grant;
      w_source_valid = aw_grant_valid && !w_ahead_q;
    end
  end

  assign w_fire = near_req_o.w_valid && near_rsp_i.w_ready;

  // Every source keeps RREADY and BREADY high, and the port takes their AND
  // rather than the ready of the source an ID names, to keep RID and BID off
  // the readys.
  logic [Sources-1:0] r_readys;
  logic [Sources-1:0] b_readys;

  for (genvar source = 0; source < Sources; source++) begin : g_readys
    assign r_readys[source] = src_req_i[source].r_ready;
    assign b_readys[source] = src_req_i[source].b_ready;
  end

  // Master side
  always_comb begin
    near_req_o          = '0;

    near_req_o.ar_valid = ar_grant_valid;
    near_req_o.ar       = src_req_i[ar_grant].ar;
    near_req_o.ar.id    = {ar_grant, src_req_i[ar_grant].ar.id[NearTagW-1:0]};

    near_req_o.aw_valid = aw_grant_valid && !write_order_full;
    near_req_o.aw       = src_req_i[aw_grant].aw;
    near_req_o.aw.id    = {aw_grant, src_req_i[aw_grant].aw.id[NearTagW-1:0]};

    near_req_o.w_valid  = w_source_valid && src_req_i[w_source].w_valid;
    near_req_o.w        = src_req_i[w_source].w;

    near_req_o.r_ready  = running_q && (&r_readys);
    near_req_o.b_ready  = running_q && (&b_readys);
  end

  // Source side
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      src_rsp_o[source] = '0;

      src_rsp_o[source].ar_ready = ar_grant_valid && (ar_grant == NearSrcW'(source))
                                   && near_rsp_i.ar_ready;
      src_rsp_o[source].aw_ready = aw_fire && (aw_grant == NearSrcW'(source));
      src_rsp_o[source].w_ready  = w_source_valid && (w_source == NearSrcW'(source))
                                   && near_rsp_i.w_ready;

      src_rsp_o[source].r_valid  = near_rsp_i.r_valid
                                   && (near_rsp_i.r.id[NearIdW-1-:NearSrcW] == NearSrcW'(source));
      src_rsp_o[source].r = near_rsp_i.r;
      src_rsp_o[source].r.id = {{NearSrcW{1'b0}}, near_rsp_i.r.id[NearTagW-1:0]};

      src_rsp_o[source].b_valid  = near_rsp_i.b_valid
                                   && (near_rsp_i.b.id[NearIdW-1-:NearSrcW] == NearSrcW'(source));
      src_rsp_o[source].b = near_rsp_i.b;
      src_rsp_o[source].b.id = {{NearSrcW{1'b0}}, near_rsp_i.b.id[NearTagW-1:0]};
    end
  end

  `MTC_ASSERT(ArStable,
              near_req_o.ar_valid && !near_rsp_i.ar_ready |=> near_req_o.ar_valid && $stable
              (near_req_o.ar), clk_i, rst_ni)
  `MTC_ASSERT(AwStable,
              near_req_o.aw_valid && !near_rsp_i.aw_ready |=> near_req_o.aw_valid && $stable
              (near_req_o.aw), clk_i, rst_ni)
  `MTC_ASSERT(RRoutedBySource,
              near_rsp_i.r_valid |-> src_rsp_o[near_rsp_i.r.id[NearIdW-1-:NearSrcW]].r_valid,
              clk_i, rst_ni)
  `MTC_ASSERT(BRoutedBySource,
              near_rsp_i.b_valid |-> src_rsp_o[near_rsp_i.b.id[NearIdW-1-:NearSrcW]].b_valid,
              clk_i, rst_ni)
  `MTC_ASSERT(WFromOldestAw,
              near_req_o.w_valid |-> !write_order_empty || (near_req_o.aw_valid && !w_ahead_q),
              clk_i, rst_ni)
  `MTC_ASSERT(WAheadHoldsAw, w_ahead_q |-> near_req_o.aw_valid && write_order_empty, clk_i, rst_ni)
  `MTC_ASSERT(WOrderNotOverflowed, aw_fire |-> !write_order_full, clk_i, rst_ni)
  `MTC_ASSERT(SourcesTakeResponses, running_q |-> (&r_readys) && (&b_readys), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(WStable, near_req_o.w_valid, near_rsp_i.w_ready, near_req_o.w, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The W order holds exactly the AWs taken whose last beat is still to go,
  // and a last beat taken ahead of its AW counts until that AW is taken
  int open_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_writes_q <= 0;
    else open_writes_q <= open_writes_q + 32'(aw_fire) - 32'(w_done);
  end

  `MTC_ASSERT(WOrderHoldsOpenWrites, 32'(write_order_count) == open_writes_q + 32'(w_ahead_q),
              clk_i, rst_ni)
`endif
  for (genvar source = 0; source < Sources; source++) begin : g_ready_checks
    `MTC_ASSERT(ArReadyOnlyToRequester, src_rsp_o[source].ar_ready |-> src_req_i[source].ar_valid,
                clk_i, rst_ni)
    `MTC_ASSERT(AwReadyOnlyToRequester, src_rsp_o[source].aw_ready |-> src_req_i[source].aw_valid,
                clk_i, rst_ni)
  end
  `MTC_ASSERT(ROnlyOneSource, $onehot0({src_rsp_o[3].r_valid, src_rsp_o[2].r_valid,
                                        src_rsp_o[1].r_valid, src_rsp_o[0].r_valid}), clk_i, rst_ni)
endmodule
