// Self-checking bench of the control and error unit through its APB port
module tb_ctrl;
  import mtc_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;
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

  task automatic check_equal(input logic [31:0] seen, input logic [31:0] expected, input string what);
    check(seen === expected, $sformatf("%s: seen %h, expected %h", what, seen, expected));
  endtask

  // DUT
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [ApbAddrW-1:0]          paddr;
  logic [ApbDataW-1:0]          pwdata;
  logic [ApbDataW/8-1:0]        pstrb;
  logic [ApbDataW-1:0]          prdata;
  logic                         pready;
  logic                         pslverr;
  mtc_cfg_t                     cfg;
  meta_req_t                    meta_req;
  logic                         meta_req_ready;
  meta_rsp_t                    meta_rsp;
  err_report_t [ErrSources-1:0] err;
  mig_events_t                  events;
  logic [FrameCountW-1:0]       free_frames;
  logic                         jobs_idle;
  logic                         meta_clean;
  alloc_cmd_t                   alloc_cmd;
  alloc_cmd_done_t              alloc_cmd_done;
  logic                         irq;

  mtc_ctrl dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .cfg_o           (cfg),
    .meta_req_o      (meta_req),
    .meta_req_ready_i(meta_req_ready),
    .meta_rsp_i      (meta_rsp),
    .err_i           (err),
    .events_i        (events),
    .free_frames_i   (free_frames),
    .jobs_idle_i     (jobs_idle),
    .meta_clean_i    (meta_clean),
    .alloc_cmd_o     (alloc_cmd),
    .alloc_cmd_done_i(alloc_cmd_done),
    .irq_o           (irq)
  );

  // Register offsets, as in the register section of the specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegFreeFrames = 12'h00C;
  localparam logic [11:0] RegCmdPage = 12'h010;
  localparam logic [11:0] RegCmd = 12'h014;
  localparam logic [11:0] RegCmdStatus = 12'h018;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegLogHead = 12'h030;
  localparam logic [11:0] RegLogPage = 12'h034;
  localparam logic [11:0] RegLogSyndrome = 12'h038;
  localparam logic [11:0] RegLogPop = 12'h03C;
  localparam logic [11:0] RegLogOverflow = 12'h040;
  localparam logic [11:0] RegPageCount = 12'h080;
  localparam logic [11:0] RegTableBaseLo = 12'h084;
  localparam logic [11:0] RegTableBaseHi = 12'h088;
  localparam logic [11:0] RegFrameBaseLo = 12'h08C;
  localparam logic [11:0] RegFrameBaseHi = 12'h090;
  localparam logic [11:0] RegFrameCount = 12'h094;
  localparam logic [11:0] RegRingBaseLo = 12'h098;
  localparam logic [11:0] RegRingBaseHi = 12'h09C;
  localparam logic [11:0] RegBitmapBaseLo = 12'h0A0;
  localparam logic [11:0] RegBitmapBaseHi = 12'h0A4;
  localparam logic [11:0] RegLowWatermark = 12'h100;
  localparam logic [11:0] RegHighWatermark = 12'h104;
  localparam logic [11:0] RegBwBytes = 12'h108;
  localparam logic [11:0] RegBwBurst = 12'h10C;
  localparam logic [11:0] RegWriteWaitTimeout = 12'h110;
  localparam logic [11:0] RegJobTimeout = 12'h114;
  localparam logic [11:0] RegRetryBackstop = 12'h118;
  localparam logic [11:0] RegSweepStart = 12'h11C;
  localparam logic [11:0] RegSweepInterval = 12'h120;

  function automatic logic [11:0] class_base_reg(input int size_class);
    return 12'(12'h0C0 + 8 * size_class);
  endfunction

  function automatic logic [11:0] class_count_reg(input int size_class);
    return 12'(12'h0C4 + 8 * size_class);
  endfunction

  function automatic logic [11:0] counter_reg(input int index);
    return 12'(12'h200 + 4 * index);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    int wait_states = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
      wait_states++;
      check(wait_states < 8, "PREADY within 8 cycles");
    end
    read_data = prdata;
    error     = pslverr;
    check(wait_states == 1, $sformatf("one wait state, seen %0d", wait_states));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(!pready, "PREADY low after the access");
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data, input bit expect_error = 0,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    bit error;
    apb_access(1, address, data, strobe, ignored, error);
    check(error == expect_error, $sformatf("write %h: PSLVERR %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    apb_access(0, address, 0, 0, data, error);
    check(error == expect_error, $sformatf("read %h: PSLVERR %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(address, data);
    check_equal(data, expected, what);
  endtask

  // ---------------------------------------------------------------------------
  // Metadata unit and allocator models
  // ---------------------------------------------------------------------------
  int        meta_retries = 0;
  meta_req_t meta_seen[$];
  longint unsigned meta_seen_cycle[$];
  int        meta_delay = 3;
  bit        alloc_error = 0;
  int        alloc_commands = 0;
  alloc_cmd_t alloc_seen;

  always @(negedge clk) meta_req_ready = rst_n && ($urandom_range(0, 2) != 0);

  initial begin
    meta_rsp = '0;
    alloc_cmd_done = '0;
    forever begin
      @(posedge clk);
      if (rst_n && meta_req.valid && meta_req_ready) begin
        meta_req_t request;
        request = meta_req;
        meta_seen.push_back(request);
        meta_seen_cycle.push_back(cycle);
        repeat (meta_delay) @(negedge clk);
        meta_rsp.valid = 1'b1;
        meta_rsp.op    = request.op;
        meta_rsp.tag   = request.tag;
        if (meta_retries > 0) begin
          meta_retries--;
          meta_rsp.status = MetaStatRetry;
          meta_rsp.reason = RetryLocked;
        end else begin
          meta_rsp.status = (request.op == MetaRelease && request.page == 27'h7FF_FFFF) ? MetaStatFailed
                                                                                  : MetaStatOk;
        end
        @(negedge clk);
        meta_rsp = '0;
      end
      if (rst_n && alloc_cmd.valid) begin
        alloc_seen = alloc_cmd;
        alloc_commands++;
        repeat (20) @(negedge clk);
        alloc_cmd_done = '{valid: 1'b1, error: alloc_error};
        @(negedge clk);
        alloc_cmd_done = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report injection
  // ---------------------------------------------------------------------------
  task automatic inject(input err_report_t reports[ErrSources]);
    @(negedge clk);
    for (int source = 0; source < ErrSources; source++) err[source] = reports[source];
    @(negedge clk);
    err = '0;
  endtask

  function automatic err_report_t report(input err_code_e code, input logic [PageW-1:0] page,
                                         input logic [31:0] syndrome, input bit quarantined = 0);
    return '{valid: 1'b1, code: code, page: page, syndrome: syndrome, quarantined: quarantined};
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    expect_read(RegId, 32'h4D54_4301, "ID");
    expect_read(RegCtrl, 0, "CTRL after reset");
    expect_read(RegStatus, 0, "STATUS after reset");
    expect_read(RegCmdStatus, 0, "CMD_STATUS after reset");
    expect_read(RegIrqStatus, 0, "IRQ_STATUS after reset");
    expect_read(RegIrqEnable, 0, "IRQ_ENABLE after reset");
    expect_read(RegLogHead, 0, "LOG_HEAD after reset");
    expect_read(RegPageCount, 0, "PAGE_COUNT after reset");
    expect_read(RegFrameCount, 0, "FRAME_COUNT after reset");
    expect_read(RegBwBytes, 32'h1000, "BW_BYTES after reset");
    expect_read(RegBwBurst, 32'h4000, "BW_BURST after reset");
    expect_read(RegWriteWaitTimeout, 32'h1_0000, "WRITE_WAIT_TIMEOUT after reset");
    expect_read(RegJobTimeout, 32'h1000, "JOB_TIMEOUT after reset");
    expect_read(RegRetryBackstop, 32'h100, "RETRY_BACKSTOP after reset");
    expect_read(RegSweepInterval, 32'h10, "SWEEP_INTERVAL after reset");
    for (int index = 0; index < 18; index++) expect_read(counter_reg(index), 0, "counter after reset");
    check(!cfg.enable && !cfg.migrate_enable && !irq, "disabled after reset");
    free_frames = 26'd1234;
    expect_read(RegFreeFrames, 1234, "FREE_FRAMES");
  endtask

  task automatic test_layout();
    apb_write(RegPageCount, 32'hFFFF_FFFF);
    expect_read(RegPageCount, 32'h0FFF_FFFF, "PAGE_COUNT mask");
    apb_write(RegTableBaseLo, 32'hFFFF_FFFF);
    expect_read(RegTableBaseLo, 32'hFFFF_FFF0, "TABLE_BASE_LO mask");
    apb_write(RegTableBaseHi, 32'hFFFF_FFFF);
    expect_read(RegTableBaseHi, 32'h1F, "TABLE_BASE_HI mask");
    apb_write(RegFrameBaseLo, 32'h1234_5678);
    expect_read(RegFrameBaseLo, 32'h1234_5000, "FRAME_BASE_LO alignment");
    apb_write(RegFrameBaseHi, 32'h3);
    apb_write(RegRingBaseLo, 32'hABCD_EF7F);
    expect_read(RegRingBaseLo, 32'hABCD_EF40, "RING_BASE_LO alignment");
    apb_write(RegBitmapBaseLo, 32'h0002_0000);
    apb_write(RegBitmapBaseHi, 32'h1);
    apb_write(RegFrameCount, 32'hFFFF_FFFF);
    expect_read(RegFrameCount, 32'h03FF_FFFF, "FRAME_COUNT mask");
    for (int size_class = 1; size_class < 8; size_class++) begin
      apb_write(class_base_reg(size_class), 32'h1000_0000 + size_class);
      apb_write(class_count_reg(size_class), 32'hC000_0000 + 100 * size_class);
    end
    for (int size_class = 1; size_class < 8; size_class++) begin
      expect_read(class_base_reg(size_class), 32'h1000_0000 + size_class, "CLASS_SECTOR_BASE");
      expect_read(class_count_reg(size_class), 100 * size_class, "CLASS_SLOT_COUNT mask");
      check(cfg.class_sector_base[size_class] == SectorW'(32'h1000_0000 + size_class)
            && cfg.class_slot_count[size_class] == SectorCountW'(100 * size_class), "class fields on cfg");
    end
    check(cfg.table_base == 37'h1F_FFFF_FFF0, "table_base on cfg");
    check(cfg.frame_base == 37'h3_1234_5000, "frame_base on cfg");
    check(cfg.ring_base == 37'h0_ABCD_EF40, "ring_base on cfg");
    check(cfg.bitmap_base == 37'h1_0002_0000, "bitmap_base on cfg");
    check(cfg.page_count == 28'hFFF_FFFF && cfg.frame_count == 26'h3FF_FFFF, "counts on cfg");

    // byte strobes
    apb_write(RegLowWatermark, 32'h0011_2233);
    apb_write(RegLowWatermark, 32'hFFFF_FFFF, 0, 4'b0100);
    expect_read(RegLowWatermark, 32'h00FF_2233, "byte strobe on LOW_WATERMARK");

    // enabled: layout writes fail, policy writes pass
    apb_write(RegCtrl, 32'h3);
    check(cfg.enable && cfg.migrate_enable, "enabled");
    apb_write(RegFrameCount, 32'd50, 1);
    expect_read(RegFrameCount, 32'h03FF_FFFF, "FRAME_COUNT kept while enabled");
    apb_write(class_count_reg(3), 32'd7, 1);
    apb_write(RegRingBaseHi, 32'd7, 1);
    // every layout register refuses a write while enabled and keeps its value
    begin
      logic [11:0] layout_regs[$];
      logic [31:0] value_before;
      logic [31:0] value_after;
      layout_regs = '{RegPageCount, RegTableBaseLo, RegTableBaseHi, RegFrameBaseLo, RegFrameBaseHi,
                      RegRingBaseLo, RegRingBaseHi, RegBitmapBaseLo, RegBitmapBaseHi, RegFrameCount};
      for (int size_class = 1; size_class < 8; size_class++) begin
        layout_regs.push_back(12'(class_base_reg(size_class)));
        layout_regs.push_back(12'(class_count_reg(size_class)));
      end
      foreach (layout_regs[index]) begin
        apb_read(layout_regs[index], value_before, 0);
        apb_write(layout_regs[index], ~value_before, 1);
        apb_read(layout_regs[index], value_after, 0);
        check(value_after == value_before, $sformatf("layout register %h kept while enabled", layout_regs[index]));
      end
    end
    apb_write(RegHighWatermark, 32'd99);
    expect_read(RegHighWatermark, 32'd99, "HIGH_WATERMARK while enabled");
    check(cfg.high_watermark == 26'd99, "high_watermark on cfg");
    apb_write(RegCtrl, 32'h0);
    apb_write(RegFrameCount, 32'd50);
    expect_read(RegFrameCount, 32'd50, "FRAME_COUNT after disable");

    // unmapped addresses
    begin
      logic [31:0] data;
      apb_read(12'h01C, data, 1);
      apb_read(12'h0C0, data, 1);
      apb_write(12'h0C4, 1, 1);
      apb_read(counter_reg(18), data, 1);
      apb_write(12'hFFC, 1, 1);
      apb_read(12'h0A8, data, 1);
    end
  endtask

  task automatic test_counters_and_log();
    err_report_t reports[ErrSources];
    logic [31:0] data;

    // four at once, the corrected one is counted but not logged
    reports[0] = report(ErrHostNearSlverr, 27'h11, 32'hA0);
    reports[1] = report(ErrMetaCorrected, 27'h22, 32'hA1);
    reports[2] = report(ErrCrc, 27'h33, 32'hA2, 1);
    reports[3] = report(ErrAllocDoubleFree, 27'h0, 32'hA3);
    inject(reports);
    reports[0] = report(ErrFmtShort, 27'h44, 32'hB0, 1);
    reports[1] = report(ErrMetaWbSlverr, 27'h55, 32'hB1);
    reports[2] = report(ErrFmtZeroOffset, 27'h66, 32'hB2, 1);
    reports[3] = report(ErrAllocRange, 27'h0, 32'hB3);
    inject(reports);
    events = '{promotion: 1'b1, demotion: 1'b1, zero_page: 1'b0, incompressible: 1'b1, aborted: 1'b0,
               empty_ring: 1'b1, serve: 1'b0, preempt: 1'b1};
    @(negedge clk);
    events = '0;
    repeat (3) @(negedge clk);

    expect_read(counter_reg(0), 1, "META_CORR");
    expect_read(counter_reg(2), 1, "CRC");
    expect_read(counter_reg(3), 2, "FMT");
    expect_read(counter_reg(4), 2, "NEAR_SLVERR");
    expect_read(counter_reg(6), 2, "ALLOC_FAULT");
    expect_read(counter_reg(10), 1, "PROMOTION");
    expect_read(counter_reg(11), 1, "DEMOTION");
    expect_read(counter_reg(12), 0, "ZERO_PAGE");
    expect_read(counter_reg(13), 1, "INCOMPRESSIBLE");
    expect_read(counter_reg(15), 1, "EMPTY_RING");
    expect_read(counter_reg(17), 1, "PREEMPT");
    expect_read(RegIrqStatus, 32'h05D, "IRQ_STATUS classes");
    check(!irq, "no interrupt while disabled");

    // log order: by cycle, then by source
    begin
      err_code_e codes[$] = '{ErrHostNearSlverr, ErrCrc, ErrAllocDoubleFree, ErrFmtShort, ErrMetaWbSlverr,
                              ErrFmtZeroOffset, ErrAllocRange};
      int sources[$] = '{0, 2, 3, 0, 1, 2, 3};
      logic [31:0] syndromes[$] = '{32'hA0, 32'hA2, 32'hA3, 32'hB0, 32'hB1, 32'hB2, 32'hB3};
      logic [26:0] pages[$] = '{27'h11, 27'h33, 27'h0, 27'h44, 27'h55, 27'h66, 27'h0};
      bit quarantined[$] = '{0, 1, 0, 1, 0, 1, 0};
      for (int entry = 0; entry < 7; entry++) begin
        apb_read(RegLogHead, data);
        check_equal(data, {1'b1, 16'd0, 7'(7 - entry), quarantined[entry], 2'(sources[entry]),
                           5'(codes[entry])}, $sformatf("LOG_HEAD entry %0d", entry));
        expect_read(RegLogPage, 32'(pages[entry]), "LOG_PAGE");
        expect_read(RegLogSyndrome, syndromes[entry], "LOG_SYNDROME");
        apb_write(RegLogPop, 0);
      end
      expect_read(RegLogHead, 0, "log empty");
      apb_write(RegLogPop, 0);
      expect_read(RegLogHead, 0, "pop of an empty log");
    end

    // fill past 64: the rest is counted as overflow
    for (int burst = 0; burst < 17; burst++) begin
      for (int source = 0; source < ErrSources; source++) begin
        reports[source] = report(ErrJobTimeout, 27'(100 + 4 * burst + source), 32'(4 * burst + source));
      end
      inject(reports);
    end
    repeat (2) @(negedge clk);
    apb_read(RegLogHead, data);
    check_equal(data, {1'b1, 16'd0, 7'd64, 1'b0, 2'd0, 5'(ErrJobTimeout)}, "LOG_HEAD full");
    expect_read(RegLogOverflow, 4, "LOG_OVERFLOW");
    expect_read(counter_reg(7), 68, "JOB_TIMEOUT counts lost reports too");
    expect_read(RegStatus, 32'h2, "STATUS log valid");
    for (int entry = 0; entry < 64; entry++) begin
      expect_read(RegLogSyndrome, entry, "log order after wrap");
      apb_write(RegLogPop, 32'h1);
    end
    expect_read(RegLogHead, 0, "log drained");
    apb_write(RegLogOverflow, 0);
    expect_read(RegLogOverflow, 0, "LOG_OVERFLOW cleared");

    // clear on write
    apb_write(counter_reg(3), 32'h1234);
    expect_read(counter_reg(3), 0, "FMT cleared");
    expect_read(counter_reg(2), 1, "CRC kept");

    // interrupts: level, enable, write 1 to clear
    apb_write(RegIrqEnable, 32'h004);
    repeat (2) @(negedge clk);
    check(irq, "irq_o with CRC enabled");
    apb_write(RegIrqStatus, 32'h004);
    repeat (2) @(negedge clk);
    check(!irq, "irq_o low after clearing CRC");
    expect_read(RegIrqStatus, 32'h4D9, "IRQ_STATUS after clearing CRC");
    apb_write(RegIrqStatus, 32'hFFF);
    expect_read(RegIrqStatus, 0, "IRQ_STATUS cleared");
    apb_write(RegIrqEnable, 32'h0);
  endtask

  task automatic wait_command(output logic [31:0] status);
    for (int poll = 0; poll < 200; poll++) begin
      apb_read(RegCmdStatus, status);
      if (!status[0]) return;
    end
    check(0, "command still busy");
  endtask

  task automatic test_commands();
    logic [31:0] status;

    // quarantine with two retries, re-sent value_after the backstop interval
    apb_write(RegRetryBackstop, 32'd40);
    apb_write(RegIrqEnable, 32'h800);
    apb_write(RegCmdPage, 32'h0123_4567);
    meta_retries = 2;
    meta_seen.delete();
    meta_seen_cycle.delete();
    apb_write(RegCmd, 1);
    expect_read(RegStatus, 1, "STATUS busy");
    apb_write(RegCmd, 3, 1);
    wait_command(status);
    check_equal(status, {21'd0, 3'(MetaStatOk), 1'b0, 3'd1, 1'b0, 1'b0, 1'b1, 1'b0}, "quarantine done");
    check(meta_seen.size() == 3, $sformatf("quarantine sent %0d times", meta_seen.size()));
    foreach (meta_seen[index]) begin
      check(meta_seen[index].op == MetaQuarantine && meta_seen[index].page == 27'h123_4567,
            "quarantine request fields");
    end
    if (meta_seen.size() == 3) begin
      check(meta_seen_cycle[1] - meta_seen_cycle[0] >= 40 + longint'(meta_delay),
            "retry waits the backstop interval");
    end
    check(irq, "CMD_DONE interrupt");
    apb_write(RegIrqStatus, 32'h800);

    // a failed release
    apb_write(RegCmdPage, 32'h07FF_FFFF);
    apb_write(RegCmd, 2);
    wait_command(status);
    check_equal(status, {21'd0, 3'(MetaStatFailed), 1'b0, 3'd2, 1'b0, 1'b1, 1'b1, 1'b0}, "release failed");

    // flush and init
    meta_seen.delete();
    apb_write(RegCmd, 3);
    wait_command(status);
    apb_write(RegCmd, 4);
    wait_command(status);
    check(meta_seen.size() == 2 && meta_seen[0].op == MetaFlush && meta_seen[1].op == MetaInit,
          "flush and init requests");
    check_equal(status, {21'd0, 3'(MetaStatOk), 1'b0, 3'd4, 1'b0, 1'b0, 1'b1, 1'b0}, "init done");

    // unknown opcodes
    apb_write(RegCmd, 0, 1);
    apb_write(RegCmd, 7, 1);

    // save only while disabled, and the layout stays closed while it runs
    apb_write(RegCtrl, 1);
    apb_write(RegCmd, 5, 1);
    apb_write(RegCtrl, 0);
    alloc_commands = 0;
    apb_write(RegCmd, 5);
    apb_write(RegFrameCount, 5, 1);
    apb_write(RegCtrl, 1, 1);
    wait_command(status);
    check(alloc_commands == 1 && alloc_seen.op == AllocCmdSave, "one save command to the allocator");
    check_equal(status, {21'd0, 3'd0, 1'b0, 3'd5, 1'b0, 1'b0, 1'b1, 1'b0}, "save done");
    alloc_error = 1;
    apb_write(RegCmd, 6);
    wait_command(status);
    check(alloc_commands == 2 && alloc_seen.op == AllocCmdRestore, "restore command to the allocator");
    check_equal(status, {21'd0, 3'd0, 1'b0, 3'd6, 1'b0, 1'b1, 1'b1, 1'b0}, "restore with error");
    alloc_error = 0;
    apb_write(RegFrameCount, 5);
    expect_read(RegFrameCount, 5, "layout open after restore");
  endtask

  // A save is refused while a job is in flight or the cache may hold an entry
  // dirtied since the last flush started
  task automatic test_save_guard();
    logic [31:0] status;
    logic [31:0] refused;

    refused = {21'd0, 3'(MetaStatRetry), 1'b0, 3'd5, 1'b0, 1'b1, 1'b1, 1'b0};
    apb_write(RegIrqEnable, 32'h800);
    apb_write(RegCtrl, 0);

    jobs_idle = 0;
    expect_read(RegStatus, 32'h4, "STATUS shows jobs in flight");
    alloc_commands = 0;
    apb_write(RegCmd, 5);
    wait_command(status);
    check_equal(status, refused, "save refused with a job in flight");
    check(alloc_commands == 0, "refused save reached the allocator");
    check(irq, "CMD_DONE interrupt for a refused save");
    apb_write(RegIrqStatus, 32'h800);

    jobs_idle  = 1;
    meta_clean = 0;
    expect_read(RegStatus, 0, "STATUS with no job in flight");
    apb_write(RegCmd, 5);
    wait_command(status);
    check_equal(status, refused, "save refused with an unflushed entry");
    check(alloc_commands == 0, "refused save reached the allocator");

    // The flags drop while the save is being written
    meta_clean = 1;
    @(negedge clk);
    fork
      apb_write(RegCmd, 5);
      begin
        repeat (2) @(negedge clk);
        jobs_idle = 0;
      end
    join
    wait_command(status);
    check_equal(status, refused, "save refused when a job appears during the write");
    jobs_idle = 1;

    apb_write(RegCmd, 5);
    wait_command(status);
    check(alloc_commands == 1 && alloc_seen.op == AllocCmdSave, "save accepted once idle and clean");
    check_equal(status, {21'd0, 3'd0, 1'b0, 3'd5, 1'b0, 1'b0, 1'b1, 1'b0}, "save done");

    // Restore does not depend on the flags
    meta_clean = 0;
    jobs_idle  = 0;
    apb_write(RegCmd, 6);
    wait_command(status);
    check(alloc_commands == 2 && alloc_seen.op == AllocCmdRestore, "restore runs regardless of the flags");
    check_equal(status, {21'd0, 3'd0, 1'b0, 3'd6, 1'b0, 1'b0, 1'b1, 1'b0}, "restore done");
    jobs_idle  = 1;
    meta_clean = 1;
    apb_write(RegIrqStatus, 32'h800);
    apb_write(RegIrqEnable, 32'h0);
  endtask

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    err = '0;
    events = '0;
    free_frames = '0;
    jobs_idle = 1;
    meta_clean = 1;
    repeat (4) @(negedge clk);
    check(!pready && !meta_req.valid && !alloc_cmd.valid && !irq, "outputs low in reset");
    rst_n = 1'b1;

    test_reset_values();
    test_layout();
    test_counters_and_log();
    test_commands();
    test_save_guard();

    $display("tb_ctrl: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "tb_ctrl: watchdog expired");
  end
endmodule
