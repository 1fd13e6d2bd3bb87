// Compressor ownership. One demotion at a time holds the compressor, from its
// frame reads until it drops its request, which releases the result (or
// flushes the compressor when the job failed or timed out).
module mtc_migrate_demote
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  job_ctl_t [   Jobs-1:0] ctl_i,
    input  logic     [   Jobs-1:0] near_error_i,
    input  logic                   enable_i,
    output logic                   admit_o,
    output logic     [   JobW-1:0] admit_job_o,
    output logic     [ChargeW-1:0] admit_bytes_o,

    output logic      [Jobs-1:0] holds_o,
    output logic      [Jobs-1:0] done_o,
    output err_code_e            code_o,

    output logic              read_go_o,
    output logic              read_stop_o,
    output logic [  JobW-1:0] read_job_o,
    output logic [FrameW-1:0] read_frame_o,

    input  comp_result_t comp_result_i,
    output logic         comp_flush_o,
    output logic         comp_release_o
);
  `include "mtc_assert.svh"

  logic                 owner_valid_q;
  logic      [JobW-1:0] owner_q;
  logic                 answered_q;
  logic                 flushed_q;
  logic                 settle_q;
  logic      [JobW-1:0] pointer_q;
  logic                 read_go_q;
  logic                 read_stop_q;
  logic                 flush_q;
  logic                 release_q;
  logic      [Jobs-1:0] done_q;
  err_code_e            code_q;

  logic      [Jobs-1:0] request;
  logic                 found;
  logic      [JobW-1:0] pick;
  logic                 grant;

  always_comb begin
    for (int j = 0; j < Jobs; j++) request[j] = ctl_i[j].compress_req;
  end

  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = pointer_q + JobW'(offset);
      if (request[index]) begin
        found = 1'b1;
        pick  = index;
      end
    end
  end

  assign grant = !owner_valid_q && !settle_q && found && enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      answered_q    <= 1'b0;
      flushed_q     <= 1'b0;
      settle_q      <= 1'b0;
      pointer_q     <= '0;
      read_go_q     <= 1'b0;
      read_stop_q   <= 1'b0;
      flush_q       <= 1'b0;
      release_q     <= 1'b0;
      done_q        <= '0;
      code_q        <= ErrNone;
    end else begin
      read_go_q   <= 1'b0;
      read_stop_q <= 1'b0;
      flush_q     <= 1'b0;
      release_q   <= 1'b0;
      done_q      <= '0;
      settle_q    <= 1'b0;

      if (grant) begin
        owner_valid_q <= 1'b1;
        owner_q       <= pick;
        answered_q    <= 1'b0;
        flushed_q     <= 1'b0;
        pointer_q     <= pick + 1'b1;
        read_go_q     <= 1'b1;
      end else if (owner_valid_q) begin
        if (!ctl_i[owner_q].compress_req) begin
          owner_valid_q <= 1'b0;
          settle_q      <= 1'b1;
          read_stop_q   <= 1'b1;
          if (!flushed_q) begin
            flush_q   <= ctl_i[owner_q].timeout;
            release_q <= !ctl_i[owner_q].timeout;
          end
        end else if (!answered_q) begin
          if (ctl_i[owner_q].timeout || near_error_i[owner_q]) begin
            answered_q      <= 1'b1;
            flushed_q       <= 1'b1;
            flush_q         <= 1'b1;
            read_stop_q     <= 1'b1;
            done_q[owner_q] <= 1'b1;
            code_q          <= ctl_i[owner_q].timeout ? ErrJobTimeout : ErrNearSlverr;
          end else if (comp_result_i.valid) begin
            answered_q      <= 1'b1;
            done_q[owner_q] <= 1'b1;
            code_q          <= ErrNone;
          end
        end
      end
    end
  end

  always_comb begin
    holds_o = '0;
    if (owner_valid_q) holds_o[owner_q] = 1'b1;
  end

  assign done_o         = done_q;
  assign code_o         = code_q;
  assign read_go_o      = read_go_q;
  assign read_stop_o    = read_stop_q;
  assign read_job_o     = owner_q;
  assign read_frame_o   = ctl_i[owner_q].frame;
  assign comp_flush_o   = flush_q;
  assign comp_release_o = release_q;

  // The frame reads and the largest stream stay reserved
  assign admit_o        = grant;
  assign admit_job_o    = pick;
  assign admit_bytes_o  = ChargeW'(AdmitBytes);

  logic unused;
  assign unused = ^{comp_result_i};

  `MTC_ASSERT(OnlyDemotionsCompress, owner_valid_q |-> ctl_i[owner_q].kind == JobDemote, clk_i,
              rst_ni)
  `MTC_ASSERT(OneAnswerPerOwner, done_q != '0 |=> done_q == '0, clk_i, rst_ni)
endmodule
