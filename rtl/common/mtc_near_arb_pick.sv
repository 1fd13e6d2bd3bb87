// Grant of one near address channel, picked a cycle ahead into a flop from
// the requests that will still wait: metadata, then a round robin of
// foreground and aged background requests, then the other background ones.
// A stalled grant is held, and an idle channel parks on the source that just
// fired or else on the host. With HostFirst, a fresh host request takes the
// channel unless metadata or a held grant has it, parked or not.
module mtc_near_arb_pick
  import mtc_pkg::*;
#(
    parameter int unsigned BackgroundAge = 32,
    parameter bit          HostFirst     = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [         3:0] request_i,
    input  logic [         3:0] background_i,
    input  logic                ready_i,
    output logic [NearSrcW-1:0] grant_o,
    output logic                valid_o
);
  `include "mtc_assert.svh"

  localparam int unsigned AgeW = $clog2(BackgroundAge + 1);

  logic [NearSrcW-1:0] grant_q;
  logic [NearSrcW-1:0] grant_d;
  logic                held_q;
  logic                host_first_q;
  logic                host_first_d;
  logic                host_now;
  logic [NearSrcW-1:0] last_shared_q;
  logic [    AgeW-1:0] age_q;
  logic                fire;
  logic                stall;
  logic                aged;
  logic [         3:0] waiting;
  logic [         3:0] waiting_background;
  logic [         3:0] pending_background;
  logic [         3:0] shared;
  logic [NearSrcW-1:0] shared_grant;
  logic                shared_valid;
  logic [NearSrcW-1:0] late_grant;
  logic                late_valid;
  logic                parked;
  logic                meta_next;

  function automatic logic [NearSrcW-1:0] next_shared(input logic [NearSrcW-1:0] source);
    return (source == NearSrcMig) ? NearSrcHost : source + 1'b1;
  endfunction

  // Round robin over the sources of a mask, starting after the last grant
  function automatic logic [NearSrcW:0] round_robin(input logic [3:0] mask,
                                                    input logic [NearSrcW-1:0] last);
    logic [NearSrcW-1:0] candidate;
    logic [  NearSrcW:0] pick;
    pick      = '0;
    candidate = last;
    for (int unsigned step = 0; step < 3; step++) begin
      candidate = next_shared(candidate);
      if (!pick[NearSrcW] && mask[candidate]) pick = {1'b1, candidate};
    end
    return pick;
  endfunction

  // Current grant
  // The host override is the one input that reaches the payload select. We
  // keep it to a single gate because a host read after a metadata hit must
  // not wait for a grant picked a cycle earlier for background traffic.
  assign host_now = host_first_q && request_i[NearSrcHost];
  assign grant_o  = host_now ? NearSrcHost : grant_q;
  assign valid_o  = host_now || request_i[grant_q];
  assign fire     = valid_o && ready_i;
  assign stall    = valid_o && !ready_i;

  // Requests that still wait next cycle
  // A source whose request is taken now may drop its valid, so we leave it
  // out. If nothing else waits, the grant parks on it for a back-to-back
  // request.
  always_comb begin
    waiting = request_i;
    if (fire) waiting[grant_o] = 1'b0;
  end

  assign aged               = (age_q == AgeW'(BackgroundAge));
  assign pending_background = request_i & background_i & ~(4'b1 << NearSrcMeta);
  assign waiting_background = waiting & pending_background;

  always_comb begin
    shared                       = waiting & (~background_i | {4{aged}});
    shared[NearSrcMeta]          = 1'b0;
    {shared_valid, shared_grant} = round_robin(shared, last_shared_q);
    {late_valid, late_grant}     = round_robin(waiting_background, last_shared_q);
  end

  // Next grant
  always_comb begin
    parked = 1'b0;
    if (stall) begin
      grant_d = grant_o;
    end else if (waiting[NearSrcMeta]) begin
      grant_d = NearSrcMeta;
    end else if (shared_valid) begin
      grant_d = shared_grant;
    end else if (late_valid) begin
      grant_d = late_grant;
    end else begin
      parked  = 1'b1;
      grant_d = fire ? grant_o : NearSrcHost;
    end
  end

  // A fresh host read may cut in next cycle unless the next grant is metadata,
  // which also covers a grant parked on a metadata request taken now. This is
  // grant_d != NearSrcMeta written from the pick inputs, because a parked pick
  // means nothing waits, and it keeps the round robin off this flop.
  assign meta_next    = waiting[NearSrcMeta] || (fire && grant_o == NearSrcMeta && waiting == '0);
  assign host_first_d = HostFirst && !request_i[NearSrcHost] && !stall && !meta_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q       <= NearSrcHost;
      held_q        <= 1'b0;
      host_first_q  <= HostFirst;
      last_shared_q <= NearSrcMig;
      age_q         <= '0;
    end else begin
      grant_q      <= grant_d;
      held_q       <= stall;
      host_first_q <= host_first_d;

      if (fire && grant_o != NearSrcMeta) last_shared_q <= grant_o;

      // The age restarts whenever a background request is served
      if (fire && background_i[grant_o]) begin
        age_q <= '0;
      end else if ((pending_background != '0) && !aged) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  `MTC_ASSERT(HeldRequestStays, held_q |-> valid_o, clk_i, rst_ni)
  `MTC_ASSERT(StalledGrantHeld, stall |=> grant_o == $past(grant_o), clk_i, rst_ni)
  `MTC_ASSERT(MetaGrantedNextCycle, waiting[NearSrcMeta] && !stall |=> grant_o == NearSrcMeta,
              clk_i, rst_ni)
  `MTC_ASSERT(NextGrantWaits, !stall && !parked |-> waiting[grant_d], clk_i, rst_ni)
  `MTC_ASSERT(ParkOnlyWhenIdle, parked |-> waiting == '0, clk_i, rst_ni)
  if (HostFirst) begin : g_host_first_checks
    `MTC_ASSERT(FreshHostServed,
                request_i[NearSrcHost] && $past(
                    !request_i[NearSrcHost] && !stall && grant_d != NearSrcMeta
                ) |-> grant_o == NearSrcHost,
                clk_i, rst_ni)
    `MTC_ASSERT(MetaGrantNotCut, host_first_q |-> grant_q != NearSrcMeta, clk_i, rst_ni)
  end
  `MTC_ASSERT(
      ForegroundBeforeBackground,
      !stall && !parked && background_i[grant_d] && !aged |-> (waiting & ~background_i) == '0,
      clk_i, rst_ni)
endmodule
