// Output side of the compressor. It packs stream chunks into 32-byte words of one half
// of a double output buffer while running the CRC-32, and stops the page as soon as
// the stream would pass 3,584 bytes. The other half meanwhile holds the previous
// stream and reads it back out as far beats.
module mtc_comp_outbuf
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic abort_i,
    input logic write_half_i,

    // stream chunks from the encoder
    input chunk_t chunk_i,

    // page outcome
    output logic                  done_o,
    output logic                  overflow_o,
    output logic [StreamLenW-1:0] length_o,
    output logic [      CrcW-1:0] crc_o,

    // beats of the finished stream
    input  logic                        stream_i,
    input  logic                        stream_half_i,
    input  logic       [StreamLenW-1:0] stream_length_i,
    output comp_beat_t                  beat_o,
    input  logic                        beat_ready_i
);
  `include "mtc_assert.svh"

  localparam int unsigned SumW = StreamLenW + 1;
  localparam int unsigned BeatFifoDepth = 2;
  localparam int unsigned BeatFifoW = StreamBeatW + OutW + 1;

  logic                               packing_q;
  logic                               flush_q;
  logic                               done_q;
  logic   [ StreamLenW-1:0]           length_q;
  logic   [       OutW-1:0]           word_q;
  logic   [       CrcW-1:0]           crc_q;
  logic   [    SpanBytes:1][CrcW-1:0] crc_state_part;
  logic   [       CrcW-1:0]           crc_data_part;
  logic                               crc_step_q;
  logic   [ChunkCountW-1:0]           crc_count_q;
  logic   [       CrcW-1:0]           crc_data_q;
  logic                               ending_q;
  chunk_t                             chunk_q;
  logic   [       SumW-1:0]           sum;
  logic   [   OutFillW-1:0]           fill;
  logic                               take;
  logic                               overflow;
  logic                               complete;
  logic   [       OutW-1:0]           merged;
  logic   [       OutW-1:0]           spill;
  logic                               write;
  logic   [   OutWordW-1:0]           write_index;
  logic   [       OutW-1:0]           write_data;

  // Chunk register, closed once the page stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
    end else begin
      chunk_q       <= chunk_i;
      chunk_q.valid <= chunk_i.valid && packing_q && !overflow && !abort_i;
    end
  end

  // Packing
  assign take = packing_q && chunk_q.valid;
  assign sum = {1'b0, length_q} + SumW'(chunk_q.count);
  assign fill = length_q[OutFillW-1:0];
  assign overflow = take && (sum > SumW'(StreamMaxBytes));
  assign complete = ({1'b0, fill} + (OutFillW + 1)'(chunk_q.count)) >= (OutFillW + 1)'(OutWordBytes);

  always_comb begin
    logic [OutFillW-1:0] index;
    logic [         7:0] value;
    for (int lane = 0; lane < OutWordBytes; lane++) begin
      index = OutFillW'(lane) - fill;
      value = chunk_q.data[index[3:0]*8+:8];
      if ((index < OutFillW'(chunk_q.count)) && (OutFillW'(lane) >= fill)) begin
        merged[lane*8+:8] = value;
      end else begin
        merged[lane*8+:8] = word_q[lane*8+:8];
      end
      spill[lane*8+:8] = ((index < OutFillW'(chunk_q.count)) && (OutFillW'(lane) < fill)) ? value : 8'h00;
    end
  end

  // CRC of a chunk. The update is linear, so it is split into the chunk's own part,
  // computed a cycle ahead, and the state advanced over as many zero bytes. Leading zero
  // bytes leave a zero state unchanged, so the chunk's part is taken over all sixteen
  // lanes with the chunk moved to the top lanes. Both parts are parity trees over
  // constant masks, because the bit-serial form synthesizes as a deep XOR chain.
  localparam crc_data_mask_t DataMask = crc_data_masks();

  logic [SpanW-1:0] crc_aligned;

  assign crc_aligned = chunk_q.data << {5'(SpanBytes) - 5'(chunk_q.count), 3'd0};

  for (genvar row = 0; row < CrcW; row++) begin : g_crc_data
    assign crc_data_part[row] = ^(crc_aligned & DataMask[row]);
  end

  for (genvar bytes = 1; bytes <= SpanBytes; bytes++) begin : g_crc_state
    localparam crc_state_mask_t StateMask = crc_state_masks(bytes);
    for (genvar row = 0; row < CrcW; row++) begin : g_row
      assign crc_state_part[bytes][row] = ^(crc_q & StateMask[row]);
    end
  end

  always_comb begin
    write       = 1'b0;
    write_index = OutWordW'(length_q >> OutFillW);
    write_data  = merged;
    if (flush_q) begin
      write      = 1'b1;
      write_data = word_q;
    end else if (take && !overflow && complete) begin
      write = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packing_q   <= 1'b0;
      flush_q     <= 1'b0;
      ending_q    <= 1'b0;
      done_q      <= 1'b0;
      length_q    <= '0;
      word_q      <= '0;
      crc_q       <= '1;
      crc_step_q  <= 1'b0;
      crc_count_q <= '0;
      crc_data_q  <= '0;
    end else if (abort_i) begin
      packing_q  <= 1'b0;
      flush_q    <= 1'b0;
      ending_q   <= 1'b0;
      done_q     <= 1'b0;
      crc_step_q <= 1'b0;
    end else if (start_i) begin
      packing_q  <= 1'b1;
      flush_q    <= 1'b0;
      ending_q   <= 1'b0;
      done_q     <= 1'b0;
      length_q   <= '0;
      word_q     <= '0;
      crc_q      <= '1;
      crc_step_q <= 1'b0;
    end else begin
      flush_q    <= 1'b0;
      ending_q   <= flush_q;
      done_q     <= ending_q;
      crc_step_q <= take && !overflow;
      if (crc_step_q) crc_q <= crc_state_part[crc_count_q] ^ crc_data_q;
      if (overflow) begin
        packing_q <= 1'b0;
      end else if (take) begin
        length_q    <= sum[StreamLenW-1:0];
        crc_count_q <= chunk_q.count;
        crc_data_q  <= crc_data_part;
        word_q      <= complete ? spill : merged;
        if (chunk_q.last) begin
          packing_q <= 1'b0;
          flush_q   <= (sum[OutFillW-1:0] != '0);
          ending_q  <= (sum[OutFillW-1:0] == '0);
        end
      end
    end
  end

  assign done_o     = done_q && !abort_i;
  assign overflow_o = !abort_i && overflow;
  assign length_o   = length_q;
  assign crc_o      = ~crc_q;

  // Beat read-out through a two-entry skid queue
  logic        [            StreamBeatW-1:0] beat_total;
  logic        [            StreamBeatW-1:0] beat_next_q;
  logic                                      read_q;
  logic        [            StreamBeatW-1:0] read_beat_q;
  logic                                      read;
  logic        [                   OutW-1:0] read_data;
  logic        [$clog2(BeatFifoDepth+1)-1:0] queued;
  beat_entry_t                               queue_in;
  beat_entry_t                               queue_out;
  logic                                      queue_empty;
  logic                                      queue_full;
  logic                                      queue_pop;

  assign beat_total = StreamBeatW'((stream_length_i + StreamLenW'(OutWordBytes - 1)) >> OutFillW);
  assign read = stream_i && (beat_next_q < beat_total) &&
                (32'(queued) + 32'(read_q) < BeatFifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_next_q <= '0;
      read_q      <= 1'b0;
      read_beat_q <= '0;
    end else if (!stream_i) begin
      beat_next_q <= '0;
      read_q      <= 1'b0;
    end else begin
      read_q <= read;
      if (read) begin
        beat_next_q <= beat_next_q + 1'b1;
        read_beat_q <= beat_next_q;
      end
    end
  end

  mtc_ram_1r1w #(
      .Width(OutW),
      .Depth(2 << OutWordW)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i({write_half_i, write_index}),
      .write_data_i(write_data),
      .read_i      (read),
      .read_addr_i ({stream_half_i, OutWordW'(beat_next_q)}),
      .read_data_o (read_data)
  );

  assign queue_in.beat = read_beat_q;
  assign queue_in.data = read_data;
  assign queue_in.last = (read_beat_q == beat_total - 1'b1);
  assign queue_pop     = beat_ready_i && !queue_empty;

  mtc_fifo #(
      .Width(BeatFifoW),
      .Depth(BeatFifoDepth)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(!stream_i),
      .push_i (read_q && stream_i),
      .data_i (queue_in),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_out),
      .empty_o(queue_empty),
      .count_o(queued)
  );

  assign beat_o.valid = !queue_empty;
  assign beat_o.beat  = queue_out.beat;
  assign beat_o.data  = queue_out.data;
  assign beat_o.last  = queue_out.last;

  // Checks
  `MTC_ASSERT(write_in_buffer, write |-> 32'(write_index) < OutWords, clk_i, rst_ni)
  `MTC_ASSERT(read_in_buffer, read |-> 32'(beat_next_q) < OutWords, clk_i, rst_ni)
  `MTC_ASSERT(length_in_buffer, 32'(length_q) <= StreamMaxBytes, clk_i, rst_ni)
  `MTC_ASSERT(queue_room, read_q && stream_i |-> !queue_full, clk_i, rst_ni)
  `MTC_ASSERT(no_chunk_when_idle, chunk_q.valid |-> packing_q, clk_i, rst_ni)
  `MTC_ASSERT(write_other_half, write && stream_i |-> write_half_i != stream_half_i, clk_i, rst_ni)
  `MTC_ASSERT(write_half_stable, packing_q || flush_q || ending_q |-> $stable(write_half_i), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A beat held against ready stays put. The held beat is kept in flops here because the
  // simulator misjudged $stable when stream_i fell in the cycle after the hold.
  logic       hold_q;
  comp_beat_t held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      held_q <= '0;
    end else begin
      hold_q <= beat_o.valid && stream_i && !beat_ready_i;
      held_q <= beat_o;
    end
  end

  `MTC_ASSERT(beat_stable, hold_q |-> beat_o == held_q, clk_i, rst_ni)
`endif
endmodule
