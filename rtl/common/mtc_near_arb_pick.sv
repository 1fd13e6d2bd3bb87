// Grant selection of one near address channel. The grant is held while the
// channel is stalled, so the payload seen by the memory never changes under
// a valid.
module mtc_near_arb_pick
  import mtc_pkg::*;
#(
  parameter int unsigned BackgroundAge = 32
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [3:0]          request_i,
  input  logic                background_i,
  input  logic                ready_i,
  output logic [NearSrcW-1:0] grant_o,
  output logic                valid_o
);
  `include "mtc_assert.svh"

  localparam int unsigned AgeW = $clog2(BackgroundAge + 1);

  logic                held_q;
  logic [NearSrcW-1:0] held_grant_q;
  logic [NearSrcW-1:0] last_shared_q;
  logic [AgeW-1:0]     age_q;
  logic                aged;
  logic [3:0]          shared;
  logic [NearSrcW-1:0] shared_grant;
  logic                shared_valid;
  logic [NearSrcW-1:0] fresh_grant;
  logic                fresh_valid;
  logic [NearSrcW-1:0] candidate;

  function automatic logic [NearSrcW-1:0] next_shared(input logic [NearSrcW-1:0] source);
    return (source == NearSrcMig) ? NearSrcHost : source + 1'b1;
  endfunction

  assign aged = (age_q == AgeW'(BackgroundAge));

  // Round robin among host, allocator and demand migration
  always_comb begin
    shared = request_i;
    shared[NearSrcMeta] = 1'b0;
    if (background_i && !aged) shared[NearSrcMig] = 1'b0;

    shared_grant = '0;
    shared_valid = 1'b0;
    candidate    = last_shared_q;
    for (int unsigned step = 0; step < 3; step++) begin
      candidate = next_shared(candidate);
      if (!shared_valid && shared[candidate]) begin
        shared_grant = candidate;
        shared_valid = 1'b1;
      end
    end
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
      fresh_grant = NearSrcMig;
      fresh_valid = request_i[NearSrcMig];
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

      if (valid_o && ready_i && grant_o == NearSrcMig) begin
        age_q <= '0;
      end else if (request_i[NearSrcMig] && background_i && !aged) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  `MTC_ASSERT(HeldRequestStays, held_q |-> request_i[held_grant_q], clk_i, rst_ni)
  `MTC_ASSERT(MetaWinsFreshGrant, !held_q && request_i[NearSrcMeta] |-> grant_o == NearSrcMeta,
              clk_i, rst_ni)
  `MTC_ASSERT(GrantIsRequested, valid_o |-> request_i[grant_o], clk_i, rst_ni)
endmodule
