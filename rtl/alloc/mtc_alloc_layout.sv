// Ring and bitmap line bases of every class, from the layout registers
module mtc_alloc_layout
  import mtc_pkg::*;
#(
    parameter int unsigned LineAddrW = NearAddrW - 6,
    parameter int unsigned SaveLines = 2,
    parameter int unsigned SettleCycles = 15
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,
    input logic     restart_i,

    output logic [NumClasses-1:0][SectorCountW-1:0] slots_o,
    output logic [NumClasses-1:0][   LineAddrW-1:0] ring_line_o,
    output logic [NumClasses-1:0][   LineAddrW-1:0] bitmap_line_o,
    output logic                                    ready_o
);
  `include "mtc_assert.svh"

  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  // Slots per class, registered like every other layout term. The layout
  // registers change only while the block is disabled, and the settle count
  // covers the extra stages.
  logic [NumClasses-1:0][SectorCountW-1:0] slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      slots_q[0] <= SectorCountW'(cfg_i.frame_count);
      for (int unsigned size_class = 1; size_class < NumClasses; size_class++) begin
        slots_q[size_class] <= cfg_i.class_slot_count[size_class];
      end
    end
  end

  assign slots_o = slots_q;

  // Lines taken by each ring (16 entries a line) and bitmap (512 bits a line)
  logic [NumClasses-1:0][LineAddrW-1:0] ring_lines_q;
  logic [NumClasses-1:0][LineAddrW-1:0] bitmap_lines_q;
  logic [ LineAddrW-1:0]                ring_base_q;
  logic [ LineAddrW-1:0]                bitmap_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_lines_q   <= '0;
      bitmap_lines_q <= '0;
      ring_base_q    <= '0;
      bitmap_base_q  <= '0;
    end else begin
      for (int unsigned size_class = 0; size_class < NumClasses; size_class++) begin
        ring_lines_q[size_class] <= LineAddrW'(slots_q[size_class][SectorCountW-1:4])
                                  + LineAddrW'(|slots_q[size_class][3:0]);
        bitmap_lines_q[size_class] <= LineAddrW'(slots_q[size_class][SectorCountW-1:9])
                                    + LineAddrW'(|slots_q[size_class][8:0]);
      end
      ring_base_q   <= cfg_i.ring_base[NearAddrW-1:6];
      bitmap_base_q <= cfg_i.bitmap_base[NearAddrW-1:6];
    end
  end

  // The bases are a running sum over the classes. One class is added per
  // stage and cycle to keep the adder chain short, so the result is trusted
  // only SettleCycles after the last possible layout change.
  logic [NumClasses-1:0][LineAddrW-1:0] ring_line_q;
  logic [NumClasses-1:0][LineAddrW-1:0] bitmap_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_line_q   <= '0;
      bitmap_line_q <= '0;
    end else begin
      ring_line_q[0]   <= ring_base_q + LineAddrW'(SaveLines);
      bitmap_line_q[0] <= bitmap_base_q;
      for (int unsigned size_class = 1; size_class < NumClasses; size_class++) begin
        ring_line_q[size_class]   <= ring_line_q[size_class-1] + ring_lines_q[size_class-1];
        bitmap_line_q[size_class] <= bitmap_line_q[size_class-1] + bitmap_lines_q[size_class-1];
      end
    end
  end

  assign ring_line_o   = ring_line_q;
  assign bitmap_line_o = bitmap_line_q;

  // Settle count
  logic [SettleW-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (restart_i) begin
      settle_q <= '0;
    end else if (settle_q != SettleW'(SettleCycles)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign ready_o = settle_q == SettleW'(SettleCycles);

  `MTC_ASSERT_INIT(SettleCoversChain, SettleCycles > NumClasses + 2)
endmodule
