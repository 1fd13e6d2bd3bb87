// Reset synchronizer: asynchronous assertion, synchronous release
module mtc_rst_sync #(
    parameter int unsigned Stages = 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_early_no,
    output logic rst_no
);
  `include "mtc_assert.svh"

  logic [Stages-1:0] sync_q;
  logic              early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // The early reset drives every port enable and configuration flop of the
  // host port, a large net, so it gets its own flop beside the chain. It
  // samples the same resolved stage as the next chain flop. A second first
  // stage would not do, because the two could resolve a reset edge in
  // different cycles and open a port before the logic behind it. The flop
  // only sets, which is the same thing for a stage that stays high until the
  // next reset, because synthesis merged a plain copy into the chain flop and
  // hung the whole early reset load on the chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= 1'b0;
    end else begin
      early_q <= early_q | sync_q[Stages-3];
    end
  end

  assign rst_early_no = early_q;
  assign rst_no       = sync_q[Stages-1];

  `MTC_ASSERT_INIT(EnoughStages, Stages >= 3)
endmodule
