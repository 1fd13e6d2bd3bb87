// LZ4 block compressor. A page is loaded into one half of a double page buffer while
// the previous page is compressed from the other half. The scanner hashes eight
// positions a cycle into an epoch-tagged table, the match finder extends the earliest
// verified hit greedily, and the encoder packs sequences into one half of a double
// output buffer with their CRC-32. A result is held until release while the next page
// is compressed into the other half.
module mtc_comp
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
#(
    parameter int unsigned HashEntries = mtc_comp_pkg::HashEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // page lines in order 0 to 63
    input  comp_line_t line_i,
    output logic       line_ready_o,
    input  logic       flush_i,

    // outcome of the page, then its stream in 32-byte beats
    output comp_result_t result_o,
    input  logic         release_i,
    output comp_beat_t   beat_o,
    input  logic         beat_ready_i
);
  `include "mtc_assert.svh"

  localparam int unsigned WidePorts = 2;
  localparam int unsigned ExtendPort = 0;
  localparam int unsigned LiteralPort = 1;

  typedef enum logic {
    CoreIdle,
    CoreRun
  } core_state_e;

  core_state_e                              core_q;
  logic                                     packing_q;
  comp_result_t                             result_q;
  comp_result_t                             pending_q;
  comp_result_t                             outcome;
  logic                                     start;
  logic                                     match_start;
  logic                                     abort;
  logic                                     halt_q;
  logic                                     halt;
  logic                                     idle_zero;
  logic                                     run_zero;
  logic                                     finished;
  logic                                     pack_start;
  logic                                     dead_q;
  logic                                     kill;
  logic                                     write_half_q;
  logic                                     result_half_q;
  logic                                     pending_half_q;

  logic                                     page_full;
  logic         [LineCountW-1:0]            page_lines;
  logic                                     zero_found;
  logic                                     page_zero;
  logic                                     page_free;
  logic                                     scan_read;
  logic         [     WordW-1:0]            scan_word;
  logic         [     PairW-1:0]            scan_pair;
  logic         [ WidePorts-1:0]            wide_read;
  logic         [ WidePorts-1:0][WordW-1:0] wide_word;
  logic         [ WidePorts-1:0][WideW-1:0] wide_data;

  logic         [WordCountW-1:0]            retire;
  logic                                     slot_write;
  logic         [     WordW-1:0]            slot_word;
  window_slot_t                             slot;

  logic                                     seq_valid;
  logic                                     seq_ready;
  logic         [ SeqCountW-1:0]            backlog;
  sequence_t                                seq;
  chunk_t                                   chunk;

  logic                                     done;
  logic                                     overflow;
  logic                                     hopeless;
  logic                                     closed;
  logic                                     too_long;
  logic         [StreamLenW-1:0]            length;
  logic         [      CrcW-1:0]            crc;
  logic                                     stream;

  // Page control. Compression starts with the first line, and a zero page is only known
  // once it is full, so a zero page found in the run aborts it. A page found too long is
  // aborted at once, but its outcome waits until the page is fully loaded, because its
  // half of the page buffer must not be freed while its lines still arrive. An outcome
  // that comes while the previous result is held waits in the pending register, and no
  // new page starts until that register is empty.
  assign zero_found = page_full && page_zero;
  assign idle_zero = (core_q == CoreIdle) && zero_found && !pending_q.valid && !flush_i;
  assign match_start = (core_q == CoreIdle) && (page_lines != '0) && !zero_found &&
                       !pending_q.valid && !halt_q;
  assign start = match_start && !flush_i;
  assign run_zero = (core_q == CoreRun) && zero_found && !flush_i;
  assign kill = (core_q == CoreRun) && !dead_q && !zero_found && (overflow || hopeless);
  assign too_long   = (core_q == CoreRun) && !zero_found && page_full &&
                      (dead_q || overflow || hopeless) && !flush_i;
  assign finished = (core_q == CoreRun) && !zero_found && !dead_q && done && !flush_i;
  assign abort = flush_i || run_zero || kill || too_long;

  // The datapath sees an abort a cycle late, because the abort fans out to most of its
  // flops. A page does not start in that cycle, and the output buffer drops what the
  // encoder still sends. The scanner and the encoder also stop in the cycle of a flush.
  // The match finder does not, and it may even start in that cycle, because the flush
  // port would otherwise reach its page buffer read address. It stops a cycle later,
  // and a sequence it sends meanwhile is cleared from the encoder queue.
  assign halt = flush_i || halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= abort;
    end
  end
  assign page_free = idle_zero || run_zero || too_long || finished;
  assign pack_start = (core_q == CoreRun) && !packing_q && !dead_q && !abort;
  assign stream     = result_q.valid && !release_i && !flush_i && !result_q.zero &&
                      !result_q.incompressible;

  always_comb begin
    outcome                = '0;
    outcome.valid          = page_free;
    outcome.zero           = idle_zero || run_zero;
    outcome.incompressible = too_long;
    if (finished) begin
      outcome.length = length;
      outcome.crc    = crc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q         <= CoreIdle;
      packing_q      <= 1'b0;
      dead_q         <= 1'b0;
      result_q       <= '0;
      pending_q      <= '0;
      write_half_q   <= 1'b0;
      result_half_q  <= 1'b0;
      pending_half_q <= 1'b0;
    end else if (flush_i) begin
      core_q         <= CoreIdle;
      packing_q      <= 1'b0;
      dead_q         <= 1'b0;
      result_q       <= '0;
      pending_q      <= '0;
      write_half_q   <= 1'b0;
      result_half_q  <= 1'b0;
      pending_half_q <= 1'b0;
    end else begin
      if (finished) write_half_q <= !write_half_q;
      if (start) core_q <= CoreRun;
      if (pack_start) packing_q <= 1'b1;
      if (kill) dead_q <= 1'b1;
      if (page_free) begin
        core_q    <= CoreIdle;
        packing_q <= 1'b0;
        dead_q    <= 1'b0;
      end

      if (release_i) begin
        result_q      <= pending_q;
        result_half_q <= pending_half_q;
        pending_q     <= '0;
      end
      if (outcome.valid) begin
        if (!result_q.valid || (release_i && !pending_q.valid)) begin
          result_q      <= outcome;
          result_half_q <= write_half_q;
        end else begin
          pending_q      <= outcome;
          pending_half_q <= write_half_q;
        end
      end
    end
  end

  assign result_o = result_q;

  // Datapath
  mtc_comp_pagebuf #(
      .Ports    (1),
      .WidePorts(WidePorts)
  ) u_pagebuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .line_i      (line_i),
      .line_ready_o(line_ready_o),
      .page_full_o (page_full),
      .page_lines_o(page_lines),
      .page_zero_o (page_zero),
      .page_half_o (),
      .page_free_i (page_free),
      .read_i      (scan_read),
      .read_word_i (scan_word),
      .read_pair_o (scan_pair),
      .wide_read_i (wide_read),
      .wide_word_i (wide_word),
      .wide_data_o (wide_data)
  );

  mtc_comp_scan #(
      .HashEntries(HashEntries)
  ) u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .abort_i     (halt || closed),
      .retire_i    (retire),
      .lines_i     (page_lines),
      .read_o      (scan_read),
      .read_word_o (scan_word),
      .read_pair_i (scan_pair),
      .slot_write_o(slot_write),
      .slot_word_o (slot_word),
      .slot_o      (slot)
  );

  mtc_comp_match u_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (match_start),
      .abort_i     (halt_q),
      .page_full_i (page_full),
      .slot_write_i(slot_write),
      .slot_word_i (slot_word),
      .slot_i      (slot),
      .retire_o    (retire),
      .hopeless_o  (hopeless),
      .closed_o    (closed),
      .backlog_i   (backlog),
      .read_o      (wide_read[ExtendPort]),
      .read_word_o (wide_word[ExtendPort]),
      .read_data_i (wide_data[ExtendPort]),
      .seq_valid_o (seq_valid),
      .seq_o       (seq),
      .seq_ready_i (seq_ready)
  );

  mtc_comp_encode u_encode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (halt),
      .enable_i   (packing_q),
      .seq_valid_i(seq_valid),
      .seq_i      (seq),
      .seq_ready_o(seq_ready),
      .backlog_o  (backlog),
      .read_o     (wide_read[LiteralPort]),
      .read_word_o(wide_word[LiteralPort]),
      .read_data_i(wide_data[LiteralPort]),
      .chunk_o    (chunk)
  );

  mtc_comp_outbuf u_outbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (pack_start),
      .abort_i        (flush_i || (packing_q && hopeless)),
      .write_half_i   (write_half_q),
      .chunk_i        (chunk),
      .done_o         (done),
      .overflow_o     (overflow),
      .length_o       (length),
      .crc_o          (crc),
      .stream_i       (stream),
      .stream_half_i  (result_half_q),
      .stream_length_i(result_q.length),
      .beat_o         (beat_o),
      .beat_ready_i   (beat_ready_i)
  );

  // Checks
  `MTC_ASSERT(result_stable, result_o.valid && !release_i && !flush_i |=> $stable(result_o), clk_i,
              rst_ni)
  `MTC_ASSERT(one_result_per_page, done || overflow |-> core_q == CoreRun && packing_q, clk_i,
              rst_ni)
  `MTC_ASSERT(one_pending_outcome, outcome.valid |-> !pending_q.valid, clk_i, rst_ni)
  `MTC_ASSERT(free_only_loaded, page_free |-> page_full, clk_i, rst_ni)
  `MTC_ASSERT(bound_never_wrong, done |-> !hopeless, clk_i, rst_ni)
  `MTC_ASSERT(done_needs_full_page, done |-> page_full, clk_i, rst_ni)
  `MTC_ASSERT(result_kind, result_o.valid |-> !(result_o.zero && result_o.incompressible), clk_i,
              rst_ni)
  `MTC_ASSERT(beats_only_for_stream,
              beat_o.valid |-> result_o.valid && !result_o.zero && !result_o.incompressible, clk_i,
              rst_ni)
  `MTC_ASSERT(release_only_with_result, release_i |-> result_o.valid, clk_i, rst_ni)
  `MTC_ASSERT(no_read_of_empty, |{scan_read, wide_read} && !halt_q |-> page_lines != '0, clk_i,
              rst_ni)
endmodule
