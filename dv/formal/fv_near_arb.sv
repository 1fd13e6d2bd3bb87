// Formal harness of the near-port arbiter: free sources that hold their
// requests until taken, a free memory, and properties of one expression each
module fv_near_arb
  import mtc_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  input near_req_t [3:0] src_req_i,
  input near_rsp_t       near_rsp_i
);
  near_rsp_t [3:0] src_rsp;
  near_req_t       near_req;

  mtc_near_arb u_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .src_req_i (src_req_i),
    .src_rsp_o (src_rsp),
    .near_req_o(near_req),
    .near_rsp_i(near_rsp_i)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // Sources follow AXI: a request stays until it is taken, with its payload
  for (genvar source = 0; source < 4; source++) begin : g_source
    always_ff @(posedge clk_i) begin
      if (past_valid_q && rst_ni && $past(rst_ni)) begin
        if ($past(src_req_i[source].ar_valid && !src_rsp[source].ar_ready)) begin
          assume (src_req_i[source].ar_valid);
          assume (src_req_i[source].ar == $past(src_req_i[source].ar));
          assume (src_req_i[source].ar_background == $past(src_req_i[source].ar_background));
        end
        if ($past(src_req_i[source].aw_valid && !src_rsp[source].aw_ready)) begin
          assume (src_req_i[source].aw_valid);
          assume (src_req_i[source].aw == $past(src_req_i[source].aw));
          assume (src_req_i[source].aw_background == $past(src_req_i[source].aw_background));
        end
        if ($past(src_req_i[source].w_valid && !src_rsp[source].w_ready)) begin
          assume (src_req_i[source].w_valid);
          assume (src_req_i[source].w.last == $past(src_req_i[source].w.last));
        end
      end
    end
    always_comb begin
      assume (src_req_i[source].r_ready);
      assume (src_req_i[source].b_ready);
    end
  end

  // An address held by the memory never changes under its valid
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(near_req.ar_valid && !near_rsp_i.ar_ready)) begin
        assert (near_req.ar_valid);
        assert (near_req.ar == $past(near_req.ar));
      end
      if ($past(near_req.aw_valid && !near_rsp_i.aw_ready)) begin
        assert (near_req.aw_valid);
        assert (near_req.aw == $past(near_req.aw));
      end
      if ($past(near_req.w_valid && !near_rsp_i.w_ready)) begin
        assert (near_req.w_valid);
        assert (near_req.w.last == $past(near_req.w.last));
        assert (u_arb.w_source == $past(u_arb.w_source));
      end
    end
  end

  // Exactly one source sees each R and B beat, with its own tag
  always_comb begin
    if (rst_ni) begin
      for (int source = 0; source < 4; source++) begin
        assert (src_rsp[source].r_valid == (near_rsp_i.r_valid && near_rsp_i.r.id[7:6] == 2'(source)));
        assert (src_rsp[source].b_valid == (near_rsp_i.b_valid && near_rsp_i.b.id[7:6] == 2'(source)));
        if (src_rsp[source].r_valid) assert (src_rsp[source].r.id[5:0] == near_rsp_i.r.id[5:0]);
      end
      if (u_arb.running_q) begin
        assert (near_req.r_ready);
        assert (near_req.b_ready);
      end
    end
  end

  // An issued ID carries the granted source and that source's tag
  always_comb begin
    if (rst_ni && near_req.ar_valid && near_rsp_i.ar_ready) begin
      assert (src_rsp[near_req.ar.id[7:6]].ar_ready);
      assert (src_req_i[near_req.ar.id[7:6]].ar.id[5:0] == near_req.ar.id[5:0]);
    end
  end

  // A metadata request that waited a cycle is granted next, unless the
  // channel was stalled
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(src_req_i[0].ar_valid && !src_rsp[0].ar_ready &&
                !(near_req.ar_valid && !near_rsp_i.ar_ready))) begin
        assert (near_req.ar_valid && near_req.ar.id[7:6] == 2'd0);
      end
    end
  end

  // After an idle cycle a host read goes out at once, and a source that was
  // alone may issue back to back unless a fresh host read cuts in
  logic [3:0] ar_valids;
  logic [3:0] ar_fires;
  always_comb begin
    for (int source = 0; source < 4; source++) begin
      ar_valids[source] = src_req_i[source].ar_valid;
      ar_fires[source]  = src_req_i[source].ar_valid && src_rsp[source].ar_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(ar_valids == 4'd0) && src_req_i[1].ar_valid) begin
        assert (near_req.ar_valid && near_req.ar.id[7:6] == 2'd1);
      end
      if ($past(!src_req_i[1].ar_valid && !src_req_i[0].ar_valid &&
                !(near_req.ar_valid && !near_rsp_i.ar_ready)) && src_req_i[1].ar_valid) begin
        assert (near_req.ar_valid && near_req.ar.id[7:6] == 2'd1);
      end
      for (int source = 0; source < 4; source++) begin
        if ($past(ar_fires[source] && ar_valids == (4'b1 << source)) && src_req_i[source].ar_valid &&
            (source == 1 || !src_req_i[1].ar_valid))
          assert (near_req.ar_valid && near_req.ar.id[7:6] == 2'(source));
      end
    end
  end

  // The W order holds exactly the AWs taken whose last beat is still to go,
  // also when an AW and its only beat are taken in one cycle. A write whose
  // last beat went ahead of its AW counts minus one until the AW is taken.
  logic [4:0] open_writes_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_writes_q <= '0;
    else open_writes_q <= open_writes_q + 5'(near_req.aw_valid && near_rsp_i.aw_ready)
                          - 5'(near_req.w_valid && near_rsp_i.w_ready && near_req.w.last);
  end

  always_comb begin
    if (rst_ni) assert (5'(u_arb.u_write_order.count_q) == open_writes_q + 5'(u_arb.w_ahead_q));
  end

  // A W beat is only ever taken from the source whose AW is oldest, and
  // with no write open that is the source of the presented AW
  always_comb begin
    if (rst_ni && near_req.w_valid) begin
      assert (src_rsp[u_arb.w_source].w_ready == near_rsp_i.w_ready);
      assert (src_req_i[u_arb.w_source].w_valid);
      if (u_arb.write_order_empty) begin
        assert (near_req.aw_valid && !u_arb.w_ahead_q);
        assert (near_req.aw.id[7:6] == u_arb.w_source);
      end else begin
        assert (u_arb.w_source == u_arb.write_order_head);
      end
    end
    if (rst_ni && u_arb.w_ahead_q) assert (near_req.aw_valid && u_arb.write_order_empty);
    for (int source = 0; source < 4; source++) begin
      if (rst_ni && src_req_i[source].w_valid && src_rsp[source].w_ready)
        assert (near_req.w_valid && near_rsp_i.w_ready && u_arb.w_source == 2'(source));
    end
  end
  // Reference W order kept from port signals only, so that a W beat routed
  // from the wrong source or a beat held back fails here
  logic [1:0] ref_order_q[16];
  logic [3:0] ref_head_q;
  logic [3:0] ref_tail_q;
  logic [4:0] ref_count_q;
  logic       ref_ahead_q;
  logic       aw_fire;
  logic       w_fire;
  logic       w_last_fire;
  logic       ref_empty;
  logic       ref_push;
  logic       ref_pop;
  logic [1:0] routed;
  logic [1:0] ref_head_source;

  assign aw_fire         = near_req.aw_valid && near_rsp_i.aw_ready;
  assign w_fire          = near_req.w_valid && near_rsp_i.w_ready;
  assign w_last_fire     = w_fire && near_req.w.last;
  assign ref_empty       = ref_count_q == '0;
  assign ref_push        = aw_fire && !(ref_empty && (w_last_fire || ref_ahead_q));
  assign ref_pop         = w_last_fire && !ref_empty;
  assign ref_head_source = ref_order_q[ref_head_q];

  always_comb begin
    routed = '0;
    for (int source = 0; source < 4; source++) begin
      if (src_req_i[source].w_valid && src_rsp[source].w_ready) routed = 2'(source);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
      ref_ahead_q <= 1'b0;
    end else begin
      if (ref_push) begin
        ref_order_q[ref_tail_q] <= near_req.aw.id[7:6];
        ref_tail_q              <= ref_tail_q + 1'b1;
      end
      if (ref_pop) ref_head_q <= ref_head_q + 1'b1;
      ref_count_q <= ref_count_q + 5'(ref_push) - 5'(ref_pop);
      if (aw_fire) ref_ahead_q <= 1'b0;
      else if (w_last_fire && ref_empty) ref_ahead_q <= 1'b1;
    end
  end

  // A beat goes from the source of the oldest open write, or of the
  // presented AW when none is open, and WVALID follows that source's WVALID
  // without waiting for AWREADY
  always_comb begin
    if (rst_ni && w_fire) begin
      if (!ref_empty) assert (routed == ref_head_source);
      else assert (near_req.aw_valid && !ref_ahead_q && routed == near_req.aw.id[7:6]);
    end
    if (rst_ni && ref_empty && !ref_ahead_q && near_req.aw_valid &&
        src_req_i[near_req.aw.id[7:6]].w_valid)
      assert (near_req.w_valid);
    if (rst_ni && !ref_empty && src_req_i[ref_head_source].w_valid) assert (near_req.w_valid);
  end
endmodule
