// Control and error unit. An APB slave holds the configuration, interrupt and
// command registers and reads out the error log and the counters. Every access
// takes one wait state, so the read mux and the write checks have a full cycle.
// Commands go one at a time to the metadata unit (quarantine, release, flush,
// init) or to the allocator (save, restore), and metadata retries are re-sent
// after the retry backstop interval.
module mtc_ctrl
  import mtc_pkg::*;
#(
    parameter int unsigned ErrLogEntries = mtc_pkg::ErrLogEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // APB slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output mtc_cfg_t cfg_o,

    // commands to the metadata unit
    output meta_req_t meta_req_o,
    input  logic      meta_req_ready_i,
    input  meta_rsp_t meta_rsp_i,

    // error reports and events
    input err_report_t [ ErrSources-1:0] err_i,
    input mig_events_t                   events_i,
    input logic        [FrameCountW-1:0] free_frames_i,

    // save guard
    input logic jobs_idle_i,
    input logic meta_clean_i,

    // allocator save and restore
    output alloc_cmd_t      alloc_cmd_o,
    input  alloc_cmd_done_t alloc_cmd_done_i,

    output logic irq_o
);
  `include "mtc_assert.svh"

  // The log needs four banks of at least two entries, and the COUNT field of
  // LOG_HEAD must hold a full log
  localparam bit LogSizeLegal = ErrLogEntries >= 8 && ErrLogEntries <= 64
      && (ErrLogEntries & (ErrLogEntries - 1)) == 0;

  if (!LogSizeLegal) begin : g_bad_log
    $error("mtc_ctrl: ErrLogEntries must be a power of two from 8 to 64");
  end

  localparam int unsigned Counters = 18;
  localparam int unsigned ErrorClasses = 10;
  localparam int unsigned IrqBits = 12;
  localparam int unsigned IrqLogOverflow = 10;
  localparam int unsigned IrqCmdDone = 11;
  localparam int unsigned OpW = 3;
  localparam int unsigned AddrHighW = NearAddrW - 32;
  localparam logic [31:0] IdValue = 32'h4D54_4301;

  // Register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrFreeFrames = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrCmdPage = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrCmd = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrCmdStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrLogHead = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrLogPage = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrLogSyndrome = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrLogPop = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrLogOverflow = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrPageCount = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrTableBaseLo = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrTableBaseHi = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrFrameBaseLo = 12'h08C;
  localparam logic [ApbAddrW-1:0] AddrFrameBaseHi = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrFrameCount = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrRingBaseLo = 12'h098;
  localparam logic [ApbAddrW-1:0] AddrRingBaseHi = 12'h09C;
  localparam logic [ApbAddrW-1:0] AddrBitmapBaseLo = 12'h0A0;
  localparam logic [ApbAddrW-1:0] AddrBitmapBaseHi = 12'h0A4;
  localparam logic [ApbAddrW-1:0] AddrClassFirst = 12'h0C8;
  localparam logic [ApbAddrW-1:0] AddrClassLast = 12'h0FC;
  localparam logic [ApbAddrW-1:0] AddrLowWatermark = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrHighWatermark = 12'h104;
  localparam logic [ApbAddrW-1:0] AddrBwBytes = 12'h108;
  localparam logic [ApbAddrW-1:0] AddrBwBurst = 12'h10C;
  localparam logic [ApbAddrW-1:0] AddrWriteWaitTimeout = 12'h110;
  localparam logic [ApbAddrW-1:0] AddrJobTimeout = 12'h114;
  localparam logic [ApbAddrW-1:0] AddrRetryBackstop = 12'h118;
  localparam logic [ApbAddrW-1:0] AddrSweepStart = 12'h11C;
  localparam logic [ApbAddrW-1:0] AddrSweepInterval = 12'h120;
  localparam logic [ApbAddrW-1:0] AddrCounterFirst = 12'h200;

  // Command opcodes
  typedef enum logic [OpW-1:0] {
    OpNone       = 3'd0,
    OpQuarantine = 3'd1,
    OpRelease    = 3'd2,
    OpFlush      = 3'd3,
    OpInit       = 3'd4,
    OpSave       = 3'd5,
    OpRestore    = 3'd6
  } cmd_op_e;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdMetaIssue,
    CmdMetaWait,
    CmdBackoff,
    CmdAllocIssue,
    CmdAllocWait
  } cmd_state_e;

  // Reset values of the policy registers
  localparam logic [31:0] BwBytesReset = 32'h0000_1000;
  localparam logic [31:0] BwBurstReset = 32'h0000_4000;
  localparam logic [31:0] WriteWaitTimeoutReset = 32'h0001_0000;
  localparam logic [31:0] JobTimeoutReset = 32'h0000_1000;
  localparam logic [15:0] RetryBackstopReset = 16'h0100;
  localparam logic [15:0] SweepIntervalReset = 16'h0010;

  mtc_cfg_t                      cfg_q;
  mtc_cfg_t                      cfg_d;

  logic         [   IrqBits-1:0] irq_status_q;
  logic         [   IrqBits-1:0] irq_status_d;
  logic         [   IrqBits-1:0] irq_enable_q;
  logic         [   IrqBits-1:0] irq_enable_d;
  logic         [     PageW-1:0] cmd_page_q;
  logic         [     PageW-1:0] cmd_page_d;
  cmd_op_e                       cmd_op_q;
  cmd_state_e                    cmd_state_q;
  cmd_state_e                    cmd_state_d;
  logic                          cmd_done_q;
  logic                          cmd_error_q;
  meta_status_e                  cmd_meta_status_q;
  logic         [          15:0] backoff_q;

  // Registered reports, events and idle flags
  err_report_t  [ErrSources-1:0] err_q;
  mig_events_t                   events_q;
  logic                          jobs_idle_q;
  logic                          meta_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      events_q     <= '0;
      jobs_idle_q  <= 1'b1;
      meta_clean_q <= 1'b0;
    end else begin
      err_q        <= err_i;
      events_q     <= events_i;
      jobs_idle_q  <= jobs_idle_i;
      meta_clean_q <= meta_clean_i;
    end
  end

  // Counters and log
  logic [    Counters-1:0]               counter_clear;
  logic [    Counters-1:0][CounterW-1:0] counters;
  logic [ErrorClasses-1:0]               class_hit;

  mtc_ctrl_stats #(
      .Counters    (Counters),
      .ErrorClasses(ErrorClasses)
  ) u_stats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_i      (err_q),
      .events_i   (events_q),
      .clear_i    (counter_clear),
      .counters_o (counters),
      .class_hit_o(class_hit)
  );

  logic                      log_pop;
  logic                      log_overflow_clear;
  logic                      log_valid;
  err_code_e                 log_code;
  err_src_e                  log_source;
  logic                      log_quarantined;
  logic      [    PageW-1:0] log_page;
  logic      [SyndromeW-1:0] log_syndrome;
  logic      [LogCountW-1:0] log_count;
  logic      [ CounterW-1:0] log_overflow;
  logic                      log_overflow_event;

  mtc_ctrl_log #(
      .ErrLogEntries(ErrLogEntries)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .err_i             (err_q),
      .pop_i             (log_pop),
      .overflow_clear_i  (log_overflow_clear),
      .head_valid_o      (log_valid),
      .head_code_o       (log_code),
      .head_source_o     (log_source),
      .head_quarantined_o(log_quarantined),
      .head_page_o       (log_page),
      .head_syndrome_o   (log_syndrome),
      .count_o           (log_count),
      .overflow_o        (log_overflow),
      .overflow_event_o  (log_overflow_event)
  );

  // APB access phase
  logic                pready_q;
  logic                access;
  logic [        31:0] read_value;
  logic                mapped;
  logic                layout;
  logic [ApbAddrW-1:0] address;
  logic [  ClassW-1:0] class_index;
  logic [         5:0] counter_index;
  logic                cmd_busy;
  logic                alloc_cmd_running;

  assign access            = psel_i && penable_i && !pready_q;
  assign address           = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign class_index       = address[5:3];
  assign counter_index     = address[7:2];
  assign cmd_busy          = cmd_state_q != CmdIdle;
  assign alloc_cmd_running = cmd_busy && (cmd_op_q == OpSave || cmd_op_q == OpRestore);

  // Read mux and decode
  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    layout     = 1'b0;
    case (address)
      AddrId:               read_value = IdValue;
      AddrCtrl:             read_value = {30'd0, cfg_q.migrate_enable, cfg_q.enable};
      AddrStatus:           read_value = {29'd0, !jobs_idle_q, log_valid, cmd_busy};
      AddrFreeFrames:       read_value = 32'(free_frames_i);
      AddrCmdPage:          read_value = 32'(cmd_page_q);
      AddrCmd:              read_value = 32'(cmd_op_q);
      AddrCmdStatus: begin
        read_value = {
          21'd0, cmd_meta_status_q, 1'b0, cmd_op_q, 1'b0, cmd_error_q, cmd_done_q, cmd_busy
        };
      end
      AddrIrqStatus:        read_value = 32'(irq_status_q);
      AddrIrqEnable:        read_value = 32'(irq_enable_q);
      AddrLogHead: begin
        read_value = {log_valid, 16'd0, log_count, log_quarantined, log_source, log_code};
      end
      AddrLogPage:          read_value = 32'(log_page);
      AddrLogSyndrome:      read_value = log_syndrome;
      AddrLogPop:           read_value = '0;
      AddrLogOverflow:      read_value = log_overflow;
      AddrPageCount: begin
        read_value = 32'(cfg_q.page_count);
        layout     = 1'b1;
      end
      AddrTableBaseLo: begin
        read_value = cfg_q.table_base[31:0];
        layout     = 1'b1;
      end
      AddrTableBaseHi: begin
        read_value = 32'(cfg_q.table_base[NearAddrW-1:32]);
        layout     = 1'b1;
      end
      AddrFrameBaseLo: begin
        read_value = cfg_q.frame_base[31:0];
        layout     = 1'b1;
      end
      AddrFrameBaseHi: begin
        read_value = 32'(cfg_q.frame_base[NearAddrW-1:32]);
        layout     = 1'b1;
      end
      AddrFrameCount: begin
        read_value = 32'(cfg_q.frame_count);
        layout     = 1'b1;
      end
      AddrRingBaseLo: begin
        read_value = cfg_q.ring_base[31:0];
        layout     = 1'b1;
      end
      AddrRingBaseHi: begin
        read_value = 32'(cfg_q.ring_base[NearAddrW-1:32]);
        layout     = 1'b1;
      end
      AddrBitmapBaseLo: begin
        read_value = cfg_q.bitmap_base[31:0];
        layout     = 1'b1;
      end
      AddrBitmapBaseHi: begin
        read_value = 32'(cfg_q.bitmap_base[NearAddrW-1:32]);
        layout     = 1'b1;
      end
      AddrLowWatermark:     read_value = 32'(cfg_q.low_watermark);
      AddrHighWatermark:    read_value = 32'(cfg_q.high_watermark);
      AddrBwBytes:          read_value = cfg_q.bw_bytes;
      AddrBwBurst:          read_value = cfg_q.bw_burst;
      AddrWriteWaitTimeout: read_value = cfg_q.write_wait_timeout;
      AddrJobTimeout:       read_value = cfg_q.job_timeout;
      AddrRetryBackstop:    read_value = 32'(cfg_q.retry_backstop);
      AddrSweepStart:       read_value = 32'(cfg_q.sweep_start);
      AddrSweepInterval:    read_value = 32'(cfg_q.sweep_interval);
      default: begin
        if (address >= AddrClassFirst && address <= AddrClassLast) begin
          layout = 1'b1;
          if (address[2]) begin
            read_value = 32'(cfg_q.class_slot_count[class_index]);
          end else begin
            read_value = 32'(cfg_q.class_sector_base[class_index]);
          end
        end else if (address[ApbAddrW-1:8] == AddrCounterFirst[ApbAddrW-1:8]
                     && counter_index < 6'(Counters)) begin
          read_value = counters[counter_index[$clog2(Counters)-1:0]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Write data with byte strobes applied
  logic [       31:0] strobe_mask;
  logic [       31:0] write_value;
  logic [IrqBits-1:0] write_ones;

  for (genvar byte_index = 0; byte_index < ApbDataW / 8; byte_index++) begin : g_strobe
    assign strobe_mask[8*byte_index+:8] = {8{pstrb_i[byte_index]}};
  end

  assign write_value = (pwdata_i & strobe_mask) | (read_value & ~strobe_mask);
  assign write_ones  = pwdata_i[IrqBits-1:0] & strobe_mask[IrqBits-1:0];

  // Write checks
  cmd_op_e write_op;
  logic    op_known;
  logic    op_alloc;
  logic    write_error;
  logic    write_ok;

  assign write_op = cmd_op_e'(pwdata_i[OpW-1:0]);
  assign op_known = write_op inside {OpQuarantine, OpRelease, OpFlush, OpInit, OpSave, OpRestore};
  assign op_alloc = write_op == OpSave || write_op == OpRestore;

  always_comb begin
    write_error = 1'b0;
    if (layout && (cfg_q.enable || alloc_cmd_running)) write_error = 1'b1;
    if (address == AddrCmd && (cmd_busy || !op_known || (op_alloc && cfg_q.enable))) begin
      write_error = 1'b1;
    end
    if (address == AddrCtrl && write_value[0] && alloc_cmd_running) write_error = 1'b1;
  end

  assign write_ok = access && pwrite_i && mapped && !write_error;

  // Register writes
  logic cmd_start;

  always_comb begin
    cfg_d              = cfg_q;
    irq_enable_d       = irq_enable_q;
    cmd_page_d         = cmd_page_q;
    counter_clear      = '0;
    log_pop            = 1'b0;
    log_overflow_clear = 1'b0;
    cmd_start          = 1'b0;
    if (write_ok) begin
      case (address)
        AddrCtrl: begin
          cfg_d.enable         = write_value[0];
          cfg_d.migrate_enable = write_value[1];
        end
        AddrCmdPage:          cmd_page_d = write_value[PageW-1:0];
        AddrCmd:              cmd_start = 1'b1;
        AddrIrqEnable:        irq_enable_d = write_value[IrqBits-1:0];
        AddrLogPop:           log_pop = 1'b1;
        AddrLogOverflow:      log_overflow_clear = 1'b1;
        AddrPageCount:        cfg_d.page_count = write_value[PageCountW-1:0];
        AddrTableBaseLo:      cfg_d.table_base[31:0] = {write_value[31:4], 4'd0};
        AddrTableBaseHi:      cfg_d.table_base[NearAddrW-1:32] = write_value[AddrHighW-1:0];
        AddrFrameBaseLo:      cfg_d.frame_base[31:0] = {write_value[31:12], 12'd0};
        AddrFrameBaseHi:      cfg_d.frame_base[NearAddrW-1:32] = write_value[AddrHighW-1:0];
        AddrFrameCount:       cfg_d.frame_count = write_value[FrameCountW-1:0];
        AddrRingBaseLo:       cfg_d.ring_base[31:0] = {write_value[31:6], 6'd0};
        AddrRingBaseHi:       cfg_d.ring_base[NearAddrW-1:32] = write_value[AddrHighW-1:0];
        AddrBitmapBaseLo:     cfg_d.bitmap_base[31:0] = {write_value[31:6], 6'd0};
        AddrBitmapBaseHi:     cfg_d.bitmap_base[NearAddrW-1:32] = write_value[AddrHighW-1:0];
        AddrLowWatermark:     cfg_d.low_watermark = write_value[FrameCountW-1:0];
        AddrHighWatermark:    cfg_d.high_watermark = write_value[FrameCountW-1:0];
        AddrBwBytes:          cfg_d.bw_bytes = write_value;
        AddrBwBurst:          cfg_d.bw_burst = write_value;
        AddrWriteWaitTimeout: cfg_d.write_wait_timeout = write_value;
        AddrJobTimeout:       cfg_d.job_timeout = write_value;
        AddrRetryBackstop:    cfg_d.retry_backstop = write_value[15:0];
        AddrSweepStart:       cfg_d.sweep_start = write_value[PageW-1:0];
        AddrSweepInterval:    cfg_d.sweep_interval = write_value[15:0];
        default: begin
          if (address >= AddrClassFirst && address <= AddrClassLast) begin
            if (address[2]) begin
              cfg_d.class_slot_count[class_index] = write_value[SectorCountW-1:0];
            end else begin
              cfg_d.class_sector_base[class_index] = write_value[SectorW-1:0];
            end
          end else if (address[ApbAddrW-1:8] == AddrCounterFirst[ApbAddrW-1:8]) begin
            counter_clear[counter_index[$clog2(Counters)-1:0]] = 1'b1;
          end
        end
      endcase
    end
  end

  // Interrupt status
  logic [IrqBits-1:0] irq_set;
  logic               cmd_finish;

  always_comb begin
    irq_set                   = '0;
    irq_set[ErrorClasses-1:0] = class_hit;
    irq_set[IrqLogOverflow]   = log_overflow_event;
    irq_set[IrqCmdDone]       = cmd_finish;
    irq_status_d              = irq_status_q;
    if (write_ok && address == AddrIrqStatus) begin
      irq_status_d = irq_status_q & ~write_ones;
    end
    irq_status_d = irq_status_d | irq_set;
  end

  // Command sequencing
  logic        meta_retry;
  logic [15:0] backoff_start;
  logic        save_refused;

  assign meta_retry = meta_rsp_i.valid && meta_rsp_i.status == MetaStatRetry;
  assign backoff_start = (cfg_q.retry_backstop == '0) ? 16'd1 : cfg_q.retry_backstop;

  // A save with a job in flight or an entry dirtied since the last flush
  // started would lose that work at the reset, so it ends at once instead.
  assign save_refused  = cmd_state_q == CmdAllocIssue && cmd_op_q == OpSave
                      && !(jobs_idle_q && meta_clean_q);

  always_comb begin
    cmd_state_d = cmd_state_q;
    cmd_finish  = 1'b0;
    case (cmd_state_q)
      CmdIdle: begin
        if (cmd_start) cmd_state_d = op_alloc ? CmdAllocIssue : CmdMetaIssue;
      end
      CmdMetaIssue: begin
        if (meta_req_ready_i) cmd_state_d = CmdMetaWait;
      end
      CmdMetaWait: begin
        if (meta_retry) begin
          cmd_state_d = CmdBackoff;
        end else if (meta_rsp_i.valid) begin
          cmd_state_d = CmdIdle;
          cmd_finish  = 1'b1;
        end
      end
      CmdBackoff: begin
        if (backoff_q <= 16'd1) cmd_state_d = CmdMetaIssue;
      end
      CmdAllocIssue: begin
        cmd_state_d = save_refused ? CmdIdle : CmdAllocWait;
        cmd_finish  = save_refused;
      end
      CmdAllocWait: begin
        if (alloc_cmd_done_i.valid) begin
          cmd_state_d = CmdIdle;
          cmd_finish  = 1'b1;
        end
      end
      default: cmd_state_d = CmdIdle;
    endcase
  end

  // Metadata request
  meta_op_e meta_op;

  always_comb begin
    case (cmd_op_q)
      OpQuarantine:                      meta_op = MetaQuarantine;
      OpRelease:                         meta_op = MetaRelease;
      OpFlush:                           meta_op = MetaFlush;
      OpNone, OpInit, OpSave, OpRestore: meta_op = MetaInit;
      default:                           meta_op = MetaInit;
    endcase
  end

  always_comb begin
    meta_req_o       = '0;
    meta_req_o.valid = cmd_state_q == CmdMetaIssue;
    meta_req_o.op    = meta_op;
    meta_req_o.page  = cmd_page_q;
  end

  assign alloc_cmd_o = '{
          valid: cmd_state_q == CmdAllocIssue && !save_refused,
          op: (cmd_op_q == OpRestore) ? AllocCmdRestore : AllocCmdSave
      };

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                    <= '0;
      cfg_q.bw_bytes           <= BwBytesReset;
      cfg_q.bw_burst           <= BwBurstReset;
      cfg_q.write_wait_timeout <= WriteWaitTimeoutReset;
      cfg_q.job_timeout        <= JobTimeoutReset;
      cfg_q.retry_backstop     <= RetryBackstopReset;
      cfg_q.sweep_interval     <= SweepIntervalReset;
      irq_status_q             <= '0;
      irq_enable_q             <= '0;
      cmd_page_q               <= '0;
      cmd_op_q                 <= OpNone;
      cmd_state_q              <= CmdIdle;
      cmd_done_q               <= 1'b0;
      cmd_error_q              <= 1'b0;
      cmd_meta_status_q        <= MetaStatOk;
      backoff_q                <= '0;
    end else begin
      cfg_q        <= cfg_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      cmd_page_q   <= cmd_page_d;
      cmd_state_q  <= cmd_state_d;

      if (cmd_start) begin
        cmd_op_q          <= write_op;
        cmd_done_q        <= 1'b0;
        cmd_error_q       <= 1'b0;
        cmd_meta_status_q <= MetaStatOk;
      end

      if (cmd_state_q == CmdMetaWait && meta_rsp_i.valid) begin
        cmd_meta_status_q <= meta_rsp_i.status;
        if (!meta_retry) begin
          cmd_done_q  <= 1'b1;
          cmd_error_q <= meta_rsp_i.status != MetaStatOk;
        end
      end

      if (save_refused) begin
        cmd_done_q        <= 1'b1;
        cmd_error_q       <= 1'b1;
        cmd_meta_status_q <= MetaStatRetry;
      end

      if (cmd_state_q == CmdAllocWait && alloc_cmd_done_i.valid) begin
        cmd_done_q  <= 1'b1;
        cmd_error_q <= alloc_cmd_done_i.error;
      end

      if (meta_retry && cmd_state_q == CmdMetaWait) begin
        backoff_q <= backoff_start;
      end else if (cmd_state_q == CmdBackoff) begin
        backoff_q <= backoff_q - 16'd1;
      end
    end
  end

  // APB response
  logic [31:0] prdata_q;
  logic        pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= access;
      if (access) begin
        prdata_q  <= pwrite_i ? '0 : read_value;
        pslverr_q <= !mapped || (pwrite_i && write_error);
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pready_q && pslverr_q;
  assign cfg_o     = cfg_q;
  assign irq_o     = |(irq_status_q & irq_enable_q);

  // Assertions
  `MTC_COVER(LogOverflow, log_overflow_event, clk_i, rst_ni)
  `MTC_COVER(SaveRefused, save_refused, clk_i, rst_ni)
  `MTC_COVER(MetaRetried, meta_retry && cmd_state_q == CmdMetaWait, clk_i, rst_ni)

  `MTC_ASSERT(ApbReadyOneCycle, pready_q |=> !pready_q, clk_i, rst_ni)
  `MTC_ASSERT(ApbAccessHeld, pready_q |-> psel_i && penable_i, clk_i, rst_ni)
  `MTC_ASSERT_STABLE(MetaReqStable, meta_req_o.valid, meta_req_ready_i, meta_req_o, clk_i, rst_ni)
  `MTC_ASSERT(MetaRspExpected, meta_rsp_i.valid |-> cmd_state_q == CmdMetaWait, clk_i, rst_ni)
  `MTC_ASSERT(AllocDoneExpected, alloc_cmd_done_i.valid |-> cmd_state_q == CmdAllocWait, clk_i,
              rst_ni)
  `MTC_ASSERT(LayoutOnlyWhileDisabled, cfg_q.enable |=> $stable(cfg_q.frame_count) && $stable
                                       (cfg_q.ring_base) && $stable(cfg_q.class_slot_count), clk_i,
              rst_ni)
endmodule
