// Oldest of N requests by a wrapping age count, as a balanced compare tree
module mtc_host_oldest #(
    parameter int unsigned N = 64,
    parameter int unsigned AgeW = 7
) (
    input  logic [        N-1:0]           request_i,
    input  logic [        N-1:0][AgeW-1:0] age_i,
    output logic                           valid_o,
    output logic [$clog2(N)-1:0]           index_o
);
  `include "mtc_assert.svh"

  localparam int unsigned IndexW = $clog2(N);
  localparam int unsigned Levels = IndexW;

  // Node k of level l covers requests k*2^l .. (k+1)*2^l-1
  logic [  Levels:0][N-1:0]             node_valid;
  logic [Levels-1:0][N-1:0][  AgeW-1:0] node_age;
  logic [  Levels:0][N-1:0][IndexW-1:0] node_index;

  for (genvar k = 0; k < N; k++) begin : g_leaf
    assign node_valid[0][k] = request_i[k];
    assign node_age[0][k]   = age_i[k];
    assign node_index[0][k] = IndexW'(k);
  end

  for (genvar l = 1; l <= Levels; l++) begin : g_level
    for (genvar k = 0; k < N; k++) begin : g_node
      if (k < (N >> l)) begin : g_used
        logic take_right;

        assign take_right = node_valid[l-1][2*k+1] &&
                            (!node_valid[l-1][2*k] ||
                             node_age[l-1][2*k+1] > node_age[l-1][2*k]);
        assign node_valid[l][k] = node_valid[l-1][2*k] || node_valid[l-1][2*k+1];
        if (l < Levels) begin : g_age
          assign node_age[l][k] = take_right ? node_age[l-1][2*k+1] : node_age[l-1][2*k];
        end
        assign node_index[l][k] = take_right ? node_index[l-1][2*k+1] : node_index[l-1][2*k];
      end else begin : g_unused
        assign node_valid[l][k] = 1'b0;
        assign node_index[l][k] = '0;
        if (l < Levels) begin : g_age
          assign node_age[l][k] = '0;
        end
      end
    end
  end

  assign valid_o = node_valid[Levels][0];
  assign index_o = node_index[Levels][0];

  `MTC_ASSERT_INIT(PowerOfTwo, N == (1 << IndexW))
endmodule
