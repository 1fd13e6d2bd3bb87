// Save and restore sequencer. A command waits until the allocator is quiet.
// A save then drains every prefetch back through the check stage to the ring
// tails, waits for the ring writes and writes the two save lines. A restore
// clears the prefetch and reads the two lines back into the class state.
module mtc_alloc_command
  import mtc_pkg::*;
#(
    parameter int unsigned SaveLines = 2,
    parameter int unsigned CountW    = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  alloc_cmd_t      cmd_i,
    output alloc_cmd_done_t done_o,
    input  logic            quiet_i,
    output logic            active_o,

    // prefetch drain
    input  logic [NumClasses-1:0][CountW-1:0] prefetch_count_i,
    input  logic                              stage_ready_i,
    input  logic                              stage_idle_i,
    input  logic                              spill_idle_i,
    output logic                              draining_o,
    output logic                              drain_take_o,
    output logic [    ClassW-1:0]             drain_class_o,

    // save lines on the near port
    output logic       save_aw_valid_o,
    input  logic       save_aw_take_i,
    input  logic       save_b_valid_i,
    input  logic       b_error_i,
    output logic       restore_ar_valid_o,
    input  logic       restore_ar_take_i,
    input  logic       restore_r_valid_i,
    input  logic       r_error_i,
    output logic       line_o,
    output logic [1:0] responses_o,

    output logic restore_clear_o,
    output logic restore_load_o
);
  `include "mtc_assert.svh"

  typedef enum logic [2:0] {
    CmdIdle,
    CmdQuiesce,
    CmdDrain,
    CmdSpillWait,
    CmdSaveWrite,
    CmdRestoreRead,
    CmdWait,
    CmdDone
  } cmd_state_e;

  cmd_state_e       state_q;
  logic       [1:0] lines_q;
  logic       [1:0] responses_q;
  logic             restore_q;
  logic             error_q;

  assign active_o    = state_q != CmdIdle;
  assign draining_o  = state_q == CmdDrain;
  assign line_o      = lines_q[0];
  assign responses_o = responses_q;

  // Drain the lowest class that still holds slots
  always_comb begin
    drain_class_o = '0;
    for (int unsigned size_class = NumClasses; size_class > 0; size_class--) begin
      if (prefetch_count_i[size_class-1] != '0) drain_class_o = ClassW'(size_class - 1);
    end
  end

  assign drain_take_o       = draining_o && stage_ready_i && prefetch_count_i[drain_class_o] != '0;

  assign save_aw_valid_o    = state_q == CmdSaveWrite && lines_q != 2'(SaveLines);
  assign restore_ar_valid_o = state_q == CmdRestoreRead && lines_q != 2'(SaveLines);
  assign restore_load_o     = restore_r_valid_i && !r_error_i;
  assign restore_clear_o    = state_q == CmdQuiesce && restore_q && quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CmdIdle;
      lines_q     <= '0;
      responses_q <= '0;
      restore_q   <= 1'b0;
      error_q     <= 1'b0;
    end else begin
      if (save_aw_take_i || restore_ar_take_i) lines_q <= lines_q + 1'b1;
      if (save_b_valid_i || restore_r_valid_i) begin
        responses_q <= responses_q + 1'b1;
        if ((save_b_valid_i && b_error_i) || (restore_r_valid_i && r_error_i)) error_q <= 1'b1;
      end

      case (state_q)
        CmdIdle: begin
          if (cmd_i.valid) begin
            state_q     <= CmdQuiesce;
            restore_q   <= cmd_i.op == AllocCmdRestore;
            error_q     <= 1'b0;
            lines_q     <= '0;
            responses_q <= '0;
          end
        end
        CmdQuiesce: begin
          if (quiet_i) state_q <= restore_q ? CmdRestoreRead : CmdDrain;
        end
        CmdDrain: begin
          if (!drain_take_o && prefetch_count_i[drain_class_o] == '0 && stage_idle_i) begin
            state_q <= CmdSpillWait;
          end
        end
        CmdSpillWait: begin
          if (spill_idle_i) state_q <= CmdSaveWrite;
        end
        CmdSaveWrite, CmdRestoreRead: begin
          if (lines_q == 2'(SaveLines)) state_q <= CmdWait;
        end
        CmdWait: begin
          if (responses_q == 2'(SaveLines)) state_q <= CmdDone;
        end
        CmdDone: state_q <= CmdIdle;
        default: state_q <= CmdIdle;
      endcase
    end
  end

  assign done_o = '{valid: state_q == CmdDone, error: error_q};

  `MTC_ASSERT(CommandOnlyWhenIdle, cmd_i.valid |-> state_q == CmdIdle, clk_i, rst_ni)
endmodule
