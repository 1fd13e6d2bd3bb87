// Near AR requests of each source, handed to the C++ testbench every cycle
module near_source_probe
  import mtc_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input near_req_t      [3:0] near_src_req,
    input near_rsp_t      [3:0] near_src_rsp
);
  import "DPI-C" function void near_source_sample(input int ar_valid, input int ar_ready);

  logic [3:0] ar_valid;
  logic [3:0] ar_ready;

  for (genvar source = 0; source < 4; source++) begin : g_bits
    assign ar_valid[source] = near_src_req[source].ar_valid;
    assign ar_ready[source] = near_src_rsp[source].ar_ready;
  end

  always @(posedge clk_i) begin
    if (rst_ni) near_source_sample(int'(ar_valid), int'(ar_ready));
  end
endmodule

bind mtc_top near_source_probe u_near_source_probe (.*);
