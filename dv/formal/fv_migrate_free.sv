// Formal harness of the delayed free path, with one watched frame or slot
module fv_migrate_free
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned Reserve    = 1
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input alloc_free_t [Jobs-1:0]     job_free_i,
  input alloc_free_t                meta_free_i,
  input logic                       alloc_free_ready_i,
  input logic [Jobs-1:0]            page_drain_req_i,
  input logic [Jobs-1:0][PageW-1:0] page_drain_page_i,
  input logic                       drain_busy_i,
  input logic [ClassW-1:0]          watch_class_i,
  input logic [SectorW-1:0]         watch_location_i
);
  localparam int unsigned EntryW = ClassW + SectorW;
  localparam int unsigned HeldW = 3;

  logic [Jobs-1:0] job_free_gnt;
  logic            meta_free_ready;
  alloc_free_t     alloc_free;
  logic [Jobs-1:0] page_drain_gnt;
  logic [Jobs-1:0] page_drain_answer;
  logic            page_drain_busy;
  drain_query_t    drain_query;

  mtc_migrate_free #(
    .QueueDepth(QueueDepth),
    .Reserve   (Reserve)
  ) u_free (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_free_i         (job_free_i),
    .job_free_gnt_o     (job_free_gnt),
    .meta_free_i        (meta_free_i),
    .meta_free_ready_o  (meta_free_ready),
    .alloc_free_o       (alloc_free),
    .alloc_free_ready_i (alloc_free_ready_i),
    .page_drain_req_i   (page_drain_req_i),
    .page_drain_page_i  (page_drain_page_i),
    .page_drain_gnt_o   (page_drain_gnt),
    .page_drain_answer_o(page_drain_answer),
    .page_drain_busy_o  (page_drain_busy),
    .drain_query_o      (drain_query),
    .drain_busy_i       (drain_busy_i),
    .idle_o             ()
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // The watched entry is one fixed value
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (watch_class_i == $past(watch_class_i));
      assume (watch_location_i == $past(watch_location_i));
    end
  end

  // Jobs and the release port hold a free until it is taken
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      for (int job = 0; job < Jobs; job++) begin
        if ($past(job_free_i[job].valid && !job_free_gnt[job])) begin
          assume (job_free_i[job] == $past(job_free_i[job]));
        end
      end
      if ($past(meta_free_i.valid && !meta_free_ready)) assume (meta_free_i == $past(meta_free_i));
    end
  end

  // Watched entries in and out
  logic [EntryW-1:0] watched;
  logic              watched_in;
  logic              watched_out;
  logic [HeldW-1:0]  held_q;

  assign watched = {watch_class_i, watch_location_i};

  always_comb begin
    watched_in = 1'b0;
    for (int job = 0; job < Jobs; job++) begin
      if (job_free_gnt[job] && {job_free_i[job].size_class, job_free_i[job].location} == watched) begin
        watched_in = 1'b1;
      end
    end
    if (meta_free_i.valid && meta_free_ready &&
        {meta_free_i.size_class, meta_free_i.location} == watched) begin
      watched_in = 1'b1;
    end
  end

  assign watched_out = alloc_free.valid && alloc_free_ready_i &&
                       {alloc_free.size_class, alloc_free.location} == watched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= held_q + HeldW'(watched_in) - HeldW'(watched_out);
  end

  // Copies of the watched entry in the queue and in process
  localparam int unsigned PtrW = $clog2(QueueDepth);

  logic [HeldW-1:0] copies;

  always_comb begin
    copies = '0;
    for (int position = 0; position < QueueDepth; position++) begin
      logic [PtrW:0] index;
      index = (PtrW + 1)'(u_free.u_queue.read_ptr_q) + (PtrW + 1)'(position);
      if (index >= (PtrW + 1)'(QueueDepth)) index = index - (PtrW + 1)'(QueueDepth);
      if ((PtrW + 1)'(position) < (PtrW + 1)'(u_free.u_queue.count_q) &&
          u_free.u_queue.storage_q[index[PtrW-1:0]] == watched) begin
        copies = copies + 1'b1;
      end
    end
    // The idle state is encoded as zero
    if (u_free.state_q != '0 && {u_free.class_q, u_free.location_q} == watched) begin
      copies = copies + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (copies == held_q);
      assert (!(watched_out && held_q == '0));
    end
  end

  // Helper invariants for the induction: queue pointers agree with the count,
  // and exactly one answer of the entry's own query is due while it waits
  logic [PtrW-1:0] pointer_gap;

  assign pointer_gap = u_free.u_queue.write_ptr_q - u_free.u_queue.read_ptr_q;

  always_comb begin
    if (rst_ni) begin
      assert (u_free.u_queue.count_q <= QueueDepth);
      assert (pointer_gap == u_free.u_queue.count_q[PtrW-1:0]);
      assert (u_free.state_q <= 3'd4);
      assert ((u_free.state_q == 3'd2) == (u_free.answer_free_q != '0));
      assert (u_free.answer_free_q != 2'b11);
      assert ((u_free.answer_free_q & ~u_free.answer_valid_q) == '0);
    end
  end
endmodule
