// Self-checking bench of the metadata unit, with a near-tier model that
// reorders and fails responses and a page-level model of the table
module tb_meta;
  import mtc_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // ---------------------------------------------------------------------------
  logic    clk = 1'b0;
  logic    rst_n = 1'b0;
  longint  cycle = 0;
  int      errors = 0;
  int      checks = 0;
  string   test_name;

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("[%0d] FAIL %s", cycle, what);
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  mtc_cfg_t    cfg;
  meta_req_t   host_req;
  logic        host_ready;
  meta_rsp_t   host_rsp;
  meta_req_t   mig_req;
  logic        mig_ready;
  meta_rsp_t   mig_rsp;
  meta_req_t   ctrl_req;
  logic        ctrl_ready;
  meta_rsp_t   ctrl_rsp;
  meta_wake_t  wake;
  job_start_t  job_start;
  logic [Jobs-1:0] job_slot_free;
  logic        frame_avail;
  logic        frame_wait;
  logic        frame_freed;
  alloc_free_t free_out;
  logic        free_ready;
  near_req_t   near_req;
  near_rsp_t   near_rsp;
  err_report_t err;
  logic        clean;

  mtc_meta u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .host_req_i      (host_req),
    .host_req_ready_o(host_ready),
    .host_rsp_o      (host_rsp),
    .host_stale_i    (1'b0),
    .mig_req_i       (mig_req),
    .mig_req_ready_o (mig_ready),
    .mig_rsp_o       (mig_rsp),
    .ctrl_req_i      (ctrl_req),
    .ctrl_req_ready_o(ctrl_ready),
    .ctrl_rsp_o      (ctrl_rsp),
    .wake_o          (wake),
    .job_start_o     (job_start),
    .job_slot_free_i (job_slot_free),
    .frame_avail_i   (frame_avail),
    .frame_wait_i    (frame_wait),
    .frame_freed_i   (frame_freed),
    .free_o          (free_out),
    .free_ready_i    (free_ready),
    .near_req_o      (near_req),
    .near_rsp_i      (near_rsp),
    .err_o           (err),
    .clean_o         (clean)
  );

  // ---------------------------------------------------------------------------
  // Entry code, written from the code definition
  // ---------------------------------------------------------------------------
  int code_position [EntryDataW];

  initial begin
    int data_index = 0;
    for (int candidate = 1; candidate < 128; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        code_position[data_index] = candidate;
        data_index++;
      end
    end
  end

  function automatic logic [127:0] encode(input meta_fields_t fields);
    logic [127:0] word;
    logic [6:0]   check;
    word  = {8'd0, fields};
    check = '0;
    for (int index = 0; index < EntryDataW; index++) begin
      if (fields[index]) check ^= 7'(code_position[index]);
    end
    word[126:120] = check;
    word[127]     = ^word[126:0];
    return word;
  endfunction

  // 0 clean, 1 single error, 2 uncorrectable
  function automatic int decode_status(input logic [127:0] word);
    logic [6:0] syndrome;
    syndrome = word[126:120];
    for (int index = 0; index < EntryDataW; index++) begin
      if (word[index]) syndrome ^= 7'(code_position[index]);
    end
    if (^word) return 1;
    return (syndrome == '0) ? 0 : 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and addresses
  // ---------------------------------------------------------------------------
  localparam longint TableBase = 64'h20_0000;
  localparam int FrameCount = 2048;
  localparam int SlotCount = 256;

  function automatic longint entry_address(input int page);
    return TableBase + 16 * longint'(page);
  endfunction

  function automatic longint line_of(input longint address);
    return address >> 6;
  endfunction

  task automatic set_config(input int page_count);
    cfg = '0;
    cfg.enable      = 1'b1;
    cfg.page_count  = PageCountW'(page_count);
    cfg.table_base  = NearAddrW'(TableBase);
    cfg.frame_base  = NearAddrW'(64'h100_0000);
    cfg.frame_count = FrameCountW'(FrameCount);
    for (int size_class = 1; size_class < NumClasses; size_class++) begin
      cfg.class_sector_base[size_class] = SectorW'(size_class * 32'h1_0000);
      cfg.class_slot_count[size_class]  = SectorCountW'(SlotCount);
    end
    cfg.retry_backstop = 16'd64;
  endtask

  // ---------------------------------------------------------------------------
  // Near tier model: writes land when their B is sent, so two writes in flight
  // to one line can land in either order. With +w_early the memory takes W
  // beats at any time, before their AW too, and raises AWREADY only a cycle
  // after it has seen AWVALID with WVALID or with beats of the AW already
  // taken.
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [NearTagW-1:0] id;
    longint              address;
    longint              due;
  } read_t;

  typedef struct {
    logic [NearTagW-1:0] id;
    longint              address;
    int                  beats;
    int                  received;
    logic [511:0]        data [64];
    logic [63:0]         strb [64];
    longint              due;
  } write_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    bit           last;
  } beat_t;

  logic [511:0] memory [longint];
  read_t        reads [$];
  write_t       writes_open [$];
  write_t       writes_done [$];
  beat_t        beats_early [$];
  bit           w_early = 1'b0;
  bit           aw_seen_with_w = 1'b0;
  int           early_beat_count = 0;
  int           read_failures [longint];
  int           write_failures [longint];
  int           random_failures [longint];
  int           read_latency_min = 4;
  int           read_latency_max = 40;
  int           write_latency_min = 4;
  int           write_latency_max = 60;
  int           write_fail_percent = 0;
  int           near_aw_count = 0;
  int           near_ar_count = 0;
  longint       watch_line = -1;
  int           watch_aw_count = 0;
  int           watch_ar_count = 0;

  function automatic logic [127:0] memory_entry(input int page);
    longint address;
    logic [511:0] line;
    address = entry_address(page);
    line = memory.exists(line_of(address)) ? memory[line_of(address)] : '0;
    return line[(address[5:4])*128 +: 128];
  endfunction

  task automatic store_entry(input int page, input logic [127:0] word);
    longint address;
    logic [511:0] line;
    address = entry_address(page);
    line = memory.exists(line_of(address)) ? memory[line_of(address)] : '0;
    line[(address[5:4])*128 +: 128] = word;
    memory[line_of(address)] = line;
  endtask

  function automatic longint random_due(input int low, input int high);
    return cycle + longint'($urandom_range(low, high));
  endfunction

  // Drive the memory side of the near port for this cycle
  task automatic near_drive();
    near_rsp = '0;
    near_rsp.ar_ready = ($urandom_range(0, 7) != 0);
    if (w_early) begin
      near_rsp.aw_ready = aw_seen_with_w && ($urandom_range(0, 7) != 0);
      near_rsp.w_ready  = ($urandom_range(0, 5) != 0);
    end else begin
      near_rsp.aw_ready = ($urandom_range(0, 7) != 0);
      near_rsp.w_ready  = (writes_open.size() != 0) && ($urandom_range(0, 5) != 0);
    end

    // One read answer, picked at random among those due
    begin
      int picks [$];
      foreach (reads[index]) if (reads[index].due <= cycle) picks.push_back(index);
      if (picks.size() != 0) begin
        int index;
        longint line;
        index = picks[$urandom_range(0, picks.size() - 1)];
        line = line_of(reads[index].address);
        near_rsp.r_valid = 1'b1;
        near_rsp.r.id    = NearIdW'(reads[index].id);
        near_rsp.r.data  = memory.exists(line) ? memory[line] : '0;
        near_rsp.r.resp  = RespOkay;
        near_rsp.r.last  = 1'b1;
        if (read_failures.exists(line) && read_failures[line] > 0) begin
          read_failures[line]--;
          near_rsp.r.resp = RespSlverr;
          near_rsp.r.data = {16{32'hdead_beef}};
        end
        reads.delete(index);
      end
    end

    // One write answer; the data lands now unless the answer is an error
    begin
      int picks [$];
      foreach (writes_done[index]) if (writes_done[index].due <= cycle) picks.push_back(index);
      if (picks.size() != 0) begin
        int index;
        longint line;
        bit failed;
        index = picks[$urandom_range(0, picks.size() - 1)];
        line = line_of(writes_done[index].address);
        failed = 1'b0;
        if (write_failures.exists(line) && write_failures[line] > 0) begin
          write_failures[line]--;
          failed = 1'b1;
        end else if (write_fail_percent != 0 && int'($urandom_range(0, 99)) < write_fail_percent) begin
          if (!random_failures.exists(line)) random_failures[line] = 0;
          if (random_failures[line] < 2) begin
            random_failures[line]++;
            failed = 1'b1;
          end
        end
        if (!failed) begin
          if (random_failures.exists(line)) random_failures[line] = 0;
          for (int beat = 0; beat < writes_done[index].beats; beat++) begin
            logic [511:0] old;
            old = memory.exists(line + beat) ? memory[line + beat] : '0;
            for (int byte_index = 0; byte_index < 64; byte_index++) begin
              if (writes_done[index].strb[beat][byte_index]) begin
                old[byte_index*8+:8] = writes_done[index].data[beat][byte_index*8+:8];
              end
            end
            memory[line + beat] = old;
          end
        end
        near_rsp.b_valid = 1'b1;
        near_rsp.b.id    = NearIdW'(writes_done[index].id);
        near_rsp.b.resp  = failed ? RespSlverr : RespOkay;
        writes_done.delete(index);
      end
    end
  endtask

  // Beats taken go to the oldest accepted AW that still needs them
  task automatic match_beats();
    while (beats_early.size() != 0 && writes_open.size() != 0) begin
      beat_t beat;
      int index;
      beat = beats_early.pop_front();
      index = writes_open[0].received;
      writes_open[0].data[index] = beat.data;
      writes_open[0].strb[index] = beat.strb;
      writes_open[0].received++;
      expect_true(beat.last == (writes_open[0].received == writes_open[0].beats), "W last");
      if (writes_open[0].received == writes_open[0].beats) begin
        write_t done;
        done = writes_open.pop_front();
        done.due = random_due(write_latency_min, write_latency_max);
        writes_done.push_back(done);
      end
    end
  endtask

  task automatic near_observe();
    bit aw_fire;
    bit presented_open;
    aw_fire = near_req.aw_valid && near_rsp.aw_ready;
    presented_open = near_req.aw_valid && beats_early.size() < int'(near_req.aw.len) + 1;
    if (near_req.w_valid) begin
      expect_true(writes_open.size() != 0 || presented_open, "W beat only for an AW presented or accepted");
    end
    if (writes_open.size() == 0 && presented_open) begin
      expect_true(near_req.w_valid, "W offered while its AW is presented");
    end
    aw_seen_with_w = near_req.aw_valid && !aw_fire && (near_req.w_valid || beats_early.size() != 0);
    if (near_req.ar_valid && near_rsp.ar_ready) begin
      read_t read;
      expect_true(near_req.ar.len == 0 && near_req.ar.size == SizeLine && near_req.ar.burst == BurstIncr,
                  "metadata read is one full line");
      expect_true(near_req.ar.addr[5:0] == '0, "metadata read is line aligned");
      read.id      = near_req.ar.id[NearTagW-1:0];
      read.address = longint'(near_req.ar.addr);
      read.due     = random_due(read_latency_min, read_latency_max);
      reads.push_back(read);
      near_ar_count++;
      if (line_of(read.address) == watch_line) watch_ar_count++;
    end
    if (near_req.aw_valid && near_rsp.aw_ready) begin
      write_t write;
      expect_true(near_req.aw.size == SizeLine && near_req.aw.burst == BurstIncr, "write burst form");
      expect_true((longint'(near_req.aw.addr[11:6]) + longint'(near_req.aw.len)) < 64,
                  "write burst stays in 4 KiB");
      write.id       = near_req.aw.id[NearTagW-1:0];
      write.address  = longint'(near_req.aw.addr);
      write.beats    = int'(near_req.aw.len) + 1;
      write.received = 0;
      writes_open.push_back(write);
      match_beats();
      near_aw_count++;
      if (line_of(write.address) == watch_line) watch_aw_count++;
    end
    if (near_req.w_valid && near_rsp.w_ready) begin
      if (writes_open.size() == 0) early_beat_count++;
      beats_early.push_back('{data: near_req.w.data, strb: near_req.w.strb, last: near_req.w.last});
      match_beats();
    end
    if (beats_early.size() != 0) begin
      expect_true(near_req.aw_valid && !aw_fire && beats_early.size() <= int'(near_req.aw.len) + 1,
                  "W beats taken ahead of any AW presented");
    end
    if (near_rsp.r_valid) expect_true(near_req.r_ready, "R accepted");
    if (near_rsp.b_valid) expect_true(near_req.b_ready, "B accepted");
  endtask

  function automatic bit near_idle();
    return reads.size() == 0 && writes_open.size() == 0 && writes_done.size() == 0 && beats_early.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Page model: the fields every page must show, with the reference bit ignored
  // ---------------------------------------------------------------------------
  meta_fields_t gold [int];
  int           corrupt_code [int];
  int           reports_seen [int];
  int           page_total;

  typedef struct {
    bit        valid;
    int        page;
    job_kind_e kind;
    bit        abort;
  } lock_model_t;

  lock_model_t locks [Jobs];

  function automatic meta_fields_t comparable(input meta_fields_t fields);
    meta_fields_t masked;
    masked = fields;
    masked.referenced = 1'b0;
    return masked;
  endfunction

  function automatic int locked_job(input int page);
    for (int job = 0; job < Jobs; job++) if (locks[job].valid && locks[job].page == page) return job;
    return -1;
  endfunction

  // Lock entries a new job could take
  function automatic int free_entries();
    int count;
    count = 0;
    for (int job = 0; job < Jobs; job++) if (!locks[job].valid && job_slot_free[job]) count++;
    return count;
  endfunction

  function automatic meta_fields_t random_near();
    meta_fields_t fields;
    fields = '0;
    fields.state = PageNear;
    fields.frame = FrameW'($urandom_range(0, FrameCount - 1));
    fields.incompressible = ($urandom_range(0, 3) == 0);
    return fields;
  endfunction

  function automatic meta_fields_t random_far();
    meta_fields_t fields;
    int size_class;
    fields = '0;
    size_class = $urandom_range(1, 7);
    fields.state      = PageFar;
    fields.size_class = ClassW'(size_class);
    fields.sector     = SectorW'(size_class * 32'h1_0000 + size_class * $urandom_range(0, SlotCount - 1));
    fields.length     = StreamLenW'($urandom_range((size_class - 1) * 512 + 1, size_class * 512));
    fields.crc        = $urandom();
    return fields;
  endfunction

  function automatic meta_fields_t random_fields();
    int pick;
    meta_fields_t fields;
    pick = $urandom_range(0, 9);
    fields = '0;
    if (pick < 4) fields = random_near();
    else if (pick < 6) fields = '0;
    else if (pick < 9) fields = random_far();
    else begin
      fields = ($urandom_range(0, 1) != 0) ? random_near() : random_far();
      fields.state = PageQuarantined;
      fields.incompressible = ($urandom_range(0, 1) != 0) && fields.size_class == 0;
    end
    fields.referenced = ($urandom_range(0, 1) != 0);
    return fields;
  endfunction

  task automatic load_table(input int pages);
    page_total = pages;
    gold.delete();
    corrupt_code.delete();
    reports_seen.delete();
    memory.delete();
    for (int page = 0; page < pages; page++) begin
      gold[page] = random_fields();
      store_entry(page, encode(gold[page]));
    end
  endtask

  // Corrupt one stored entry; the page model says what the unit must make of it
  task automatic corrupt(input int page, input err_code_e code);
    logic [127:0] word;
    int first;
    int second;
    meta_fields_t fields;
    word = encode(gold[page]);
    first = $urandom_range(0, 127);
    second = (first + $urandom_range(1, 127)) % 128;
    unique case (code)
      ErrMetaCorrected: word[first] = ~word[first];
      ErrMetaUncorrected: begin
        word[first] = ~word[first];
        word[second] = ~word[second];
      end
      ErrMetaRange: begin
        fields = random_far();
        unique case ($urandom_range(0, 6))
          0: fields.size_class = '0;
          1: fields.length = '0;
          2: fields.length = StreamLenW'(int'(fields.size_class) * 512 + 1);
          3: fields.sector = SectorW'(int'(fields.size_class) * 32'h1_0000 + int'(fields.size_class) * SlotCount);
          4: fields.reserved = 15'h1;
          5: begin
            fields.size_class = ClassW'($urandom_range(2, 7));
            fields.sector = SectorW'(int'(fields.size_class) * 32'h1_0000 + int'(fields.size_class) * 5
                                     + $urandom_range(1, int'(fields.size_class) - 1));
            fields.length = 12'd100;
          end
          default: begin
            fields = random_near();
            fields.frame = FrameW'(FrameCount + $urandom_range(0, 100));
          end
        endcase
        if (fields.size_class == 3'd0 && fields.state == PageFar && fields.length == 0) fields.length = 12'd1;
        word = encode(fields);
      end
      default: ;
    endcase
    store_entry(page, word);
    corrupt_code[page] = int'(code);
    if (code != ErrMetaCorrected) gold[page] = quarantined();
  endtask

  function automatic meta_fields_t quarantined();
    meta_fields_t fields;
    fields = '0;
    fields.state = PageQuarantined;
    return fields;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests and answers
  // ---------------------------------------------------------------------------
  typedef struct {
    longint    due;
    meta_req_t req;
  } expected_t;

  expected_t   expected [3][$];
  meta_req_t   port_queue [3][$];
  meta_rsp_t   last_rsp [3];
  longint      last_rsp_cycle [3];
  int          answered [3];
  meta_rsp_t   long_rsp;
  bit          long_rsp_seen;
  alloc_free_t frees_expected [$];
  int          err_count [err_code_e];
  int          retry_count [8];
  int          read_held_back;
  int          dropped_count [2];
  bit          check_model = 1'b1;

  // Wake-ups seen, for the directed tests, and the one of the cycle before
  meta_wake_t  wake_log [$];
  meta_wake_t  wake_before = '0;
  job_start_t  job_log [$];

  function automatic meta_req_t make_req(input meta_op_e op, input int page, input int tag);
    meta_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.op    = op;
    req.page  = PageW'(page);
    req.tag   = MetaTagW'(tag);
    req.last_line = LineW'(63);
    return req;
  endfunction

  task automatic requests_drive();
    host_req = (port_queue[0].size() != 0) ? port_queue[0][0] : '0;
    mig_req  = (port_queue[1].size() != 0) ? port_queue[1][0] : '0;
    ctrl_req = (port_queue[2].size() != 0) ? port_queue[2][0] : '0;
  endtask

  task automatic requests_observe();
    logic [2:0] ready;
    meta_req_t  req [3];
    ready = {ctrl_ready, mig_ready, host_ready};
    req[0] = host_req;
    req[1] = mig_req;
    req[2] = ctrl_req;
    expect_true($countones(ready & {req[2].valid, req[1].valid, req[0].valid}) <= 1, "one request per cycle");
    for (int port = 0; port < 3; port++) begin
      if (req[port].valid && ready[port]) begin
        expected_t entry;
        entry.due = cycle + 2;
        entry.req = req[port];
        if (req[port].op != MetaFlush && req[port].op != MetaInit) expected[port].push_back(entry);
        void'(port_queue[port].pop_front());
      end
    end
  endtask

  // Answers, checked against the page model in pipeline order
  task automatic check_answer(input int port, input meta_rsp_t rsp, input meta_req_t req);
    int page;
    int job;
    meta_fields_t model;
    page = int'(req.page);
    model = gold.exists(page) ? gold[page] : '0;
    job = locked_job(page);
    if (!check_model) return;

    unique case (req.op)
      MetaLookupRead, MetaLookupWrite: begin
        bit write;
        bit stale;
        write = (req.op == MetaLookupWrite);
        // A host lookup that meets its own fill job, or the failed promotion
        // of its page, in the wake-up of its stage 1 cycle is dropped
        stale = port == 0 && (write ? wake_before.unlock_valid && wake_before.unlock_fail_writes
                                      && wake_before.unlock_page == req.page
                                    : wake_before.fill_job_valid && wake_before.fill_tag == req.tag);
        expect_true((rsp.status == MetaStatAborted) == stale,
                    $sformatf("lookup of page %0d tag %0d answered %0d, stale %0d", page, req.tag,
                              rsp.status, stale));
        if (rsp.status == MetaStatAborted) begin
          expect_true(!job_start.valid, "a dropped lookup starts no job");
          dropped_count[write]++;
        end else if (rsp.status == MetaStatOk) begin
          expect_true(job < 0 || locks[job].kind == JobDemote, $sformatf("page %0d answered Ok while locked", page));
          expect_true(comparable(rsp.fields) == comparable(model) || (write && model.state == PageNear
                      && rsp.fields.incompressible == 1'b0),
                      $sformatf("lookup fields of page %0d: seen %h model %h", page, rsp.fields, model));
          expect_true(model.state != PageFar, $sformatf("FAR page %0d answered Ok", page));
          expect_true(!(write && model.state == PageZero), $sformatf("write to ZERO page %0d answered Ok", page));
          if (write && model.state == PageNear) begin
            gold[page].incompressible = 1'b0;
            if (job >= 0) locks[job].abort = 1'b1;
          end
        end else if (rsp.status == MetaStatJob) begin
          expect_true(!write && model.state == PageFar && job < 0, $sformatf("job answer for page %0d", page));
          expect_true(job_start.valid && int'(job_start.page) == page && job_start.job == rsp.job,
                      "job answer comes with its job start");
        end else if (rsp.status == MetaStatRetry) begin
          retry_count[rsp.reason]++;
          unique case (rsp.reason)
            RetryLocked: expect_true(job >= 0 || (job_start.valid && int'(job_start.page) == page),
                                     $sformatf("RetryLocked on unlocked page %0d", page));
            RetryNoFrame: expect_true(write && !frame_avail && (model.state == PageZero || model.state == PageFar),
                                      $sformatf("RetryNoFrame on page %0d", page));
            RetryNoLock: begin
              expect_true((model.state == PageFar) || (write && model.state == PageZero),
                          $sformatf("RetryNoLock on page %0d", page));
              // A read leaves the last entry while a write waits for a frame
              expect_true(free_entries() == 0 || (!write && frame_wait && free_entries() == 1),
                          $sformatf("RetryNoLock on page %0d with %0d free entries", page, free_entries()));
              if (free_entries() != 0) read_held_back++;
            end
            default: ;
          endcase
        end else begin
          fail($sformatf("lookup status %0d", rsp.status));
        end
      end

      MetaSweepPeek: begin
        if (rsp.status == MetaStatOk) begin
          expect_true(comparable(rsp.fields) == comparable(model), $sformatf("peek fields of page %0d", page));
        end
      end

      MetaLockSweep: begin
        int held;
        int background;
        bit can_lock;
        held = 0;
        background = 0;
        for (int index = 0; index < Jobs; index++) begin
          if (locks[index].valid) held++;
          if (locks[index].valid && (locks[index].kind == JobDemote || locks[index].kind == JobPromoteBg)) background++;
        end
        can_lock = (model.state == req.expect_state) && job < 0 && background < MaxBackgroundJobs;
        if (rsp.status == MetaStatOk) begin
          expect_true(can_lock && job_start.valid && int'(job_start.page) == page
                      && job_start.kind == req.job_kind, $sformatf("sweep lock of page %0d", page));
        end else if (rsp.status == MetaStatFailed) begin
          expect_true(!can_lock || held == Jobs || job_slot_free != '1, $sformatf("sweep lock refused on page %0d", page));
        end
      end

      MetaCommit: begin
        job = int'(req.commit.job);
        if (rsp.status == MetaStatOk) begin
          expect_true(locks[job].valid && !(req.commit.commit_if_clean && locks[job].abort), "commit accepted");
          gold[locks[job].page] = req.commit.fields;
        end else if (rsp.status == MetaStatAborted) begin
          expect_true(locks[job].valid && req.commit.commit_if_clean && locks[job].abort, "commit aborted");
        end else begin
          expect_true(!locks[job].valid, "commit failed");
        end
      end

      MetaUnlock: begin
        job = int'(req.commit.job);
        expect_true(rsp.status == MetaStatOk && locks[job].valid, "unlock");
        expect_true(wake.unlock_valid && int'(wake.unlock_page) == locks[job].page, "unlock wake-up");
        locks[job].valid = 1'b0;
      end

      MetaQuarantine: begin
        if (rsp.status == MetaStatOk) begin
          meta_fields_t next;
          expect_true(job < 0, "quarantine of a locked page");
          next = model;
          if (model.state == PageNear) begin
            next.incompressible = 1'b1;
            next.size_class = '0;
          end else if (model.state == PageFar) begin
            next.incompressible = 1'b0;
          end else if (model.state == PageZero) begin
            next.incompressible = 1'b0;
            next.size_class = '0;
          end
          next.state = PageQuarantined;
          expect_true(comparable(rsp.fields) == comparable(next), $sformatf("quarantine fields of page %0d", page));
          gold[page] = next;
        end else begin
          expect_true(rsp.status != MetaStatRetry || rsp.reason != RetryLocked || job >= 0, "quarantine RetryLocked");
        end
      end

      MetaRelease: begin
        if (rsp.status == MetaStatOk) begin
          alloc_free_t slot;
          expect_true(job < 0, "release of a locked page");
          slot = '0;
          slot.valid = 1'b1;
          if (model.state == PageNear || (model.state == PageQuarantined && model.incompressible)) begin
            slot.location = SectorW'(model.frame);
            frees_expected.push_back(slot);
          end
          if (model.state == PageFar || (model.state == PageQuarantined && model.size_class != '0)) begin
            slot.size_class = model.size_class;
            slot.location = model.sector;
            frees_expected.push_back(slot);
          end
          gold[page] = '0;
        end
      end

      default: ;
    endcase
  endtask

  task automatic answers_observe();
    meta_rsp_t rsp [3];
    rsp[0] = host_rsp;
    rsp[1] = mig_rsp;
    rsp[2] = ctrl_rsp;

    for (int port = 0; port < 3; port++) begin
      if (rsp[port].valid && (rsp[port].op == MetaFlush || rsp[port].op == MetaInit)) begin
        long_rsp = rsp[port];
        long_rsp_seen = 1'b1;
        if (rsp[port].op == MetaInit) begin
          for (int job = 0; job < Jobs; job++) locks[job].valid = 1'b0;
        end
      end else if (rsp[port].valid) begin
        if (expected[port].size() == 0) begin
          fail($sformatf("answer on port %0d with no request", port));
        end else begin
          expected_t head;
          head = expected[port].pop_front();
          expect_true(head.due == cycle, $sformatf("answer on port %0d %0d cycles after its handshake",
                                                   port, cycle - head.due + 2));
          expect_true(rsp[port].tag == head.req.tag && rsp[port].op == head.req.op, "answer echoes tag and op");
          check_answer(port, rsp[port], head.req);
          last_rsp[port] = rsp[port];
          last_rsp_cycle[port] = cycle;
          answered[port]++;
        end
      end
      if (expected[port].size() != 0 && expected[port][0].due < cycle) begin
        fail($sformatf("no answer on port %0d", port));
        void'(expected[port].pop_front());
      end
    end

    // Jobs, after the answers of the same operation
    if (job_start.valid) begin
      int page;
      meta_fields_t model;
      page = int'(job_start.page);
      model = gold.exists(page) ? gold[page] : '0;
      expect_true(!locks[job_start.job].valid && locked_job(page) < 0, $sformatf("job %0d on page %0d", job_start.job, page));
      expect_true(job_slot_free[job_start.job], "job takes a free slot");
      expect_true(!(job_start.kind == JobPromoteRead && frame_wait && free_entries() < 2),
                  $sformatf("read job on page %0d took the last free entry while a write waits", page));
      unique case (job_start.kind)
        JobPromoteRead, JobPromoteWrite, JobPromoteBg:
          expect_true(model.state == PageFar, $sformatf("promotion of non-FAR page %0d", page));
        JobZeroFill: expect_true(model.state == PageZero, $sformatf("zero fill of page %0d", page));
        JobDemote: expect_true(model.state == PageNear, $sformatf("demotion of page %0d", page));
        default: fail("job kind");
      endcase
      expect_true(comparable(job_start.fields) == comparable(model), "job start fields");
      locks[job_start.job] = '{valid: 1'b1, page: page, kind: job_start.kind, abort: 1'b0};
      job_log.push_back(job_start);
    end

    if (wake != '0) wake_log.push_back(wake);
    wake_before = wake;
    if (wake.fill_job_valid) begin
      expect_true(wake.fill_valid && job_start.valid && job_start.job == wake.fill_job
                  && job_start.page == wake.fill_page, "fill job wake-up matches its job start");
    end

    if (free_out.valid && free_ready) begin
      if (frees_expected.size() == 0) begin
        fail("unexpected free");
      end else begin
        alloc_free_t slot;
        slot = frees_expected.pop_front();
        expect_true(free_out.size_class == slot.size_class && free_out.location == slot.location,
                    $sformatf("free class %0d location %h, expected class %0d location %h",
                              free_out.size_class, free_out.location, slot.size_class, slot.location));
      end
    end

    if (err.valid) begin
      int page;
      page = int'(err.page);
      if (!err_count.exists(err.code)) err_count[err.code] = 0;
      err_count[err.code]++;
      if (err.code != ErrMetaWbSlverr) begin
        expect_true(corrupt_code.exists(page) && corrupt_code[page] == int'(err.code)
                    || (corrupt_code.exists(page) && corrupt_code[page] == int'(ErrMetaFillSlverr)),
                    $sformatf("error report code %0d for page %0d", err.code, page));
        expect_true(err.quarantined == (err.code != ErrMetaCorrected), "quarantined flag of a report");
        if (!reports_seen.exists(page)) reports_seen[page] = 0;
        reports_seen[page]++;
        expect_true(reports_seen[page] == 1, $sformatf("page %0d reported twice", page));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  // The models run in one process; a test steps just after each negedge
  bit engine_on = 1'b0;

  longint cycle_limit = 2_000_000;
  int     free_ready_percent = 100;
  bit     verbose = 1'b0;

  task automatic note(input string what);
    if (verbose) $display("[%0d] %s", cycle, what);
  endtask

  always begin
    @(posedge clk);
    #1;
    if (engine_on) begin
      cycle++;
      if (cycle > cycle_limit) $fatal(1, "tb_meta %s ran past %0d cycles", test_name, cycle_limit);
      near_drive();
      requests_drive();
      free_ready = (int'($urandom_range(0, 99)) < free_ready_percent);
    end
    @(negedge clk);
    if (engine_on) begin
      near_observe();
      requests_observe();
      answers_observe();
    end
  end

  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  // Reset, then drive the queued host request in the first cycle out of reset
  task automatic reset_unit(input bit first_request = 1'b0, input int first_page = 0);
    engine_on = 1'b0;
    rst_n = 1'b0;
    host_req = '0;
    mig_req = '0;
    ctrl_req = '0;
    near_rsp = '0;
    frame_freed = 1'b0;
    for (int port = 0; port < 3; port++) begin
      expected[port].delete();
      port_queue[port].delete();
    end
    reads.delete();
    writes_open.delete();
    writes_done.delete();
    beats_early.delete();
    aw_seen_with_w = 1'b0;
    for (int job = 0; job < Jobs; job++) locks[job] = '{valid: 1'b0, page: 0, kind: JobPromoteRead, abort: 1'b0};
    repeat (3) begin
      @(posedge clk);
      #2;
      expect_true(!host_ready && !mig_ready && !ctrl_ready && !near_req.ar_valid && !near_req.aw_valid
                  && !near_req.w_valid && !near_req.r_ready && !near_req.b_ready && !host_rsp.valid
                  && !wake.fill_valid && !job_start.valid && !err.valid && !free_out.valid, "quiet in reset");
    end
    rst_n = 1'b1;
    engine_on = 1'b1;
    if (first_request) port_queue[0].push_back(make_req(MetaLookupRead, first_page, 1));
    cycle++;
    near_drive();
    requests_drive();
    tick();
    if (first_request) expect_true(port_queue[0].size() == 0, "request taken in the first cycle after reset");
  endtask

  // Issue one request and wait for its answer
  task automatic request(input int port, input meta_req_t req, output meta_rsp_t rsp);
    int answered_before;
    answered_before = answered[port];
    port_queue[port].push_back(req);
    for (int count = 0; count < 5000 && answered[port] == answered_before; count++) tick();
    if (answered[port] == answered_before) begin
      fail($sformatf("request op %0d page %0d on port %0d never answered", req.op, req.page, port));
      $fatal(1, "tb_meta %s stuck", test_name);
    end
    rsp = last_rsp[port];
  endtask

  // Issue a flush or init and wait for its answer
  task automatic long_request(input meta_req_t req, output meta_rsp_t rsp, input int limit);
    long_rsp_seen = 1'b0;
    port_queue[2].push_back(req);
    for (int count = 0; count < limit && !long_rsp_seen; count++) tick();
    expect_true(long_rsp_seen, $sformatf("long command %0d answered", req.op));
    rsp = long_rsp;
  endtask

  // A lookup retried until it is answered with something other than a miss
  task automatic lookup(input int page, input bit write, input int tag, output meta_rsp_t rsp);
    for (int attempt = 0; attempt < 40; attempt++) begin
      request(0, make_req(write ? MetaLookupWrite : MetaLookupRead, page, tag | (write ? 128 : 0)), rsp);
      if (rsp.status != MetaStatRetry || rsp.reason != RetryMiss) return;
      for (int count = 0; count < 300; count++) begin
        tick();
        if (wake.fill_valid && int'(wake.fill_page) == page) break;
      end
    end
    fail($sformatf("page %0d never filled", page));
  endtask

  // Bring a page in without letting its fill start a job
  task automatic make_resident(input int page, input int tag);
    meta_rsp_t rsp;
    job_slot_free = '0;
    lookup(page, 1'b0, tag, rsp);
    job_slot_free = '1;
    tick();
  endtask

  task automatic flush_and_compare(input bit compare);
    meta_rsp_t rsp;
    long_request(make_req(MetaFlush, 0, 7), rsp, 200000);
    expect_true(rsp.status == MetaStatOk && rsp.tag == 8'd7, "flush answer");
    expect_true(writes_open.size() == 0 && writes_done.size() == 0 && beats_early.size() == 0,
                "flush answers after every B");
    if (!compare) return;
    for (int page = 0; page < page_total; page++) begin
      logic [127:0] word;
      int status;
      word = memory_entry(page);
      status = decode_status(word);
      if (corrupt_code.exists(page) && !reports_seen.exists(page)) continue;
      expect_true(status == 0, $sformatf("entry of page %0d is not a clean codeword after flush", page));
      expect_true(comparable(word[119:0]) == comparable(gold[page]),
                  $sformatf("table entry of page %0d: seen %h model %h", page, word[119:0], gold[page]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  function automatic int page_in_set(input int set, input int index);
    return set + index * CacheSets;
  endfunction

  task automatic test_basic();
    meta_rsp_t rsp;
    int page;
    int job;
    longint start;
    load_table(8 * CacheSets);

    // Miss, fill, then hits answered in two cycles
    note("Miss, fill, then hits answered in two cycles");
    page = 5;
    gold[page] = random_near();
    store_entry(page, encode(gold[page]));
    request(0, make_req(MetaLookupRead, page, 1), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryMiss, "cold lookup misses");
    start = cycle;
    while (!(wake.fill_valid && int'(wake.fill_page) == page) && cycle < start + 300) tick();
    expect_true(wake.fill_valid && wake.mshr_free && wake.set_valid && int'(wake.set) == page % CacheSets,
                "fill wake-up");
    lookup(page, 1'b0, 2, rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.referenced, "hit sets the reference bit");

    // Back-to-back hits: one accepted every cycle
    note("Back-to-back hits: one accepted every cycle");
    for (int index = 0; index < 16; index++) begin
      gold[index + 64] = random_near();
      store_entry(index + 64, encode(gold[index + 64]));
      lookup(index + 64, 1'b0, 3, rsp);
    end
    for (int index = 0; index < 64; index++) port_queue[0].push_back(make_req(MetaLookupRead, 64 + index % 16, index));
    start = cycle;
    while (port_queue[0].size() != 0) tick();
    expect_true(cycle - start == 64, $sformatf("64 hits took %0d cycles", cycle - start));
    run(4);

    // FAR read: the lookup takes the lock and starts the job
    note("FAR read: the lookup takes the lock and starts the job");
    page = 300;
    gold[page] = random_far();
    store_entry(page, encode(gold[page]));
    make_resident(page, 8);
    request(0, make_req(MetaLookupRead, page, 9), rsp);
    expect_true(rsp.status == MetaStatJob, "FAR read starts a job");
    job = int'(rsp.job);
    request(0, make_req(MetaLookupRead, page, 10), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryLocked, "second read waits on the lock");
    request(0, make_req(MetaLookupWrite, page, 11 | 128), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryLocked, "write waits on the lock");
    begin
      meta_req_t req;
      req = make_req(MetaUnlock, 0, 1);
      req.commit.job = JobW'(job);
      request(1, req, rsp);
      expect_true(rsp.status == MetaStatOk, "unlock");
    end

    // Write to a ZERO page: no frame, no lock, then a zero-fill job
    note("Write to a ZERO page: no frame, no lock, then a zero-fill job");
    page = 301;
    gold[page] = '0;
    store_entry(page, encode(gold[page]));
    lookup(page, 1'b0, 12, rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageZero, "ZERO read answers Ok");
    frame_avail = 1'b0;
    tick();
    request(0, make_req(MetaLookupWrite, page, 13 | 128), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryNoFrame && job_log.size() == 1,
                "write without a frame creates no job");
    frame_avail = 1'b1;
    job_slot_free = '0;
    tick();
    request(0, make_req(MetaLookupWrite, page, 14 | 128), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryNoLock, "write without a lock entry");
    job_slot_free = '1;
    tick();
    request(0, make_req(MetaLookupWrite, page, 15 | 128), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryLocked && job_log.size() == 2
                && job_log[1].kind == JobZeroFill, "write to ZERO creates a zero-fill job");
    begin
      meta_req_t req;
      meta_fields_t fields;
      fields = random_near();
      req = make_req(MetaCommit, 0, 2);
      req.commit.job = job_log[1].job;
      req.commit.fields = fields;
      request(1, req, rsp);
      expect_true(rsp.status == MetaStatOk, "zero-fill commit");
      req = make_req(MetaUnlock, 0, 3);
      req.commit.job = job_log[1].job;
      request(1, req, rsp);
      request(0, make_req(MetaLookupWrite, page, 16 | 128), rsp);
      expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageNear && rsp.fields.frame == fields.frame,
                  "write replays against the committed NEAR page");
    end

    // Demotion: a host write sets the abort flag and the clean commit is refused
    note("Demotion: a host write sets the abort flag and the clean commit is refused");
    page = 302;
    gold[page] = random_near();
    store_entry(page, encode(gold[page]));
    lookup(page, 1'b0, 17, rsp);
    begin
      meta_req_t req;
      req = make_req(MetaLockSweep, page, 4);
      req.expect_state = PageFar;
      req.job_kind = JobDemote;
      request(1, req, rsp);
      expect_true(rsp.status == MetaStatFailed, "sweep lock with a stale state fails");
      req.expect_state = PageNear;
      request(1, req, rsp);
      expect_true(rsp.status == MetaStatOk, "sweep lock");
      job = int'(rsp.job);
      request(0, make_req(MetaLookupRead, page, 18), rsp);
      expect_true(rsp.status == MetaStatOk, "read of a page under demotion");
      request(0, make_req(MetaLookupWrite, page, 19 | 128), rsp);
      expect_true(rsp.status == MetaStatOk, "write of a page under demotion");
      req = make_req(MetaCommit, 0, 5);
      req.commit.job = JobW'(job);
      req.commit.commit_if_clean = 1'b1;
      req.commit.fields = random_far();
      request(1, req, rsp);
      expect_true(rsp.status == MetaStatAborted, "commit after a host write is aborted");
      req = make_req(MetaUnlock, 0, 6);
      req.commit.job = JobW'(job);
      request(1, req, rsp);
    end

    // Cold FAR read: the fill starts the job for the request that missed
    note("Cold FAR read: the fill starts the job for the request that missed");
    page = 303;
    gold[page] = random_far();
    store_entry(page, encode(gold[page]));
    request(0, make_req(MetaLookupRead, page, 20), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryMiss, "cold FAR read misses");
    start = cycle;
    while (!(wake.fill_valid && int'(wake.fill_page) == page) && cycle < start + 300) tick();
    expect_true(wake.fill_job_valid && wake.fill_tag == 8'd20 && job_start.valid
                && job_start.kind == JobPromoteRead && job_start.fwd_tag == 6'd20, "fill starts the demand job");
    job = int'(wake.fill_job);
    tick();
    begin
      meta_req_t req;
      req = make_req(MetaUnlock, 0, 7);
      req.commit.job = JobW'(job);
      request(1, req, rsp);
    end

    // Four locked pages pin a set
    note("Four locked pages pin a set");
    for (int index = 0; index < 4; index++) begin
      page = page_in_set(40, index);
      gold[page] = random_far();
      store_entry(page, encode(gold[page]));
      make_resident(page, 29);
      request(0, make_req(MetaLookupRead, page, 30 + index), rsp);
      expect_true(rsp.status == MetaStatJob, "lock in a set");
    end
    page = page_in_set(40, 4);
    gold[page] = random_near();
    store_entry(page, encode(gold[page]));
    request(0, make_req(MetaLookupRead, page, 40), rsp);
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetrySetPinned, "pinned set refuses a miss");
    begin
      meta_req_t req;
      for (int index = 0; index < 4; index++) begin
        req = make_req(MetaUnlock, 0, 8);
        req.commit.job = JobW'(locked_job(page_in_set(40, index)));
        request(1, req, rsp);
      end
    end
    lookup(page, 1'b0, 41, rsp);
    expect_true(rsp.status != MetaStatRetry, "set usable after unlock");

    // Quarantine and release
    note("Quarantine and release");
    page = 304;
    gold[page] = random_near();
    store_entry(page, encode(gold[page]));
    lookup(page, 1'b0, 42, rsp);
    request(2, make_req(MetaQuarantine, page, 1), rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageQuarantined, "quarantine");
    request(0, make_req(MetaLookupRead, page, 43), rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageQuarantined, "quarantined page reads as such");
    request(2, make_req(MetaRelease, page, 2), rsp);
    expect_true(rsp.status == MetaStatOk, "release");
    page = 305;
    gold[page] = random_far();
    store_entry(page, encode(gold[page]));
    make_resident(page, 44);
    request(2, make_req(MetaRelease, page, 3), rsp);
    expect_true(rsp.status == MetaStatOk, "release of a FAR page");
    run(20);
    expect_true(frees_expected.size() == 0, "every release free seen");

    // Each operation must see the flags written by the one a cycle ahead of
    // it, which the flag RAM itself returns only a cycle later
    note("Back-to-back writes and reads in one set");
    for (int index = 0; index < 2; index++) begin
      page = page_in_set(306, index);
      gold[page] = random_near();
      gold[page].incompressible = 1'b1;
      store_entry(page, encode(gold[page]));
      lookup(page, 1'b0, 45, rsp);
    end
    port_queue[0].push_back(make_req(MetaLookupWrite, page_in_set(306, 0), 46 | 128));
    port_queue[0].push_back(make_req(MetaLookupRead, page_in_set(306, 0), 47));
    port_queue[0].push_back(make_req(MetaLookupWrite, page_in_set(306, 1), 48 | 128));
    port_queue[0].push_back(make_req(MetaLookupRead, page_in_set(306, 0), 49));
    port_queue[0].push_back(make_req(MetaLookupRead, page_in_set(306, 1), 50));
    start = cycle;
    while (port_queue[0].size() != 0) tick();
    expect_true(cycle - start == 5, $sformatf("5 hits in one set took %0d cycles", cycle - start));
    run(4);

    flush_and_compare(1'b1);
  endtask

  task automatic test_errors();
    meta_rsp_t rsp;
    int pages [$];
    load_table(4 * CacheSets);
    for (int index = 0; index < 40; index++) begin
      int page;
      err_code_e code;
      page = 7 * index + 3;
      code = (index % 4 == 0) ? ErrMetaCorrected : (index % 4 == 1) ? ErrMetaUncorrected
           : (index % 4 == 2) ? ErrMetaRange : ErrMetaFillSlverr;
      if (code == ErrMetaFillSlverr) begin
        read_failures[line_of(entry_address(page))] = 1;
        corrupt_code[page] = int'(code);
        gold[page] = quarantined();
      end else begin
        corrupt(page, code);
      end
      pages.push_back(page);
    end
    foreach (pages[index]) begin
      lookup(pages[index], 1'b0, index, rsp);
      expect_true(reports_seen.exists(pages[index]), $sformatf("page %0d reported", pages[index]));
      if (corrupt_code[pages[index]] == int'(ErrMetaCorrected)) begin
        expect_true(rsp.fields.state == gold[pages[index]].state, "corrected entry used");
      end else begin
        expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageQuarantined, "bad entry quarantined");
      end
    end
    // The neighbours of a failed line read must not be affected
    flush_and_compare(1'b1);
  endtask

  task automatic test_wbfail();
    meta_rsp_t rsp;
    int page;
    int neighbour;
    load_table(4 * CacheSets);
    page = 17;
    neighbour = 17 + 64;
    gold[page] = random_near();
    gold[page].incompressible = 1'b1;
    store_entry(page, encode(gold[page]));
    gold[neighbour] = random_near();
    store_entry(neighbour, encode(gold[neighbour]));

    // Dirty the page, then fail its write-back four times
    lookup(neighbour, 1'b0, 6, rsp);
    lookup(page, 1'b1, 1, rsp);
    expect_true(rsp.status == MetaStatOk && !rsp.fields.incompressible, "write clears incompressible");
    write_failures[line_of(entry_address(page))] = 4;
    for (int index = 1; index <= 4; index++) begin
      lookup(page_in_set(page, index), 1'b0, 2, rsp);
      run(2);
    end
    run(600);
    expect_true(err_count.exists(ErrMetaWbSlverr) && err_count[ErrMetaWbSlverr] == 1, "write-back failure reported once");

    // Pages whose entries share the failed 4 KiB block now fill as QUARANTINED
    check_model = 1'b0;
    lookup(page, 1'b0, 3, rsp);
    expect_true(rsp.fields.state == PageQuarantined, "entry of a failed block quarantined");
    request(0, make_req(MetaLookupRead, neighbour, 4), rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageQuarantined,
                "cached neighbour in a failed block reads as quarantined");
    lookup(300, 1'b0, 5, rsp);
    expect_true(rsp.fields.state == gold[300].state, "page outside the failed block unaffected");
    expect_true(err_count[ErrMetaWbSlverr] == 1, "no further report for the same range");
    check_model = 1'b1;
  endtask

  // A dirty entry evicted and missed again before its write-back lands comes
  // back from the victim buffer. The table line still holds the old entry.
  task automatic test_victim();
    meta_rsp_t rsp;
    int page;
    load_table(8 * CacheSets);
    page = 23;
    gold[page] = random_near();
    gold[page].incompressible = 1'b1;
    store_entry(page, encode(gold[page]));
    lookup(page, 1'b0, 1, rsp);
    lookup(page, 1'b1, 2, rsp);
    expect_true(rsp.status == MetaStatOk && !rsp.fields.incompressible, "write clears incompressible");

    // Write-backs held back far longer than the refill takes
    write_latency_min = 3000;
    write_latency_max = 3000;
    watch_line = line_of(entry_address(page));
    watch_aw_count = 0;
    for (int index = 1; index <= 12 && watch_aw_count == 0; index++) begin
      make_resident(page_in_set(page, index), 3);
      run(4);
    end
    expect_true(watch_aw_count == 1, "dirty entry evicted and written back once");

    watch_ar_count = 0;
    lookup(page, 1'b0, 4, rsp);
    expect_true(rsp.status == MetaStatOk && comparable(rsp.fields) == comparable(gold[page]),
                $sformatf("refill of page %0d: seen %h model %h", page, rsp.fields, gold[page]));
    expect_true(watch_ar_count == 0, "refill of a victim read the stale table line");
    watch_line = -1;

    write_latency_min = 4;
    write_latency_max = 60;
    flush_and_compare(1'b1);
  endtask

  // A page's old write-back must never land after a newer one
  task automatic test_reorder();
    meta_rsp_t rsp;
    meta_req_t req;
    int page;
    int job;
    load_table(4 * CacheSets);
    page = 9;
    gold[page] = '0;
    gold[page].incompressible = 1'b0;
    store_entry(page, encode(gold[page]) ^ 128'h1);
    corrupt_code[page] = int'(ErrMetaCorrected);
    for (int index = 1; index <= 8; index++) begin
      gold[page_in_set(page, index)] = random_near();
      store_entry(page_in_set(page, index), encode(gold[page_in_set(page, index)]));
    end
    write_latency_min = 300;
    write_latency_max = 400;

    // The corrected ZERO entry is dirty; evict it
    lookup(page, 1'b0, 1, rsp);
    for (int index = 1; index <= 4; index++) lookup(page_in_set(page, index), 1'b0, 2, rsp);
    run(10);
    expect_true(writes_done.size() + writes_open.size() != 0, "first write-back held by the memory");

    // Refill from the victim buffer, write, commit NEAR and evict again
    near_ar_count = 0;
    lookup(page, 1'b1, 3, rsp);
    expect_true(near_ar_count == 0, "refill served from the victim buffer");
    expect_true(rsp.status == MetaStatRetry && rsp.reason == RetryLocked, "write to ZERO takes a job");
    job = int'(job_log[job_log.size() - 1].job);
    req = make_req(MetaCommit, 0, 1);
    req.commit.job = JobW'(job);
    req.commit.fields = random_near();
    request(1, req, rsp);
    req = make_req(MetaUnlock, 0, 2);
    req.commit.job = JobW'(job);
    request(1, req, rsp);
    expect_true(writes_done.size() != 0, "first write-back still pending at the second eviction");
    for (int index = 5; index <= 8; index++) lookup(page_in_set(page, index), 1'b0, 4, rsp);
    write_latency_min = 4;
    write_latency_max = 400;
    run(2000);
    expect_true(comparable(memory_entry(page)[119:0]) == comparable(gold[page]), "newest entry landed last");
    flush_and_compare(1'b1);
  endtask

  task automatic test_init();
    meta_rsp_t rsp;
    int pages;
    pages = 37;
    load_table(64);

    // Save guard flag: set by a hit that dirties an entry, cleared by a flush
    flush_and_compare(1'b0);
    run(4);
    expect_true(clean, "clean after a flush with no traffic");
    gold[3] = random_near();
    store_entry(3, encode(gold[3]));
    lookup(3, 1'b0, 1, rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.referenced, "hit sets the reference bit");
    run(4);
    expect_true(!clean, "entry dirtied by a hit after the flush");
    flush_and_compare(1'b0);
    run(4);
    expect_true(clean, "clean after the second flush");
    lookup(3, 1'b0, 1, rsp);
    run(4);
    expect_true(clean, "a hit on a referenced entry dirties nothing");

    lookup(3, 1'b0, 1, rsp);
    lookup(5, 1'b1, 2, rsp);
    set_config(pages);
    long_request(make_req(MetaInit, 0, 9), rsp, 100000);
    expect_true(rsp.status == MetaStatOk && rsp.op == MetaInit && rsp.tag == 8'd9, "init answer");
    expect_true(writes_open.size() == 0 && writes_done.size() == 0 && beats_early.size() == 0,
                "init answers after every B");
    for (int page = 0; page < 64; page++) begin
      if (page < pages) begin
        expect_true(memory_entry(page) == '0, $sformatf("entry %0d zero after init", page));
        gold[page] = '0;
      end else begin
        expect_true(memory_entry(page) == encode(gold[page]), $sformatf("entry %0d past the table untouched", page));
      end
    end
    expect_true(clean, "clean after init");
    lookup(3, 1'b0, 3, rsp);
    expect_true(rsp.status == MetaStatOk && rsp.fields.state == PageZero, "cache invalidated by init");
    set_config(64);
  endtask

  // Reset in mid-traffic: dirty entries and writes in flight are lost, and the
  // unit then works from whatever the table holds
  // ---------------------------------------------------------------------------
  // Failed block list on its own, against runs kept by the bench
  // ---------------------------------------------------------------------------
  localparam int unsigned RangeBlockW = mtc_meta_pkg::BlockW;
  localparam int unsigned RangeSlots = mtc_meta_pkg::FailedRanges;
  localparam int unsigned RangeWindow = 96;

  logic                   ranges_clear = 1'b0;
  logic                   ranges_insert = 1'b0;
  logic [RangeBlockW-1:0] ranges_block = '0;
  logic [RangeBlockW-1:0] ranges_probe = '0;
  logic                   ranges_lookup_hit;
  logic                   ranges_fill_hit;
  logic                   ranges_write_hit;
  logic                   ranges_new;

  mtc_meta_ranges u_ranges (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .clear_i       (ranges_clear),
    .lookup_block_i(ranges_probe),
    .lookup_hit_o  (ranges_lookup_hit),
    .fill_block_i  (ranges_probe),
    .fill_hit_o    (ranges_fill_hit),
    .write_block_i (ranges_probe),
    .write_hit_o   (ranges_write_hit),
    .insert_i      (ranges_insert),
    .insert_block_i(ranges_block),
    .insert_new_o  (ranges_new)
  );

  longint unsigned run_first[$];
  longint unsigned run_last[$];

  function automatic bit run_covers(input longint unsigned block);
    foreach (run_first[run]) begin
      if (block >= run_first[run] && block <= run_last[run]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The rule: a block next to a run extends it, a free slot takes a block that
  // touches nothing, and with every slot in use the block joins the run with the
  // smallest gap (the run below the block on a tie)
  function automatic void run_insert(input longint unsigned block);
    int              pick = -1;
    longint unsigned best = 0;
    longint unsigned gap;
    if (run_covers(block)) return;
    foreach (run_first[run]) begin
      if (block == run_last[run] + 1) pick = run;
    end
    if (pick < 0) begin
      foreach (run_first[run]) begin
        if (block + 1 == run_first[run]) pick = run;
      end
    end
    if (pick < 0 && run_first.size() < RangeSlots) begin
      run_first.push_back(block);
      run_last.push_back(block);
      return;
    end
    if (pick < 0) begin
      foreach (run_first[run]) begin
        gap = (block < run_first[run]) ? run_first[run] - block : block - run_last[run];
        if (pick < 0 || gap < best || (gap == best && block > run_last[run])) begin
          pick = run;
          best = gap;
        end
      end
    end
    if (block < run_first[pick]) run_first[pick] = block;
    else run_last[pick] = block;
  endfunction

  task automatic ranges_compare(input longint unsigned base, input string when);
    for (longint unsigned offset = 0; offset < RangeWindow; offset++) begin
      ranges_probe = RangeBlockW'(base + offset);
      #1;
      expect_true(ranges_lookup_hit == run_covers(base + offset),
                  $sformatf("%s: block %0d covered %0b, the runs say %0b", when, base + offset,
                            ranges_lookup_hit, run_covers(base + offset)));
      expect_true(ranges_fill_hit == ranges_lookup_hit && ranges_write_hit == ranges_lookup_hit,
                  $sformatf("%s: block %0d answers differently on the three ports", when, base + offset));
    end
  endtask

  task automatic test_ranges();
    longint unsigned base;
    longint unsigned block;
    int              merges = 0;
    int              inserts = 0;
    for (int trial = 0; trial < 300; trial++) begin
      // Windows at both ends of the block index and one in the middle
      unique case (trial % 3)
        0: base = 0;
        1: base = (longint'(1) << RangeBlockW) - RangeWindow;
        default: base = longint'($urandom_range(0, 32'hffff)) << 8;
      endcase
      ranges_clear = 1'b1;
      tick();
      ranges_clear = 1'b0;
      run_first.delete();
      run_last.delete();

      repeat ($urandom_range(4, 40)) begin
        // Clustered blocks make runs that touch, grow both ways and fill every slot
        block = base + 4 + $urandom_range(0, 7) * 11 + $urandom_range(0, 3);
        if ($urandom_range(0, 3) == 0) block = base + $urandom_range(0, RangeWindow - 1);
        ranges_insert = 1'b1;
        ranges_block  = RangeBlockW'(block);
        #1;
        expect_true(ranges_new == !run_covers(block),
                    $sformatf("trial %0d: block %0d new %0b, the runs say %0b", trial, block,
                              ranges_new, !run_covers(block)));
        if (!run_covers(block) && run_first.size() == RangeSlots) merges++;
        run_insert(block);
        inserts++;
        tick();
        ranges_insert = 1'b0;
        if ($urandom_range(0, 3) == 0) begin
          ranges_compare(base, $sformatf("trial %0d", trial));
          tick();
        end
      end
      ranges_compare(base, $sformatf("trial %0d end", trial));
      tick();
    end
    $display("tb_meta ranges: %0d inserts, %0d of them with every slot in use", inserts, merges);
    expect_true(merges > 100, "too few inserts met a full list");
  endtask

  task automatic test_reset();
    meta_rsp_t rsp;
    int page;
    load_table(4 * CacheSets);
    write_latency_max = 200;
    for (int count = 0; count < 3000; count++) begin
      if (port_queue[0].size() < 2) begin
        bit write;
        write = ($urandom_range(0, 3) == 0);
        port_queue[0].push_back(make_req(write ? MetaLookupWrite : MetaLookupRead, $urandom_range(0, 1023),
                                         $urandom_range(0, 63) | (write ? 128 : 0)));
      end
      if (count % 500 == 0) port_queue[2].push_back(make_req(MetaQuarantine, $urandom_range(0, 1023), 1));
      tick();
    end
    expect_true(reads.size() + writes_done.size() != 0, "reset lands with memory traffic in flight");

    page = $urandom_range(1024, 2047);
    reset_unit(1'b1, page);
    for (int entry = 0; entry < page_total; entry++) begin
      logic [127:0] word;
      word = memory_entry(entry);
      expect_true(decode_status(word) == 0, "table holds clean entries");
      gold[entry] = word[119:0];
    end
    run(2);
    expect_true(last_rsp[0].status == MetaStatRetry && last_rsp[0].reason == RetryMiss
                && last_rsp_cycle[0] == cycle, "first request after reset misses on an empty cache");
    for (int count = 0; count < 200; count++) lookup($urandom_range(0, 2047), $urandom_range(0, 1), count % 64, rsp);
    flush_and_compare(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with a migration stand-in that finishes every job
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     due;
    job_start_t start;
    int         step;
  } pending_job_t;

  task automatic test_random(input int cycles, input int pages);
    pending_job_t jobs [$];
    int next_frame;
    int job_seen;
    load_table(pages);
    for (int index = 0; index < pages / 64; index++) begin
      int page;
      int pick;
      page = $urandom_range(0, pages - 1);
      if (corrupt_code.exists(page)) continue;
      pick = $urandom_range(0, 3);
      corrupt(page, (pick == 0) ? ErrMetaUncorrected : (pick == 1) ? ErrMetaRange : ErrMetaCorrected);
    end
    write_fail_percent = 5;
    free_ready_percent = 70;
    next_frame = 0;
    job_seen = 0;

    for (int count = 0; count < cycles; count++) begin
      // Host lookups
      if (port_queue[0].size() < 2 && $urandom_range(0, 3) != 0) begin
        int page;
        bit write;
        page = (count % 2000 < 1000) ? $urandom_range(0, 511) : $urandom_range(0, pages - 1);
        write = ($urandom_range(0, 3) == 0);
        port_queue[0].push_back(make_req(write ? MetaLookupWrite : MetaLookupRead, page,
                                         $urandom_range(0, 63) | (write ? 128 : 0)));
      end

      // Migration: finish jobs, sweep
      while (job_seen < job_log.size()) begin
        pending_job_t pending;
        pending.due = cycle + $urandom_range(5, 200);
        pending.start = job_log[job_seen];
        pending.step = 0;
        jobs.push_back(pending);
        job_seen++;
      end
      if (port_queue[1].size() == 0) begin
        int pick;
        pick = -1;
        foreach (jobs[index]) if (pick < 0 && jobs[index].due <= cycle) pick = index;
        if (pick >= 0) begin
          meta_req_t req;
          if (jobs[pick].step == 0) begin
            req = make_req(MetaCommit, 0, 1);
            req.commit.job = jobs[pick].start.job;
            if (jobs[pick].start.kind == JobDemote) begin
              req.commit.commit_if_clean = 1'b1;
              unique case ($urandom_range(0, 2))
                0: req.commit.fields = '0;
                1: begin
                  req.commit.fields = jobs[pick].start.fields;
                  req.commit.fields.incompressible = 1'b1;
                end
                default: req.commit.fields = random_far();
              endcase
            end else begin
              req.commit.fields = '0;
              req.commit.fields.state = PageNear;
              req.commit.fields.frame = FrameW'(next_frame);
              next_frame = (next_frame + 1) % FrameCount;
            end
            jobs[pick].step = 1;
            jobs[pick].due = cycle + $urandom_range(1, 20);
          end else begin
            req = make_req(MetaUnlock, 0, 2);
            req.commit.job = jobs[pick].start.job;
            jobs.delete(pick);
          end
          port_queue[1].push_back(req);
        end else if ($urandom_range(0, 15) == 0) begin
          meta_req_t req;
          int page;
          page = $urandom_range(0, pages - 1);
          unique case ($urandom_range(0, 2))
            0: req = make_req(MetaSweepPeek, page, 3);
            1: req = make_req(MetaSetRef, page, 4);
            default: begin
              req = make_req(MetaLockSweep, page, 5);
              req.expect_state = gold[page].state;
              req.job_kind = (gold[page].state == PageNear) ? JobDemote : JobPromoteBg;
              if (gold[page].state != PageNear && gold[page].state != PageFar) req = make_req(MetaSweepPeek, page, 3);
            end
          endcase
          port_queue[1].push_back(req);
        end
      end

      // Control commands
      if (port_queue[2].size() == 0 && $urandom_range(0, 199) == 0) begin
        int page;
        page = $urandom_range(0, pages - 1);
        port_queue[2].push_back(make_req(($urandom_range(0, 1) != 0) ? MetaQuarantine : MetaRelease, page, 6));
      end
      if (count % 20000 == 10000) port_queue[2].push_back(make_req(MetaFlush, 0, 7));

      frame_avail = ($urandom_range(0, 15) != 0);
      frame_wait = ($urandom_range(0, 3) == 0);
      frame_freed = ($urandom_range(0, 31) == 0);
      job_slot_free = ($urandom_range(0, 31) == 0) ? 4'($urandom()) : '1;
      tick();
    end

    // Let every job finish
    while (port_queue[0].size() != 0) tick();
    for (int count = 0; count < 20000 && (jobs.size() != 0 || job_seen < job_log.size()
         || port_queue[1].size() != 0); count++) begin
      while (job_seen < job_log.size()) begin
        pending_job_t pending;
        pending.due = cycle;
        pending.start = job_log[job_seen];
        pending.step = 0;
        jobs.push_back(pending);
        job_seen++;
      end
      if (port_queue[1].size() == 0 && jobs.size() != 0) begin
        meta_req_t req;
        if (jobs[0].step == 0) begin
          req = make_req(MetaCommit, 0, 1);
          req.commit.job = jobs[0].start.job;
          req.commit.fields = '0;
          req.commit.fields.state = PageNear;
          req.commit.fields.frame = FrameW'(next_frame);
          req.commit.commit_if_clean = (jobs[0].start.kind == JobDemote);
          next_frame = (next_frame + 1) % FrameCount;
          jobs[0].step = 1;
        end else begin
          req = make_req(MetaUnlock, 0, 2);
          req.commit.job = jobs[0].start.job;
          void'(jobs.pop_front());
        end
        port_queue[1].push_back(req);
      end
      frame_avail = 1'b1;
      tick();
    end
    expect_true(jobs.size() == 0, "every job finished");
    free_ready_percent = 100;
    run(50);
    write_fail_percent = 0;
    flush_and_compare(1'b1);
    expect_true(frees_expected.size() == 0, "every release free seen");
    $display("random: %0d host answers, %0d jobs, %0d near reads, %0d near writes, %0d corrected, %0d uncorrected, %0d range",
             answered[0], job_log.size(), near_ar_count, near_aw_count,
             err_count.exists(ErrMetaCorrected) ? err_count[ErrMetaCorrected] : 0,
             err_count.exists(ErrMetaUncorrected) ? err_count[ErrMetaUncorrected] : 0,
             err_count.exists(ErrMetaRange) ? err_count[ErrMetaRange] : 0);
    $display("random: host retries miss %0d, mshr full %0d, set busy %0d, locked %0d, no lock %0d, pinned %0d, no frame %0d",
             retry_count[RetryMiss], retry_count[RetryMshrFull], retry_count[RetrySetBusy], retry_count[RetryLocked],
             retry_count[RetryNoLock], retry_count[RetrySetPinned], retry_count[RetryNoFrame]);
    $display("random: host lookups dropped, %0d reads and %0d writes", dropped_count[0], dropped_count[1]);
    $display("random: %0d reads held back from the last lock entry", read_held_back);

    // Progress: a unit that answers everything with a retry must not pass
    begin
      int retries;
      retries = 0;
      foreach (retry_count[reason]) retries += retry_count[reason];
      expect_true(near_ar_count > 0, "fills reached the near tier");
      expect_true(job_log.size() > 0, "lookups started jobs");
      expect_true(read_held_back > 0, "reads were held back for a waiting write");
      expect_true(answered[0] - retries >= answered[0] / 2, "most host lookups completed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    verbose = $test$plusargs("verbose");
    w_early = $test$plusargs("w_early");
    set_config(4 * CacheSets);
    job_slot_free = '1;
    frame_avail = 1'b1;
    frame_wait = 1'b0;
    free_ready = 1'b1;
    reset_unit();
    tick();

    // First cycle after reset takes a request
    expect_true(host_ready || !host_req.valid, "ready after reset");

    unique case (test_name)
      "basic":   test_basic();
      "errors":  test_errors();
      "wbfail":  test_wbfail();
      "reorder": test_reorder();
      "victim":  test_victim();
      "init":    test_init();
      "reset":   test_reset();
      "ranges":  test_ranges();
      "random":  test_random(cycles, 8 * CacheSets);
      default:   fail("unknown test");
    endcase

    run(10);
    if (w_early) begin
      $display("tb_meta %s: %0d W beats taken before their AW, %0d AWs in all", test_name,
               early_beat_count, near_aw_count);
      expect_true(early_beat_count != 0, "no W beat was taken before its AW");
    end
    $display("tb_meta %s: %0d cycles, %0d checks, %0d errors", test_name, cycle, checks, errors);
    if (errors != 0) $fatal(1, "tb_meta %s FAILED", test_name);
    $display("tb_meta %s PASSED", test_name);
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $fatal(1, "tb_meta timeout");
  end
endmodule
