// Frame writer: decoded lines of the current decode and the 64 zero lines of
// a zero fill share the near write path, taking turns when both are ready.
// Decoded lines have the first turn after reset.
module mtc_migrate_frame_writer
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic clk_i,
    input logic rst_ni,

    input  job_ctl_t [Jobs-1:0] ctl_i,
    output logic     [Jobs-1:0] zero_done_o,

    // decoded lines
    input  logic                 line_valid_i,
    input  logic [     JobW-1:0] line_job_i,
    input  logic [    LineW-1:0] line_i,
    input  logic [NearDataW-1:0] line_data_i,
    output logic                 line_ready_o,

    // to the near port
    output logic                 write_valid_o,
    output logic [     JobW-1:0] write_job_o,
    output logic [   FrameW-1:0] write_frame_o,
    output logic [    LineW-1:0] write_line_o,
    output logic [NearDataW-1:0] write_data_o,
    output logic                 write_background_o,
    input  logic                 write_ready_i
);
  `include "mtc_assert.svh"

  logic             zero_active_q;
  logic [ JobW-1:0] zero_job_q;
  logic [LineW-1:0] zero_line_q;
  logic             zero_turn_q;
  logic [ Jobs-1:0] zero_done_q;
  logic             zero_found;
  logic [ JobW-1:0] zero_pick;
  logic [ JobW-1:0] zero_candidate;
  logic             zero_valid;
  logic             pick_zero;
  logic             zero_fire;
  logic             zero_stop;

  // Zero fills take turns after the last one served. A fixed order let two
  // job slots that kept starting zero fills hold off the other two until
  // their watchdogs fired.
  always_comb begin
    zero_found = 1'b0;
    zero_pick  = '0;
    for (int step = Jobs; step >= 1; step--) begin
      zero_candidate = zero_job_q + JobW'(step);
      if (ctl_i[zero_candidate].zero_req && !zero_done_q[zero_candidate]) begin
        zero_found = 1'b1;
        zero_pick  = zero_candidate;
      end
    end
  end

  assign zero_valid = zero_active_q && !ctl_i[zero_job_q].timeout;
  assign zero_stop  = zero_active_q && ctl_i[zero_job_q].timeout;
  assign pick_zero  = zero_valid && (!line_valid_i || zero_turn_q);
  assign zero_fire  = pick_zero && write_ready_i;

  always_comb begin
    write_valid_o      = line_valid_i || zero_valid;
    write_job_o        = pick_zero ? zero_job_q : line_job_i;
    write_line_o       = pick_zero ? zero_line_q : line_i;
    write_data_o       = pick_zero ? '0 : line_data_i;
    write_frame_o      = ctl_i[write_job_o].frame;
    write_background_o = ctl_i[write_job_o].background;
  end

  assign line_ready_o = !pick_zero && write_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_active_q <= 1'b0;
      zero_job_q    <= '0;
      zero_line_q   <= '0;
      zero_turn_q   <= 1'b0;
      zero_done_q   <= '0;
    end else begin
      zero_done_q <= '0;
      if (write_valid_o && write_ready_i) zero_turn_q <= !pick_zero;

      if (!zero_active_q) begin
        if (zero_found) begin
          zero_active_q <= 1'b1;
          zero_job_q    <= zero_pick;
          zero_line_q   <= '0;
        end
      end else if (zero_stop || (zero_fire && zero_line_q == LineW'(LinesPerPage - 1))) begin
        zero_active_q           <= 1'b0;
        zero_done_q[zero_job_q] <= 1'b1;
      end else if (zero_fire) begin
        zero_line_q <= zero_line_q + 1'b1;
      end
    end
  end

  assign zero_done_o = zero_done_q;

  `MTC_ASSERT_INIT(JobsFillJobWidth, Jobs == 2 ** JobW)
  `MTC_ASSERT(ZeroOwnerHasFrame, zero_active_q |-> ctl_i[zero_job_q].frame_valid, clk_i, rst_ni)
  `MTC_ASSERT(LineOwnerHasFrame, line_valid_i |-> ctl_i[line_job_i].frame_valid, clk_i, rst_ni)
endmodule
