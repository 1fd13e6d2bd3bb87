// Delayed free path. Frames and far slots from jobs and from release
// commands wait in one queue. A frame goes back to the allocator only once
// the tracker reports no translation to it, and goes round the queue again
// while it does. Jobs hand in a resource only after its writes have
// their B. The drain query port is shared with the demotion write drains.
module mtc_migrate_free
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter  int unsigned Jobs       = mtc_pkg::Jobs,
    parameter  int unsigned QueueDepth = FreeQueueDepth,
    parameter  int unsigned Reserve    = 2 * Jobs,
    localparam int unsigned JobW       = $clog2(Jobs)
) (
    input logic clk_i,
    input logic rst_ni,

    input  alloc_free_t [Jobs-1:0] job_free_i,
    output logic        [Jobs-1:0] job_free_gnt_o,
    input  alloc_free_t            meta_free_i,
    output logic                   meta_free_ready_o,
    output alloc_free_t            alloc_free_o,
    input  logic                   alloc_free_ready_i,

    input  logic [Jobs-1:0]            page_drain_req_i,
    input  logic [Jobs-1:0][PageW-1:0] page_drain_page_i,
    output logic [Jobs-1:0]            page_drain_gnt_o,
    output logic [Jobs-1:0]            page_drain_answer_o,
    output logic                       page_drain_busy_o,

    output drain_query_t drain_query_o,
    input  logic         drain_busy_i,

    output logic idle_o
);
  `include "mtc_assert.svh"

  localparam int unsigned FreeEntryW = ClassW + SectorW;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef enum logic [2:0] {
    FrIdle,
    FrQuery,
    FrWait,
    FrRequeue,
    FrFree
  } free_state_e;

  free_state_e                         state_q;
  logic        [ ClassW-1:0]           class_q;
  logic        [SectorW-1:0]           location_q;
  logic                                ready_q;
  logic                                job_turn_q;
  logic        [   JobW-1:0]           job_pointer_q;
  logic        [        1:0]           answer_valid_q;
  logic        [        1:0]           answer_free_q;
  logic        [        1:0][JobW-1:0] answer_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Queue
  logic                  queue_empty;
  logic [    CountW-1:0] queue_count;
  logic                  queue_push;
  logic [FreeEntryW-1:0] queue_in;
  logic                  queue_pop;
  logic [FreeEntryW-1:0] queue_out;
  logic                  room;
  logic                  requeue;
  logic                  job_found;
  logic [      JobW-1:0] job_pick;

  mtc_fifo #(
      .Width(FreeEntryW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (queue_push),
      .data_i (queue_in),
      .full_o (),
      .pop_i  (queue_pop),
      .data_o (queue_out),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // One slot stays free for the entry in process, so a requeue never waits
  assign room    = ready_q && (queue_count < CountW'(QueueDepth - 1));
  assign requeue = (state_q == FrRequeue);

  always_comb begin
    job_found = 1'b0;
    job_pick  = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (job_free_i[j].valid) begin
        job_found = 1'b1;
        job_pick  = JobW'(j);
      end
    end
  end

  // Release commands keep clear of the share reserved for jobs
  assign meta_free_ready_o = room && !requeue && !job_found &&
                             (queue_count < CountW'(QueueDepth - 1 - Reserve));

  always_comb begin
    job_free_gnt_o = '0;
    if (room && !requeue && job_found) job_free_gnt_o[job_pick] = 1'b1;
  end

  always_comb begin
    queue_push = 1'b0;
    queue_in   = {class_q, location_q};
    if (requeue) begin
      queue_push = 1'b1;
    end else if (room && job_found) begin
      queue_push = 1'b1;
      queue_in   = {job_free_i[job_pick].size_class, job_free_i[job_pick].location};
    end else if (meta_free_i.valid && meta_free_ready_o) begin
      queue_push = 1'b1;
      queue_in   = {meta_free_i.size_class, meta_free_i.location};
    end
  end

  assign queue_pop = (state_q == FrIdle) && !queue_empty;
  assign idle_o    = (state_q == FrIdle) && queue_empty;

  // Drain query port
  logic            own_query;
  logic [Jobs-1:0] job_query;
  logic            job_query_found;
  logic [JobW-1:0] job_query_pick;
  logic            grant_own;
  logic            grant_job;

  always_comb begin
    job_query       = page_drain_req_i;
    job_query_found = 1'b0;
    job_query_pick  = '0;
    for (int offset = Jobs - 1; offset >= 0; offset--) begin
      logic [JobW-1:0] index;
      index = job_pointer_q + JobW'(offset);
      if (job_query[index]) begin
        job_query_found = 1'b1;
        job_query_pick  = index;
      end
    end
  end

  assign own_query = (state_q == FrQuery);
  assign grant_own = own_query && (!job_query_found || !job_turn_q);
  assign grant_job = job_query_found && !grant_own;

  always_comb begin
    drain_query_o = '0;
    if (grant_own) begin
      drain_query_o.valid = 1'b1;
      drain_query_o.kind  = DrainXlatToFrame;
      drain_query_o.frame = location_q[FrameW-1:0];
    end else if (grant_job) begin
      drain_query_o.valid = 1'b1;
      drain_query_o.kind  = DrainWritesToPage;
      drain_query_o.page  = page_drain_page_i[job_query_pick];
    end
  end

  always_comb begin
    page_drain_gnt_o = '0;
    if (grant_job) page_drain_gnt_o[job_query_pick] = 1'b1;
  end

  always_comb begin
    page_drain_answer_o = '0;
    if (answer_valid_q[1] && !answer_free_q[1]) page_drain_answer_o[answer_job_q[1]] = 1'b1;
  end

  assign page_drain_busy_o = drain_busy_i;

  // Entry in process
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FrIdle;
      class_q        <= '0;
      location_q     <= '0;
      job_turn_q     <= 1'b0;
      job_pointer_q  <= '0;
      answer_valid_q <= '0;
      answer_free_q  <= '0;
      answer_job_q   <= '0;
    end else begin
      answer_valid_q <= {answer_valid_q[0], drain_query_o.valid};
      answer_free_q  <= {answer_free_q[0], grant_own};
      answer_job_q   <= {answer_job_q[0], job_query_pick};
      if (grant_own) job_turn_q <= 1'b1;
      if (grant_job) begin
        job_turn_q    <= 1'b0;
        job_pointer_q <= job_query_pick + 1'b1;
      end

      unique case (state_q)
        FrIdle: begin
          if (queue_pop) begin
            {class_q, location_q} <= queue_out;
            state_q               <= (queue_out[FreeEntryW-1-:ClassW] == '0) ? FrQuery : FrFree;
          end
        end
        FrQuery: begin
          if (grant_own) state_q <= FrWait;
        end
        FrWait: begin
          if (answer_valid_q[1] && answer_free_q[1]) state_q <= drain_busy_i ? FrRequeue : FrFree;
        end
        FrRequeue: state_q <= FrIdle;
        FrFree: begin
          if (alloc_free_ready_i) state_q <= FrIdle;
        end
        default:   state_q <= FrIdle;
      endcase
    end
  end

  always_comb begin
    alloc_free_o            = '0;
    alloc_free_o.valid      = (state_q == FrFree);
    alloc_free_o.size_class = class_q;
    alloc_free_o.location   = location_q;
  end

  `MTC_ASSERT(QueueNeverOverflows, queue_push |-> queue_count < CountW'(QueueDepth), clk_i, rst_ni)
  `MTC_ASSERT_STABLE(AllocFreeStable, alloc_free_o.valid, alloc_free_ready_i, alloc_free_o, clk_i,
                     rst_ni)
  `MTC_ASSERT(AnswerForOwnQuery, (state_q == FrWait) |-> answer_valid_q != '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // One watched frame or slot at a time: the copies on the path always equal
  // the number taken in minus the number handed on. The next entry taken is
  // watched once the last copy has left.
  localparam int unsigned WatchCountW = 3;
  localparam int unsigned QueuePtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;

  logic                   watch_take;
  logic                   watch_leave;
  logic                   watch_q;
  logic [ FreeEntryW-1:0] watch_entry_q;
  logic [WatchCountW-1:0] watch_held_q;
  logic [WatchCountW-1:0] watch_copies;

  assign watch_take = queue_push && !requeue && watch_q && queue_in == watch_entry_q;
  assign watch_leave = alloc_free_o.valid && alloc_free_ready_i && watch_q
                     && {class_q, location_q} == watch_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q       <= 1'b0;
      watch_entry_q <= '0;
      watch_held_q  <= '0;
    end else if (!watch_q || watch_held_q == '0) begin
      watch_q       <= queue_push && !requeue;
      watch_entry_q <= queue_in;
      watch_held_q  <= WatchCountW'(queue_push && !requeue);
    end else begin
      watch_held_q <= watch_held_q + WatchCountW'(watch_take) - WatchCountW'(watch_leave);
    end
  end

  always_comb begin
    watch_copies = '0;
    for (int position = 0; position < QueueDepth; position++) begin
      logic [QueuePtrW:0] index;
      index = (QueuePtrW + 1)'(u_queue.read_ptr_q) + (QueuePtrW + 1)'(position);
      if (index >= (QueuePtrW + 1)'(QueueDepth)) index = index - (QueuePtrW + 1)'(QueueDepth);
      if (position < 32'(queue_count) && u_queue.storage_q[index[QueuePtrW-1:0]] == watch_entry_q) begin
        watch_copies = watch_copies + 1'b1;
      end
    end
    if (state_q != FrIdle && {class_q, location_q} == watch_entry_q) begin
      watch_copies = watch_copies + 1'b1;
    end
  end

  `MTC_ASSERT(FreeNothingLost, watch_q |-> watch_copies == watch_held_q, clk_i, rst_ni)
  `MTC_ASSERT(FreeLeavesOnce, watch_leave |-> watch_held_q != '0, clk_i, rst_ni)
`endif
endmodule
