// Grant selection of one near address channel. Metadata requests win
// outright, foreground requests share a round robin, and background requests
// go last until one of them has waited BackgroundAge cycles, when they join
// the round robin for a grant. The grant is held while the channel is
// stalled, so the payload seen by the memory never changes under a valid.
module mtc_near_arb_pick
  import mtc_pkg::*;
#(
    parameter int unsigned BackgroundAge = 32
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

  logic                held_q;
  logic [NearSrcW-1:0] held_grant_q;
  logic [NearSrcW-1:0] last_shared_q;
  logic [    AgeW-1:0] age_q;
  logic                aged;
  logic [         3:0] waiting_background;
  logic [         3:0] shared;
  logic [NearSrcW-1:0] shared_grant;
  logic                shared_valid;
  logic [NearSrcW-1:0] late_grant;
  logic                late_valid;
  logic [NearSrcW-1:0] fresh_grant;
  logic                fresh_valid;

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

  assign aged               = (age_q == AgeW'(BackgroundAge));
  assign waiting_background = request_i & background_i & ~(4'b1 << NearSrcMeta);

  always_comb begin
    shared                       = request_i & (~background_i | {4{aged}});
    shared[NearSrcMeta]          = 1'b0;
    {shared_valid, shared_grant} = round_robin(shared, last_shared_q);
    {late_valid, late_grant}     = round_robin(waiting_background, last_shared_q);
  end

  // Priority order
  always_comb begin
    if (request_i[NearSrcMeta]) begin
      fresh_grant = NearSrcMeta;
      fresh_valid = 1'b1;
    end else if (shared_valid) begin
      fresh_grant = shared_grant;
      fresh_valid = 1'b1;
    end else begin
      fresh_grant = late_grant;
      fresh_valid = late_valid;
    end
  end

  assign grant_o = held_q ? held_grant_q : fresh_grant;
  assign valid_o = held_q ? 1'b1 : fresh_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      held_grant_q  <= '0;
      last_shared_q <= NearSrcMig;
      age_q         <= '0;
    end else begin
      held_q <= valid_o && !ready_i;
      if (valid_o && !ready_i) held_grant_q <= grant_o;

      if (valid_o && ready_i && grant_o != NearSrcMeta) last_shared_q <= grant_o;

      // The age restarts whenever a background request is served
      if (valid_o && ready_i && background_i[grant_o]) begin
        age_q <= '0;
      end else if ((waiting_background != '0) && !aged) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  `MTC_ASSERT(MetaWinsFreshGrant, !held_q && request_i[NearSrcMeta] |-> grant_o == NearSrcMeta,
              clk_i, rst_ni)
  `MTC_ASSERT(HeldRequestStays, held_q |-> request_i[held_grant_q], clk_i, rst_ni)
  `MTC_ASSERT(GrantIsRequested, valid_o |-> request_i[grant_o], clk_i, rst_ni)
  `MTC_ASSERT(
      ForegroundBeforeBackground,
      !held_q && valid_o && background_i[grant_o] && !aged |-> (request_i & ~background_i) == '0,
      clk_i, rst_ni)
endmodule
