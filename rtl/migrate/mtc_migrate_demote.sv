// Compressor ownership. The demotion at the head holds the compressor from its
// frame reads until it drops its request, which releases its result (or flushes
// the compressor when the job failed or timed out). Once the head has its
// result, a second demotion may read its frame into the compressor while the
// head's stream waits in its output half, and it becomes the head at the release.
module mtc_migrate_demote
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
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
  logic                 next_valid_q;
  logic      [JobW-1:0] next_q;
  logic                 flush_owed_q;
  logic                 settle_q;
  logic      [JobW-1:0] pointer_q;
  logic      [JobW-1:0] reader_q;
  logic                 read_go_q;
  logic                 read_stop_q;
  logic                 flush_q;
  logic                 release_q;
  logic      [Jobs-1:0] done_q;
  err_code_e            code_q;

  logic      [Jobs-1:0] request;
  logic                 found;
  logic      [JobW-1:0] pick;
  logic                 head_free;
  logic                 next_free;
  logic                 grant;
  logic                 head_drop;
  logic                 head_failed;
  logic                 head_answer;
  logic                 next_failed;
  logic                 next_answer;
  logic                 answer_free;

  // Requests, less the head
  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      request[j] = ctl_i[j].compress_req && !(owner_valid_q && owner_q == JobW'(j));
    end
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

  // Head and second owner
  assign head_drop = owner_valid_q && !ctl_i[owner_q].compress_req;
  assign head_failed = ctl_i[owner_q].timeout || near_error_i[owner_q];
  assign answer_free = (done_q == '0) && !settle_q;
  assign head_answer = owner_valid_q && !head_drop && !answered_q && answer_free &&
                       (head_failed || comp_result_i.valid);

  // A second owner that fails cannot flush the compressor under the head's
  // stream. It is answered at once, and the flush waits for the head's release.
  assign next_failed = ctl_i[next_q].timeout || near_error_i[next_q] || !ctl_i[next_q].compress_req;
  assign next_answer = next_valid_q && !head_drop && !head_answer && answer_free && next_failed;

  assign head_free = !owner_valid_q;
  assign next_free = owner_valid_q && answered_q && !flushed_q && !next_valid_q && !head_drop;
  assign grant = (head_free || next_free) && !settle_q && !flush_owed_q && found && enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      answered_q    <= 1'b0;
      flushed_q     <= 1'b0;
      next_valid_q  <= 1'b0;
      next_q        <= '0;
      flush_owed_q  <= 1'b0;
      settle_q      <= 1'b0;
      pointer_q     <= '0;
      reader_q      <= '0;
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

      // Grants
      if (grant) begin
        pointer_q <= pick + 1'b1;
        reader_q  <= pick;
        read_go_q <= 1'b1;
        if (head_free) begin
          owner_valid_q <= 1'b1;
          owner_q       <= pick;
          answered_q    <= 1'b0;
          flushed_q     <= 1'b0;
        end else begin
          next_valid_q <= 1'b1;
          next_q       <= pick;
        end
      end

      // Head release, and the second owner moves up
      if (head_drop) begin
        settle_q      <= 1'b1;
        owner_valid_q <= next_valid_q;
        owner_q       <= next_q;
        answered_q    <= 1'b0;
        flushed_q     <= 1'b0;
        next_valid_q  <= 1'b0;
        read_stop_q   <= !next_valid_q;
        if (!flushed_q) begin
          if (flush_owed_q || (ctl_i[owner_q].timeout && !next_valid_q)) begin
            flush_q      <= 1'b1;
            flush_owed_q <= 1'b0;
          end else begin
            release_q <= 1'b1;
          end
        end
      end

      // Answers, one at a time
      if (head_answer) begin
        answered_q      <= 1'b1;
        done_q[owner_q] <= 1'b1;
        if (head_failed) begin
          flushed_q   <= 1'b1;
          flush_q     <= 1'b1;
          read_stop_q <= 1'b1;
          code_q      <= ctl_i[owner_q].timeout ? ErrJobTimeout : ErrNearSlverr;
        end else begin
          code_q <= ErrNone;
        end
      end

      if (next_answer) begin
        next_valid_q   <= 1'b0;
        flush_owed_q   <= 1'b1;
        read_stop_q    <= 1'b1;
        done_q[next_q] <= ctl_i[next_q].compress_req;
        code_q         <= ctl_i[next_q].timeout ? ErrJobTimeout : ErrNearSlverr;
      end
    end
  end

  always_comb begin
    holds_o = '0;
    if (owner_valid_q) holds_o[owner_q] = 1'b1;
    if (next_valid_q) holds_o[next_q] = 1'b1;
  end

  assign done_o         = done_q;
  assign code_o         = code_q;
  assign read_go_o      = read_go_q;
  assign read_stop_o    = read_stop_q;
  assign read_job_o     = reader_q;
  assign read_frame_o   = ctl_i[reader_q].frame;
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
  `MTC_ASSERT(OnlyDemotionsWait, next_valid_q |-> ctl_i[next_q].kind == JobDemote, clk_i, rst_ni)
  `MTC_ASSERT(OneAnswerPerOwner, done_q != '0 |=> done_q == '0, clk_i, rst_ni)
  `MTC_ASSERT(SecondBehindHead, next_valid_q |-> owner_valid_q && next_q != owner_q, clk_i, rst_ni)
  `MTC_ASSERT(SecondOnlyAfterResult, next_valid_q |-> answered_q && !flushed_q, clk_i, rst_ni)
  `MTC_ASSERT(FlushOwedAlone, flush_owed_q |-> !next_valid_q && owner_valid_q, clk_i, rst_ni)
  `MTC_ASSERT(ReadsOfOneOwner, read_go_q |-> read_job_o == owner_q || read_job_o == next_q, clk_i,
              rst_ni)
endmodule
