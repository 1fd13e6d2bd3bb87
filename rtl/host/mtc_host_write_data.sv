// Write data buffer. Host W beats are taken in AW order and merged into the
// slot of their line. Each slot holds the line and its strobes in one masked
// 1R1W RAM, and a narrow beat writes only the bits of its own lanes. The first
// write to a slot writes every lane, which clears the strobes left by the
// previous owner. Near W beats read whole lines back in the order of the near
// AWs, starting as soon as each AW is loaded.
module mtc_host_write_data
  import mtc_pkg::*;
#(
    parameter int unsigned WriteTrackers = mtc_pkg::WriteTrackers,
    parameter int unsigned WriteSlots = mtc_pkg::WriteSlots,
    localparam int unsigned WriteTagW = $clog2(WriteTrackers),
    localparam int unsigned SlotW = $clog2(WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input  logic    w_valid_i,
    input  host_w_t w_i,
    output logic    w_ready_o,

    input logic                 alloc_i,
    input logic [WriteTagW-1:0] alloc_tag_i,

    // transaction at the head of the W order, and its slots
    output logic [ WriteTagW-1:0] head_tag_o,
    input  logic [LineCountW-1:0] head_count_i,
    input  logic [     SlotW-1:0] slot_base_i,
    input  logic [       SlotW:0] slot_free_run_i,
    output logic                  slot_alloc_o,
    input  logic [          11:0] head_addr_i,
    input  logic [          11:0] head_wrap_mask_i,
    input  logic [           2:0] head_size_i,
    input  logic                  head_fixed_i,
    input  logic [           7:0] head_len_i,
    input  logic [     LineW-1:0] head_first_i,
    output logic                  w_done_o,
    output logic [ WriteTagW-1:0] w_done_tag_o,

    // near W, in the order of the near AWs
    input  logic                     aw_issue_i,
    input  logic    [ WriteTagW-1:0] aw_issue_tag_i,
    output logic    [ WriteTagW-1:0] near_head_tag_o,
    input  logic    [     SlotW-1:0] near_head_base_i,
    input  logic    [LineCountW-1:0] near_head_count_i,
    output logic                     near_w_valid_o,
    output near_w_t                  near_w_o,
    input  logic                     near_w_ready_i,
    output logic                     near_release_o,
    output logic    [ WriteTagW-1:0] near_release_tag_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Lanes = HostDataW / 8;

  typedef struct packed {
    logic                 active;
    logic [WriteTagW-1:0] tag;
    logic [11:0]          addr;
    logic [11:0]          wrap_mask;
    logic [2:0]           size;
    logic                 fixed;
    logic [7:0]           beats_left;
    logic [SlotW-1:0]     base;
    logic [LineW-1:0]     first;
  } host_burst_t;

  typedef struct packed {
    logic [Lanes-1:0]     strb;
    logic [HostDataW-1:0] data;
  } slot_line_t;

  typedef struct packed {
    logic                 active;
    logic [WriteTagW-1:0] tag;
    logic [SlotW-1:0]     slot;
    logic [LineW-1:0]     beats_left;
  } near_burst_t;

  host_burst_t                  host_q;
  host_burst_t                  host_d;
  near_burst_t                  near_q;
  near_burst_t                  near_d;
  logic                         order_empty;
  logic                         order_full;
  logic                         order_pop;
  logic                         issued_empty;
  logic                         issued_full;
  logic                         issued_pop;
  logic        [WriteSlots-1:0] touched_q;
  logic        [WriteSlots-1:0] alloc_mask;
  logic                         w_take;
  logic        [     SlotW-1:0] w_slot;
  logic        [          11:0] w_next;
  logic                         near_advance;
  logic                         near_issue;
  logic                         near_last;
  logic        [     SlotW-1:0] near_slot;
  logic                         near_valid_q;
  logic                         near_last_q;
  logic        [     Lanes-1:0] lane_write;
  slot_line_t                   slot_in;
  slot_line_t                   slot_mask;
  slot_line_t                   slot_out;

  function automatic logic [WriteSlots-1:0] range_mask(input logic [SlotW-1:0] base,
                                                       input logic [LineCountW-1:0] count);
    logic [WriteSlots-1:0] ones;
    ones = (count >= LineCountW'(WriteSlots)) ? '1 : ((WriteSlots'(1) << count) - WriteSlots'(1));
    return (ones << base) | (ones >> (LineCountW'(WriteSlots) - LineCountW'(base)));
  endfunction

  // W order
  mtc_fifo #(
      .Width(WriteTagW),
      .Depth(WriteTrackers)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (alloc_i),
      .data_i (alloc_tag_i),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (head_tag_o),
      .empty_o(order_empty),
      .count_o()
  );

  assign w_ready_o = active_i && host_q.active;
  assign w_take = w_valid_i && w_ready_o;
  assign w_slot = host_q.base + SlotW'(host_q.addr[11:6] - host_q.first);
  assign order_pop = !order_empty && (head_count_i <= LineCountW'(slot_free_run_i)) &&
                     (!host_q.active || (w_take && host_q.beats_left == 8'd0));
  assign slot_alloc_o = order_pop;

  mtc_host_step u_step (
      .addr_i     (host_q.addr),
      .size_i     (host_q.size),
      .fixed_i    (host_q.fixed),
      .wrap_mask_i(host_q.wrap_mask),
      .addr_o     (w_next)
  );

  always_comb begin
    host_d = host_q;
    if (w_take) begin
      host_d.addr       = w_next;
      host_d.beats_left = host_q.beats_left - 8'd1;
      if (host_q.beats_left == 8'd0) host_d.active = 1'b0;
    end
    if (order_pop) begin
      host_d.active     = 1'b1;
      host_d.tag        = head_tag_o;
      host_d.addr       = head_addr_i;
      host_d.wrap_mask  = head_wrap_mask_i;
      host_d.size       = head_size_i;
      host_d.fixed      = head_fixed_i;
      host_d.beats_left = head_len_i;
      host_d.base       = slot_base_i;
      host_d.first      = head_first_i;
    end
  end

  assign w_done_o     = w_take && host_q.beats_left == 8'd0;
  assign w_done_tag_o = host_q.tag;

  // Merge by lane
  assign alloc_mask   = order_pop ? range_mask(slot_base_i, head_count_i) : '0;

  always_comb begin
    slot_in.strb = w_i.strb;
    for (int b = 0; b < Lanes; b++) begin
      lane_write[b]          = !touched_q[w_slot] || w_i.strb[b];
      slot_in.data[8*b+:8]   = w_i.strb[b] ? w_i.data[8*b+:8] : 8'd0;
      slot_mask.strb[b]      = lane_write[b];
      slot_mask.data[8*b+:8] = {8{lane_write[b]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= '0;
    end else begin
      touched_q <= touched_q & ~alloc_mask;
      if (w_take) touched_q[w_slot] <= 1'b1;
    end
  end

  mtc_ram_1r1w_mask #(
      .Width($bits(slot_line_t)),
      .Depth(WriteSlots)
  ) u_lines (
      .clk_i       (clk_i),
      .write_i     (w_take),
      .write_addr_i(w_slot),
      .write_data_i(slot_in),
      .write_mask_i(slot_mask),
      .read_i      (near_issue),
      .read_addr_i (near_slot),
      .read_data_o (slot_out)
  );

  // Near W. A write joins the queue when its AW is loaded, not when the AW is
  // accepted, because the near memory may wait for WVALID before AWREADY.
  mtc_fifo #(
      .Width(WriteTagW),
      .Depth(WriteTrackers)
  ) u_issued (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_issue_i),
      .data_i (aw_issue_tag_i),
      .full_o (issued_full),
      .pop_i  (issued_pop),
      .data_o (near_head_tag_o),
      .empty_o(issued_empty),
      .count_o()
  );

  assign near_advance = !near_valid_q || near_w_ready_i;
  assign issued_pop = near_advance && !near_q.active && !issued_empty;
  assign near_issue = near_q.active ? near_advance : issued_pop;
  assign near_slot = near_q.active ? near_q.slot : near_head_base_i;
  assign near_last = near_q.active ? (near_q.beats_left == '0) :
                     (near_head_count_i == LineCountW'(1));

  always_comb begin
    near_d = near_q;
    if (issued_pop) begin
      near_d.active     = 1'b1;
      near_d.tag        = near_head_tag_o;
      near_d.beats_left = LineW'(near_head_count_i - LineCountW'(1));
    end
    if (near_issue) begin
      near_d.slot       = near_slot + SlotW'(1);
      near_d.beats_left = near_d.beats_left - LineW'(1);
      if (near_last) near_d.active = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q       <= '0;
      near_q       <= '0;
      near_valid_q <= 1'b0;
      near_last_q  <= 1'b0;
    end else begin
      host_q <= host_d;
      near_q <= near_d;
      if (near_advance) begin
        near_valid_q <= near_issue;
        near_last_q  <= near_last;
      end
    end
  end

  assign near_release_o     = near_issue && near_last;
  assign near_release_tag_o = near_q.active ? near_q.tag : near_head_tag_o;

  assign near_w_valid_o     = near_valid_q;
  assign near_w_o.last      = near_last_q;
  assign near_w_o.strb      = slot_out.strb;
  assign near_w_o.data      = slot_out.data;

  `MTC_ASSERT(OrderNeverFull, !(alloc_i && order_full), clk_i, rst_ni)
  `MTC_ASSERT(IssuedNeverFull, !(aw_issue_i && issued_full), clk_i, rst_ni)
  `MTC_ASSERT(LastMatches, w_take |-> w_i.last == (host_q.beats_left == 8'd0), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(NearWStable, near_w_valid_o, near_w_ready_i, near_w_o, clk_i, rst_ni)
endmodule
