// Free path of release commands: the frame goes out first, then the far slot
module mtc_meta_release
  import mtc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               push_i,
    input  logic               frame_valid_i,
    input  logic [ FrameW-1:0] frame_i,
    input  logic               far_valid_i,
    input  logic [ ClassW-1:0] size_class_i,
    input  logic [SectorW-1:0] sector_i,
    output logic               room_o,

    output alloc_free_t free_o,
    input  logic        free_ready_i
);
  `include "mtc_assert.svh"

  typedef struct packed {
    logic               frame_valid;
    logic [FrameW-1:0]  frame;
    logic               far_valid;
    logic [ClassW-1:0]  size_class;
    logic [SectorW-1:0] sector;
  } release_t;

  release_t       release_in;
  release_t       head;
  logic           full;
  logic           empty;
  logic     [1:0] count;
  logic           pop;
  logic           frame_sent_q;

  assign release_in = '{
          frame_valid: frame_valid_i,
          frame: frame_i,
          far_valid: far_valid_i,
          size_class: size_class_i,
          sector: sector_i
      };

  mtc_fifo #(
      .Width($bits(release_t)),
      .Depth(2)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (push_i),
      .data_i (release_in),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .count_o(count)
  );

  assign room_o = (count == '0);

  // Frame, then far slot
  always_comb begin
    free_o       = '0;
    free_o.valid = !empty;
    if (head.frame_valid && !frame_sent_q) begin
      free_o.size_class = '0;
      free_o.location   = SectorW'(head.frame);
    end else begin
      free_o.size_class = head.size_class;
      free_o.location   = head.sector;
    end
  end

  assign pop = free_o.valid && free_ready_i && (!head.far_valid || frame_sent_q || !head.frame_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_sent_q <= 1'b0;
    end else if (free_o.valid && free_ready_i) begin
      frame_sent_q <= !pop;
    end
  end

  `MTC_ASSERT(ReleaseHasRoom, !(push_i && full), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(FreeStable, free_o.valid, free_ready_i, free_o, clk_i, rst_ni)
endmodule
