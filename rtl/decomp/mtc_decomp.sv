// LZ4 block decompressor. A job decodes one stream buffer into a 4,096-byte
// page while its beats may still be arriving. Decoded lines go out in order
// on line_o, and lines of the forward range go out on fwd_o once the stream
// CRC has checked. The first fault (format, CRC, far SLVERR or abort) stops
// the decode at once, and the rest of the forward range is sent poisoned.
module mtc_decomp
  import mtc_pkg::*;
  import mtc_decomp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stream buffers
    input stream_setup_t setup_i,
    input stream_beat_t  beat_i,

    // decode jobs
    input  decode_start_t start_i,
    output logic          start_ready_o,
    input  logic          withdraw_i,
    input  logic          abort_i,

    // every decoded line, in order, for the new frame
    output decode_line_t line_o,
    input  logic         line_ready_i,

    // lines of the forward range, after the CRC has checked or poisoned
    output fwd_line_t fwd_o,
    input  logic      fwd_ready_i,

    output decode_done_t done_o
);
  `include "mtc_assert.svh"

  localparam int unsigned LineFifoDepth = 4;
  localparam int unsigned FwdFifoDepth = 2;

  typedef enum logic [1:0] {
    JobIdle,
    JobRun,
    JobFinish
  } job_state_e;

  typedef struct packed {
    logic [LineW-1:0]     line;
    logic [NearDataW-1:0] data;
  } line_entry_t;

  typedef struct packed {
    logic [ReadTagW-1:0]  tag;
    logic [LineW-1:0]     line;
    logic [NearDataW-1:0] data;
    logic                 poison;
  } fwd_entry_t;

  job_state_e                  state_q;
  logic                        alive_q;
  logic       [StreamBufW-1:0] job_buffer_q;
  logic       [      JobW-1:0] job_id_q;
  logic                        job_forward_q;
  logic       [  ReadTagW-1:0] job_tag_q;
  logic       [     LineW-1:0] job_last_q;
  err_code_e                   err_q;

  logic                        start_take;
  logic                        job_start;
  logic                        job_stop;

  assign start_ready_o = alive_q && (state_q == JobIdle);
  assign start_take    = start_i.valid && start_ready_o;

  // Stream buffers
  logic [StreamBuffers-1:0][ StreamLenW-1:0] stream_length;
  logic [StreamBuffers-1:0][StreamBeatW-1:0] stream_arrived;
  logic [StreamBuffers-1:0]                  stream_crc_done;
  logic [StreamBuffers-1:0]                  stream_crc_ok;
  logic [StreamBuffers-1:0]                  stream_slverr;
  logic                                      parse_read;
  logic [  StreamBeatW-1:0]                  parse_word;
  logic [     FarDataW-1:0]                  parse_data;
  logic                                      lit_read;
  logic [  StreamBeatW-1:0]                  lit_word;
  logic [   2*FarDataW-1:0]                  lit_data;
  logic [   StreamBufW-1:0]                  buffer;

  assign buffer = start_take ? start_i.buffer : job_buffer_q;

  mtc_decomp_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .setup_i       (setup_i),
      .beat_i        (beat_i),
      .length_o      (stream_length),
      .arrived_o     (stream_arrived),
      .crc_done_o    (stream_crc_done),
      .crc_ok_o      (stream_crc_ok),
      .slverr_o      (stream_slverr),
      .parse_read_i  (parse_read),
      .parse_buffer_i(buffer),
      .parse_word_i  (parse_word),
      .parse_data_o  (parse_data),
      .lit_read_i    (lit_read),
      .lit_buffer_i  (buffer),
      .lit_word_i    (lit_word),
      .lit_data_o    (lit_data)
  );

  // Parser and sequence queue
  logic        [           1:0] seq_push;
  decomp_seq_t [           2:0] seq_in;
  logic        [  SeqFreeW-1:0] seq_free;
  logic        [   SeqPopW-1:0] seq_pop;
  decomp_seq_t [  BeatSeqs-1:0] seq_head;
  logic        [  BeatSeqs-1:0] seq_head_valid;
  logic                         parse_err;
  err_code_e                    parse_code;
  logic                         parse_last;

  // A setup in the same cycle as the start is the one the job decodes
  logic        [StreamLenW-1:0] parse_length;

  assign parse_length = (setup_i.valid && setup_i.buffer == buffer) ? setup_i.length
                                                                    : stream_length[buffer];

  mtc_decomp_parser u_parser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (job_start),
      .stop_i     (job_stop),
      .length_i   (parse_length),
      .arrived_i  (stream_arrived[buffer]),
      .read_o     (parse_read),
      .read_word_o(parse_word),
      .read_data_i(parse_data),
      .seq_count_o(seq_push),
      .seq_o      (seq_in),
      .seq_free_i (seq_free),
      .err_valid_o(parse_err),
      .err_code_o (parse_code),
      .last_o     (parse_last)
  );

  mtc_decomp_seq_queue #(
      .Depth(SeqQueueDepth)
  ) u_seq_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_start || job_stop),
      .push_i      (seq_push),
      .data_i      (seq_in),
      .free_o      (seq_free),
      .pop_i       (seq_pop),
      .head_o      (seq_head),
      .head_valid_o(seq_head_valid)
  );

  // Stream words the executor may read literals from, every one once the
  // whole stream is in. We count from the job's own buffer register and the
  // stored length, because the executor never plans in the start cycle and
  // the setup and start ports would otherwise reach its plan stage.
  logic [StreamBeatW:0] stream_words;
  logic [StreamBeatW:0] lit_words;

  assign stream_words = (StreamBeatW + 1)'((13'(stream_length[job_buffer_q]) + 13'd31) >> 5);
  assign lit_words    = ((StreamBeatW + 1)'(stream_arrived[job_buffer_q]) >= stream_words)
                      ? '1 : (StreamBeatW + 1)'(stream_arrived[job_buffer_q]);

  // Executor
  logic                  line_push;
  logic [     LineW-1:0] line_index;
  logic [ NearDataW-1:0] line_data;
  logic                  line_full;
  logic [LineCountW-1:0] lines_made;
  logic                  exec_done;

  mtc_decomp_exec u_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (job_start),
      .stop_i      (job_stop),
      .seq_valid_i (seq_head_valid),
      .seq_i       (seq_head),
      .seq_pop_o   (seq_pop),
      .lit_read_o  (lit_read),
      .lit_word_o  (lit_word),
      .lit_data_i  (lit_data),
      .lit_words_i (lit_words),
      .line_push_o (line_push),
      .line_index_o(line_index),
      .line_data_o (line_data),
      .line_room_i (!line_full),
      .lines_o     (lines_made),
      .done_o      (exec_done)
  );

  // Job control
  logic      fault;
  err_code_e fault_code;
  logic      success;
  logic      lines_idle;
  logic      fwd_idle;

  always_comb begin
    fault      = 1'b1;
    fault_code = ErrNone;
    if (abort_i) fault_code = ErrJobTimeout;
    else if (stream_slverr[buffer]) fault_code = ErrFarSlverr;
    else if (stream_crc_done[buffer] && !stream_crc_ok[buffer]) fault_code = ErrCrc;
    else if (parse_err) fault_code = parse_code;
    else fault = 1'b0;
  end

  assign success   = exec_done && parse_last && stream_crc_ok[buffer];
  assign job_start = start_take;
  assign job_stop  = (state_q == JobRun) && fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      state_q       <= JobIdle;
      job_buffer_q  <= '0;
      job_id_q      <= '0;
      job_forward_q <= 1'b0;
      job_tag_q     <= '0;
      job_last_q    <= '0;
      err_q         <= ErrNone;
    end else begin
      alive_q <= 1'b1;
      unique case (state_q)
        JobIdle: begin
          if (start_take) begin
            state_q       <= JobRun;
            job_buffer_q  <= start_i.buffer;
            job_id_q      <= start_i.job;
            job_forward_q <= start_i.forward;
            job_tag_q     <= start_i.fwd_tag;
            job_last_q    <= start_i.fwd_last;
            err_q         <= ErrNone;
          end
        end

        JobRun: begin
          if (fault) begin
            state_q <= JobFinish;
            err_q   <= fault_code;
          end else if (success) begin
            state_q <= JobFinish;
          end
        end

        JobFinish: begin
          if (lines_idle && fwd_idle) begin
            state_q <= JobIdle;
          end else if (abort_i && err_q == ErrNone) begin
            err_q <= ErrJobTimeout;
          end
        end

        default: state_q <= JobIdle;
      endcase
    end
  end

  logic job_ok;
  logic job_end;

  assign job_ok  = (state_q == JobRun) || ((state_q == JobFinish) && (err_q == ErrNone));
  assign job_end = (state_q == JobFinish) && lines_idle && fwd_idle;

  // Line output, stopped after a fault except for a line already offered
  logic        line_empty;
  line_entry_t line_head;
  logic        line_held_q;
  logic        line_valid;

  mtc_fifo #(
      .Width($bits(line_entry_t)),
      .Depth(LineFifoDepth)
  ) u_line_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_start || (job_end && err_q != ErrNone)),
      .push_i (line_push),
      .data_i ({line_index, line_data}),
      .full_o (line_full),
      .pop_i  (line_valid && line_ready_i),
      .data_o (line_head),
      .empty_o(line_empty),
      .count_o()
  );

  assign line_valid = !line_empty && (job_ok || line_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_held_q <= 1'b0;
    end else begin
      line_held_q <= line_valid && !line_ready_i;
    end
  end

  assign line_o.valid = line_valid;
  assign line_o.line  = line_head.line;
  assign line_o.data  = line_head.data;
  assign lines_idle   = (err_q == ErrNone) ? line_empty : !line_held_q;

  // Line store for the forward path
  logic                                    fwd_read;
  logic       [                   LineW:0] fwd_next_q;
  logic                                    fwd_back_q;
  logic       [                 LineW-1:0] fwd_back_line_q;
  logic       [             NearDataW-1:0] fwd_read_data;
  logic                                    fwd_full;
  logic                                    fwd_empty;
  logic       [$clog2(FwdFifoDepth+1)-1:0] fwd_count;
  fwd_entry_t                              fwd_in;
  fwd_entry_t                              fwd_head;
  logic                                    fwd_push;
  logic                                    fwd_room;
  logic                                    fwd_poison;
  logic                                    fwd_left;

  mtc_ram_1r1w #(
      .Width(NearDataW),
      .Depth(LinesPerPage)
  ) u_line_store (
      .clk_i       (clk_i),
      .write_i     (line_push),
      .write_addr_i(line_index),
      .write_data_i(line_data),
      .read_i      (fwd_read),
      .read_addr_i (fwd_next_q[LineW-1:0]),
      .read_data_o (fwd_read_data)
  );

  assign fwd_left = job_forward_q && (fwd_next_q <= {1'b0, job_last_q});
  assign fwd_room = (32'(fwd_count) + 32'(fwd_back_q)) < 32'(FwdFifoDepth);
  assign fwd_poison = (state_q == JobFinish) && (err_q != ErrNone);
  assign fwd_read   = (state_q != JobIdle) && job_ok && fwd_left && fwd_room
                   && stream_crc_ok[buffer] && (fwd_next_q < lines_made);

  always_comb begin
    fwd_push = 1'b0;
    fwd_in   = '0;
    if (fwd_back_q) begin
      fwd_push    = 1'b1;
      fwd_in.tag  = job_tag_q;
      fwd_in.line = fwd_back_line_q;
      fwd_in.data = fwd_read_data;
    end else if (fwd_poison && fwd_left && fwd_room) begin
      fwd_push      = 1'b1;
      fwd_in.tag    = job_tag_q;
      fwd_in.line   = fwd_next_q[LineW-1:0];
      fwd_in.poison = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_next_q      <= '0;
      fwd_back_q      <= 1'b0;
      fwd_back_line_q <= '0;
    end else begin
      fwd_back_q      <= fwd_read;
      fwd_back_line_q <= fwd_next_q[LineW-1:0];
      if (start_take) begin
        fwd_next_q <= {1'b0, start_i.fwd_first};
      end else if (fwd_read || (fwd_push && !fwd_back_q)) begin
        fwd_next_q <= fwd_next_q + 1'b1;
      end
    end
  end

  mtc_fifo #(
      .Width($bits(fwd_entry_t)),
      .Depth(FwdFifoDepth)
  ) u_fwd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fwd_push),
      .data_i (fwd_in),
      .full_o (fwd_full),
      .pop_i  (fwd_o.valid && fwd_ready_i),
      .data_o (fwd_head),
      .empty_o(fwd_empty),
      .count_o(fwd_count)
  );

  assign fwd_o.valid  = !fwd_empty;
  assign fwd_o.tag    = fwd_head.tag;
  assign fwd_o.line   = fwd_head.line;
  assign fwd_o.data   = fwd_head.data;
  assign fwd_o.poison = fwd_head.poison;
  assign fwd_idle     = !fwd_left && !fwd_back_q && fwd_empty;

  // Completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= '0;
    end else begin
      done_o.valid <= job_end;
      done_o.job   <= job_id_q;
      done_o.code  <= err_q;
    end
  end

  // Checks
  logic [1:0] open_jobs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_jobs_q <= '0;
    end else begin
      open_jobs_q <= open_jobs_q + 2'(start_take) - 2'(done_o.valid);
    end
  end

  `MTC_ASSERT(DoneOncePerStart, (open_jobs_q <= 2'd1) && !(done_o.valid && open_jobs_q == 2'd0),
              clk_i, rst_ni)
  `MTC_ASSERT_STABLE_OR_WITHDRAWN(StartStable, start_i.valid, start_ready_o, start_i, withdraw_i,
                                  clk_i, rst_ni)
  `MTC_ASSERT(WithdrawWithoutOffer, withdraw_i |-> !start_i.valid, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(LineStable, line_o.valid, line_ready_i, line_o, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(FwdStable, fwd_o.valid, fwd_ready_i, fwd_o, clk_i, rst_ni)
  `MTC_ASSERT(LineInOrder, line_push |-> line_index == lines_made[LineW-1:0], clk_i, rst_ni)
  `MTC_ASSERT(NoLineAfterFault, line_push |-> state_q == JobRun, clk_i, rst_ni)
  `MTC_ASSERT(FwdOnlyChecked, fwd_read |-> stream_crc_ok[buffer], clk_i, rst_ni)
  `MTC_ASSERT(FwdNoOverflow, fwd_push |-> !fwd_full, clk_i, rst_ni)
endmodule
