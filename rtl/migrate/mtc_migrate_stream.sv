// Stream buffers and decode jobs of the decompressor. We hand the two stream
// buffers to jobs (demand jobs first), set each one up and start its decode,
// and steer decoded lines to the frame writer and forward lines to the
// tracker. A background promotion that stands in the way of a demand job, and
// any job whose watchdog fires, is withdrawn if the decoder has not taken its
// start yet, and otherwise aborted when its decode reaches the front.
module mtc_migrate_stream
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs = mtc_pkg::Jobs,
    localparam int unsigned JobW = $clog2(Jobs)
) (
    input logic clk_i,
    input logic rst_ni,

    input  job_ctl_t [   Jobs-1:0] ctl_i,
    input  logic                   enable_i,
    output logic                   admit_o,
    output logic     [   JobW-1:0] admit_job_o,
    output logic     [ChargeW-1:0] admit_bytes_o,

    // per job
    output logic      [Jobs-1:0]                 holds_o,
    output logic      [Jobs-1:0][StreamBufW-1:0] buffer_o,
    output logic      [Jobs-1:0]                 far_read_start_o,
    output logic      [Jobs-1:0]                 done_o,
    output err_code_e [Jobs-1:0]                 code_o,
    output logic      [Jobs-1:0]                 preempted_o,
    output logic                                 preempt_event_o,

    // decompressor
    output stream_setup_t setup_o,
    output decode_start_t start_o,
    input  logic          start_ready_i,
    output logic          withdraw_o,
    output logic          abort_o,
    input  decode_line_t  line_i,
    output logic          line_ready_o,
    input  fwd_line_t     fwd_i,
    output logic          fwd_ready_o,
    input  decode_done_t  done_i,

    // decoded lines for the frame writer, and forwarded lines for the tracker
    output logic                      write_valid_o,
    output logic      [     JobW-1:0] write_job_o,
    output logic      [    LineW-1:0] write_line_o,
    output logic      [NearDataW-1:0] write_data_o,
    input  logic                      write_ready_i,
    output fwd_line_t                 fwd_o
);
  `include "mtc_assert.svh"

  localparam int unsigned LineFifoDepth = 2;
  localparam int unsigned LineEntryW = JobW + LineW + NearDataW;

  logic          [StreamBuffers-1:0]                 owner_valid_q;
  logic          [StreamBuffers-1:0][      JobW-1:0] owner_job_q;
  logic          [         Jobs-1:0]                 has_buffer_q;
  logic          [         Jobs-1:0][StreamBufW-1:0] buffer_q;
  logic          [         Jobs-1:0]                 started_q;
  logic          [         Jobs-1:0]                 marked_q;
  logic          [         Jobs-1:0]                 preempted_q;
  logic          [         Jobs-1:0]                 aborted_q;
  logic          [         Jobs-1:0]                 done_pending_q;
  err_code_e     [         Jobs-1:0]                 done_code_q;
  logic          [         Jobs-1:0][           1:0] lines_queued_q;
  logic          [         JobW-1:0]                 demand_pointer_q;
  logic          [         JobW-1:0]                 background_pointer_q;
  stream_setup_t                                     setup_q;
  logic          [         JobW-1:0]                 setup_job_q;
  logic                                              abort_q;
  fwd_line_t                                         fwd_q;
  logic                                              ready_q;
  logic                                              preempt_event_q;

  function automatic logic [JobW:0] round_robin(input logic [Jobs-1:0] request,
                                                input logic [JobW-1:0] pointer);
    logic [JobW:0] pick;
    pick = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = pointer + JobW'(offset);
      if (request[index]) pick = {1'b1, index};
    end
    return pick;
  endfunction

  // Buffer grant
  logic                  buffer_free;
  logic [StreamBufW-1:0] free_buffer;
  logic [      Jobs-1:0] demand_request;
  logic [      Jobs-1:0] background_request;
  logic [        JobW:0] demand_pick;
  logic [        JobW:0] background_pick;
  logic                  grant;
  logic [      JobW-1:0] grant_job;

  always_comb begin
    buffer_free = 1'b0;
    free_buffer = '0;
    for (int b = StreamBuffers - 1; b >= 0; b--) begin
      if (!owner_valid_q[b]) begin
        buffer_free = 1'b1;
        free_buffer = StreamBufW'(b);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      demand_request[j]     = ctl_i[j].decode_req && !has_buffer_q[j] && !done_pending_q[j] &&
                              !ctl_i[j].background;
      background_request[j] = ctl_i[j].decode_req && !has_buffer_q[j] && !done_pending_q[j] &&
                              ctl_i[j].background;
    end
  end

  assign demand_pick = round_robin(demand_request, demand_pointer_q);
  assign background_pick = round_robin(background_request, background_pointer_q);
  assign grant = buffer_free && (demand_pick[JobW] || (background_pick[JobW] && enable_i));
  assign grant_job = demand_pick[JobW] ? demand_pick[JobW-1:0] : background_pick[JobW-1:0];

  // A background promotion lowers its reservation to its far beats and its
  // frame writes
  logic [StreamLenW-1:0] grant_beats;

  assign grant_beats   = (ctl_i[grant_job].far_length + StreamLenW'(FarBeatBytes - 1)) >> 5;
  assign admit_o       = grant && !demand_pick[JobW];
  assign admit_job_o   = grant_job;
  assign admit_bytes_o = (ChargeW'(grant_beats) << 5) + ChargeW'(PageBytes);

  // Start and decode order. A job joins the start queue in the cycle of its
  // setup pulse, so its start reaches the decoder at least a cycle after the
  // setup and never decodes the previous owner's buffer state.
  logic            start_queue_empty;
  logic [JobW-1:0] start_head;
  logic            start_pop;
  logic            start_drop;
  logic            decode_queue_empty;
  logic [JobW-1:0] decode_head;
  logic            decode_pop;

  mtc_fifo #(
      .Width(JobW),
      .Depth(StreamBuffers)
  ) u_start_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (setup_q.valid),
      .data_i (setup_job_q),
      .full_o (),
      .pop_i  (start_pop),
      .data_o (start_head),
      .empty_o(start_queue_empty),
      .count_o()
  );

  // A job marked before it was started gives its buffer back unstarted. Its
  // start may already be on offer, so we take it back with a withdraw pulse
  // in a cycle with no offer, and the decoder never sees a start vanish.
  assign start_drop = !start_queue_empty && marked_q[start_head];
  assign start_pop  = !start_queue_empty && (start_drop || start_ready_i);
  assign withdraw_o = start_drop;

  always_comb begin
    start_o           = '0;
    start_o.valid     = !start_queue_empty && !start_drop;
    start_o.buffer    = buffer_q[start_head];
    start_o.job       = $bits(start_o.job)'(start_head);
    start_o.forward   = (ctl_i[start_head].kind == JobPromoteRead);
    start_o.fwd_tag   = ctl_i[start_head].fwd_tag;
    start_o.fwd_first = ctl_i[start_head].fwd_first;
    start_o.fwd_last  = ctl_i[start_head].fwd_last;
  end

  mtc_fifo #(
      .Width(JobW),
      .Depth(StreamBuffers)
  ) u_decode_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (start_o.valid && start_ready_i),
      .data_i (start_head),
      .full_o (),
      .pop_i  (decode_pop),
      .data_o (decode_head),
      .empty_o(decode_queue_empty),
      .count_o()
  );

  assign decode_pop = done_i.valid;

  // Decoded lines
  logic                  line_fifo_full;
  logic                  line_fifo_empty;
  logic                  line_push;
  logic                  line_pop;
  logic [LineEntryW-1:0] line_entry;
  logic                  head_serves;

  logic                  head_pending;

  // Lines of a demand read wait until its frame pop has answered, which
  // decides whether they go to the new frame or are dropped for a serve
  assign head_serves  = !decode_queue_empty && ctl_i[decode_head].serve;
  assign head_pending = !decode_queue_empty && ctl_i[decode_head].frame_pending;
  assign line_ready_o = ready_q && !head_pending && (head_serves || !line_fifo_full);
  assign line_push    = line_i.valid && line_ready_o && !head_serves;

  mtc_fifo #(
      .Width(LineEntryW),
      .Depth(LineFifoDepth)
  ) u_line_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (line_push),
      .data_i ({decode_head, line_i.line, line_i.data}),
      .full_o (line_fifo_full),
      .pop_i  (line_pop),
      .data_o (line_entry),
      .empty_o(line_fifo_empty),
      .count_o()
  );

  assign write_valid_o = !line_fifo_empty;
  assign write_job_o   = line_entry[LineEntryW-1-:JobW];
  assign write_line_o  = line_entry[NearDataW+:LineW];
  assign write_data_o  = line_entry[NearDataW-1:0];
  assign line_pop      = write_valid_o && write_ready_i;

  // Preemption: a demand job waiting for a buffer, or holding one behind
  // another decode, marks one background promotion that holds a buffer
  logic            demand_blocked;
  logic            victim_found;
  logic [JobW-1:0] victim;

  always_comb begin
    demand_blocked = 1'b0;
    for (int j = 0; j < Jobs; j++) begin
      if (ctl_i[j].decode_req && !ctl_i[j].background && !done_pending_q[j]) begin
        if (!has_buffer_q[j] && !buffer_free) demand_blocked = 1'b1;
        if (has_buffer_q[j] && !(!decode_queue_empty && decode_head == JobW'(j))) begin
          demand_blocked = 1'b1;
        end
      end
    end
  end

  always_comb begin
    victim_found = 1'b0;
    victim       = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (has_buffer_q[j] && ctl_i[j].background && !marked_q[j]) begin
        victim_found = 1'b1;
        victim       = JobW'(j);
      end
    end
    if (!decode_queue_empty && has_buffer_q[decode_head] && ctl_i[decode_head].background &&
        !marked_q[decode_head]) begin
      victim = decode_head;
    end
  end

  logic any_marked_background;
  always_comb begin
    any_marked_background = 1'b0;
    for (int j = 0; j < Jobs; j++) begin
      if (marked_q[j] && ctl_i[j].background) any_marked_background = 1'b1;
    end
  end

  logic preempt;
  assign preempt = demand_blocked && victim_found && !any_marked_background;

  // Abort of the decode at the front
  logic abort_now;
  assign abort_now = !decode_queue_empty && marked_q[decode_head] && !aborted_q[decode_head] &&
                     !done_i.valid && !abort_q;

  // A withdrawn demand read never reaches the decoder, so its forward range
  // is poisoned here, one line a cycle, while decoder forwards wait
  logic [ Jobs-1:0] poison_owed_q;
  logic             poison_active_q;
  logic [ JobW-1:0] poison_job_q;
  logic [LineW-1:0] poison_line_q;
  logic             poison_found;
  logic [ JobW-1:0] poison_pick;
  logic             poison_last;

  always_comb begin
    poison_found = 1'b0;
    poison_pick  = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (poison_owed_q[j]) begin
        poison_found = 1'b1;
        poison_pick  = JobW'(j);
      end
    end
  end

  assign poison_last = poison_active_q && (poison_line_q == ctl_i[poison_job_q].fwd_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_owed_q   <= '0;
      poison_active_q <= 1'b0;
      poison_job_q    <= '0;
      poison_line_q   <= '0;
    end else begin
      if (poison_last) begin
        poison_owed_q[poison_job_q] <= 1'b0;
        poison_active_q             <= 1'b0;
      end else if (poison_active_q) begin
        poison_line_q <= poison_line_q + 1'b1;
      end else if (poison_found) begin
        poison_active_q <= 1'b1;
        poison_job_q    <= poison_pick;
        poison_line_q   <= ctl_i[poison_pick].fwd_first;
      end

      if (start_drop && start_o.forward) poison_owed_q[start_head] <= 1'b1;
    end
  end

  // Job bookkeeping
  logic [JobW-1:0] done_job;

  assign done_job = JobW'(done_i.job);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q        <= '0;
      owner_job_q          <= '0;
      has_buffer_q         <= '0;
      buffer_q             <= '0;
      started_q            <= '0;
      marked_q             <= '0;
      preempted_q          <= '0;
      aborted_q            <= '0;
      done_pending_q       <= '0;
      done_code_q          <= '{default: ErrNone};
      lines_queued_q       <= '0;
      demand_pointer_q     <= '0;
      background_pointer_q <= '0;
      setup_q              <= '0;
      setup_job_q          <= '0;
      abort_q              <= 1'b0;
      preempt_event_q      <= 1'b0;
    end else begin
      setup_q         <= '0;
      preempt_event_q <= preempt;
      abort_q         <= abort_now;

      // grant
      if (grant) begin
        owner_valid_q[free_buffer] <= 1'b1;
        owner_job_q[free_buffer]   <= grant_job;
        has_buffer_q[grant_job]    <= 1'b1;
        buffer_q[grant_job]        <= free_buffer;
        started_q[grant_job]       <= 1'b0;
        aborted_q[grant_job]       <= 1'b0;
        setup_q.valid              <= 1'b1;
        setup_job_q                <= grant_job;
        setup_q.buffer             <= free_buffer;
        setup_q.length             <= ctl_i[grant_job].far_length;
        setup_q.crc                <= ctl_i[grant_job].far_crc;
        if (demand_pick[JobW]) begin
          demand_pointer_q <= grant_job + 1'b1;
        end else begin
          background_pointer_q <= grant_job + 1'b1;
        end
      end

      // start, or give an unstarted marked job its buffer back
      if (start_o.valid && start_ready_i) started_q[start_head] <= 1'b1;
      if (start_drop) begin
        has_buffer_q[start_head]            <= 1'b0;
        owner_valid_q[buffer_q[start_head]] <= 1'b0;
        done_pending_q[start_head]          <= 1'b1;
        done_code_q[start_head]             <= ErrJobTimeout;
      end

      if (abort_now) aborted_q[decode_head] <= 1'b1;

      // decode finished, buffer free
      if (done_i.valid) begin
        has_buffer_q[done_job]            <= 1'b0;
        started_q[done_job]               <= 1'b0;
        owner_valid_q[buffer_q[done_job]] <= 1'b0;
        done_pending_q[done_job]          <= 1'b1;
        done_code_q[done_job]             <= done_i.code;
      end

      // marks
      for (int j = 0; j < Jobs; j++) begin
        if (ctl_i[j].timeout && has_buffer_q[j]) marked_q[j] <= 1'b1;
        if (done_o[j]) begin
          marked_q[j]       <= 1'b0;
          done_pending_q[j] <= 1'b0;
        end
        if (grant && grant_job == JobW'(j)) preempted_q[j] <= 1'b0;
      end
      if (preempt) begin
        marked_q[victim]    <= 1'b1;
        preempted_q[victim] <= 1'b1;
      end

      // lines of each job still waiting for the frame writer
      for (int j = 0; j < Jobs; j++) begin
        lines_queued_q[j] <= lines_queued_q[j]
                           + 2'(line_push && decode_head == JobW'(j))
                           - 2'(line_pop && write_job_o == JobW'(j));
      end
    end
  end

  // A job hears of its finished decode only once its last line has reached
  // the near writer, where it is counted as an outstanding write, once it
  // knows whether it has a frame and once its poisoned lines have gone out
  always_comb begin
    for (int j = 0; j < Jobs; j++) begin
      done_o[j] = done_pending_q[j] && (lines_queued_q[j] == '0) && !ctl_i[j].frame_pending &&
                  !poison_owed_q[j];
    end
  end

  assign code_o          = done_code_q;
  assign preempted_o     = preempted_q;
  assign holds_o         = has_buffer_q;
  assign buffer_o        = buffer_q;

  assign setup_o         = setup_q;
  assign abort_o         = abort_q;
  assign preempt_event_o = preempt_event_q;

  // The far port plans its reads in the grant cycle, a cycle ahead of setup
  always_comb begin
    far_read_start_o = '0;
    if (grant) far_read_start_o[grant_job] = 1'b1;
  end

  // Forward mux
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q   <= '0;
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (poison_active_q) begin
        fwd_q        <= '0;
        fwd_q.valid  <= 1'b1;
        fwd_q.tag    <= ctl_i[poison_job_q].fwd_tag;
        fwd_q.line   <= poison_line_q;
        fwd_q.poison <= 1'b1;
      end else begin
        fwd_q       <= fwd_i;
        fwd_q.valid <= fwd_i.valid && ready_q;
      end
    end
  end

  assign fwd_ready_o = ready_q && !poison_active_q;
  assign fwd_o       = fwd_q;

  // Checks
  `MTC_ASSERT(DoneHasBuffer, done_i.valid |-> has_buffer_q[done_job] && started_q[done_job], clk_i,
              rst_ni)
  `MTC_ASSERT(DoneInOrder, done_i.valid |-> !decode_queue_empty && decode_head == done_job, clk_i,
              rst_ni)
  `MTC_ASSERT(LineHasDecode, line_i.valid |-> !decode_queue_empty, clk_i, rst_ni)
  `MTC_ASSERT(BufferOwnerConsistent,
              (owner_valid_q[0] && owner_valid_q[1]) |-> owner_job_q[0] != owner_job_q[1], clk_i,
              rst_ni)
  `MTC_ASSERT_STABLE_OR_WITHDRAWN(StartStable, start_o.valid, start_ready_i, start_o, withdraw_o,
                                  clk_i, rst_ni)
  `MTC_ASSERT(WithdrawWithoutOffer, withdraw_o |-> !start_o.valid, clk_i, rst_ni)
  `MTC_ASSERT(PoisonOwed, poison_active_q |-> poison_owed_q[poison_job_q], clk_i, rst_ni)
  `MTC_ASSERT(
      PoisonForActiveRead,
      poison_active_q |-> ctl_i[poison_job_q].active && ctl_i[poison_job_q].kind == JobPromoteRead,
      clk_i, rst_ni)
  `MTC_ASSERT(PoisonNotStarted, start_o.valid |-> !poison_owed_q[start_head], clk_i, rst_ni)
  `MTC_ASSERT(WriteLineStable, write_valid_o && !write_ready_i |=> write_valid_o, clk_i, rst_ni)
endmodule
