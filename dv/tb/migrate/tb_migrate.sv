// Unit bench of the migration engine against behavioural models of its neighbours
module tb_migrate;
  import mtc_pkg::*;

  localparam int Pages = 32;
  localparam int Frames = 24;
  localparam int PoolFrames = 21;
  localparam logic [NearAddrW-1:0] FrameBase = 37'h10_0000_0000;
  localparam logic [31:0] CrcKey = 32'h5A5A_5A5A;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input string what, input logic condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  function automatic logic [511:0] pattern(input logic [31:0] seed, input int line);
    return {16{seed ^ (32'(line) * 32'h0101_0101)}};
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  mtc_cfg_t                        cfg;
  job_start_t                      job_start;
  logic          [       Jobs-1:0] job_slot_free;
  meta_req_t                       meta_req;
  logic                            meta_req_ready;
  meta_rsp_t                       meta_rsp;
  meta_wake_t                      meta_wake;
  alloc_free_t                     meta_free;
  logic                            meta_free_ready;
  alloc_req_t                      alloc_req;
  logic                            alloc_req_ready;
  alloc_rsp_t                      alloc_rsp;
  alloc_free_t                     alloc_free;
  logic                            alloc_free_ready;
  logic                            slot_freed;
  logic [              ClassW-1:0] slot_freed_class;
  logic          [FrameCountW-1:0] free_frames;
  drain_query_t                    drain_query;
  logic                            drain_busy;
  fwd_line_t                       fwd;
  stream_setup_t                   decomp_setup;
  stream_beat_t                    decomp_beat;
  decode_start_t                   decomp_start;
  logic                            decomp_start_ready;
  logic                            decomp_withdraw;
  logic                            decomp_abort;
  decode_line_t                    decomp_line;
  logic                            decomp_line_ready;
  fwd_line_t                       decomp_fwd;
  logic                            decomp_fwd_ready;
  decode_done_t                    decomp_done;
  comp_line_t                      comp_line;
  logic                            comp_line_ready;
  logic                            comp_flush;
  comp_result_t                    comp_result;
  logic                            comp_release;
  comp_beat_t                      comp_beat;
  logic                            comp_beat_ready;
  near_req_t                       near_req;
  near_rsp_t                       near_rsp;
  far_req_t                        far_req;
  far_rsp_t                        far_rsp;
  err_report_t                     err;
  mig_events_t                     events;

  mtc_migrate u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .job_start_i         (job_start),
      .job_slot_free_o     (job_slot_free),
      .meta_req_o          (meta_req),
      .meta_req_ready_i    (meta_req_ready),
      .meta_rsp_i          (meta_rsp),
      .meta_wake_i         (meta_wake),
      .meta_free_i         (meta_free),
      .meta_free_ready_o   (meta_free_ready),
      .alloc_req_o         (alloc_req),
      .alloc_req_ready_i   (alloc_req_ready),
      .alloc_rsp_i         (alloc_rsp),
      .slot_freed_i        (slot_freed),
      .slot_freed_class_i  (slot_freed_class),
      .alloc_free_o        (alloc_free),
      .alloc_free_ready_i  (alloc_free_ready),
      .free_frames_i       (free_frames),
      .frame_wait_i        (1'b0),
      .drain_query_o       (drain_query),
      .drain_busy_i        (drain_busy),
      .fwd_o               (fwd),
      .decomp_setup_o      (decomp_setup),
      .decomp_beat_o       (decomp_beat),
      .decomp_start_o      (decomp_start),
      .decomp_start_ready_i(decomp_start_ready),
      .decomp_withdraw_o   (decomp_withdraw),
      .decomp_abort_o      (decomp_abort),
      .decomp_line_i       (decomp_line),
      .decomp_line_ready_o (decomp_line_ready),
      .decomp_fwd_i        (decomp_fwd),
      .decomp_fwd_ready_o  (decomp_fwd_ready),
      .decomp_done_i       (decomp_done),
      .comp_line_o         (comp_line),
      .comp_line_ready_i   (comp_line_ready),
      .comp_flush_o        (comp_flush),
      .comp_result_i       (comp_result),
      .comp_release_o      (comp_release),
      .comp_beat_i         (comp_beat),
      .comp_beat_ready_o   (comp_beat_ready),
      .near_req_o          (near_req),
      .near_rsp_i          (near_rsp),
      .far_req_o           (far_req),
      .far_rsp_i           (far_rsp),
      .err_o               (err),
      .events_o            (events),
      .idle_o              ()
  );

  int wake_pages[$];
  int wake_due[$];

  // Sweep progress past missed peeks
  logic missed_pages[int];
  int peeks_past_miss = 0;
  int peeks_after_fill = 0;

  // A page missed by the hand is peeked again soon after its fill, well
  // before the hand comes back to it, as long as the sweep keeps running. A
  // page that misses again on that second peek waits for the hand.
  localparam int RevisitLimit = 64;

  int   filled_at[int];
  logic first_miss[int];
  int   revisit_worst = 0;

  // Unlocks are woken like the metadata unit does, two cycles after the request
  int unlock_pages[$];
  int unlock_due  [$];

  always @(posedge clk) begin
    meta_wake <= '0;
    if (unlock_pages.size() != 0 && unlock_due[0] <= cycle) begin
      meta_wake.unlock_valid <= 1'b1;
      meta_wake.unlock_page  <= PageW'(unlock_pages.pop_front());
      void'(unlock_due.pop_front());
    end
    if (!cfg.migrate_enable) begin
      filled_at.delete();
      first_miss.delete();
    end
    if (wake_pages.size() != 0 && wake_due[0] <= cycle) begin
      int page;
      page = wake_pages.pop_front();
      meta_wake.fill_valid <= 1'b1;
      meta_wake.fill_page  <= PageW'(page);
      void'(wake_due.pop_front());
      if (cfg.migrate_enable && first_miss.exists(page)) filled_at[page] = cycle;
      first_miss.delete(page);
    end
  end

  logic        meta_free_valid = 1'b0;
  alloc_free_t meta_free_entry;

  assign meta_free = meta_free_valid ? meta_free_entry : '0;

  // ---------------------------------------------------------------------------
  // Metadata unit model: page table, lock table, answers two cycles later
  // ---------------------------------------------------------------------------
  meta_fields_t            pages                   [Pages];
  meta_fields_t            peeked                  [Pages];
  logic         [Jobs-1:0] lock_used;
  logic         [Jobs-1:0] lock_background;
  int                      lock_page               [ Jobs];
  logic         [Jobs-1:0] abort_flag;
  int                      unlocks                 [Pages];
  int                      setrefs                 [Pages];
  int                      commits                 [Pages];
  meta_rsp_t               meta_queue              [    $];
  int                      meta_due                [    $];
  job_start_t              demand_queue            [    $];
  job_start_t              sweep_start;
  int                      meta_ready_percent = 80;

  function automatic int free_lock();
    for (int j = 0; j < Jobs; j++) if (!lock_used[j] && job_slot_free[j]) return j;
    return -1;
  endfunction

  always @(posedge clk) begin
    meta_rsp <= '0;
    job_start <= '0;
    meta_req_ready <= ($urandom_range(99) < meta_ready_percent);

    if (rst_n && meta_req.valid && meta_req_ready) begin
      meta_rsp_t answer;
      answer        = '0;
      answer.valid  = 1'b1;
      answer.tag    = meta_req.tag;
      answer.op     = meta_req.op;
      answer.status = MetaStatOk;
      answer.fields = pages[meta_req.page];
      unique case (meta_req.op)
        MetaSweepPeek: begin
          logic was_missed;
          was_missed = missed_pages.exists(int'(meta_req.page));
          peeked[meta_req.page] = pages[meta_req.page];
          if (wake_pages.size() != 0 && !(int'(meta_req.page) inside {wake_pages})) begin
            peeks_past_miss++;
          end
          if (missed_pages.exists(int'(meta_req.page))) begin
            missed_pages.delete(int'(meta_req.page));
            if (!(int'(meta_req.page) inside {wake_pages})) peeks_after_fill++;
          end
          if (filled_at.exists(int'(meta_req.page))) begin
            int delay;
            delay = cycle - filled_at[int'(meta_req.page)];
            if (delay > revisit_worst) revisit_worst = delay;
            check($sformatf("missed page %0d peeked again %0d cycles after its fill", meta_req.page,
                            delay), delay <= RevisitLimit);
            filled_at.delete(int'(meta_req.page));
          end
          // some peeks miss, and the fill wakes the sweep a little later
          if ($urandom_range(99) < 30) begin
            answer.status = MetaStatRetry;
            answer.reason = RetryMiss;
            wake_pages.push_back(int'(meta_req.page));
            missed_pages[int'(meta_req.page)] = 1'b1;
            if (!was_missed) first_miss[int'(meta_req.page)] = 1'b1;
            wake_due.push_back(cycle + 20 + $urandom_range(20));
          end else if (pages[meta_req.page].state == PageNear) begin
            pages[meta_req.page].referenced = 1'b0;
          end
        end
        MetaLockSweep: begin
          int slot;
          int background;
          check("sweep locks a page it peeked",
                meta_req.expect_state == peeked[meta_req.page].state);
          if (meta_req.expect_state == PageNear) begin
            check("sweep demotes only unreferenced compressible pages",
                  !peeked[meta_req.page].referenced && !peeked[meta_req.page].incompressible &&
                  meta_req.job_kind == JobDemote);
          end else begin
            check("sweep promotes only referenced far pages",
                  peeked[meta_req.page].referenced && meta_req.job_kind == JobPromoteBg);
          end
          background = 0;
          for (int j = 0; j < Jobs; j++) background += int'(lock_used[j] && lock_background[j]);
          slot = free_lock();
          if (pages[meta_req.page].state != meta_req.expect_state || slot < 0 ||
              background >= MaxBackgroundJobs || sweep_start.valid) begin
            answer.status = MetaStatFailed;
          end else begin
            for (int j = 0; j < Jobs; j++) begin
              if (lock_used[j] && lock_page[j] == int'(meta_req.page))
                answer.status = MetaStatFailed;
            end
          end
          if (answer.status == MetaStatOk) begin
            answer.job            = JobW'(slot);
            lock_used[slot]       = 1'b1;
            lock_background[slot] = 1'b1;
            lock_page[slot]       = int'(meta_req.page);
            abort_flag[slot]      = 1'b0;
            sweep_start           = '0;
            sweep_start.valid     = 1'b1;
            sweep_start.job       = JobW'(slot);
            sweep_start.kind      = meta_req.job_kind;
            sweep_start.page      = meta_req.page;
            sweep_start.fields    = pages[meta_req.page];
          end
        end
        MetaCommit: begin
          check("commit holds the lock",
                lock_used[meta_req.commit.job] &&
                lock_page[meta_req.commit.job] == int'(meta_req.page));
          if (meta_req.commit.fields.state == PageNear) begin
            check("commit after every frame write has its B",
                  frame_writes_open[meta_req.commit.fields.frame] == 0);
          end
          if (meta_req.commit.commit_if_clean && abort_flag[meta_req.commit.job]) begin
            answer.status = MetaStatAborted;
          end else begin
            pages[meta_req.page] = meta_req.commit.fields;
            commits[meta_req.page]++;
          end
        end
        MetaUnlock: begin
          check("unlock holds the lock",
                lock_used[meta_req.commit.job] &&
                lock_page[meta_req.commit.job] == int'(meta_req.page));
          lock_used[meta_req.commit.job] = 1'b0;
          unlocks[meta_req.page]++;
          unlock_pages.push_back(int'(meta_req.page));
          unlock_due.push_back(cycle + 2);
        end
        MetaSetRef: begin
          pages[meta_req.page].referenced = 1'b1;
          setrefs[meta_req.page]++;
        end
        default: check("engine sends only its own ops", 1'b0);
      endcase
      meta_queue.push_back(answer);
      meta_due.push_back(cycle + 2);
    end

    if (meta_queue.size() != 0 && meta_due[0] <= cycle) begin
      meta_rsp <= meta_queue.pop_front();
      void'(meta_due.pop_front());
    end

    // job starts: a sweep lock first, then demand jobs on a free entry
    if (sweep_start.valid) begin
      job_start <= sweep_start;
      sweep_start = '0;
    end else if (demand_queue.size() != 0) begin
      int slot;
      slot = free_lock();
      if (slot >= 0) begin
        job_start_t start;
        start = demand_queue.pop_front();
        start.valid = 1'b1;
        start.job = JobW'(slot);
        start.fields = pages[start.page];
        lock_used[slot] = 1'b1;
        lock_background[slot] = (start.kind inside {JobDemote, JobPromoteBg});
        lock_page[slot] = int'(start.page);
        job_start <= start;
      end
    end
  end

  task automatic demand(input job_kind_e kind, input int page, input int tag, input int first,
                        input int last);
    job_start_t start;
    start = '0;
    start.kind = kind;
    start.page = PageW'(page);
    start.fwd_tag = ReadTagW'(tag);
    start.fwd_first = LineW'(first);
    start.fwd_last = LineW'(last);
    demand_queue.push_back(start);
  endtask

  // The sweep takes a job's reservation before it locks the page, so the
  // background jobs of the directed tests are started behind a reservation
  // taken the same way. These tests run with the sweep stopped.
  task automatic reserve_background(input int limit, output logic taken);
    int start;
    check("directed background job with the sweep stopped", !cfg.migrate_enable);
    start = cycle;
    taken = 1'b0;
    @(negedge clk);
    while (!u_dut.reserve_ok && cycle - start < limit) @(negedge clk);
    if (u_dut.reserve_ok) begin
      force u_dut.reserve = 1'b1;
      @(negedge clk);
      release u_dut.reserve;
      taken = 1'b1;
    end
  endtask

  task automatic start_background(input job_kind_e kind, input int page);
    job_start_t start;
    start = '0;
    start.kind = kind;
    start.page = PageW'(page);
    demand_queue.push_back(start);
  endtask

  task automatic background(input job_kind_e kind, input int page);
    logic taken;
    reserve_background(20000, taken);
    check($sformatf("reservation for a background job on page %0d", page), taken);
    start_background(kind, page);
  endtask

  task automatic wait_unlocks(input int page, input int count, input int limit = 20000);
    int start;
    start = cycle;
    while (unlocks[page] < count && cycle - start < limit) @(posedge clk);
    check($sformatf("page %0d unlocked within %0d cycles", page, limit), unlocks[page] >= count);
  endtask

  // ---------------------------------------------------------------------------
  // Allocator model
  // ---------------------------------------------------------------------------
  int         frame_pool              [         $];
  int         slot_next               [NumClasses];
  logic       frame_free_map          [    Frames];
  alloc_rsp_t alloc_queue             [         $];
  int         alloc_due               [         $];
  int         frees_of_class          [NumClasses];
  logic       slots_empty = 1'b0;
  int         alloc_delay = 0;
  logic       alloc_hold = 1'b0;
  int         alloc_answer_cycle = -1;

  assign free_frames = FrameCountW'(frame_pool.size());

  always @(posedge clk) begin
    alloc_rsp        <= '0;
    alloc_req_ready  <= ($urandom_range(99) < 70);
    alloc_free_ready <= ($urandom_range(99) < 70);
    slot_freed       <= rst_n && alloc_free.valid && alloc_free_ready && alloc_free.size_class != 0;
    slot_freed_class <= alloc_free.size_class;
    if (rst_n && alloc_req.valid && alloc_req_ready) begin
      alloc_rsp_t answer;
      answer = '0;
      answer.valid = 1'b1;
      answer.size_class = alloc_req.size_class;
      if (alloc_req.size_class == 0) begin
        if (frame_pool.size() != 0) begin
          int frame;
          frame = frame_pool.pop_front();
          frame_free_map[frame] = 1'b0;
          answer.ok = 1'b1;
          answer.index = SectorW'(frame);
          answer.sector = SectorW'(frame);
        end
      end else if (!slots_empty) begin
        answer.ok = 1'b1;
        answer.sector = SectorW'(alloc_req.size_class * 1000 + slot_next[alloc_req.size_class]);
        answer.index = SectorW'(slot_next[alloc_req.size_class]);
        slot_next[alloc_req.size_class] += int'(alloc_req.size_class);
      end
      alloc_queue.push_back(answer);
      alloc_due.push_back(cycle + 1 + $urandom_range(2) + alloc_delay);
    end
    if (alloc_queue.size() != 0 && alloc_due[0] <= cycle && !alloc_hold) begin
      alloc_answer_cycle = cycle;
      alloc_rsp <= alloc_queue.pop_front();
      void'(alloc_due.pop_front());
    end
    if (rst_n && alloc_free.valid && alloc_free_ready) begin
      frees_of_class[alloc_free.size_class]++;
      if (alloc_free.size_class == 0) begin
        check("frame freed once", !frame_free_map[alloc_free.location]);
        check("frame freed with no translation left", int'(alloc_free.location) != xlat_frame);
        check("frame freed after its writes", frame_writes_open[alloc_free.location] == 0);
        frame_free_map[alloc_free.location] = 1'b1;
        frame_pool.push_back(int'(alloc_free.location));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker drain answers, two cycles after the query
  // ---------------------------------------------------------------------------
  logic [1:0] drain_pipe;
  int         drain_busy_percent = 20;
  int         xlat_frame = -1;
  int         write_page = -1;

  always @(posedge clk) begin
    drain_pipe <= {
      drain_pipe[0],
      drain_query.valid && (($urandom_range(
          99
      ) < drain_busy_percent) ||
          (drain_query.kind == DrainXlatToFrame && int'(drain_query.frame) == xlat_frame) ||
          (drain_query.kind == DrainWritesToPage && int'(drain_query.page) == write_page))
    };
  end

  assign drain_busy = drain_pipe[1];

  // ---------------------------------------------------------------------------
  // Near and far memory models: random ready, in-order answers with latency
  // ---------------------------------------------------------------------------
  logic [511:0] near_mem[longint];
  logic [255:0] far_mem [longint];
  longint near_error_lo = -1, near_error_hi = -1;
  longint   far_error_addr = -1;
  logic     far_write_fail = 1'b0;
  near_ax_t near_aw_queue         [     $];
  int       near_w_beat;
  near_r_t  near_r_queue          [     $];
  int       near_r_due            [     $];
  near_b_t  near_b_queue          [     $];
  int       near_b_due            [     $];
  far_ax_t  far_aw_queue          [     $];
  int       far_w_beat;
  logic     far_w_error;
  far_r_t   far_r_queue           [     $];
  int       far_r_due             [     $];
  far_b_t   far_b_queue           [     $];
  int       far_b_due             [     $];
  int       near_writes;
  int       near_b_frame          [     $];
  int       frame_writes_open     [Frames];

  function automatic int frame_of(input longint addr);
    return int'((addr - longint'(FrameBase)) / 4096);
  endfunction

  function automatic logic near_bad(input longint addr);
    return addr >= near_error_lo && addr < near_error_hi;
  endfunction

  always @(posedge clk) begin
    near_rsp.ar_ready <= ($urandom_range(99) < 70);
    near_rsp.aw_ready <= ($urandom_range(99) < 70);
    near_rsp.r_valid  <= 1'b0;
    near_rsp.b_valid  <= 1'b0;
    if (rst_n) begin
      if (near_req.ar_valid && near_rsp.ar_ready) begin
        for (int beat = 0; beat <= int'(near_req.ar.len); beat++) begin
          near_r_t r;
          longint  addr;
          addr   = longint'(near_req.ar.addr) + 64 * beat;
          r.id   = near_req.ar.id;
          r.data = near_mem.exists(addr) ? near_mem[addr] : '0;
          r.resp = near_bad(addr) ? RespSlverr : RespOkay;
          r.last = (beat == int'(near_req.ar.len));
          near_r_queue.push_back(r);
          near_r_due.push_back(cycle + 10 + $urandom_range(10));
        end
      end
      if (near_req.aw_valid && near_rsp.aw_ready) begin
        near_aw_queue.push_back(near_req.aw);
        frame_writes_open[frame_of(longint'(near_req.aw.addr))]++;
      end
      if (near_req.w_valid && near_rsp.w_ready) begin
        longint addr;
        check("near W follows an AW", near_aw_queue.size() != 0);
        addr = longint'(near_aw_queue[0].addr) + 64 * near_w_beat;
        if (near_req.w.strb != '0) near_mem[addr] = near_req.w.data;
        near_writes++;
        if (near_bad(addr)) near_w_beat = near_w_beat | 32'h4000_0000;
        if (near_req.w.last) begin
          near_b_t b;
          b.id   = near_aw_queue[0].id;
          b.resp = (near_w_beat & 32'h4000_0000) != 0 ? RespSlverr : RespOkay;
          near_b_queue.push_back(b);
          near_b_frame.push_back(frame_of(longint'(near_aw_queue[0].addr)));
          near_b_due.push_back(cycle + 8 + $urandom_range(12));
          void'(near_aw_queue.pop_front());
          near_w_beat = 0;
        end else begin
          near_w_beat++;
        end
      end
      if (near_r_queue.size() != 0 && near_r_due[0] <= cycle) begin
        check("near R ready", near_req.r_ready);
        near_rsp.r_valid <= 1'b1;
        near_rsp.r <= near_r_queue.pop_front();
        void'(near_r_due.pop_front());
      end
      if (near_b_queue.size() != 0 && near_b_due[0] <= cycle) begin
        check("near B ready", near_req.b_ready);
        near_rsp.b_valid <= 1'b1;
        near_rsp.b <= near_b_queue.pop_front();
        frame_writes_open[near_b_frame.pop_front()]--;
        void'(near_b_due.pop_front());
      end
    end
    // W is taken only behind an accepted AW, as the arbiter does
    near_rsp.w_ready <= (near_aw_queue.size() != 0) && ($urandom_range(99) < 70);
  end

  int far_ar_cycle = -1;

  always @(posedge clk) begin
    far_rsp.ar_ready <= ($urandom_range(99) < 70);
    far_rsp.aw_ready <= ($urandom_range(99) < 70);
    far_rsp.r_valid  <= 1'b0;
    far_rsp.b_valid  <= 1'b0;
    if (rst_n) begin
      if (far_req.ar_valid && far_rsp.ar_ready) begin
        if (far_ar_cycle < 0) far_ar_cycle = cycle;
        check("far AR inside 4 KiB",
              (longint'(far_req.ar.addr) % 4096) + 32 * (longint'(far_req.ar.len) + 1) <= 4096);
        for (int beat = 0; beat <= int'(far_req.ar.len); beat++) begin
          far_r_t r;
          longint addr;
          addr   = longint'(far_req.ar.addr) + 32 * beat;
          r.id   = far_req.ar.id;
          r.data = far_mem.exists(addr) ? far_mem[addr] : '0;
          r.resp = (addr == far_error_addr) ? RespSlverr : RespOkay;
          r.last = (beat == int'(far_req.ar.len));
          far_r_queue.push_back(r);
          far_r_due.push_back(cycle + 20 + $urandom_range(10));
        end
      end
      if (far_req.aw_valid && far_rsp.aw_ready) begin
        check("far AW inside 4 KiB",
              (longint'(far_req.aw.addr) % 4096) + 32 * (longint'(far_req.aw.len) + 1) <= 4096);
        far_aw_queue.push_back(far_req.aw);
      end
      if (far_req.w_valid && far_rsp.w_ready) begin
        longint addr;
        check("far W follows an AW", far_aw_queue.size() != 0);
        addr = longint'(far_aw_queue[0].addr) + 32 * far_w_beat;
        if (far_req.w.strb != '0) far_mem[addr] = far_req.w.data;
        if (addr == far_error_addr || far_write_fail) far_w_error = 1'b1;
        check("far W last on the burst end",
              far_req.w.last == (far_w_beat == int'(far_aw_queue[0].len)));
        if (far_req.w.last) begin
          far_b_t b;
          b.id   = far_aw_queue[0].id;
          b.resp = far_w_error ? RespSlverr : RespOkay;
          far_b_queue.push_back(b);
          far_b_due.push_back(cycle + 8 + $urandom_range(12));
          void'(far_aw_queue.pop_front());
          far_w_beat  = 0;
          far_w_error = 1'b0;
        end else begin
          far_w_beat++;
        end
      end
      if (far_r_queue.size() != 0 && far_r_due[0] <= cycle) begin
        check("far R ready", far_req.r_ready);
        far_rsp.r_valid <= 1'b1;
        far_rsp.r <= far_r_queue.pop_front();
        void'(far_r_due.pop_front());
      end
      if (far_b_queue.size() != 0 && far_b_due[0] <= cycle) begin
        far_rsp.b_valid <= 1'b1;
        far_rsp.b <= far_b_queue.pop_front();
        void'(far_b_due.pop_front());
      end
    end
    far_rsp.w_ready <= (far_aw_queue.size() != 0) && ($urandom_range(99) < 70);
  end

  // ---------------------------------------------------------------------------
  // Background traffic at the ports. A burst counts in the cycle its valid is
  // first asserted, and ID bit 2 must mark exactly the jobs the lock model
  // started as background jobs.
  // ---------------------------------------------------------------------------
  localparam int CapWindow = 1024;

  logic       near_ar_seen, near_aw_seen, far_ar_seen, far_aw_seen;
  int         cap_bytes    [CapWindow];
  int         cap_sum = 0;
  int         cap_worst = 0;
  longint     cap_total = 0;
  logic       cap_watch = 1'b0;

  task automatic cap_restart();
    foreach (cap_bytes[index]) cap_bytes[index] = 0;
    cap_sum   = 0;
    cap_worst = 0;
    cap_total = 0;
  endtask

  always @(posedge clk) begin
    int bytes;
    bytes = 0;
    if (!rst_n) begin
      near_ar_seen <= 1'b0;
      near_aw_seen <= 1'b0;
      far_ar_seen  <= 1'b0;
      far_aw_seen  <= 1'b0;
    end else begin
      if (near_req.ar_valid && !near_ar_seen) begin
        int job;
        job = int'(near_req.ar.id[1:0]);
        check("near frame read tagged background",
              near_req.ar.id[5:4] == 2'd1 && near_req.ar.id[3:2] == 2'b01 && lock_background[job]);
        bytes += 64 * (int'(near_req.ar.len) + 1);
      end
      if (near_req.aw_valid && !near_aw_seen) begin
        int job;
        job = int'(near_req.aw.id[1:0]);
        check($sformatf("near frame write of job %0d tagged by its kind", job),
              near_req.aw.id[5:4] == 2'd0 && !near_req.aw.id[3]
              && near_req.aw.id[2] == lock_background[job]);
        if (near_req.aw.id[2]) bytes += 64 * (int'(near_req.aw.len) + 1);
      end
      if (far_req.ar_valid && !far_ar_seen) begin
        int job;
        job = int'(far_req.ar.id[1:0]);
        check($sformatf("far read of job %0d tagged by its kind", job),
              !far_req.ar.id[3] && far_req.ar.id[2] == lock_background[job]);
        if (far_req.ar.id[2]) bytes += 32 * (int'(far_req.ar.len) + 1);
      end
      if (far_req.aw_valid && !far_aw_seen) begin
        int job;
        job = int'(far_req.aw.id[1:0]);
        check($sformatf("far write of job %0d tagged background", job),
              far_req.aw.id[3:2] == 2'b01 && lock_background[job]);
        bytes += 32 * (int'(far_req.aw.len) + 1);
      end
      near_ar_seen <= near_req.ar_valid && !near_rsp.ar_ready;
      near_aw_seen <= near_req.aw_valid && !near_rsp.aw_ready;
      far_ar_seen  <= far_req.ar_valid && !far_rsp.ar_ready;
      far_aw_seen  <= far_req.aw_valid && !far_rsp.aw_ready;
    end
    cap_sum = cap_sum - cap_bytes[cycle % CapWindow] + bytes;
    cap_bytes[cycle % CapWindow] = bytes;
    cap_total += bytes;
    if (cap_watch) begin
      if (cap_sum > cap_worst) cap_worst = cap_sum;
      check($sformatf("%0d background bytes in 1,024 cycles, cap %0d", cap_sum,
                      cfg.bw_bytes + cfg.bw_burst), cap_sum <= int'(cfg.bw_bytes + cfg.bw_burst));
    end
  end

  // First frame write after each reset, and whether both writers wanted it
  logic first_write_done;
  int   first_write_contended = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_write_done <= 1'b0;
    end else if (!first_write_done && u_dut.u_frame_writer.write_valid_o
                 && u_dut.u_frame_writer.write_ready_i) begin
      first_write_done <= 1'b1;
      if (u_dut.u_frame_writer.line_valid_i && u_dut.u_frame_writer.zero_valid) begin
        first_write_contended++;
        check("after a reset a decoded line goes ahead of a zero line",
              !u_dut.u_frame_writer.pick_zero);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decompressor model. A stream's first beat holds a seed, the page is
  // pattern(seed) and the expected CRC is seed ^ CrcKey.
  // ---------------------------------------------------------------------------
  int                   buffer_length  [StreamBuffers];
  int                   buffer_beats   [StreamBuffers];
  logic                 buffer_error   [StreamBuffers];
  logic          [31:0] buffer_seed    [StreamBuffers];
  logic          [31:0] buffer_crc     [StreamBuffers];
  int                   setup_cycle    [StreamBuffers];
  decode_start_t        decode_queue   [            $];
  int                   decode_line;
  int                   decode_fwd;
  int                   decode_state;
  logic                 decode_aborted;
  err_code_e            decode_code;
  logic                 decomp_hang;
  logic          [31:0] hang_seed;

  // The decoder takes a second start while busy on some seeds only
  int                   decode_depth;

  initial decode_depth = 1 + $urandom_range(1);

  assign decomp_start_ready = rst_n && (decode_queue.size() < decode_depth);

  always @(posedge clk) begin
    decomp_done <= '0;
    if (!rst_n) begin
      decode_state = 0;
      decomp_line <= '0;
      decomp_fwd  <= '0;
    end else begin
      if (decomp_setup.valid) begin
        buffer_length[decomp_setup.buffer] = int'(decomp_setup.length);
        buffer_crc[decomp_setup.buffer]    = decomp_setup.crc;
        buffer_beats[decomp_setup.buffer]  = 0;
        buffer_error[decomp_setup.buffer]  = 1'b0;
        setup_cycle[decomp_setup.buffer]   = cycle;
      end
      if (decomp_beat.valid) begin
        check("beats arrive in order", int'(decomp_beat.beat) == buffer_beats[decomp_beat.buffer]);
        if (decomp_beat.beat == 0) begin
          buffer_seed[decomp_beat.buffer] = decomp_beat.data[31:0];
        end else if (!decomp_beat.error) begin
          check(
              $sformatf("far beat %0d read from its own address", decomp_beat.beat),
              decomp_beat.data == {192'd0, 32'(decomp_beat.beat), buffer_seed[decomp_beat.buffer]});
        end
        buffer_beats[decomp_beat.buffer]++;
        if (decomp_beat.error) buffer_error[decomp_beat.buffer] = 1'b1;
      end
      if (decomp_start.valid && decomp_start_ready) begin
        check("start comes after its setup",
              setup_cycle[decomp_start.buffer] < cycle &&
              !(decomp_setup.valid && decomp_setup.buffer == decomp_start.buffer));
        decode_queue.push_back(decomp_start);
      end
      if (decomp_abort) begin
        check("abort hits a decode", decode_queue.size() != 0);
        decode_aborted = 1'b1;
      end
      if (decomp_line.valid && decomp_line_ready) decode_line++;
      if (decomp_fwd.valid && decomp_fwd_ready) decode_fwd++;

      decomp_line <= '0;
      decomp_fwd  <= '0;
      if (decode_queue.size() != 0) begin
        decode_start_t job;
        int            buffer;
        job = decode_queue[0];
        buffer = int'(job.buffer);
        unique case (decode_state)
          0: begin
            decode_line  = 0;
            decode_fwd   = int'(job.fwd_first);
            decode_code  = ErrNone;
            decode_state = 1;
          end
          1: begin
            if (decode_aborted) begin
              decode_code  = ErrJobTimeout;
              decode_state = 3;
            end else if (buffer_error[buffer]) begin
              decode_code  = ErrFarSlverr;
              decode_state = 3;
            end else if (!decomp_hang && buffer_seed[buffer] != hang_seed &&
                         buffer_beats[buffer] >= (buffer_length[buffer] + 31) / 32) begin
              if ((buffer_seed[buffer] ^ CrcKey) != buffer_crc[buffer]) begin
                decode_code  = ErrCrc;
                decode_state = 3;
              end else begin
                decode_state = 2;
              end
            end
          end
          2: begin
            if (decode_aborted) begin
              decode_code  = ErrJobTimeout;
              decode_state = 3;
            end else if (decode_line < LinesPerPage) begin
              decomp_line.valid <= $urandom_range(99) < 60;
              decomp_line.line  <= LineW'(decode_line);
              decomp_line.data  <= pattern(buffer_seed[buffer], decode_line);
            end else if (!job.forward || decode_fwd > int'(job.fwd_last)) begin
              decode_state = 4;
            end else begin
              decomp_fwd.valid  <= 1'b1;
              decomp_fwd.tag    <= job.fwd_tag;
              decomp_fwd.line   <= LineW'(decode_fwd);
              decomp_fwd.data   <= pattern(buffer_seed[buffer], decode_fwd);
              decomp_fwd.poison <= 1'b0;
            end
          end
          3: begin
            if (!job.forward || decode_fwd > int'(job.fwd_last)) begin
              decode_state = 4;
            end else begin
              decomp_fwd.valid  <= 1'b1;
              decomp_fwd.tag    <= job.fwd_tag;
              decomp_fwd.line   <= LineW'(decode_fwd);
              decomp_fwd.data   <= '0;
              decomp_fwd.poison <= 1'b1;
            end
          end
          default: begin
            decomp_done.valid <= 1'b1;
            decomp_done.job   <= job.job;
            decomp_done.code  <= decode_code;
            void'(decode_queue.pop_front());
            decode_aborted = 1'b0;
            decode_state   = 0;
          end
        endcase
      end
    end
  end

  // Forwarded lines seen by the tracker
  int          fwd_count [ReadTrackers];
  int          fwd_poison[ReadTrackers];
  logic [31:0] fwd_seed  [ReadTrackers];

  always @(posedge clk) begin
    if (rst_n && fwd.valid) begin
      fwd_count[fwd.tag]++;
      if (fwd.poison) fwd_poison[fwd.tag]++;
      else
        check($sformatf("forward data of tag %0d line %0d", fwd.tag, fwd.line), fwd.data == pattern(
              fwd_seed[fwd.tag], int'(fwd.line)));
    end
  end

  // ---------------------------------------------------------------------------
  // Compressor model. The stream of a page is its seed beat followed by
  // filler; a seed with top nibble F is incompressible. Like the compressor,
  // it takes a second page while a result is held and keeps that page's
  // result pending until the release.
  // ---------------------------------------------------------------------------
  int           comp_lines;
  logic         comp_nonzero;
  logic  [31:0] comp_load_seed;
  logic  [31:0] comp_seed;
  int           comp_beats;
  int           comp_sent;
  comp_result_t comp_pending;
  logic  [31:0] comp_pending_seed;
  int           comp_pending_beats;

  function automatic comp_result_t comp_outcome(input logic nonzero, input logic [31:0] seed);
    comp_result_t value;
    value                = '0;
    value.valid          = 1'b1;
    value.zero           = !nonzero;
    value.incompressible = nonzero && (seed[31:28] == 4'hF);
    value.length         = StreamLenW'(100 + seed[11:0] % 3000);
    value.crc            = seed ^ CrcKey;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || comp_flush) begin
      comp_lines   = 0;
      comp_nonzero = 1'b0;
      comp_result  <= '0;
      comp_pending = '0;
      comp_beat    <= '0;
      comp_line_ready <= 1'b0;
    end else begin
      if (comp_release) begin
        check("release of a held result", comp_result.valid);
        comp_result <= comp_pending;
        comp_seed   = comp_pending_seed;
        comp_beats  = comp_pending_beats;
        comp_sent   = 0;
        comp_pending = '0;
      end
      if (comp_line.valid && comp_line_ready) begin
        check("compressor lines in order", int'(comp_line.line) == comp_lines);
        if (comp_lines == 0) comp_load_seed = comp_line.data[31:0];
        if (comp_line.data != '0) comp_nonzero = 1'b1;
        comp_lines++;
        if (comp_lines == LinesPerPage) begin
          if (!comp_result.valid || (comp_release && !comp_pending.valid)) begin
            comp_result <= comp_outcome(comp_nonzero, comp_load_seed);
            comp_seed  = comp_load_seed;
            comp_beats = (100 + int'(comp_load_seed[11:0] % 3000) + 31) / 32;
            comp_sent  = 0;
          end else begin
            comp_pending       = comp_outcome(comp_nonzero, comp_load_seed);
            comp_pending_seed  = comp_load_seed;
            comp_pending_beats = (100 + int'(comp_load_seed[11:0] % 3000) + 31) / 32;
          end
          comp_lines   = 0;
          comp_nonzero = 1'b0;
        end
      end
      comp_line_ready <= !comp_pending.valid && ($urandom_range(99) < 50);
      if (comp_beat.valid && comp_beat_ready) comp_sent++;
      if (!comp_beat.valid || comp_beat_ready) begin
        comp_beat <= '0;
        if (comp_result.valid && !comp_release && !comp_result.zero &&
            !comp_result.incompressible && comp_sent < comp_beats) begin
          comp_beat.valid <= 1'b1;
          comp_beat.beat <= StreamBeatW'(comp_sent);
          comp_beat.data  <= (comp_sent == 0) ? {224'd0, comp_seed} : {192'd0, 32'(comp_sent), comp_seed};
          comp_beat.last <= (comp_sent == comp_beats - 1);
        end
      end
    end
  end

  // Error reports and events
  err_report_t reports[$];
  int event_promotion, event_demotion, event_zero, event_incompressible, event_aborted;
  int event_empty, event_serve, event_preempt;

  always @(posedge clk) begin
    if (rst_n && err.valid) reports.push_back(err);
    if (rst_n) begin
      event_promotion += int'(events.promotion);
      event_demotion += int'(events.demotion);
      event_zero += int'(events.zero_page);
      event_incompressible += int'(events.incompressible);
      event_aborted += int'(events.aborted);
      event_empty += int'(events.empty_ring);
      event_serve += int'(events.serve);
      event_preempt += int'(events.preempt);
    end
  end

  function automatic int count_reports(input int page, input err_code_e code);
    int found;
    found = 0;
    foreach (reports[index])
    if (int'(reports[index].page) == page && reports[index].code == code) found++;
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------
  task automatic make_far(input int page, input logic [31:0] seed, input int sector,
                          input int length);
    meta_fields_t fields;
    fields = '0;
    fields.state = PageFar;
    fields.referenced = 1'b1;
    fields.sector = SectorW'(sector);
    fields.size_class = ClassW'((length + 511) / 512);
    fields.length = StreamLenW'(length);
    fields.crc = seed ^ CrcKey;
    pages[page] = fields;
    far_mem[longint'(sector)*512] = {224'd0, seed};
    for (int beat = 1; beat < (length + 31) / 32; beat++) begin
      far_mem[longint'(sector)*512+32*beat] = {192'd0, 32'(beat), seed};
    end
  endtask

  task automatic make_near(input int page, input logic [31:0] seed, input int frame,
                           input logic zero);
    meta_fields_t fields;
    fields = '0;
    fields.state = PageNear;
    fields.frame = FrameW'(frame);
    pages[page] = fields;
    for (int line = 0; line < LinesPerPage; line++) begin
      near_mem[longint'(FrameBase)+4096*frame+64*line] = zero ? '0 : pattern(seed, line);
    end
  endtask

  function automatic logic frame_holds(input int frame, input logic [31:0] seed);
    for (int line = 0; line < LinesPerPage; line++) begin
      longint addr;
      addr = longint'(FrameBase) + 4096 * frame + 64 * line;
      if (!near_mem.exists(addr) || near_mem[addr] != pattern(seed, line)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic frame_zero(input int frame);
    for (int line = 0; line < LinesPerPage; line++) begin
      longint addr;
      addr = longint'(FrameBase) + 4096 * frame + 64 * line;
      if (!near_mem.exists(addr) || near_mem[addr] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic page_locked(input int page);
    for (int job = 0; job < Jobs; job++) if (lock_used[job] && lock_page[job] == page) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic page_queued(input int page);
    foreach (demand_queue[index]) if (int'(demand_queue[index].page) == page) return 1'b1;
    return 1'b0;
  endfunction

  task automatic settle(input int cycles = 200);
    repeat (cycles) @(posedge clk);
  endtask

  // Frames a test takes out of the pool for its own NEAR pages
  task automatic take_frame(input int frame);
    check($sformatf("frame %0d is free for the test", frame), frame_free_map[frame]);
    foreach (frame_pool[index]) begin
      if (frame_pool[index] == frame) begin
        frame_pool.delete(index);
        frame_free_map[frame] = 1'b0;
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_promote_read();
    int frames_before;
    int frees_before;
    int promotions_before;
    frees_before      = frees_of_class[2];
    promotions_before = event_promotion;
    make_far(1, 32'h1234_5678, 1000 + 8 * 3, 700);
    fwd_seed[5]   = 32'h1234_5678;
    frames_before = frame_pool.size();
    demand(JobPromoteRead, 1, 5, 3, 7);
    wait_unlocks(1, 1);
    settle();
    check("promote read: NEAR", pages[1].state == PageNear && pages[1].referenced);
    check("promote read: frame written", frame_holds(int'(pages[1].frame), 32'h1234_5678));
    check("promote read: five lines forwarded", fwd_count[5] == 5 && fwd_poison[5] == 0);
    check("promote read: far slot freed", frees_of_class[2] == frees_before + 1);
    check("promote read: one frame used", frame_pool.size() == frames_before - 1);
    check("promote read: event", event_promotion == promotions_before + 1);
  endtask

  task automatic test_far_crossing();
    // sector 7 of a 4 KiB block: the stream crosses into the next block
    make_far(2, 32'h0BAD_F00D, 2007, 3000);
    fwd_seed[6] = 32'h0BAD_F00D;
    demand(JobPromoteWrite, 2, 6, 0, 0);
    wait_unlocks(2, 1);
    settle();
    check("promote write across 4 KiB: NEAR", pages[2].state == PageNear);
    check("promote write across 4 KiB: frame", frame_holds(int'(pages[2].frame), 32'h0BAD_F00D));
    check("promote write: nothing forwarded", fwd_count[6] == 0);
  endtask

  task automatic test_zero_fill();
    pages[3] = '0;
    demand(JobZeroFill, 3, 0, 0, 0);
    wait_unlocks(3, 1);
    settle();
    check("zero fill: NEAR", pages[3].state == PageNear && pages[3].referenced);
    check("zero fill: frame cleared", frame_zero(int'(pages[3].frame)));
  endtask

  task automatic test_serve();
    int saved[$];
    saved = frame_pool;
    frame_pool = {};
    make_far(4, 32'h4444_0001, 1000 + 8 * 9, 500);
    pages[4].referenced = 1'b0;
    fwd_seed[7] = 32'h4444_0001;
    demand(JobPromoteRead, 4, 7, 0, 63);
    wait_unlocks(4, 1);
    settle();
    check("serve: page stays FAR", pages[4].state == PageFar && pages[4].referenced);
    check("serve: SetRef sent", setrefs[4] == 1);
    check("serve: every line forwarded", fwd_count[7] == 64 && fwd_poison[7] == 0);
    check("serve: event", event_serve == 1);
    frame_pool = saved;

    // a write with no frame unlocks without commit
    frame_pool = {};
    make_far(5, 32'h5555_0001, 1000 + 8 * 10, 500);
    demand(JobPromoteWrite, 5, 0, 0, 0);
    wait_unlocks(5, 1);
    check("write without frame: page stays FAR", pages[5].state == PageFar && commits[5] == 0);
    frame_pool = saved;
  endtask

  // A slow frame pop: the far reads of a demand read go out while the pop is
  // still unanswered, and its lines wait for the answer
  task automatic test_slow_frame_pop();
    int saved[$];
    alloc_delay = 150;
    make_far(18, 32'h1818_0001, 1000 + 8 * 16, 1500);
    fwd_seed[12] = 32'h1818_0001;
    far_ar_cycle = -1;
    alloc_answer_cycle = -1;
    demand(JobPromoteRead, 18, 12, 60, 63);
    wait_unlocks(18, 1);
    settle();
    check("slow pop: far reads before the frame answer",
          far_ar_cycle >= 0 && alloc_answer_cycle >= 0 && far_ar_cycle < alloc_answer_cycle);
    check("slow pop: NEAR", pages[18].state == PageNear);
    check("slow pop: frame written", frame_holds(int'(pages[18].frame), 32'h1818_0001));
    check("slow pop: four lines forwarded", fwd_count[12] == 4 && fwd_poison[12] == 0);

    // and with no frame to give, the same read is served
    saved = frame_pool;
    frame_pool = {};
    make_far(19, 32'h1919_0001, 1000 + 8 * 17, 900);
    pages[19].referenced = 1'b0;
    fwd_seed[13] = 32'h1919_0001;
    far_ar_cycle = -1;
    alloc_answer_cycle = -1;
    demand(JobPromoteRead, 19, 13, 0, 63);
    wait_unlocks(19, 1);
    settle();
    check("slow pop serve: far reads before the frame answer",
          far_ar_cycle >= 0 && alloc_answer_cycle >= 0 && far_ar_cycle < alloc_answer_cycle);
    check("slow pop serve: page stays FAR", pages[19].state == PageFar && setrefs[19] == 1);
    check("slow pop serve: every line forwarded", fwd_count[13] == 64 && fwd_poison[13] == 0);
    frame_pool  = saved;
    alloc_delay = 0;
  endtask

  task automatic test_far_slverr();
    int frames_before;
    make_far(6, 32'h6666_0001, 1000 + 8 * 11, 900);
    fwd_seed[8] = 32'h6666_0001;
    far_error_addr = longint'(1000 + 8 * 11) * 512 + 32 * 28;
    frames_before = frame_pool.size();
    demand(JobPromoteRead, 6, 8, 10, 12);
    wait_unlocks(6, 1);
    settle(400);
    far_error_addr = -1;
    check("far SLVERR on the last beat: quarantined with far fields",
          pages[6].state == PageQuarantined && pages[6].sector == SectorW'(1000 + 8 * 11) &&
          pages[6].size_class == 2 && !pages[6].incompressible);
    check("far SLVERR: forward lines poisoned", fwd_poison[8] == 3);
    check("far SLVERR: frame back in the pool", frame_pool.size() == frames_before);
    check("far SLVERR: reported, quarantined", count_reports(6, ErrFarSlverr) == 1);
  endtask

  task automatic test_crc_error();
    make_far(7, 32'h7777_0001, 1000 + 8 * 12, 300);
    pages[7].crc = 32'hDEAD_BEEF;
    demand(JobPromoteWrite, 7, 0, 0, 0);
    wait_unlocks(7, 1);
    settle();
    check("CRC error: quarantined", pages[7].state == PageQuarantined);
    check("CRC error: reported", count_reports(7, ErrCrc) == 1);
  endtask

  task automatic test_near_write_error();
    int frames_before;
    int frame;
    frame = frame_pool[0];
    near_error_lo = longint'(FrameBase) + 4096 * frame + 64 * 20;
    near_error_hi = near_error_lo + 64;
    make_far(8, 32'h8888_0001, 1000 + 8 * 13, 800);
    fwd_seed[9]   = 32'h8888_0001;
    frames_before = frame_pool.size();
    demand(JobPromoteRead, 8, 9, 20, 20);
    wait_unlocks(8, 1);
    settle();
    check("near write error: page stays FAR", pages[8].state == PageFar && commits[8] == 0);
    check("near write error: frame retired", frame_pool.size() == frames_before - 1);
    check("near write error: forwarded data still good", fwd_count[9] == 1 && fwd_poison[9] == 0);
    check("near write error: reported", count_reports(8, ErrNearSlverr) == 1 && count_reports(
          8, ErrRetired) == 1);

    // zero fill on a failing frame: page quarantined, frame retired
    frame = frame_pool[0];
    near_error_lo = longint'(FrameBase) + 4096 * frame;
    near_error_hi = near_error_lo + 64;
    pages[9] = '0;
    demand(JobZeroFill, 9, 0, 0, 0);
    wait_unlocks(9, 1);
    settle();
    near_error_lo = -1;
    near_error_hi = -1;
    check("zero fill error: quarantined with no location",
          pages[9].state == PageQuarantined && pages[9].frame == '0 && pages[9].size_class == '0);
    check("zero fill error: reported", count_reports(9, ErrNearSlverr) == 1 && count_reports(
          9, ErrRetired) == 1);
  endtask

  task automatic test_timeout();
    make_far(10, 32'hAAAA_0001, 1000 + 8 * 14, 600);
    fwd_seed[10] = 32'hAAAA_0001;
    decomp_hang  = 1'b1;
    demand(JobPromoteRead, 10, 10, 0, 3);
    wait_unlocks(10, 1);
    decomp_hang = 1'b0;
    settle();
    check("timeout: page stays FAR", pages[10].state == PageFar && commits[10] == 0);
    check("timeout: forward lines poisoned", fwd_poison[10] == 4);
    check("timeout: reported", count_reports(10, ErrJobTimeout) == 1);
  endtask

  task automatic test_sweep();
    int sector;
    // every page but the candidates stays out of the sweep's way
    for (int page = 0; page < Pages; page++) begin
      if (pages[page].state == PageNear) pages[page].incompressible = 1'b1;
      if (pages[page].state == PageFar) pages[page].referenced = 1'b0;
    end
    make_near(20, 32'h0000_2345, 21, 1'b0);
    pages[20].referenced = 1'b1;
    make_near(21, 32'h0000_0000, 22, 1'b1);
    make_near(22, 32'hF000_0001, 23, 1'b0);
    cfg.low_watermark  = FrameCountW'(Frames + 1);
    cfg.high_watermark = FrameCountW'(Frames + 1);
    cfg.migrate_enable = 1'b1;
    wait_unlocks(20, 1, 40000);
    wait_unlocks(21, 1, 40000);
    wait_unlocks(22, 1, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    check("demotion: FAR",
          pages[20].state == PageFar && pages[20].length == StreamLenW'(100 + 12'h345 % 3000));
    sector = int'(pages[20].sector);
    check("demotion: stream written", far_mem.exists(longint'(sector) * 512
          ) && far_mem[longint'(sector)*512][31:0] == 32'h0000_2345);
    check("demotion: zero page", pages[21].state == PageZero);
    check("demotion: incompressible", pages[22].state == PageNear && pages[22].incompressible);
    check("demotion: frames of the FAR and ZERO pages freed",
          frame_free_map[21] && frame_free_map[22] && !frame_free_map[23]);
    check("demotion: events", event_demotion == 1 && event_zero == 1 && event_incompressible == 1);
    $display("sweep: %0d peeks past a missed page, %0d after a fill", peeks_past_miss,
             peeks_after_fill);
    check("sweep: the hand moves on while fills are out", peeks_past_miss >= 20);
    check("sweep: a missed page is peeked again after its fill", peeks_after_fill > 0);
    $display("sweep: worst %0d cycles from a fill to the next peek of its page", revisit_worst);

    // and back: the sweep promotes a referenced FAR page while frames are plentiful
    pages[20].referenced = 1'b1;
    cfg.low_watermark = '0;
    cfg.high_watermark = '0;
    cfg.migrate_enable = 1'b1;
    wait_unlocks(20, 2, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    check("background promotion: NEAR again", pages[20].state == PageNear && frame_holds(
          int'(pages[20].frame), 32'h0000_2345));
  endtask

  task automatic test_demotion_abort();
    int frame;
    frame = frame_pool[0];
    take_frame(frame);
    make_near(23, 32'h0000_0777, frame, 1'b0);
    for (int job = 0; job < Jobs; job++) abort_flag[job] = 1'b0;
    cfg.low_watermark  = FrameCountW'(Frames + 1);
    cfg.high_watermark = FrameCountW'(Frames + 1);
    cfg.migrate_enable = 1'b1;
    // the host write lands as soon as the lock is taken
    while (!page_locked(23)) @(posedge clk);
    for (int job = 0; job < Jobs; job++)
      if (lock_used[job] && lock_page[job] == 23) abort_flag[job] = 1'b1;
    wait_unlocks(23, 1, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    check("aborted demotion: page stays NEAR",
          pages[23].state == PageNear && int'(pages[23].frame) == frame && commits[23] == 0);
    check("aborted demotion: event", event_aborted >= 1);
  endtask

  task automatic test_concurrent();
    // four demand reads at once, the far model answering in order with latency
    for (int index = 0; index < 4; index++) begin
      make_far(24 + index, 32'hC000_0000 + index, 1000 + 8 * (20 + index), 1000 + 500 * index);
      fwd_seed[20+index] = 32'hC000_0000 + index;
      demand(JobPromoteRead, 24 + index, 20 + index, index, 63);
    end
    for (int index = 0; index < 4; index++) wait_unlocks(24 + index, 1);
    settle();
    for (int index = 0; index < 4; index++) begin
      check(
          $sformatf("concurrent read %0d", index), pages[24+index].state == PageNear && frame_holds(
          int'(pages[24+index].frame), 32'hC000_0000 + index) && fwd_count[20+index] == 64 - index);
    end
  endtask


  task automatic test_preempt();
    int frames_before;
    make_far(11, 32'hBB00_0001, 1000 + 8 * 30, 1200);
    make_far(12, 32'hBB00_0002, 1000 + 8 * 31, 1300);
    make_far(13, 32'hBB00_0003, 1000 + 8 * 32, 1400);
    fwd_seed[30] = 32'hBB00_0002;
    fwd_seed[31] = 32'hBB00_0003;
    hang_seed = 32'hBB00_0001;
    cfg.high_watermark = '0;
    frames_before = frame_pool.size();
    background(JobPromoteBg, 11);
    settle(100);
    demand(JobPromoteRead, 12, 30, 0, 0);
    demand(JobPromoteRead, 13, 31, 1, 1);
    wait_unlocks(11, 1);
    wait_unlocks(12, 1);
    wait_unlocks(13, 1);
    hang_seed = 32'hFFFF_FFFF;
    settle(400);
    check("preempted background promotion: page stays FAR",
          pages[11].state == PageFar && commits[11] == 0);
    check($sformatf("preempt event (%0d)", event_preempt), event_preempt == 1);
    check("demand reads behind it complete",
          pages[12].state == PageNear &&
          pages[13].state == PageNear && fwd_count[30] == 1 && fwd_count[31] == 1);
    check("preempted frame returned", frame_pool.size() == frames_before - 2);
    check("preemption is not an error", count_reports(11, ErrJobTimeout) == 0);
  endtask

  task automatic test_demotion_failures();
    int frame;
    int slots_freed;
    cfg.low_watermark = FrameCountW'(Frames + 1);
    cfg.high_watermark = FrameCountW'(Frames + 1);

    // a near read error leaves the page NEAR
    frame = frame_pool[0];
    take_frame(frame);
    make_near(14, 32'h0000_0999, frame, 1'b0);
    near_error_lo = longint'(FrameBase) + 4096 * frame + 64 * 40;
    near_error_hi = near_error_lo + 64;
    cfg.migrate_enable = 1'b1;
    wait_unlocks(14, 1, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    near_error_lo = -1;
    near_error_hi = -1;
    check("demotion read error: page stays NEAR", pages[14].state == PageNear && commits[14] == 0);
    check("demotion read error: reported", count_reports(14, ErrNearSlverr) == 1);
    pages[14].incompressible = 1'b1;

    // an empty class aborts the demotion, without a report
    frame = frame_pool[0];
    take_frame(frame);
    make_near(15, 32'h0000_0AAA, frame, 1'b0);
    slots_empty = 1'b1;
    cfg.migrate_enable = 1'b1;
    wait_unlocks(15, 1, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    slots_empty = 1'b0;
    check("empty class: page stays NEAR", pages[15].state == PageNear && commits[15] == 0);
    check("empty class: counted", event_empty >= 1);
    check("empty class: not reported", count_reports(15, ErrNone
          ) == 0 && reports.size() != 0 && reports[$].page != PageW'(15));
    pages[15].incompressible = 1'b1;

    // a far write error retires the slot and leaves the page NEAR
    frame = frame_pool[0];
    take_frame(frame);
    make_near(16, 32'h0000_0BBB, frame, 1'b0);
    far_write_fail = 1'b1;
    slots_freed = frees_of_class[1] + frees_of_class[2] + frees_of_class[3] + frees_of_class[4] +
                  frees_of_class[5] + frees_of_class[6] + frees_of_class[7];
    cfg.migrate_enable = 1'b1;
    wait_unlocks(16, 1, 40000);
    cfg.migrate_enable = 1'b0;
    settle(400);
    far_write_fail = 1'b0;
    check("far write error: page stays NEAR", pages[16].state == PageNear && commits[16] == 0);
    check("far write error: reported and retired", count_reports(16, ErrFarSlverr
          ) == 1 && count_reports(16, ErrRetired) == 1);
    check("far write error: slot not freed",
          slots_freed == frees_of_class[1] +
          frees_of_class[2] + frees_of_class[3] + frees_of_class[4] + frees_of_class[5] +
          frees_of_class[6] + frees_of_class[7]);
    pages[16].incompressible = 1'b1;
  endtask

  // A freed frame waits for the tracker, a demotion waits for host writes,
  // and released resources take the same path
  task automatic test_drains();
    int frame;
    int started;
    int class_frees;
    frame = frame_pool[0];
    take_frame(frame);
    make_near(17, 32'h0000_0CCC, frame, 1'b0);
    xlat_frame = frame;
    write_page = 17;
    cfg.low_watermark = FrameCountW'(Frames + 1);
    cfg.high_watermark = FrameCountW'(Frames + 1);
    cfg.migrate_enable = 1'b1;
    while (!page_locked(17)) @(posedge clk);
    cfg.migrate_enable = 1'b0;
    started = cycle;
    settle(600);
    check("demotion waits for host writes to the page",
          pages[17].state == PageNear && u_dut.u_demote.owner_valid_q == 1'b0);
    write_page = -1;
    wait_unlocks(17, 1, 40000);
    settle(600);
    check("demotion after the drain: FAR", pages[17].state == PageFar);
    check("frame held while translated", !frame_free_map[frame]);
    xlat_frame = -1;
    settle(200);
    check("frame freed once the translation is gone", frame_free_map[frame]);
    pages[17].referenced = 1'b0;

    // release of a frame and a far slot through the same path
    frame = frame_pool[0];
    take_frame(frame);
    class_frees = frees_of_class[3];
    xlat_frame = frame;
    meta_free_valid = 1'b1;
    meta_free_entry = '{valid: 1'b1, size_class: '0, location: SectorW'(frame)};
    while (!meta_free_ready) @(posedge clk);
    @(posedge clk);
    meta_free_entry = '{valid: 1'b1, size_class: 3'd3, location: SectorW'(3000)};
    while (!meta_free_ready) @(posedge clk);
    @(posedge clk);
    meta_free_valid = 1'b0;
    settle(200);
    check("released slot freed", frees_of_class[3] == class_frees + 1);
    check("released frame held while translated", !frame_free_map[frame]);
    xlat_frame = -1;
    settle(200);
    check("released frame freed", frame_free_map[frame]);
  endtask

  // Random demand jobs on many pages at once, then a check that every frame
  // is accounted for exactly once
  task automatic test_stress();
    int outstanding[ Pages];
    int frame_owner[Frames];
    int retired;
    for (int round = 0; round < 60; round++) begin
      int page;
      page = 24 + $urandom_range(7);
      if (!page_locked(page) && !page_queued(page) && demand_queue.size() < 4) begin
        unique case (pages[page].state)
          PageFar: begin
            fwd_seed[40+page-24]  = pages[page].crc ^ CrcKey;
            fwd_count[40+page-24] = 0;
            demand($urandom_range(1) ? JobPromoteRead : JobPromoteWrite, page, 40 + page - 24, 0,
                   63);
          end
          PageZero: demand(JobZeroFill, page, 0, 0, 0);
          default: begin
            // put the page back to FAR or ZERO behind the engine, freeing its frame
            if (pages[page].state == PageNear) begin
              frame_pool.push_back(int'(pages[page].frame));
              frame_free_map[pages[page].frame] = 1'b1;
            end
            if ($urandom_range(1)) pages[page] = '0;
            else make_far(page, 32'hD000_0000 + round, 1000 + 8 * (40 + round), 64 + 40 * round);
          end
        endcase
      end
      settle($urandom_range(60));
    end
    for (int page = 24; page < 32; page++) wait_unlocks(page, unlocks[page], 20000);
    settle(2000);
    check("stress: every job done", lock_used == '0 && demand_queue.size() == 0);
    for (int frame = 0; frame < Frames; frame++) frame_owner[frame] = 0;
    foreach (frame_pool[index]) frame_owner[frame_pool[index]]++;
    for (int page = 0; page < Pages; page++) begin
      if (pages[page].state == PageNear) begin
        frame_owner[pages[page].frame]++;
      end
    end
    retired = 0;
    for (int frame = 0; frame < Frames; frame++) begin
      check($sformatf("frame %0d owned at most once", frame), frame_owner[frame] <= 1);
      if (frame_owner[frame] == 0) retired++;
    end
    check($sformatf("stress: only the frames retired on purpose are missing (%0d)", retired),
          retired == 2);
    foreach (reports[index])
      $display(
          "report page %0d code %s syndrome %h q %0d",
          reports[index].page,
          reports[index].code.name(),
          reports[index].syndrome,
          reports[index].quarantined
      );
  endtask

  // Decoded lines have the first turn at the frame writer after a reset. A
  // zero fill and a demand read meet at the first write only when the
  // decoder's first line comes a cycle late, so the trial is repeated, with a
  // reset in between, until they have met.
  task automatic test_writer_first_turn();
    for (int trial = 0; trial < 40 && first_write_contended == 0; trial++) begin
      int start;
      int read_unlocks;
      int fill_unlocks;
      read_unlocks = unlocks[28] + 1;
      fill_unlocks = unlocks[29] + 1;
      alloc_hold = 1'b1;
      make_far(28, 32'h1414_0000 + trial, 1000 + 8 * 60, 600);
      pages[29] = '0;
      fwd_seed[62] = 32'h1414_0000 + trial;
      demand(JobPromoteRead, 28, 62, 0, 0);
      demand(JobZeroFill, 29, 0, 0, 0);
      start = cycle;
      while (alloc_queue.size() < 2 && cycle - start < 2000) @(posedge clk);
      check("both frame requests wait", alloc_queue.size() == 2);
      settle(150 + $urandom_range(40));
      alloc_hold = 1'b0;
      wait_unlocks(28, read_unlocks, 4000);
      wait_unlocks(29, fill_unlocks, 4000);
      settle(100);
      check("first turn: read promoted", pages[28].state == PageNear
            && frame_holds(int'(pages[28].frame), 32'h1414_0000 + trial));
      check("first turn: page zero filled", pages[29].state == PageNear
            && frame_zero(int'(pages[29].frame)));
      for (int page = 28; page < 30; page++) begin
        frame_pool.push_back(int'(pages[page].frame));
        frame_free_map[pages[page].frame] = 1'b1;
        pages[page] = '0;
      end
      rst_n = 1'b0;
      repeat (5) @(posedge clk);
      rst_n = 1'b1;
      repeat (5) @(posedge clk);
    end
    $display("first turn: %0d contended first writes", first_write_contended);
    check("first turn: a first write after reset met both writers", first_write_contended > 0);
  endtask

  // A NEAR page on a frame from the pool, for a demotion
  function automatic int free_frame();
    return frame_pool.size() != 0 ? frame_pool[0] : -1;
  endfunction

  task automatic demote_page(input int page, input logic [31:0] seed);
    int frame;
    frame = free_frame();
    check("a frame for a demotion", frame >= 0);
    take_frame(frame);
    make_near(page, seed, frame, 1'b0);
    background(JobDemote, page);
  endtask

  // A rate of zero lets the bucket run dry. No further background job gets a
  // reservation, so none is started and no page stays locked, while demand
  // jobs go on.
  task automatic test_rate_zero();
    int stuck_page;
    int base;
    int frame;
    logic taken;
    longint bytes_at_change;
    cfg.low_watermark  = '0;
    cfg.high_watermark = '0;
    cfg.bw_bytes = 0;
    bytes_at_change = cap_total;
    stuck_page = -1;
    for (int round = 0; round < 24 && stuck_page < 0; round++) begin
      int page;
      page = round % 8;
      base = unlocks[page];
      frame = free_frame();
      check("a frame for a demotion", frame >= 0);
      take_frame(frame);
      make_near(page, 32'h0000_1100 + 32'(round) * 32'h31, frame, 1'b0);
      reserve_background(4000, taken);
      if (taken) begin
        start_background(JobDemote, page);
        wait_unlocks(page, base + 1, 4000);
      end else begin
        stuck_page = page;
      end
    end
    $display("rate zero: %0d background bytes after the change, depth %0d", cap_total - bytes_at_change,
             cfg.bw_burst);
    check("rate zero: background jobs stop", stuck_page >= 0);
    check("rate zero: at most the bucket depth after the change",
          cap_total - bytes_at_change <= longint'(cfg.bw_burst));
    check("rate zero: no page left locked", lock_used == '0);

    // nothing moves for the page left behind, a demand read passes
    bytes_at_change = cap_total;
    make_far(9, 32'h0909_0001, 1000 + 8 * 90, 900);
    fwd_seed[60] = 32'h0909_0001;
    fwd_count[60] = 0;
    demand(JobPromoteRead, 9, 60, 0, 63);
    base = unlocks[9];
    wait_unlocks(9, base + 1, 3000);
    settle(3000);
    check("rate zero: demand read done", pages[9].state == PageNear && fwd_count[60] == 64);
    check("rate zero: no background byte", cap_total == bytes_at_change);
    check("rate zero: the page waits unlocked",
          !page_locked(stuck_page) && pages[stuck_page].state == PageNear);

    // and a rate lets the next one run
    cfg.bw_bytes = 32'd8192;
    cfg.bw_burst = 32'd8192;
    background(JobDemote, stuck_page);
    wait_unlocks(stuck_page, unlocks[stuck_page] + 1, 5000);
    check("rate zero: the demotion ran once the rate was set", pages[stuck_page].state == PageFar);
  endtask

  // Cap registers cut to nothing right after a background job has started.
  // The job never waits for the bucket, so it ends and unlocks within its
  // own bound.
  task automatic test_cap_cut_under_job();
    int frame;
    int base;
    int commits_before;
    int start;
    cfg.low_watermark  = '0;
    cfg.high_watermark = '0;
    cfg.bw_bytes = 32'd8192;
    cfg.bw_burst = 32'd16384;
    settle(3000);

    // background promotion, depth cut below a job
    make_far(29, 32'h2929_0001, 1000 + 8 * 140, 3000);
    base = unlocks[29];
    commits_before = commits[29];
    background(JobPromoteBg, 29);
    while (!page_locked(29)) @(posedge clk);
    cfg.bw_burst = 32'd4096;
    start = cycle;
    wait_unlocks(29, base + 1, int'(cfg.job_timeout) + 2000);
    $display("cap cut: background promotion unlocked %0d cycles after the cut", cycle - start);
    check($sformatf("cap cut: background promotion committed (state %s, %0d commits)",
                    pages[29].state.name(), commits[29]),
          pages[29].state == PageNear && commits[29] == commits_before + 1);

    // demotion, rate and depth cut to zero
    cfg.bw_bytes = 32'd8192;
    cfg.bw_burst = 32'd16384;
    settle(3000);
    frame = free_frame();
    take_frame(frame);
    make_near(30, 32'h3030_0001, frame, 1'b0);
    base = unlocks[30];
    background(JobDemote, 30);
    while (!page_locked(30)) @(posedge clk);
    cfg.bw_bytes = 32'd0;
    cfg.bw_burst = 32'd0;
    start = cycle;
    wait_unlocks(30, base + 1, int'(cfg.job_timeout) + 2000);
    $display("cap cut: demotion unlocked %0d cycles after the cut", cycle - start);
    check("cap cut: demotion committed", pages[30].state == PageFar);
    check("cap cut: bucket keeps no level above the reservations",
          u_dut.u_bucket.level_q <= 33'(u_dut.u_bucket.reserved));

    pages[29] = '0;
    pages[30] = '0;
    cfg.bw_bytes = 32'd1 << 16;
    cfg.bw_burst = 32'd1 << 16;
  endtask

  // A full bucket and a lowered depth. The level is cut to the new depth at
  // once, so only one job of 7,680 bytes gets a reservation, and every
  // 1,024-cycle window stays within the rate plus the new depth.
  task automatic test_depth_clamp();
    logic taken;
    int frame;
    int first_base;
    longint level;
    cfg.low_watermark  = '0;
    cfg.high_watermark = '0;
    cfg.bw_bytes = 32'd4096;
    cfg.bw_burst = 32'd16384;
    settle(5000);
    level = longint'(u_dut.u_bucket.level_q);
    check($sformatf("depth clamp: bucket full at %0d bytes", level), level == 16384);
    @(negedge clk);
    cfg.bw_burst = 32'd8192;
    repeat (4) @(negedge clk);
    level = longint'(u_dut.u_bucket.level_q);
    check($sformatf("depth clamp: level %0d after the depth write", level), level <= 8192);
    cap_restart();
    cap_watch = 1'b1;

    // the first demotion gets its reservation, the second not before a refill
    frame = free_frame();
    take_frame(frame);
    make_near(30, 32'h3030_0002, frame, 1'b0);
    first_base = unlocks[30];
    background(JobDemote, 30);
    frame = free_frame();
    take_frame(frame);
    make_near(31, 32'h3131_0002, frame, 1'b0);
    reserve_background(200, taken);
    check("depth clamp: no second reservation from the clamped bucket", !taken);
    reserve_background(20000, taken);
    check("depth clamp: second reservation after refills", taken);
    start_background(JobDemote, 31);
    wait_unlocks(30, first_base + 1, 10000);
    wait_unlocks(31, unlocks[31] + 1, 10000);
    check("depth clamp: both demotions committed",
          pages[30].state == PageFar && pages[31].state == PageFar);
    settle(1100);
    cap_watch = 1'b0;
    $display("depth clamp: worst window %0d bytes for a cap of %0d", cap_worst,
             cfg.bw_bytes + cfg.bw_burst);
    pages[30] = '0;
    pages[31] = '0;
    cfg.bw_bytes = 32'd1 << 16;
    cfg.bw_burst = 32'd1 << 16;
  endtask

  // Background jobs under a small rate, with demand reads in between. The
  // background bytes of every 1,024-cycle window stay within rate plus depth.
  task automatic test_bandwidth_cap();
    int start;
    longint total;
    cap_restart();
    cap_watch = 1'b1;
    start = cycle;
    for (int round = 0; round < 6; round++) begin
      int pages_used[3];
      int targets[3];
      pages_used[0] = 16 + 2 * (round % 2);
      pages_used[1] = 17 + 2 * (round % 2);
      pages_used[2] = 24 + round % 4;
      foreach (pages_used[index]) targets[index] = unlocks[pages_used[index]] + 1;
      demote_page(pages_used[0], 32'h0000_2200 + 32'(round) * 32'h53);
      make_far(pages_used[1], 32'h2200_0000 + round, 1000 + 8 * (100 + round), 800 + 500 * round);
      background(JobPromoteBg, pages_used[1]);
      make_far(pages_used[2], 32'h2400_0000 + round, 1000 + 8 * (120 + round), 1500);
      fwd_seed[61] = 32'h2400_0000 + round;
      demand(JobPromoteRead, pages_used[2], 61, 0, 3);
      wait_unlocks(pages_used[2], targets[2], 3000);
      check("bandwidth cap: demand read done", pages[pages_used[2]].state == PageNear);
      wait_unlocks(pages_used[0], targets[0], 10000);
      wait_unlocks(pages_used[1], targets[1], 10000);
      check("bandwidth cap: demotion done", pages[pages_used[0]].state == PageFar);
      check("bandwidth cap: background promotion done", pages[pages_used[1]].state == PageNear);
      foreach (pages_used[index]) begin
        if (pages[pages_used[index]].state == PageNear) begin
          frame_pool.push_back(int'(pages[pages_used[index]].frame));
          frame_free_map[pages[pages_used[index]].frame] = 1'b1;
        end
        pages[pages_used[index]] = '0;
      end
    end
    settle(500);
    cap_watch = 1'b0;
    total = cap_total;
    $display("bandwidth cap: %0d background bytes in %0d cycles, worst window %0d for a cap of %0d",
             total, cycle - start, cap_worst, cfg.bw_bytes + cfg.bw_burst);
    check("bandwidth cap: the jobs moved more than two windows' worth", total > 2 * 16384);
    check("bandwidth cap: a window held more than half a refill", cap_worst > 4096);
    cfg.bw_bytes = 32'd1 << 16;
    cfg.bw_burst = 32'd1 << 16;
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.page_count = PageCountW'(Pages);
    cfg.frame_base = FrameBase;
    cfg.frame_count = FrameCountW'(Frames);
    cfg.bw_bytes = 32'd1 << 16;
    cfg.bw_burst = 32'd1 << 16;
    cfg.job_timeout = 32'd3000;
    cfg.sweep_interval = 16'd4;
    cfg.retry_backstop = 16'd200;
    decomp_hang = 1'b0;
    hang_seed = 32'hFFFF_FFFF;
    decode_aborted = 1'b0;
    lock_used = '0;
    lock_background = '0;
    abort_flag = '0;
    sweep_start = '0;
    near_w_beat = 0;
    far_w_beat = 0;
    far_w_error = 1'b0;
    for (int page = 0; page < Pages; page++) begin
      pages[page]   = '0;
      unlocks[page] = 0;
      setrefs[page] = 0;
      commits[page] = 0;
    end
    for (int job = 0; job < Jobs; job++) lock_page[job] = -1;
    for (int frame = 0; frame < Frames; frame++) begin
      frame_writes_open[frame] = 0;
      if (frame < PoolFrames) frame_pool.push_back(frame);
      frame_free_map[frame] = (frame < PoolFrames);
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    test_writer_first_turn();
    test_promote_read();
    test_far_crossing();
    test_zero_fill();
    test_serve();
    test_slow_frame_pop();
    test_far_slverr();
    test_crc_error();
    test_near_write_error();
    test_timeout();
    test_concurrent();
    test_sweep();
    test_demotion_abort();
    test_preempt();
    test_demotion_failures();
    test_drains();
    test_stress();
    test_rate_zero();
    test_bandwidth_cap();
    test_cap_cut_under_job();
    test_depth_clamp();

    settle(500);
    check("no job left", lock_used == '0 && job_slot_free == '1);
    $display("%0d checks, %0d errors, %0d reports", checks, errors, reports.size());
    if (errors != 0) $fatal(1, "tb_migrate FAILED");
    $display("tb_migrate PASSED");
    $finish;
  end

  // Job table dump when two jobs share a far slot
  always @(negedge clk) begin
    if (rst_n && u_dut.slot_shared) begin
      for (int j = 0; j < Jobs; j++)
      $display(
          "job %0d active %0d kind %s page %0d far %0d slot %0d/%0d",
          j,
          u_dut.ctl[j].active,
          u_dut.ctl[j].kind.name(),
          u_dut.ctl[j].page,
          u_dut.ctl[j].far_sector,
          u_dut.ctl[j].slot_valid,
          u_dut.ctl[j].slot_sector
      );
    end
  end

  initial begin
    #4000000;
    $fatal(1, "tb_migrate timed out at cycle %0d", cycle);
  end
endmodule
