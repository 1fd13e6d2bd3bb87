// Self-checking bench of the allocator against an ownership model and a near-tier model
module tb_alloc;
  import mtc_pkg::*;

  localparam int unsigned LineAddrW = NearAddrW - 6;
  localparam logic [NearAddrW-1:0] RingBase = 37'h0_0001_0000;
  localparam logic [NearAddrW-1:0] BitmapBase = 37'h0_0002_0000;
  localparam int unsigned Frames = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;
  int   near_requests = 0;
  longint unsigned reset_cycle = 0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // DUT
  mtc_cfg_t        cfg;
  alloc_req_t      req;
  logic            req_ready;
  alloc_rsp_t      rsp;
  alloc_free_t     free_req;
  logic            free_ready;
  logic            frame_avail;
  logic            frame_freed;
  logic            slot_freed;
  logic [ClassW-1:0] slot_freed_class;
  logic [FrameCountW-1:0] free_frames;
  alloc_cmd_t      cmd;
  alloc_cmd_done_t cmd_done;
  near_req_t       near_req;
  near_rsp_t       near_rsp;
  err_report_t     err;

  mtc_alloc dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .req_i        (req),
    .req_ready_o  (req_ready),
    .rsp_o        (rsp),
    .free_i       (free_req),
    .free_ready_o (free_ready),
    .frame_avail_o(frame_avail),
    .frame_freed_o(frame_freed),
    .slot_freed_o(slot_freed),
    .slot_freed_class_o(slot_freed_class),
    .free_frames_o(free_frames),
    .cmd_i        (cmd),
    .cmd_done_o   (cmd_done),
    .near_req_o   (near_req),
    .near_rsp_i   (near_rsp),
    .err_o        (err)
  );

  // ---------------------------------------------------------------------------
  // Near-tier model: random ready, random latency, reordering across IDs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [NearIdW-1:0]   id;
    logic [LineAddrW-1:0] line;
    longint unsigned      due;
  } pending_t;

  logic [NearDataW-1:0] memory[logic [LineAddrW-1:0]];
  pending_t             reads[$];
  pending_t             writes[$];
  pending_t             responses[$];
  int                   ready_percent = 70;
  int                   max_latency = 30;
  int                   error_percent = 0;
  longint               error_line = -1;

  function automatic logic [NearDataW-1:0] line_value(input logic [LineAddrW-1:0] line);
    return memory.exists(line) ? memory[line] : '0;
  endfunction

  function automatic logic [LineAddrW-1:0] line_of(input logic [NearAddrW-1:0] address);
    return address[NearAddrW-1:6];
  endfunction

  function automatic int pick(ref pending_t queue[$]);
    int eligible[$];
    for (int index = 0; index < queue.size(); index++) begin
      bit older_same_id = 0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (queue[earlier].id == queue[index].id) older_same_id = 1;
      end
      if (!older_same_id && queue[index].due <= cycle) eligible.push_back(index);
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(0, eligible.size() - 1)];
  endfunction

  int r_pick = -1;
  int b_pick = -1;
  int read_errors_sent = 0;
  int write_errors_sent = 0;

  always @(negedge clk) begin
    near_rsp = '0;
    if (rst_n) begin
      near_rsp.ar_ready = ($urandom_range(0, 99) < ready_percent);
      near_rsp.aw_ready = ($urandom_range(0, 99) < ready_percent);
      near_rsp.w_ready  = ($urandom_range(0, 99) < ready_percent) && writes.size() > 0;
      r_pick = pick(reads);
      if (r_pick >= 0) begin
        near_rsp.r_valid = 1'b1;
        near_rsp.r.id    = reads[r_pick].id;
        near_rsp.r.data  = line_value(reads[r_pick].line);
        near_rsp.r.resp  = ($urandom_range(0, 99) < error_percent
                            || longint'(reads[r_pick].line) == error_line) ? RespSlverr : RespOkay;
        near_rsp.r.last  = 1'b1;
      end
      b_pick = pick(responses);
      if (b_pick >= 0) begin
        near_rsp.b_valid = 1'b1;
        near_rsp.b.id    = responses[b_pick].id;
        near_rsp.b.resp  = ($urandom_range(0, 99) < error_percent) ? RespSlverr : RespOkay;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // ready rises one cycle after reset, before any read or write can be issued
      if (cycle > reset_cycle + 1) check(near_req.r_ready && near_req.b_ready, "R and B ready held high");
      if (near_rsp.r_valid && longint'(reads[r_pick].line) == error_line) error_line = -1;
      if (near_rsp.r_valid) reads.delete(r_pick);
      if (near_rsp.b_valid) responses.delete(b_pick);
      if (near_rsp.r_valid && near_rsp.r.resp != RespOkay) read_errors_sent++;
      if (near_rsp.b_valid && near_rsp.b.resp != RespOkay) write_errors_sent++;
      if ((near_req.ar_valid && near_rsp.ar_ready) || (near_req.aw_valid && near_rsp.aw_ready)) begin
        near_requests++;
      end
      if (near_req.ar_valid && near_rsp.ar_ready) begin
        check(near_req.ar.len == 0 && near_req.ar.size == SizeLine && near_req.ar.addr[5:0] == 0,
              "single-line AR");
        reads.push_back('{near_req.ar.id, line_of(near_req.ar.addr),
                          cycle + longint'($urandom_range(2, max_latency))});
      end
      if (near_req.aw_valid && near_rsp.aw_ready) begin
        check(near_req.aw.len == 0 && near_req.aw.size == SizeLine && near_req.aw.addr[5:0] == 0,
              "single-line AW");
        writes.push_back('{near_req.aw.id, line_of(near_req.aw.addr), 0});
      end
      if (near_req.w_valid && near_rsp.w_ready) begin
        pending_t write;
        logic [NearDataW-1:0] value;
        write = writes.pop_front();
        value = line_value(write.line);
        for (int index = 0; index < NearDataW / 8; index++) begin
          if (near_req.w.strb[index]) value[8*index+:8] = near_req.w.data[8*index+:8];
        end
        memory[write.line] = value;
        check(near_req.w.last, "W last");
        responses.push_back('{write.id, write.line,
                              cycle + longint'($urandom_range(1, max_latency))});
      end
    end else begin
      reads.delete();
      writes.delete();
      responses.delete();
    end
  end

  // ---------------------------------------------------------------------------
  // Layout helpers, written from the allocator section of the specification
  // ---------------------------------------------------------------------------
  function automatic longint unsigned slot_count(input int size_class);
    return (size_class == 0) ? longint'(cfg.frame_count) : longint'(cfg.class_slot_count[size_class]);
  endfunction

  function automatic longint unsigned ring_address(input int size_class, input longint unsigned position);
    longint unsigned lines = 0;
    for (int below = 0; below < size_class; below++) lines += (slot_count(below) + 15) / 16;
    return longint'(cfg.ring_base) + 128 + 64 * lines + 4 * position;
  endfunction

  function automatic longint unsigned bitmap_address(input int size_class, input longint unsigned index);
    longint unsigned lines = 0;
    for (int below = 0; below < size_class; below++) lines += (slot_count(below) + 511) / 512;
    return longint'(cfg.bitmap_base) + 64 * lines + index / 8;
  endfunction

  function automatic logic [7:0] peek_byte(input longint unsigned address);
    logic [NearDataW-1:0] value;
    value = line_value(LineAddrW'(address >> 6));
    return value[8*(address%64)+:8];
  endfunction

  function automatic void poke_byte(input longint unsigned address, input logic [7:0] data);
    logic [NearDataW-1:0] value;
    value = line_value(LineAddrW'(address >> 6));
    value[8*(address%64)+:8] = data;
    memory[LineAddrW'(address >> 6)] = value;
  endfunction

  function automatic logic [31:0] peek_word(input longint unsigned address);
    return {peek_byte(address + 3), peek_byte(address + 2), peek_byte(address + 1), peek_byte(address)};
  endfunction

  function automatic void poke_word(input longint unsigned address, input logic [31:0] data);
    for (int index = 0; index < 4; index++) poke_byte(address + index, data[8*index+:8]);
  endfunction

  function automatic bit bitmap_bit(input int size_class, input longint unsigned index);
    logic [7:0] value;
    value = peek_byte(bitmap_address(size_class, index));
    return value[index%8];
  endfunction

  function automatic void set_bitmap_bit(input int size_class, input longint unsigned index, input bit value);
    logic [7:0] data;
    data = peek_byte(bitmap_address(size_class, index));
    data[index%8] = value;
    poke_byte(bitmap_address(size_class, index), data);
  endfunction

  function automatic longint unsigned first_sector(input int size_class, input longint unsigned index);
    if (size_class == 0) return index;
    return longint'(cfg.class_sector_base[size_class]) + size_class * index;
  endfunction

  // ---------------------------------------------------------------------------
  // Ownership model
  // ---------------------------------------------------------------------------
  bit       owned[8][longint unsigned];
  int       expected_class[$];
  err_report_t reports[$];
  int       freed_frames = 0;
  longint unsigned last_free_cycle[8];
  int       empty_answers = 0;

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      reports.push_back(err);
    end
    if (rst_n && frame_freed) freed_frames++;
    if (rst_n && rsp.valid) begin
      int size_class;
      check(expected_class.size() > 0, "answer without a request");
      size_class = expected_class.pop_front();
      check(int'(rsp.size_class) == size_class, $sformatf("answer class %0d, expected %0d",
                                                          rsp.size_class, size_class));
      if (rsp.ok) begin
        check(!owned[size_class].exists(longint'(rsp.index)),
              $sformatf("class %0d slot %0d handed out twice", size_class, rsp.index));
        check(longint'(rsp.index) < slot_count(size_class),
              $sformatf("class %0d slot %0d past the slot count", size_class, rsp.index));
        check(longint'(rsp.sector) == first_sector(size_class, longint'(rsp.index)),
              $sformatf("class %0d slot %0d sector %0d", size_class, rsp.index, rsp.sector));
        owned[size_class][longint'(rsp.index)] = 1;
      end else begin
        longint unsigned free_now;
        free_now = slot_count(size_class) - owned[size_class].num();
        empty_answers++;
        if (expected_empty[size_class] > 0) begin
          expected_empty[size_class]--;
        end else if (error_percent == 0) begin
          check(free_now == 0 || cycle - last_free_cycle[size_class] < 2000,
                $sformatf("class %0d answered empty with %0d slots free", size_class, free_now));
        end
      end
    end
  end

  int expected_empty[8];

  // ---------------------------------------------------------------------------
  // Answer time. A request presented while its class's prefetch holds a slot
  // must be answered within AnswerLimit cycles.
  // ---------------------------------------------------------------------------
  localparam int unsigned AnswerLimit = 4;

  typedef struct {
    longint unsigned shown;
    longint unsigned taken;
    bit              from_prefetch;
  } timing_t;

  timing_t         timings[$];
  bit              request_shown = 0;
  longint unsigned request_since = 0;
  bit              request_fast = 0;
  int              fast_answers = 0;
  longint unsigned fast_worst = 0;
  longint unsigned taken_worst = 0;

  function automatic bit prefetch_holds_slot(input int size_class);
    return dut.u_prefetch.count_q[size_class] != '0 && dut.layout_ready && !dut.cmd_active;
  endfunction

  function automatic bit in_prefetch(input int size_class, input longint unsigned index);
    for (int entry = 0; entry < PrefetchDepth; entry++) begin
      if (dut.u_prefetch.valid_q[size_class][entry]
          && longint'(dut.u_prefetch.slot_q[size_class][entry]) == index) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      timings.delete();
      request_shown = 0;
    end else begin
      if (req.valid && !request_shown) begin
        request_shown = 1;
        request_since = cycle;
        request_fast  = prefetch_holds_slot(int'(req.size_class));
      end
      if (req.valid && req_ready) begin
        timings.push_back('{shown: request_since, taken: cycle, from_prefetch: request_fast});
        request_shown = 0;
      end
      if (rsp.valid && timings.size() > 0) begin
        timing_t timing;
        timing = timings.pop_front();
        if (cycle - timing.taken > taken_worst) taken_worst = cycle - timing.taken;
        if (timing.from_prefetch) begin
          fast_answers++;
          if (cycle - timing.shown > fast_worst) fast_worst = cycle - timing.shown;
          check(cycle - timing.shown <= AnswerLimit,
                $sformatf("answer %0d cycles after a request that found its prefetch holding a slot",
                          cycle - timing.shown));
        end
      end
    end
  end

  // Request and free drivers, fed by queues so that requests can go back to back
  int          alloc_queue[$];
  alloc_free_t free_queue[$];

  always @(negedge clk) begin
    req      = '0;
    free_req = '0;
    if (rst_n && alloc_queue.size() > 0) begin
      req.valid      = 1'b1;
      req.size_class = ClassW'(alloc_queue[0]);
    end
    if (rst_n && free_queue.size() > 0) free_req = free_queue[0];
  end

  always @(posedge clk) begin
    if (rst_n && req.valid && req_ready) begin
      expected_class.push_back(alloc_queue.pop_front());
    end
    if (rst_n && free_req.valid && free_ready) begin
      last_free_cycle[free_req.size_class] = cycle;
      void'(free_queue.pop_front());
    end
  end

  task automatic allocate(input int size_class);
    alloc_queue.push_back(size_class);
    if ($urandom_range(0, 3) == 0) wait_queues();
  endtask

  task automatic wait_queues();
    while (alloc_queue.size() > 0 || free_queue.size() > 0) @(posedge clk);
  endtask

  task automatic release_sector(input int size_class, input longint unsigned sector);
    free_queue.push_back('{valid: 1'b1, size_class: ClassW'(size_class), location: SectorW'(sector)});
    last_free_cycle[size_class] = cycle;
    if ($urandom_range(0, 3) == 0) wait_queues();
  endtask

  task automatic release_slot(input int size_class, input longint unsigned index, input bit model = 1);
    if (model) owned[size_class].delete(index);
    release_sector(size_class, first_sector(size_class, index));
  endtask

  task automatic settle(input int cycles = 400);
    wait_queues();
    repeat (cycles) @(posedge clk);
    check(expected_class.size() == 0, "every request answered");
  endtask

  task automatic run_command(input alloc_cmd_e op, output bit failed);
    @(negedge clk);
    cmd = '{valid: 1'b1, op: op};
    @(negedge clk);
    cmd = '0;
    failed = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      @(posedge clk);
      if (cmd_done.valid) begin
        failed = cmd_done.error;
        break;
      end
      if (wait_cycles == 19999) check(0, "command never finished");
    end
  endtask

  task automatic expect_report(input err_code_e code, input logic [31:0] syndrome);
    int found = -1;
    foreach (reports[index]) begin
      if (found < 0 && reports[index].code == code && reports[index].syndrome == syndrome) found = index;
    end
    if (found >= 0) reports.delete(found);
    check(found >= 0, $sformatf("report %s with syndrome %h", code.name(), syndrome));
  endtask

  // ---------------------------------------------------------------------------
  // Save area and layout
  // ---------------------------------------------------------------------------
  task automatic program_layout();
    cfg = '0;
    cfg.frame_count = FrameCountW'(Frames);
    cfg.ring_base   = RingBase;
    cfg.bitmap_base = BitmapBase;
    for (int size_class = 1; size_class < NumClasses; size_class++) begin
      cfg.class_sector_base[size_class] = SectorW'(100000 * size_class + 7);
      cfg.class_slot_count[size_class]  = SectorCountW'(40 + 13 * size_class);
    end
  endtask

  function automatic void write_save(input int size_class, input logic [31:0] head, input logic [31:0] tail,
                                     input logic [31:0] count, input logic [31:0] bump);
    poke_word(longint'(RingBase) + 16 * size_class, head);
    poke_word(longint'(RingBase) + 16 * size_class + 4, tail);
    poke_word(longint'(RingBase) + 16 * size_class + 8, count);
    poke_word(longint'(RingBase) + 16 * size_class + 12, bump);
  endfunction

  // Every slot below bump is owned or in the ring exactly once, the bitmap
  // agrees with ownership, and nothing at or above bump is owned
  task automatic audit_saved_state(input string when);
    for (int size_class = 0; size_class < NumClasses; size_class++) begin
      longint unsigned head, tail, count, bump, slots;
      int in_ring[longint unsigned];
      slots = slot_count(size_class);
      head  = peek_word(longint'(RingBase) + 16 * size_class);
      tail  = peek_word(longint'(RingBase) + 16 * size_class + 4);
      count = peek_word(longint'(RingBase) + 16 * size_class + 8);
      bump  = peek_word(longint'(RingBase) + 16 * size_class + 12);
      check(bump <= slots && count <= slots && (slots == 0 || tail == (head + count) % slots),
            $sformatf("%s: class %0d pointers head %0d tail %0d count %0d bump %0d", when, size_class,
                      head, tail, count, bump));
      for (longint unsigned entry = 0; entry < count; entry++) begin
        longint unsigned index;
        index = peek_word(ring_address(size_class, (head + entry) % slots));
        check(!in_ring.exists(index), $sformatf("%s: class %0d slot %0d twice in the ring", when,
                                                size_class, index));
        check(!owned[size_class].exists(index), $sformatf("%s: class %0d owned slot %0d in the ring",
                                                          when, size_class, index));
        in_ring[index] = 1;
      end
      for (longint unsigned index = 0; index < slots; index++) begin
        bit is_owned;
        is_owned = owned[size_class].exists(index);
        check(bitmap_bit(size_class, index) == is_owned,
              $sformatf("%s: class %0d bitmap bit %0d is %0d", when, size_class, index,
                        bitmap_bit(size_class, index)));
        if (index < bump) begin
          check(is_owned || in_ring.exists(index),
                $sformatf("%s: class %0d slot %0d lost", when, size_class, index));
        end else begin
          check(!is_owned && !in_ring.exists(index),
                $sformatf("%s: class %0d slot %0d above bump %0d in use", when, size_class, index, bump));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic reset_dut();
    rst_n = 1'b0;
    cmd = '0;
    alloc_queue.delete();
    free_queue.delete();
    repeat (5) @(posedge clk);
    check(!req_ready && !free_ready && !near_req.ar_valid && !near_req.aw_valid && !near_req.w_valid
          && !near_req.r_ready && !near_req.b_ready && !rsp.valid && !err.valid && !cmd_done.valid,
          "outputs low in reset");
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  task automatic test_restore_and_preload();
    bit failed;
    memory.delete();
    program_layout();
    for (int size_class = 0; size_class < NumClasses; size_class++) write_save(size_class, 0, 0, 0, 0);

    // frames 0..9 are preloaded pages
    write_save(0, 0, 0, 0, 10);
    for (int index = 0; index < 10; index++) begin
      set_bitmap_bit(0, index, 1);
      owned[0][index] = 1;
    end

    // class 6 ring holds a duplicate, a word with high bits and an index past bump
    write_save(6, 0, 4, 4, 10);
    poke_word(ring_address(6, 0), 3);
    poke_word(ring_address(6, 1), 3);
    poke_word(ring_address(6, 2), 32'h2000_0001);
    poke_word(ring_address(6, 3), 12);
    for (int index = 0; index < 10; index++) begin
      if (index != 3) begin
        set_bitmap_bit(6, index, 1);
        owned[6][index] = 1;
      end
    end

    // nothing moves while the block is disabled and no command runs
    reset_dut();
    near_requests = 0;
    repeat (300) @(posedge clk);
    check(near_requests == 0, $sformatf("%0d near requests before the enable", near_requests));
    run_command(AllocCmdRestore, failed);
    check(!failed, "restore without error");
    cfg.enable = 1'b1;
    repeat (200) @(posedge clk);
    check(free_frames == FrameCountW'(Frames - 10), $sformatf("free frames %0d after restore", free_frames));
    check(frame_avail, "frames available after restore");

    // class 6: the three bad ring entries are dropped on their way into the
    // prefetch, so the requests see slot 3 and then the bump pointer
    expect_report(ErrAllocDoubleUse, {3'd6, 29'd3});
    expect_report(ErrAllocRange, {3'd6, 29'd1});
    expect_report(ErrAllocRange, {3'd6, 29'd12});
    for (int request = 0; request < 5; request++) allocate(6);
    settle();
    check(owned[6].exists(3) && owned[6].exists(10) && owned[6].exists(11) && owned[6].exists(12)
          && owned[6].exists(13), "class 6 served slot 3 and slots 10 to 13");
    check(empty_answers == 0, "no empty answer from class 6");
  endtask

  task automatic test_drain_frames();
    int earlier;
    longint unsigned frames[$];
    for (int request = 0; request < Frames - 10; request++) allocate(0);
    settle();
    check(owned[0].num() == Frames, $sformatf("all %0d frames owned, %0d seen", Frames, owned[0].num()));
    check(!frame_avail && free_frames == 0, "no frame left");
    allocate(0);
    settle(100);

    // free every frame: the prefetch fills and the rest goes to the ring
    earlier = freed_frames;
    foreach (owned[0][index]) frames.push_back(index);
    frames.shuffle();
    foreach (frames[index]) release_slot(0, frames[index]);
    settle(1500);
    check(freed_frames - earlier == Frames, $sformatf("%0d frame_freed pulses", freed_frames - earlier));
    check(free_frames == FrameCountW'(Frames), $sformatf("free frames %0d after freeing all", free_frames));

    // and take them all again through refills
    for (int request = 0; request < Frames; request++) allocate(0);
    settle(1500);
    check(owned[0].num() == Frames, $sformatf("all frames owned again, %0d seen", owned[0].num()));
  endtask

  task automatic test_random_traffic(input int operations);
    for (int step = 0; step < operations; step++) begin
      int size_class;
      size_class = $urandom_range(0, 7);
      if (owned[size_class].num() > 0 && $urandom_range(0, 99) < 45) begin
        longint unsigned keys[$];
        foreach (owned[size_class][index]) keys.push_back(index);
        release_slot(size_class, keys[$urandom_range(0, keys.size() - 1)]);
      end else begin
        allocate(size_class);
      end
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);

      // a disable and enable pulse restarts the layout settle with traffic in flight
      if ($urandom_range(0, 199) == 0) begin
        @(negedge clk);
        cfg.enable = 1'b0;
        @(negedge clk);
        cfg.enable = 1'b1;
      end
    end
    settle(2000);
  endtask

  task automatic test_faults();
    longint unsigned keys[$];
    longint unsigned victim;
    int reports_before;

    // double free of a slot that is already free
    allocate(2);
    settle();
    foreach (owned[2][index]) keys.push_back(index);
    victim = keys[0];
    release_slot(2, victim);
    settle();
    release_slot(2, victim, 0);
    settle();
    expect_report(ErrAllocDoubleFree, {3'd2, SectorW'(victim)});

    // a sector that does not start a slot
    release_sector(3, first_sector(3, 1) + 1);
    settle();
    expect_report(ErrAllocRange, {3'd3, SectorW'(first_sector(3, 1) + 1)});

    // a sector below the class region
    release_sector(5, longint'(cfg.class_sector_base[5]) - 5);
    settle();
    expect_report(ErrAllocRange, {3'd5, SectorW'(longint'(cfg.class_sector_base[5]) - 5)});

    // a slot past the end of the class
    release_slot(7, slot_count(7), 0);
    settle();
    expect_report(ErrAllocRange, {3'd7, SectorW'(slot_count(7))});

    check(reports.size() == 0, $sformatf("%0d unexpected reports", reports.size()));
  endtask

  task automatic test_save_and_restore();
    bit failed;
    longint unsigned frames[$];
    cfg.enable = 1'b0;
    run_command(AllocCmdSave, failed);
    check(!failed, "save without error");
    audit_saved_state("after save");

    // reset in place and come back from the save area
    reset_dut();
    run_command(AllocCmdRestore, failed);
    check(!failed, "restore after reset without error");
    cfg.enable = 1'b1;
    repeat (40) @(posedge clk);
    check(free_frames == FrameCountW'(Frames - owned[0].num()),
          $sformatf("free frames %0d after restore, model %0d", free_frames, Frames - owned[0].num()));
    for (int request = owned[0].num(); request < Frames; request++) allocate(0);
    settle(1500);
    check(owned[0].num() == Frames, "every frame reachable after restore");
    test_random_traffic(600);
    cfg.enable = 1'b0;
    run_command(AllocCmdSave, failed);
    check(!failed, "second save without error");
    audit_saved_state("after second save");
  endtask

  // Error responses drop slots but never hand one out twice
  task automatic test_near_errors();
    bit failed;
    cfg.enable = 1'b1;
    repeat (40) @(posedge clk);
    error_percent = 5;
    ready_percent = 70;
    max_latency = 30;
    read_errors_sent = 0;
    write_errors_sent = 0;
    test_random_traffic(1500);
    settle(200);
    check(reports.size() > 0, "near errors reported");
    check(read_errors_sent > 0 && write_errors_sent > 0, "read and write errors both injected");
    check(reports.size() == read_errors_sent + write_errors_sent,
          $sformatf("%0d reports for %0d read and %0d write errors", reports.size(), read_errors_sent,
                    write_errors_sent));
    foreach (reports[index]) begin
      check(reports[index].code == ErrNearSlverr, $sformatf("report %s under near errors",
                                                            reports[index].code.name()));
    end
    reports.delete();
    cfg.enable = 1'b0;
    run_command(AllocCmdSave, failed);
    error_percent = 0;
    settle(200);
    reports.delete();
  endtask

  // Back-to-back requests into a filled prefetch
  task automatic test_prefetch_answer();
    int answers_before;
    longint unsigned start;
    for (int size_class = 0; size_class < NumClasses; size_class++) begin
      // give back slots where the class is nearly used up
      while (slot_count(size_class) - owned[size_class].num() < 8) begin
        longint unsigned keys[$];
        foreach (owned[size_class][index]) keys.push_back(index);
        release_slot(size_class, keys[$urandom_range(0, keys.size() - 1)]);
      end
      wait_queues();
      start = cycle;
      while (dut.u_prefetch.count_q[size_class] < 4 && cycle - start < 5000) @(posedge clk);
      check(dut.u_prefetch.count_q[size_class] >= 4,
            $sformatf("class %0d prefetch holds %0d slots", size_class, dut.u_prefetch.count_q[size_class]));
      answers_before = fast_answers;
      @(negedge clk);
      for (int request = 0; request < 4; request++) alloc_queue.push_back(size_class);
      repeat (4 + AnswerLimit + 1) @(posedge clk);
      check(alloc_queue.size() == 0 && expected_class.size() == 0,
            $sformatf("class %0d: four requests answered back to back", size_class));
      check(fast_answers - answers_before == 4, $sformatf("class %0d: %0d answers timed from the prefetch",
                                                  size_class, fast_answers - answers_before));
    end
    settle();
  endtask

  // Frees of slots that sit in the prefetch, where the bitmap bit is set
  task automatic test_prefetch_double_free();
    longint unsigned victim;
    longint unsigned twice_freed;
    longint unsigned unused_slot;
    longint unsigned start;
    bit found;

    // a slot handed out, freed into the prefetch, then freed again
    allocate(5);
    settle();
    victim = 0;
    foreach (owned[5][index]) victim = index;
    release_slot(5, victim);
    settle();
    check(in_prefetch(5, victim), $sformatf("class 5 slot %0d went back to the prefetch", victim));
    check(bitmap_bit(5, victim) == 1, "a slot freed into the prefetch keeps its bitmap bit");
    release_slot(5, victim, 0);
    settle();
    expect_report(ErrAllocDoubleFree, {3'd5, SectorW'(victim)});
    check(in_prefetch(5, victim), "the double free left the prefetch entry in place");

    // two frees of one slot back to back, the second while the first is still
    // in its bitmap check
    allocate(4);
    settle();
    foreach (owned[4][index]) twice_freed = index;
    owned[4].delete(twice_freed);
    for (int copy = 0; copy < 2; copy++) begin
      free_queue.push_back('{valid: 1'b1, size_class: ClassW'(4),
                             location: SectorW'(first_sector(4, twice_freed))});
    end
    settle();
    expect_report(ErrAllocDoubleFree, {3'd4, SectorW'(twice_freed)});
    check(in_prefetch(4, twice_freed), $sformatf("class 4 slot %0d went back to the prefetch",
                                                 twice_freed));

    // a slot that came in from the bump pointer or the ring and was never handed out
    start = cycle;
    found = 0;
    while (!found && cycle - start < 5000) begin
      for (int entry = 0; entry < PrefetchDepth && !found; entry++) begin
        if (dut.u_prefetch.valid_q[3][entry]) begin
          unused_slot = longint'(dut.u_prefetch.slot_q[3][entry]);
          found = !owned[3].exists(unused_slot);
        end
      end
      if (!found) @(posedge clk);
    end
    check(found, "class 3 prefetch holds a slot");
    release_slot(3, unused_slot, 0);
    settle();
    expect_report(ErrAllocDoubleFree, {3'd3, SectorW'(unused_slot)});

    // both slots are handed out once more, and only once
    for (int request = 0; request < 40; request++) begin
      allocate(5);
      allocate(4);
      allocate(3);
    end
    settle(2000);
    check(owned[5].exists(victim) && owned[4].exists(twice_freed) && owned[3].exists(unused_slot),
          "the double-freed slots were handed out once");
    check(reports.size() == 0, $sformatf("%0d unexpected reports", reports.size()));
  endtask

  // An error response on a ring refill read drops the entries of that line and
  // is reported with the class and the line address, and one on a save line
  // read fails the restore and reports the line number
  task automatic test_read_error_reports();
    bit failed;
    longint unsigned ring_line;
    int answers_before;
    memory.delete();
    reports.delete();
    for (int size_class = 0; size_class < NumClasses; size_class++) owned[size_class].delete();
    program_layout();
    for (int size_class = 0; size_class < NumClasses; size_class++) write_save(size_class, 0, 0, 0, 0);
    write_save(5, 0, 4, 4, 10);
    for (int entry = 0; entry < 4; entry++) poke_word(ring_address(5, entry), entry);
    for (int index = 4; index < 10; index++) begin
      set_bitmap_bit(5, index, 1);
      owned[5][index] = 1;
    end

    // the second save line fails: the restore reports line 1 and ends with an error
    reset_dut();
    error_line = longint'(line_of(RingBase)) + 1;
    run_command(AllocCmdRestore, failed);
    check(failed, "restore with a failed save line ends with an error");
    repeat (20) @(posedge clk);
    expect_report(ErrNearSlverr, {3'd0, 29'd1});
    foreach (reports[index]) $display("report %s syndrome %h", reports[index].code.name(), reports[index].syndrome);
    check(reports.size() == 0, $sformatf("%0d further reports after the failed restore", reports.size()));

    // a clean restore, then the refill read of class 5 fails
    reset_dut();
    run_command(AllocCmdRestore, failed);
    check(!failed, "restore without error");
    ring_line = ring_address(5, 0) >> 6;
    error_line = longint'(ring_line);
    cfg.enable = 1'b1;
    repeat (400) @(posedge clk);
    check(error_line < 0, "the refill read of class 5 was answered");
    expect_report(ErrNearSlverr, {3'd5, SectorW'(ring_line)});
    check(reports.size() == 0, $sformatf("%0d further reports after the refill error", reports.size()));

    // slots 0 to 3 went with the line, so class 5 hands out 10 onwards
    answers_before = empty_answers;
    for (int request = 0; request < 3; request++) allocate(5);
    settle();
    check(owned[5].exists(10) && owned[5].exists(11) && owned[5].exists(12),
          "class 5 continued from the bump pointer");
    for (int index = 0; index < 4; index++) begin
      check(!owned[5].exists(index), $sformatf("class 5 slot %0d of the failed line stayed out", index));
    end
    check(empty_answers == answers_before, "no empty answer from class 5");
  endtask

  initial begin
    #4000000;
    $fatal(1, "tb_alloc: watchdog expired at cycle %0d", cycle);
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (last_free_cycle[index]) last_free_cycle[index] = 0;
    foreach (expected_empty[index]) expected_empty[index] = 0;

    test_restore_and_preload();
    $display("tb_alloc: restore and preload done at cycle %0d", cycle);
    test_drain_frames();
    $display("tb_alloc: frame drain done at cycle %0d", cycle);
    test_random_traffic(3000);
    $display("tb_alloc: random traffic done at cycle %0d", cycle);
    test_faults();
    $display("tb_alloc: faults done at cycle %0d", cycle);
    test_prefetch_answer();
    test_prefetch_double_free();
    $display("tb_alloc: prefetch answer and double free done at cycle %0d", cycle);
    ready_percent = 30;
    max_latency = 80;
    test_random_traffic(1500);
    $display("tb_alloc: slow random traffic done at cycle %0d", cycle);
    test_save_and_restore();
    check(reports.size() == 0, $sformatf("%0d unexpected reports", reports.size()));
    test_near_errors();
    test_read_error_reports();

    check(fast_answers > 100, $sformatf("only %0d answers timed from a filled prefetch", fast_answers));
    $display("tb_alloc: %0d answers from a filled prefetch, worst %0d cycles from request to answer",
             fast_answers, fast_worst);
    $display("tb_alloc: worst %0d cycles from handshake to answer", taken_worst);
    $display("tb_alloc: %0d checks, %0d errors, %0d empty answers", checks, errors, empty_answers);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end
endmodule
