// Read data buffer and R beat builder. Near R beats and forwarded lines are
// written to separate 1R1W banks, because both can arrive in one cycle, and
// a per-slot flag says which bank holds the line. The beat builder walks the
// burst of one transaction at a time and serves every beat, narrow or not,
// from the slot of its line.
module mtc_host_read_data
  import mtc_pkg::*;
#(
    parameter int unsigned ReadTrackers = mtc_pkg::ReadTrackers,
    parameter int unsigned ReadSlots = mtc_pkg::ReadSlots,
    localparam int unsigned ReadTagW = $clog2(ReadTrackers),
    localparam int unsigned SlotW = $clog2(ReadSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic    r_valid_o,
    output host_r_t r_o,
    input  logic    r_ready_i,

    // next transaction to send
    input  logic                     pick_valid_i,
    input  logic      [ReadTagW-1:0] pick_tag_i,
    output logic                     pick_take_o,
    input  logic      [ HostIdW-1:0] pick_id_i,
    input  logic      [        11:0] pick_addr_i,
    input  logic      [        11:0] pick_wrap_mask_i,
    input  logic      [         2:0] pick_size_i,
    input  logic                     pick_fixed_i,
    input  logic      [         7:0] pick_len_i,
    input  logic      [   SlotW-1:0] pick_base_i,
    input  logic      [   LineW-1:0] pick_first_i,
    input  logic      [   SlotW-1:0] pick_start_slot_i,
    input  logic                     pick_no_data_i,
    input  axi_resp_e                pick_resp_i,
    input  logic                     pick_poison_i,

    // last beat of a transaction sent
    output logic                release_o,
    output logic [ReadTagW-1:0] release_tag_o,

    input logic                  alloc_i,
    input logic [     SlotW-1:0] alloc_base_i,
    input logic [LineCountW-1:0] alloc_count_i,

    input  logic                 near_write_i,
    input  logic [    SlotW-1:0] near_index_i,
    input  logic [NearDataW-1:0] near_data_i,
    input  logic                 near_poison_i,
    input  logic                 fwd_write_i,
    input  logic [    SlotW-1:0] fwd_index_i,
    input  logic [NearDataW-1:0] fwd_data_i,
    input  logic                 fwd_poison_i,
    output logic [ReadSlots-1:0] filled_o
);
  `include "mtc_assert.svh"

  typedef struct packed {
    logic                active;
    logic [ReadTagW-1:0] tag;
    logic [HostIdW-1:0]  id;
    logic [11:0]         addr;
    logic [11:0]         wrap_mask;
    logic [2:0]          size;
    logic                fixed;
    logic [7:0]          beats_left;
    logic [SlotW-1:0]    base;
    logic [LineW-1:0]    first;
    logic                no_data;
    axi_resp_e           resp;
    logic                poison;
  } burst_t;

  typedef struct packed {
    logic               valid;
    logic [HostIdW-1:0] id;
    axi_resp_e          resp;
    logic               last;
    logic               poison;
    logic               zero;
    logic               forwarded;
  } beat_t;

  logic   [ReadSlots-1:0] filled_q;
  logic   [ReadSlots-1:0] forwarded_q;
  logic   [ReadSlots-1:0] poisoned_q;
  logic   [ReadSlots-1:0] alloc_mask;
  burst_t                 burst_q;
  burst_t                 burst_d;
  beat_t                  beat_q;
  beat_t                  beat_d;
  logic                   advance;
  logic                   issue;
  logic                   issue_last;
  logic   [    SlotW-1:0] slot;
  logic   [    SlotW-1:0] burst_slot;
  logic   [         11:0] step_addr;
  logic   [         11:0] step_next;
  logic   [          2:0] step_size;
  logic                   step_fixed;
  logic   [         11:0] step_mask;
  logic   [NearDataW-1:0] near_line;
  logic   [NearDataW-1:0] fwd_line;

  function automatic logic [ReadSlots-1:0] range_mask(input logic [SlotW-1:0] base,
                                                      input logic [LineCountW-1:0] count);
    logic [ReadSlots-1:0] ones;
    ones = (count >= LineCountW'(ReadSlots)) ? '1 : ((ReadSlots'(1) << count) - ReadSlots'(1));
    return (ones << base) | (ones >> (LineCountW'(ReadSlots) - LineCountW'(base)));
  endfunction

  assign alloc_mask = alloc_i ? range_mask(alloc_base_i, alloc_count_i) : '0;

  // Slot flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q    <= '0;
      forwarded_q <= '0;
      poisoned_q  <= '0;
    end else begin
      filled_q    <= filled_q & ~alloc_mask;
      forwarded_q <= forwarded_q & ~alloc_mask;
      poisoned_q  <= poisoned_q & ~alloc_mask;
      if (near_write_i) begin
        filled_q[near_index_i]    <= 1'b1;
        forwarded_q[near_index_i] <= 1'b0;
        poisoned_q[near_index_i]  <= near_poison_i;
      end
      if (fwd_write_i) begin
        filled_q[fwd_index_i]    <= 1'b1;
        forwarded_q[fwd_index_i] <= 1'b1;
        poisoned_q[fwd_index_i]  <= fwd_poison_i;
      end
    end
  end

  assign filled_o = filled_q;

  // Beat selection
  assign advance = !beat_q.valid || r_ready_i;
  assign burst_slot = burst_q.base + SlotW'(burst_q.addr[11:6] - burst_q.first);
  assign pick_take_o = advance && !burst_q.active && pick_valid_i;
  assign slot = burst_q.active ? burst_slot : pick_start_slot_i;
  assign issue = burst_q.active ? (advance && (burst_q.no_data || filled_q[burst_slot])) : pick_take_o;
  assign issue_last = burst_q.active ? (burst_q.beats_left == 8'd0) : (pick_len_i == 8'd0);

  assign step_addr = burst_q.active ? burst_q.addr : pick_addr_i;
  assign step_size = burst_q.active ? burst_q.size : pick_size_i;
  assign step_fixed = burst_q.active ? burst_q.fixed : pick_fixed_i;
  assign step_mask = burst_q.active ? burst_q.wrap_mask : pick_wrap_mask_i;

  mtc_host_step u_step (
      .addr_i     (step_addr),
      .size_i     (step_size),
      .fixed_i    (step_fixed),
      .wrap_mask_i(step_mask),
      .addr_o     (step_next)
  );

  always_comb begin
    burst_d = burst_q;
    beat_d  = beat_q;
    if (advance) beat_d.valid = 1'b0;

    if (pick_take_o) begin
      burst_d.active     = 1'b1;
      burst_d.tag        = pick_tag_i;
      burst_d.id         = pick_id_i;
      burst_d.wrap_mask  = pick_wrap_mask_i;
      burst_d.size       = pick_size_i;
      burst_d.fixed      = pick_fixed_i;
      burst_d.base       = pick_base_i;
      burst_d.first      = pick_first_i;
      burst_d.no_data    = pick_no_data_i;
      burst_d.resp       = pick_resp_i;
      burst_d.poison     = pick_poison_i;
      burst_d.beats_left = pick_len_i;
    end

    if (issue) begin
      burst_d.addr       = step_next;
      burst_d.beats_left = burst_d.beats_left - 8'd1;
      if (issue_last) burst_d.active = 1'b0;

      beat_d.valid     = 1'b1;
      beat_d.id        = burst_d.id;
      beat_d.last      = issue_last;
      beat_d.forwarded = forwarded_q[slot];
      if (burst_d.no_data) begin
        beat_d.resp   = burst_d.resp;
        beat_d.poison = burst_d.poison;
        beat_d.zero   = 1'b1;
      end else begin
        beat_d.resp   = poisoned_q[slot] ? RespSlverr : RespOkay;
        beat_d.poison = poisoned_q[slot];
        beat_d.zero   = poisoned_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
      beat_q  <= '0;
    end else begin
      burst_q <= burst_d;
      beat_q  <= beat_d;
    end
  end

  assign release_o     = issue && issue_last;
  assign release_tag_o = burst_q.active ? burst_q.tag : pick_tag_i;

  // Line storage
  mtc_ram_1r1w #(
      .Width(NearDataW),
      .Depth(ReadSlots)
  ) u_near_bank (
      .clk_i       (clk_i),
      .write_i     (near_write_i),
      .write_addr_i(near_index_i),
      .write_data_i(near_data_i),
      .read_i      (issue),
      .read_addr_i (slot),
      .read_data_o (near_line)
  );

  mtc_ram_1r1w #(
      .Width(NearDataW),
      .Depth(ReadSlots)
  ) u_fwd_bank (
      .clk_i       (clk_i),
      .write_i     (fwd_write_i),
      .write_addr_i(fwd_index_i),
      .write_data_i(fwd_data_i),
      .read_i      (issue),
      .read_addr_i (slot),
      .read_data_o (fwd_line)
  );

  assign r_valid_o  = beat_q.valid;
  assign r_o.id     = beat_q.id;
  assign r_o.resp   = beat_q.resp;
  assign r_o.last   = beat_q.last;
  assign r_o.poison = beat_q.poison;
  assign r_o.data   = beat_q.zero ? '0 : (beat_q.forwarded ? fwd_line : near_line);

  // No interleaving of IDs on R
  logic               open_q;
  logic [HostIdW-1:0] open_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      open_id_q <= '0;
    end else if (r_valid_o && r_ready_i) begin
      open_q    <= !r_o.last;
      open_id_q <= r_o.id;
    end
  end

  `MTC_ASSERT(NoInterleave, r_valid_o && open_q |-> r_o.id == open_id_q, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(RStable, r_valid_o, r_ready_i, r_o, clk_i, rst_ni)
  `MTC_ASSERT(OneWritePerSlot, !(near_write_i && fwd_write_i && near_index_i == fwd_index_i),
              clk_i, rst_ni)
  `MTC_ASSERT(IssueFilled, issue && !burst_d.no_data |-> filled_q[slot], clk_i, rst_ni)
endmodule
