// Flush and table initialization sequencer. A flush reads the scan copy of the
// valid and dirty bits a word of eight sets at a time, hands each dirty way to
// the pipeline as a walk operation, then waits for the B of every write-back
// it caused. An init drains the unit, invalidates the cache
// and lock table, and writes the zero table.
module mtc_meta_walker
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                start_flush_i,
    input logic                start_init_i,
    input logic [MetaTagW-1:0] start_tag_i,

    output logic                 scan_read_o,
    output logic [  SetBits-1:0] scan_set_o,
    input  logic [CacheWays-1:0] scan_dirty_i,
    output logic                 walk_valid_o,
    output logic [  SetBits-1:0] walk_set_o,
    output logic [     WayW-1:0] walk_way_o,
    input  logic                 walk_accept_i,

    input  logic pipe_empty_i,
    input  logic mshr_idle_i,
    input  logic victim_empty_i,
    output logic flush_mark_o,
    input  logic flush_pending_i,
    output logic clear_o,
    output logic init_start_o,
    input  logic init_busy_i,
    input  logic init_failed_i,
    input  logic entry_dirtied_i,

    output logic      busy_o,
    output logic      clean_o,
    output logic      block_all_o,
    output meta_rsp_t rsp_o
);
  `include "mtc_assert.svh"

  typedef enum logic [3:0] {
    WalkIdle,
    WalkFetch,
    WalkScan,
    WalkSettle,
    WalkMark,
    WalkDrain,
    WalkInitDrain,
    WalkInitWrite
  } walk_state_e;

  walk_state_e                state_q;
  logic        [ SetBits-1:0] set_q;
  logic        [         1:0] settle_q;
  logic                       last_q;
  logic        [MetaTagW-1:0] tag_q;
  logic        [    WayW-1:0] dirty_way;

  always_comb begin
    dirty_way = '0;
    for (int way = CacheWays - 1; way >= 0; way--) begin
      if (scan_dirty_i[way]) dirty_way = WayW'(way);
    end
  end

  assign scan_read_o  = (state_q == WalkFetch);
  assign scan_set_o   = set_q;
  assign walk_valid_o = (state_q == WalkScan) && (scan_dirty_i != '0);
  assign walk_set_o   = set_q;
  assign walk_way_o   = dirty_way;
  assign flush_mark_o = (state_q == WalkMark);
  assign busy_o       = (state_q != WalkIdle);
  assign block_all_o  = (state_q == WalkInitDrain) || (state_q == WalkInitWrite);
  assign clear_o      = (state_q == WalkInitDrain) && pipe_empty_i && mshr_idle_i && victim_empty_i;
  assign init_start_o = clear_o;

  // Dirtied since the last flush started. A flush always runs to its end, so
  // the bit clear after one means every dirty entry has reached the table.
  // The dirtied report lags stage 1 by a cycle. It wins over a flush start,
  // but the init clear wins over it because the clear drops that entry too.
  logic dirtied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirtied_q <= 1'b0;
    end else if (clear_o) begin
      dirtied_q <= 1'b0;
    end else if (entry_dirtied_i) begin
      dirtied_q <= 1'b1;
    end else if (state_q == WalkIdle && start_flush_i) begin
      dirtied_q <= 1'b0;
    end
  end

  assign clean_o = !dirtied_q && !busy_o && mshr_idle_i && victim_empty_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WalkIdle;
      set_q    <= '0;
      settle_q <= '0;
      last_q   <= 1'b0;
      tag_q    <= '0;
      rsp_o    <= '0;
    end else begin
      rsp_o.valid <= 1'b0;
      case (state_q)
        WalkIdle: begin
          set_q  <= '0;
          last_q <= 1'b0;
          tag_q  <= start_tag_i;
          if (start_flush_i) state_q <= WalkFetch;
          if (start_init_i) state_q <= WalkInitDrain;
        end

        WalkFetch: state_q <= WalkScan;

        // One set at a time from the word last read. After each walk operation
        // has passed stage 1 the word is read again, so a way is never handed
        // over twice.
        WalkScan: begin
          if (walk_valid_o) begin
            if (walk_accept_i) begin
              settle_q <= 2'd2;
              state_q  <= WalkSettle;
            end
          end else if (set_q == '1) begin
            settle_q <= 2'd2;
            last_q   <= 1'b1;
            state_q  <= WalkSettle;
          end else begin
            set_q <= set_q + 1'b1;
            if (set_q[FlagSlotW-1:0] == '1) state_q <= WalkFetch;
          end
        end

        WalkSettle: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == 2'd1) state_q <= last_q ? WalkMark : WalkFetch;
        end

        WalkMark: state_q <= WalkDrain;

        WalkDrain: begin
          if (!flush_pending_i) begin
            state_q      <= WalkIdle;
            rsp_o.valid  <= 1'b1;
            rsp_o.tag    <= tag_q;
            rsp_o.op     <= MetaFlush;
            rsp_o.status <= MetaStatOk;
          end
        end

        WalkInitDrain: begin
          if (clear_o) state_q <= WalkInitWrite;
        end

        WalkInitWrite: begin
          if (!init_busy_i) begin
            state_q      <= WalkIdle;
            rsp_o.valid  <= 1'b1;
            rsp_o.tag    <= tag_q;
            rsp_o.op     <= MetaInit;
            rsp_o.status <= init_failed_i ? MetaStatFailed : MetaStatOk;
          end
        end

        default: state_q <= WalkIdle;
      endcase
    end
  end

  `MTC_ASSERT(NoDirtyDuringInitWrite, state_q == WalkInitWrite |-> !entry_dirtied_i, clk_i, rst_ni)
  `MTC_ASSERT(StartWhenIdle, !((start_flush_i || start_init_i) && busy_o), clk_i, rst_ni)
endmodule
