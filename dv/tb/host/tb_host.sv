// Self-checking bench of the host port against a byte-level reference model
module tb_host;
  import mtc_pkg::*;

  localparam logic [NearAddrW-1:0] FrameBase = 37'h0_4000_0000;
  localparam int unsigned PageCount = 16;
  localparam int unsigned Backstop = 200;

  // Page classes of the bench
  typedef enum int {
    ClassNear,
    ClassZero,
    ClassFar,
    ClassFarReadOnly,
    ClassQuarantined,
    ClassNoFrame,
    ClassOutside
  } page_class_e;

  // Lines of the backpressure phase that share no line with the staged
  // request, on another page and on the same page
  localparam longint UnrelatedReadPage[2] = '{5, 1};
  localparam int UnrelatedReadLine[2] = '{3, 40};
  localparam longint UnrelatedWritePage[2] = '{4, 3};
  localparam int UnrelatedWriteLine[2] = '{0, 1};

  localparam int unsigned TestPages = 13;
  localparam int unsigned OutsidePage = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_early_n = 1'b0;
  int   errors = 0;
  int   checks = 0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 30) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // DUT
  mtc_cfg_t     cfg;
  logic         ar_valid;
  host_ax_t     ar;
  logic         ar_ready;
  logic         aw_valid;
  host_ax_t     aw;
  logic         aw_ready;
  logic         w_valid;
  host_w_t      w;
  logic         w_ready;
  logic         r_valid;
  host_r_t      r;
  logic         r_ready;
  logic         b_valid;
  host_b_t      b;
  logic         b_ready;
  meta_req_t    meta_req;
  logic         meta_ready;
  meta_rsp_t    meta_rsp;
  meta_wake_t   wake;
  logic         meta_stale;
  fwd_line_t    fwd;
  drain_query_t drain_query;
  logic         drain_busy;
  near_req_t    near_req;
  near_rsp_t    near_rsp;
  err_report_t  err;

  mtc_host dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rst_early_ni    (rst_early_n),
    .cfg_i           (cfg),
    .ar_valid_i      (ar_valid),
    .ar_i            (ar),
    .ar_ready_o      (ar_ready),
    .aw_valid_i      (aw_valid),
    .aw_i            (aw),
    .aw_ready_o      (aw_ready),
    .w_valid_i       (w_valid),
    .w_i             (w),
    .w_ready_o       (w_ready),
    .r_valid_o       (r_valid),
    .r_o             (r),
    .r_ready_i       (r_ready),
    .b_valid_o       (b_valid),
    .b_o             (b),
    .b_ready_i       (b_ready),
    .meta_req_o      (meta_req),
    .meta_req_ready_i(meta_ready),
    .meta_rsp_i      (meta_rsp),
    .meta_wake_i     (wake),
    .meta_stale_o    (meta_stale),
    .fwd_i           (fwd),
    .drain_query_i   (drain_query),
    .drain_busy_o    (drain_busy),
    .near_req_o      (near_req),
    .near_rsp_i      (near_rsp),
    .frame_wait_o    (),
    .err_o           (err)
  );

  // ---------------------------------------------------------------------------
  // Knobs changed by the phases
  // ---------------------------------------------------------------------------
  int  new_read_percent = 0;
  int  new_write_percent = 0;
  int  meta_ready_percent = 85;
  int  near_ready_percent = 80;
  int  host_ready_percent = 80;
  int  w_valid_percent = 85;
  int  retry_percent = 10;
  int  near_latency_min = 5;
  int  near_latency_max = 40;
  bit  hold_w = 1'b0;
  bit  hold_r = 1'b0;
  bit  hold_b = 1'b0;
  bit  stall_bursts = 1'b0;
  bit  near_only = 1'b0;
  bit  single_line = 1'b0;
  bit  near_in_order = 1'b0;
  bit  near_aw_after_w = 1'b0;

  // ---------------------------------------------------------------------------
  // Pages, initial contents and error lines
  // ---------------------------------------------------------------------------
  function automatic page_class_e class_of(input longint page);
    if (page >= PageCount) return ClassOutside;
    case (page)
      6, 7, 13: return ClassZero;
      8, 9: return ClassFar;
      10: return ClassFarReadOnly;
      11: return ClassQuarantined;
      12: return ClassNoFrame;
      default: return ClassNear;
    endcase
  endfunction

  function automatic bit starts_zero(input longint page);
    page_class_e kind = class_of(page);
    return kind == ClassZero || kind == ClassNoFrame;
  endfunction

  function automatic logic [7:0] init_byte(input longint addr);
    longint unsigned mix;
    if (starts_zero(addr >> 12)) return 8'd0;
    mix = longint'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mix[47:40];
  endfunction

  function automatic bit bad_read_line(input longint page, input int line);
    return page == 5 && (line == 7 || line == 40);
  endfunction

  function automatic bit bad_write_line(input longint page, input int line);
    return page == 4 && (line == 10 || line == 11);
  endfunction

  function automatic bit bad_forward_line(input longint page, input int line);
    return page == 10 && line == 2;
  endfunction

  // Near memory, one entry per written line; frame f holds page f
  logic [511:0] near_mem[longint];

  function automatic logic [511:0] near_line(input longint line_addr);
    logic [511:0] data;
    longint host_addr;
    if (near_mem.exists(line_addr)) return near_mem[line_addr];
    host_addr = (line_addr << 6) - longint'(FrameBase);
    for (int i = 0; i < 64; i++) data[8*i+:8] = init_byte(host_addr + i);
    return data;
  endfunction

  function automatic longint near_line_of(input longint host_line_addr);
    return (longint'(FrameBase) >> 6) + host_line_addr;
  endfunction

  // Reference memory of the host view
  logic [7:0] ref_mem[longint];

  function automatic logic [7:0] ref_byte(input longint addr);
    if (ref_mem.exists(addr)) return ref_mem[addr];
    return init_byte(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI beat arithmetic, written from the AXI rules
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     lower;
    int     upper;
  } beat_span_t;

  function automatic beat_span_t beat_span(input host_ax_t ax, input int n);
    beat_span_t span;
    longint start = longint'(ax.addr);
    longint bytes = longint'(1) << ax.size;
    longint aligned = (start / bytes) * bytes;
    longint total = bytes * (longint'(ax.len) + 1);
    longint addr_n;
    longint aligned_n;
    if (ax.burst == BurstFixed) begin
      addr_n = start;
    end else if (ax.burst == BurstWrap) begin
      longint lower = (start / total) * total;
      addr_n = aligned + n * bytes;
      if (addr_n >= lower + total) addr_n -= total;
      if (n == 0) addr_n = start;
    end else begin
      addr_n = (n == 0) ? start : aligned + n * bytes;
    end
    aligned_n = (addr_n / bytes) * bytes;
    span.addr = addr_n;
    span.lower = int'(addr_n - (addr_n / 64) * 64);
    span.upper = int'(aligned_n + bytes - 1 - (addr_n / 64) * 64);
    return span;
  endfunction

  function automatic host_ax_t random_ax(input bit is_write);
    host_ax_t ax;
    longint page;
    int pick;
    longint bytes;
    longint total;
    longint offset;
    ax = '0;
    ax.id = 8'($urandom_range(0, 7));

    pick = $urandom_range(0, 99);
    if (pick < 60) page = $urandom_range(0, 5);
    else if (pick < 70) page = $urandom_range(6, 7);
    else if (pick < 80) page = $urandom_range(8, 9);
    else if (pick < 85) page = is_write ? 3 : 10;
    else if (pick < 90) page = 11;
    else if (pick < 93) page = OutsidePage;
    else if (pick < 95 && is_write) page = 12;
    else page = $urandom_range(0, 2);
    if (near_only) page = $urandom_range(0, 3);

    ax.size = ($urandom_range(0, 1) == 0) ? 3'd6 : 3'($urandom_range(0, 5));
    bytes = longint'(1) << ax.size;
    pick = $urandom_range(0, 99);
    if (pick < 20) begin
      ax.burst = BurstWrap;
      ax.len = 8'((2 << $urandom_range(0, 3)) - 1);
      total = bytes * (longint'(ax.len) + 1);
      offset = longint'($urandom_range(0, 4095)) / bytes * bytes;
    end else if (pick < 30) begin
      ax.burst = BurstFixed;
      ax.len = 8'($urandom_range(0, 15));
      offset = longint'($urandom_range(0, 4095)) / bytes * bytes;
      if (ax.size != 0 && $urandom_range(0, 3) == 0) offset += $urandom_range(1, int'(bytes) - 1);
    end else begin
      ax.burst = BurstIncr;
      pick = $urandom_range(0, 99);
      if (pick < 40) ax.len = 8'd0;
      else if (pick < 80) ax.len = 8'($urandom_range(1, 7));
      else if (pick < 95) ax.len = 8'($urandom_range(8, 63));
      else ax.len = 8'd255;
      total = bytes * (longint'(ax.len) + 1);
      if (total > 4096) begin
        ax.len = 8'(4096 / bytes - 1);
        total = 4096;
      end
      offset = longint'($urandom_range(0, int'(4096 - total))) / bytes * bytes;
      if (ax.size != 0 && $urandom_range(0, 4) == 0) offset += $urandom_range(0, int'(bytes) - 1);
    end
    if (single_line) begin
      ax.size = SizeLine;
      ax.burst = BurstIncr;
      ax.len = 8'd0;
      offset = offset / 64 * 64;
    end
    ax.addr = HostAddrW'(page * 4096 + offset);
    ax.lock = 1'($urandom_range(0, 9) == 0);
    return ax;
  endfunction

  // A full-line INCR burst over lines first to first + lines - 1 of a page
  function automatic host_ax_t line_ax(input int id, input longint page, input int first,
                                       input int lines);
    host_ax_t ax;
    ax = '0;
    ax.id = 8'(id);
    ax.addr = HostAddrW'(page * 4096 + longint'(first) * 64);
    ax.size = SizeLine;
    ax.burst = BurstIncr;
    ax.len = 8'(lines - 1);
    return ax;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected responses
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [511:0] data;
    logic [63:0]  lanes;
    axi_resp_e    resp;
    logic         poison;
    logic         last;
  } read_beat_t;

  typedef struct {
    int         serial;
    longint     accepted;
    read_beat_t beats[$];
  } read_txn_t;

  typedef struct {
    int        serial;
    axi_resp_e resp;
  } write_txn_t;

  bit         trace = 1'b0;
  read_txn_t  reads_pending[int][$];
  write_txn_t writes_pending[int][$];
  host_w_t    w_queue[$];
  int         reads_open = 0;
  int         writes_open = 0;
  int         reads_done = 0;
  int         writes_done = 0;
  int         serial = 0;
  int         near_read_errors = 0;
  int         near_write_errors = 0;
  int         capacity_errors = 0;
  int         err_reports_near = 0;
  int         r_beats = 0;
  int         watch_write = -1;
  longint     watch_write_b = -1;
  longint     read_cycles = 0;
  int         err_reports_capacity = 0;

  function automatic bit write_has_bad_line(input host_ax_t ax);
    longint page = longint'(ax.addr) >> 12;
    for (int n = 0; n <= int'(ax.len); n++) begin
      beat_span_t span = beat_span(ax, n);
      if (bad_write_line(page, int'((span.addr >> 6) & 63))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write at its AW handshake: pick its data and apply it to the reference
  task automatic accept_write(input host_ax_t ax);
    write_txn_t txn;
    longint page = longint'(ax.addr) >> 12;
    page_class_e kind = class_of(page);
    bit applies;
    txn.serial = serial++;
    if (trace) $display("%0d write %0d id %0d addr %h len %0d size %0d burst %0d", cycle, txn.serial,
                        ax.id, ax.addr, ax.len, ax.size, ax.burst);
    txn.resp = RespOkay;
    if (!cfg.enable) txn.resp = RespSlverr;
    else if (kind == ClassOutside) txn.resp = RespDecerr;
    else if (kind == ClassQuarantined || kind == ClassNoFrame) txn.resp = RespSlverr;
    else if (write_has_bad_line(ax)) txn.resp = RespSlverr;
    applies = (txn.resp == RespOkay);
    if (kind == ClassNoFrame && cfg.enable) capacity_errors++;
    if (txn.resp == RespSlverr && kind != ClassQuarantined && kind != ClassNoFrame && cfg.enable) begin
      near_write_errors++;
    end

    for (int n = 0; n <= int'(ax.len); n++) begin
      beat_span_t span = beat_span(ax, n);
      host_w_t beat;
      longint line_base = (span.addr >> 6) << 6;
      beat.data = '0;
      beat.strb = '0;
      for (int i = 0; i < 16; i++) beat.data[32*i+:32] = $urandom();
      for (int lane = span.lower; lane <= span.upper; lane++) begin
        beat.strb[lane] = ($urandom_range(0, 7) != 0);
        if (beat.strb[lane] && applies) ref_mem[line_base + lane] = beat.data[8*lane+:8];
      end
      beat.last = (n == int'(ax.len));
      w_queue.push_back(beat);
    end
    writes_pending[int'(ax.id)].push_back(txn);
    writes_open++;
  endtask

  // A read at its AR handshake: snapshot what it must return
  task automatic accept_read(input host_ax_t ax);
    read_txn_t txn;
    longint page = longint'(ax.addr) >> 12;
    page_class_e kind = class_of(page);
    txn.serial = serial++;
    txn.accepted = longint'(cycle);
    if (trace) $display("%0d read %0d id %0d addr %h len %0d size %0d burst %0d", cycle, txn.serial,
                        ax.id, ax.addr, ax.len, ax.size, ax.burst);
    for (int n = 0; n <= int'(ax.len); n++) begin
      beat_span_t span = beat_span(ax, n);
      read_beat_t beat;
      longint line_base = (span.addr >> 6) << 6;
      int line = int'((span.addr >> 6) & 63);
      beat.data = '0;
      beat.lanes = '0;
      beat.resp = RespOkay;
      beat.poison = 1'b0;
      beat.last = (n == int'(ax.len));
      for (int lane = span.lower; lane <= span.upper; lane++) beat.lanes[lane] = 1'b1;
      if (kind == ClassOutside && cfg.enable) begin
        beat.resp = RespDecerr;
        beat.lanes = '1;
      end else if (!cfg.enable || kind == ClassQuarantined) begin
        beat.resp = RespSlverr;
        beat.poison = 1'b1;
        beat.lanes = '1;
      end else if (bad_read_line(page, line) || bad_forward_line(page, line)) begin
        beat.resp = RespSlverr;
        beat.poison = 1'b1;
        beat.lanes = '1;
        if (bad_read_line(page, line)) near_read_errors++;
      end else begin
        for (int lane = 0; lane < 64; lane++) beat.data[8*lane+:8] = ref_byte(line_base + lane);
      end
      txn.beats.push_back(beat);
    end
    reads_pending[int'(ax.id)].push_back(txn);
    reads_open++;
  endtask

  // ---------------------------------------------------------------------------
  // Host master
  // ---------------------------------------------------------------------------
  int       read_budget = 0;
  int       write_budget = 0;
  host_ax_t directed_ars[$];
  host_ax_t directed_aws[$];

  // Stretches of RREADY, BREADY or W held off, with stall_bursts
  int stall_left[3] = '{0, 0, 0};
  bit stalled[3];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
      r_ready <= 1'b0;
      b_ready <= 1'b0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (stall_left[k] > 0) stall_left[k]--;
        else if (stall_bursts && $urandom_range(0, 999) < 4) stall_left[k] = $urandom_range(50, 400);
        stalled[k] = stall_left[k] > 0;
      end

      // Writes first: an AR and an AW taken together count as write first
      if (aw_valid && aw_ready) accept_write(aw);
      if (ar_valid && ar_ready) accept_read(ar);
      if (w_valid && w_ready) void'(w_queue.pop_front());

      if (!aw_valid || aw_ready) begin
        aw_valid <= 1'b0;
        if (directed_aws.size() > 0) begin
          aw <= directed_aws.pop_front();
          aw_valid <= 1'b1;
        end else if (write_budget > 0 && $urandom_range(0, 99) < new_write_percent) begin
          aw <= random_ax(1'b1);
          aw_valid <= 1'b1;
          write_budget--;
        end
      end
      if (!ar_valid || ar_ready) begin
        ar_valid <= 1'b0;
        if (directed_ars.size() > 0) begin
          ar <= directed_ars.pop_front();
          ar_valid <= 1'b1;
        end else if (read_budget > 0 && $urandom_range(0, 99) < new_read_percent) begin
          ar <= random_ax(1'b0);
          ar_valid <= 1'b1;
          read_budget--;
        end
      end
      if (!w_valid || w_ready) begin
        w_valid <= 1'b0;
        if (w_queue.size() > 0 && !hold_w && !stalled[2] &&
            $urandom_range(0, 99) < w_valid_percent) begin
          w <= w_queue[0];
          w_valid <= 1'b1;
        end
      end
      r_ready <= !hold_r && !stalled[0] && ($urandom_range(0, 99) < host_ready_percent);
      b_ready <= !hold_b && !stalled[1] && ($urandom_range(0, 99) < host_ready_percent);
    end
  end

  // R and B checks
  logic               r_open = 1'b0;
  logic [HostIdW-1:0] r_open_id;

  always @(posedge clk) begin
    if (rst_n && r_valid && r_ready) begin
      automatic int id = int'(r.id);
      r_beats++;
      if (r_open) check(r.id == r_open_id, "R beats of two IDs interleaved");
      if (!reads_pending.exists(id) || reads_pending[id].size() == 0) begin
        check(1'b0, $sformatf("R beat for ID %0d with no read outstanding", id));
      end else begin
        automatic read_beat_t want = reads_pending[id][0].beats.pop_front();
        check(r.resp == want.resp, $sformatf("ID %0d read %0d RRESP %0d, expected %0d", id,
              reads_pending[id][0].serial, r.resp, want.resp));
        check(r.poison == want.poison, $sformatf("ID %0d read %0d poison %0d, expected %0d", id,
              reads_pending[id][0].serial, r.poison, want.poison));
        check(r.last == want.last, $sformatf("ID %0d read %0d RLAST %0d, expected %0d", id,
              reads_pending[id][0].serial, r.last, want.last));
        for (int lane = 0; lane < 64; lane++) begin
          if (want.lanes[lane] && r.data[8*lane+:8] != want.data[8*lane+:8]) begin
            check(1'b0, $sformatf("ID %0d read %0d lane %0d data %02h, expected %02h", id,
                  reads_pending[id][0].serial, lane, r.data[8*lane+:8], want.data[8*lane+:8]));
            break;
          end
        end
        if (reads_pending[id][0].beats.size() == 0) begin
          read_cycles += longint'(cycle) - reads_pending[id][0].accepted;
          void'(reads_pending[id].pop_front());
          reads_open--;
          reads_done++;
        end
      end
      r_open <= !r.last;
      r_open_id <= r.id;
    end

    if (rst_n && b_valid && b_ready) begin
      automatic int id = int'(b.id);
      if (!writes_pending.exists(id) || writes_pending[id].size() == 0) begin
        check(1'b0, $sformatf("B for ID %0d with no write outstanding", id));
      end else begin
        automatic write_txn_t want = writes_pending[id].pop_front();
        if (want.serial == watch_write) watch_write_b = longint'(cycle);
        check(b.resp == want.resp, $sformatf("ID %0d write %0d BRESP %0d, expected %0d", id,
              want.serial, b.resp, want.resp));
        writes_open--;
        writes_done++;
      end
    end

    if (rst_n && err.valid) begin
      if (err.code == ErrHostNearSlverr) err_reports_near++;
      else if (err.code == ErrCapacity) err_reports_capacity++;
      else check(1'b0, $sformatf("unexpected error report code %0d", err.code));
    end
  end

  // ---------------------------------------------------------------------------
  // Metadata responder: answers exactly two cycles after the handshake
  // ---------------------------------------------------------------------------
  typedef struct {
    page_class_e kind;
    bit          near_now;
    bit          locked;
  } page_model_t;

  typedef struct {
    longint     due;
    meta_wake_t wake;
    int         first;
    int         last;
  } wake_event_t;

  typedef struct {
    longint       due;
    logic [5:0]   tag;
    logic [5:0]   line;
    longint       page;
    bit           last;
  } fwd_event_t;

  typedef struct {
    longint due;
    longint page;
    bit     to_near;
  } job_end_t;

  page_model_t pages[longint];
  wake_event_t wake_events[$];
  fwd_event_t  fwd_events[$];
  job_end_t    job_ends[$];
  meta_rsp_t   rsp_stage;
  logic [PageW-1:0] rsp_stage_page;
  int          lookups = 0;
  int          retries = 0;
  int          stale_lookups = 0;
  int          jobs_started = 0;
  longint      nolock_page = -1;
  int          nolock_answers = 0;
  longint      nolock_unlock_cycle = -1;
  longint      first_read_lookup[longint];
  longint      war_page = -1;
  longint      war_last_forward = -1;
  longint      war_write_lookup = -1;

  function automatic page_model_t page_state(input longint page);
    page_model_t state;
    if (pages.exists(page)) return pages[page];
    state.kind = class_of(page);
    state.near_now = (state.kind == ClassNear);
    state.locked = 1'b0;
    return state;
  endfunction

  task automatic schedule_wake(input int delay, input meta_wake_t event_wake, input int first = 0,
                               input int last = 0);
    wake_event_t entry;
    entry.due = longint'(cycle) + delay;
    entry.wake = event_wake;
    entry.first = first;
    entry.last = last;
    wake_events.push_back(entry);
  endtask

  task automatic start_forward(input longint page, input logic [5:0] tag, input int first,
                               input int last, input int delay);
    longint due = longint'(cycle) + delay;
    for (int line = first; line <= last; line++) begin
      fwd_event_t entry;
      entry.due = due;
      entry.tag = tag;
      entry.line = 6'(line);
      entry.page = page;
      entry.last = (line == last);
      fwd_events.push_back(entry);
      due += $urandom_range(1, 3);
    end
    jobs_started++;
  endtask

  task automatic answer(input meta_req_t req, output meta_rsp_t rsp);
    page_model_t state = page_state(longint'(req.page));
    bit is_write = (req.op == MetaLookupWrite);
    meta_wake_t event_wake;
    rsp = '0;
    rsp.valid = 1'b1;
    rsp.tag = req.tag;
    rsp.op = req.op;
    rsp.status = MetaStatOk;
    event_wake = '0;
    lookups++;
    if (is_write && longint'(req.page) == war_page && war_write_lookup < 0) begin
      war_write_lookup = longint'(cycle);
    end

    // Random retries, each woken later by its own wake-up or by the backstop
    if ($urandom_range(0, 99) < retry_percent) begin
      retries++;
      rsp.status = MetaStatRetry;
      rsp.reason = retry_reason_e'($urandom_range(0, 2));
      if ($urandom_range(0, 1) == 0) rsp.reason = ($urandom_range(0, 1) == 0) ? RetryBusy : RetryNoLock;
      case (rsp.reason)
        RetryMiss: begin
          event_wake.fill_valid = 1'b1;
          event_wake.fill_page = req.page;
          if (!is_write && state.kind == ClassFar && !state.near_now && !state.locked &&
              $urandom_range(0, 1) == 0) begin
            // The fill starts the demand job of this read
            event_wake.fill_job_valid = 1'b1;
            event_wake.fill_tag = req.tag;
            state.locked = 1'b1;
            pages[longint'(req.page)] = state;
            schedule_wake($urandom_range(20, 60), event_wake, int'(req.first_line),
                          int'(req.last_line));
            return;
          end
        end
        RetryMshrFull: event_wake.mshr_free = 1'b1;
        RetrySetBusy: begin
          event_wake.set_valid = 1'b1;
          event_wake.set = req.page[SetW-1:0];
        end
        RetryNoLock: begin
          event_wake.unlock_valid = 1'b1;
          event_wake.unlock_page = PageW'(99);
        end
        default: event_wake.frame_free = 1'b1;
      endcase
      // Now and then the wake-up is lost, and the backstop has to recover
      if ($urandom_range(0, 19) != 0) schedule_wake($urandom_range(0, 30), event_wake);
      return;
    end

    if (!is_write && !first_read_lookup.exists(longint'(req.page))) begin
      first_read_lookup[longint'(req.page)] = longint'(cycle);
    end

    // Directed case: the first write lookup of this page finds no free lock
    if (is_write && longint'(req.page) == nolock_page && nolock_answers == 0) begin
      nolock_answers++;
      rsp.status = MetaStatRetry;
      rsp.reason = RetryNoLock;
      event_wake.unlock_valid = 1'b1;
      event_wake.unlock_page = PageW'(98);
      nolock_unlock_cycle = longint'(cycle) + 80;
      schedule_wake(80, event_wake);
      return;
    end

    if (state.locked) begin
      rsp.status = MetaStatRetry;
      rsp.reason = RetryLocked;
      return;
    end

    if (state.near_now) begin
      rsp.fields.state = PageNear;
      rsp.fields.frame = FrameW'(req.page);
      return;
    end

    case (state.kind)
      ClassQuarantined: begin
        rsp.fields.state = PageQuarantined;
      end
      ClassZero, ClassNoFrame: begin
        if (!is_write) begin
          rsp.fields.state = PageZero;
        end else if (state.kind == ClassNoFrame || $urandom_range(0, 4) == 0) begin
          rsp.status = MetaStatRetry;
          rsp.reason = RetryNoFrame;
          event_wake.frame_free = 1'b1;
          if (state.kind != ClassNoFrame) schedule_wake($urandom_range(10, 60), event_wake);
        end else begin
          // Zero fill, then the page is NEAR
          job_end_t job;
          rsp.status = MetaStatRetry;
          rsp.reason = RetryLocked;
          state.locked = 1'b1;
          pages[longint'(req.page)] = state;
          job.due = longint'(cycle) + $urandom_range(20, 60);
          job.page = longint'(req.page);
          job.to_near = 1'b1;
          job_ends.push_back(job);
          jobs_started++;
        end
      end
      default: begin
        if (!is_write) begin
          rsp.status = MetaStatJob;
          state.locked = 1'b1;
          pages[longint'(req.page)] = state;
          start_forward(longint'(req.page), req.tag[5:0], int'(req.first_line),
                        int'(req.last_line), $urandom_range(10, 40));
        end else begin
          job_end_t job;
          rsp.status = MetaStatRetry;
          rsp.reason = RetryLocked;
          state.locked = 1'b1;
          pages[longint'(req.page)] = state;
          job.due = longint'(cycle) + $urandom_range(20, 60);
          job.page = longint'(req.page);
          job.to_near = 1'b1;
          job_ends.push_back(job);
          jobs_started++;
        end
      end
    endcase
  endtask

  meta_wake_t wake_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_ready <= 1'b0;
      meta_rsp <= '0;
      rsp_stage <= '0;
      wake <= '0;
      fwd <= '0;
    end else begin
      meta_rsp <= rsp_stage;
      rsp_stage <= '0;
      // A lookup whose tracker already heard its job start or its promotion fail
      // is dropped in stage 1, as the metadata unit does
      if (rsp_stage.valid && (meta_stale
          || (rsp_stage.op == MetaLookupRead && wake.fill_job_valid && wake.fill_tag == rsp_stage.tag)
          || (rsp_stage.op == MetaLookupWrite && wake.unlock_valid && wake.unlock_fail_writes
              && wake.unlock_page == rsp_stage_page))) begin
        meta_rsp.status <= MetaStatAborted;
        meta_rsp.reason <= RetryMiss;
        meta_rsp.fields <= '0;
        stale_lookups++;
      end
      if (meta_req.valid && meta_ready) begin
        automatic meta_rsp_t answered;
        answer(meta_req, answered);
        rsp_stage <= answered;
        rsp_stage_page <= meta_req.page;
      end
      meta_ready <= ($urandom_range(0, 99) < meta_ready_percent);

      // Finished jobs unlock their page
      wake_now = '0;
      for (int i = 0; i < job_ends.size(); i++) begin
        if (job_ends[i].due <= longint'(cycle) && !wake_now.unlock_valid) begin
          automatic page_model_t state = page_state(job_ends[i].page);
          state.locked = 1'b0;
          if (job_ends[i].to_near) state.near_now = 1'b1;
          pages[job_ends[i].page] = state;
          wake_now.unlock_valid = 1'b1;
          wake_now.unlock_page = PageW'(job_ends[i].page);
          job_ends.delete(i);
          break;
        end
      end

      // Scheduled wake-ups, one of each kind per cycle
      for (int i = 0; i < wake_events.size(); i++) begin
        automatic meta_wake_t ev = wake_events[i].wake;
        automatic bit clash;
        if (wake_events[i].due > longint'(cycle)) continue;
        clash = (ev.fill_valid && wake_now.fill_valid) || (ev.unlock_valid && wake_now.unlock_valid) ||
                (ev.set_valid && wake_now.set_valid);
        if (clash) continue;
        if (ev.fill_job_valid) begin
          start_forward(longint'(ev.fill_page), ev.fill_tag[5:0], wake_events[i].first,
                        wake_events[i].last, 5);
        end
        if (ev.fill_valid) begin
          wake_now.fill_valid = 1'b1;
          wake_now.fill_page = ev.fill_page;
          wake_now.fill_job_valid = ev.fill_job_valid;
          wake_now.fill_tag = ev.fill_tag;
        end
        if (ev.unlock_valid) begin
          wake_now.unlock_valid = 1'b1;
          wake_now.unlock_page = ev.unlock_page;
        end
        if (ev.set_valid) begin
          wake_now.set_valid = 1'b1;
          wake_now.set = ev.set;
        end
        wake_now.mshr_free |= ev.mshr_free;
        wake_now.frame_free |= ev.frame_free;
        wake_events.delete(i);
        i--;
      end
      wake <= wake_now;

      // Forwarded lines, one per cycle
      fwd <= '0;
      if (fwd_events.size() > 0 && fwd_events[0].due <= longint'(cycle)) begin
        automatic fwd_event_t entry = fwd_events.pop_front();
        automatic fwd_line_t line;
        line.valid = 1'b1;
        line.tag = entry.tag;
        line.line = entry.line;
        line.poison = bad_forward_line(entry.page, int'(entry.line));
        line.data = line.poison ? '0 : near_line(near_line_of(entry.page * 64 + longint'(entry.line)));
        fwd <= line;
        if (entry.page == war_page && entry.last) war_last_forward = longint'(cycle);
        if (entry.last) begin
          // The serve job leaves the page FAR and unlocks it
          automatic job_end_t job;
          job.due = longint'(cycle) + 2;
          job.page = entry.page;
          job.to_near = 1'b0;
          job_ends.push_back(job);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Near memory: reorders across IDs, keeps order per ID
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     due;
    logic [7:0] id;
    longint     line_addr;
    int         beats_left;
  } near_burst_t;

  typedef struct {
    logic [7:0] id;
    longint     line_addr;
    int         beats;
    int         written;
    bit         bad;
    logic [511:0] data[$];
    logic [63:0]  strb[$];
  } near_write_t;

  typedef struct {
    longint     due;
    logic [7:0] id;
    axi_resp_e  resp;
  } near_b_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    bit           last;
  } near_beat_t;

  near_burst_t near_reads[$];
  near_write_t near_writes[$];
  near_beat_t  near_w_beats[$];
  near_b_t     near_bs[$];
  int          near_ar_count = 0;
  int          near_aw_count = 0;
  int          near_w_early = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      near_rsp <= '0;
    end else begin
      automatic near_rsp_t next;
      automatic bit aw_lucky;
      next = '0;

      if (near_req.w_valid) begin
        check(near_writes.size() != 0 ||
              (near_req.aw_valid && near_w_beats.size() < int'(near_req.aw.len) + 1),
              "near W beat offered for no AW presented or accepted");
      end

      if (near_req.ar_valid && near_rsp.ar_ready) begin
        automatic near_burst_t burst;
        check(near_req.ar.size == SizeLine && near_req.ar.burst == BurstIncr, "near AR not full-line INCR");
        check((near_req.ar.addr & 37'h3f) == 0, "near AR not line aligned");
        check((near_req.ar.addr >> 12) == ((near_req.ar.addr + 37'(near_req.ar.len) * 64) >> 12),
              "near AR crosses 4 KiB");
        burst.due = longint'(cycle) + $urandom_range(near_latency_min, near_latency_max);
        burst.id = near_req.ar.id;
        burst.line_addr = longint'(near_req.ar.addr) >> 6;
        burst.beats_left = int'(near_req.ar.len) + 1;
        near_reads.push_back(burst);
        near_ar_count++;
      end

      if (near_req.aw_valid && near_rsp.aw_ready) begin
        automatic near_write_t wr;
        check(near_req.aw.size == SizeLine && near_req.aw.burst == BurstIncr, "near AW not full-line INCR");
        wr.id = near_req.aw.id;
        wr.line_addr = longint'(near_req.aw.addr) >> 6;
        wr.beats = int'(near_req.aw.len) + 1;
        wr.written = 0;
        wr.bad = 1'b0;
        near_writes.push_back(wr);
        near_aw_count++;
      end

      if (near_req.w_valid && near_rsp.w_ready) begin
        if (near_writes.size() == 0) near_w_early++;
        near_w_beats.push_back('{data: near_req.w.data, strb: near_req.w.strb, last: near_req.w.last});
      end

      // Each beat goes to the oldest accepted AW still short of beats, and
      // beats taken ahead of their AW wait for it
      while (near_w_beats.size() != 0 && near_writes.size() != 0) begin
        automatic near_beat_t beat = near_w_beats.pop_front();
        automatic longint line_addr = near_writes[0].line_addr + near_writes[0].written;
        automatic longint host_line = line_addr - (longint'(FrameBase) >> 6);
        near_writes[0].data.push_back(beat.data);
        near_writes[0].strb.push_back(beat.strb);
        if (bad_write_line(host_line >> 6, int'(host_line & 63))) near_writes[0].bad = 1'b1;
        near_writes[0].written++;
        check(beat.last == (near_writes[0].written == near_writes[0].beats), "near WLAST misplaced");
        if (near_writes[0].written == near_writes[0].beats) begin
          automatic near_write_t done = near_writes.pop_front();
          automatic near_b_t resp;
          if (!done.bad) begin
            for (int k = 0; k < done.beats; k++) begin
              automatic logic [511:0] line = near_line(done.line_addr + k);
              for (int lane = 0; lane < 64; lane++) begin
                if (done.strb[k][lane]) line[8*lane+:8] = done.data[k][8*lane+:8];
              end
              near_mem[done.line_addr + k] = line;
            end
          end
          resp.due = longint'(cycle) + $urandom_range(near_latency_min, near_latency_max);
          resp.id = done.id;
          resp.resp = done.bad ? RespSlverr : RespOkay;
          near_bs.push_back(resp);
        end
      end
      if (near_w_beats.size() != 0) begin
        check(near_req.aw_valid && !near_rsp.aw_ready && near_w_beats.size() <= int'(near_req.aw.len) + 1,
              "near W beats taken ahead of any AW presented");
      end

      // One R beat from a random ready burst that is oldest for its ID
      begin
        automatic int choices[$];
        for (int i = 0; i < near_reads.size(); i++) begin
          automatic bit oldest = 1'b1;
          for (int j = 0; j < i; j++) if (near_reads[j].id == near_reads[i].id) oldest = 1'b0;
          if (oldest && near_reads[i].due <= longint'(cycle)) choices.push_back(i);
        end
        if (choices.size() > 0) begin
          automatic int i = near_in_order ? choices[0] : choices[$urandom_range(0, choices.size() - 1)];
          automatic longint host_line = near_reads[i].line_addr - (longint'(FrameBase) >> 6);
          automatic bit bad = bad_read_line(host_line >> 6, int'(host_line & 63));
          next.r_valid = 1'b1;
          next.r.id = near_reads[i].id;
          next.r.data = bad ? {16{32'hdead_beef}} : near_line(near_reads[i].line_addr);
          next.r.resp = bad ? RespSlverr : RespOkay;
          next.r.last = (near_reads[i].beats_left == 1);
          near_reads[i].line_addr++;
          near_reads[i].beats_left--;
          if (near_reads[i].beats_left == 0) near_reads.delete(i);
        end
      end

      begin
        automatic int choices[$];
        for (int i = 0; i < near_bs.size(); i++) begin
          automatic bit oldest = 1'b1;
          for (int j = 0; j < i; j++) if (near_bs[j].id == near_bs[i].id) oldest = 1'b0;
          if (oldest && near_bs[i].due <= longint'(cycle)) choices.push_back(i);
        end
        if (choices.size() > 0) begin
          automatic int i = choices[$urandom_range(0, choices.size() - 1)];
          next.b_valid = 1'b1;
          next.b.id = near_bs[i].id;
          next.b.resp = near_bs[i].resp;
          near_bs.delete(i);
        end
      end

      next.ar_ready = ($urandom_range(0, 99) < near_ready_percent);
      aw_lucky = ($urandom_range(0, 99) < near_ready_percent);
      next.aw_ready = aw_lucky && (!near_aw_after_w ||
                                   (near_req.aw_valid && !near_rsp.aw_ready &&
                                    (near_req.w_valid || near_w_beats.size() != 0)));
      next.w_ready = ($urandom_range(0, 99) < near_ready_percent);
      near_rsp <= next;
      check(near_req.r_ready && near_req.b_ready, "near RREADY or BREADY low after reset");
    end
  end

  // Transaction trace with +trace

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (ar_valid && ar_ready) $display("%0d AR id %0d addr %h len %0d size %0d burst %0d", cycle,
                                         ar.id, ar.addr, ar.len, ar.size, ar.burst);
      if (aw_valid && aw_ready) $display("%0d AW id %0d addr %h len %0d size %0d burst %0d", cycle,
                                         aw.id, aw.addr, aw.len, aw.size, aw.burst);
      if (r_valid && r_ready) $display("%0d R id %0d resp %0d last %0d poison %0d", cycle, r.id,
                                       r.resp, r.last, r.poison);
      if (b_valid && b_ready) $display("%0d B id %0d resp %0d", cycle, b.id, b.resp);
      if (meta_req.valid && meta_ready) $display("%0d lookup tag %h page %0d lines %0d..%0d", cycle,
                                                 meta_req.tag, meta_req.page, meta_req.first_line,
                                                 meta_req.last_line);
      if (meta_rsp.valid) $display("%0d answer tag %h status %0d reason %0d state %0d", cycle,
                                   meta_rsp.tag, meta_rsp.status, meta_rsp.reason,
                                   meta_rsp.fields.state);
      if (near_req.ar_valid && near_rsp.ar_ready) $display("%0d near AR id %h addr %h len %0d",
                                                           cycle, near_req.ar.id, near_req.ar.addr,
                                                           near_req.ar.len);
      if (near_rsp.r_valid) $display("%0d near R id %h resp %0d last %0d", cycle, near_rsp.r.id,
                                     near_rsp.r.resp, near_rsp.r.last);
      if (near_req.aw_valid && near_rsp.aw_ready) $display("%0d near AW id %h addr %h len %0d",
                                                           cycle, near_req.aw.id, near_req.aw.addr,
                                                           near_req.aw.len);
      if (near_rsp.b_valid) $display("%0d near B id %h resp %0d", cycle, near_rsp.b.id,
                                     near_rsp.b.resp);
      if (fwd.valid) $display("%0d forward tag %0d line %0d poison %0d", cycle, fwd.tag, fwd.line,
                              fwd.poison);
    end
  end

  // ---------------------------------------------------------------------------
  // Latency monitor for the hit path
  // ---------------------------------------------------------------------------
  longint last_ar_taken = -1;
  longint last_near_ar = -1;
  longint last_near_r = -1;
  longint last_host_r = -1;

  always @(posedge clk) begin
    if (rst_n && ar_valid && ar_ready) last_ar_taken = longint'(cycle);
    if (rst_n && near_req.ar_valid && last_near_ar < last_ar_taken) last_near_ar = longint'(cycle);
    if (rst_n && near_rsp.r_valid && last_near_r < 0) last_near_r = longint'(cycle);
    if (rst_n && r_valid && last_host_r < 0) last_host_r = longint'(cycle);
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Up to 1,000 cycles for one more read or write to complete
  task automatic wait_done(input bit reads, input int start_count);
    int waited = 0;
    while ((reads ? reads_done : writes_done) == start_count && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic wait_idle(input int limit, input string phase);
    int waited = 0;
    while ((reads_open != 0 || writes_open != 0 || ar_valid || aw_valid || w_queue.size() != 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(reads_open == 0 && writes_open == 0,
          $sformatf("%s: %0d reads and %0d writes still open after %0d cycles", phase, reads_open,
                    writes_open, limit));
    repeat (5) @(posedge clk);
  endtask

  // A reset of the block also resets the memory models and the metadata
  task automatic clear_models();
    reads_pending.delete();
    writes_pending.delete();
    w_queue.delete();
    reads_open = 0;
    writes_open = 0;
    directed_ars.delete();
    directed_aws.delete();
    near_reads.delete();
    near_writes.delete();
    near_w_beats.delete();
    near_bs.delete();
    near_mem.delete();
    ref_mem.delete();
    wake_events.delete();
    fwd_events.delete();
    job_ends.delete();
    pages.delete();
    r_open = 1'b0;
  endtask

  task automatic query(input drain_kind_e kind, input longint page, input longint frame,
                       output bit busy);
    drain_query <= '{valid: 1'b1, kind: kind, page: PageW'(page), frame: FrameW'(frame)};
    @(posedge clk);
    drain_query <= '0;
    @(posedge clk);
    @(posedge clk);
    busy = drain_busy;
  endtask

  initial begin
    int seed = 1;
    bit busy;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace = $test$plusargs("trace");

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.page_count = PageCountW'(PageCount);
    cfg.frame_base = FrameBase;
    cfg.write_wait_timeout = 32'd150;
    cfg.retry_backstop = 16'(Backstop);
    drain_query = '0;

    // Reset, with the ready outputs checked low throughout
    rst_n = 1'b0;
    repeat (10) begin
      @(negedge clk);
      check(!ar_ready && !aw_ready && !w_ready && !r_valid && !b_valid && !meta_req.valid &&
            !near_req.ar_valid && !near_req.aw_valid && !near_req.w_valid,
            "a valid or ready output is high in reset");
    end
    // The first synchronizer stage lets go one edge before the reset itself
    @(posedge clk);
    rst_early_n <= 1'b1;
    @(negedge clk);
    check(!ar_ready && !aw_ready && !w_ready && !r_valid && !b_valid && !meta_req.valid &&
          !near_req.ar_valid && !near_req.aw_valid && !near_req.w_valid,
          "a valid or ready output is high in the second synchronizing cycle");
    @(posedge clk);
    rst_n <= 1'b1;

    // Hit latency, on a quiet system
    meta_ready_percent = 100;
    near_ready_percent = 100;
    host_ready_percent = 100;
    retry_percent = 0;
    near_latency_min = 20;
    near_latency_max = 20;
    near_only = 1'b1;
    single_line = 1'b1;
    repeat (3) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      automatic int reads_before = reads_done;
      last_near_ar = -1;
      last_near_r = -1;
      last_host_r = -1;
      read_budget = 1;
      new_read_percent = 100;
      while (reads_done == reads_before && read_budget + reads_open + int'(ar_valid) > 0) begin
        @(posedge clk);
      end
      wait_idle(500, "latency");
      new_read_percent = 0;
      check(last_near_ar >= 0 && last_near_ar - last_ar_taken <= 4,
            $sformatf("AR handshake to near AR took %0d cycles", last_near_ar - last_ar_taken));
      check(last_host_r >= 0 && last_host_r - last_near_r <= 2,
            $sformatf("near R to host R took %0d cycles", last_host_r - last_near_r));
    end
    single_line = 1'b0;
    $display("hit latency: AR to near AR %0d cycles, near R to host R %0d cycles",
             last_near_ar - last_ar_taken, last_host_r - last_near_r);

    // Drain queries
    hold_w = 1'b1;
    near_only = 1'b1;
    write_budget = 1;
    new_write_percent = 100;
    while (writes_open == 0) @(posedge clk);
    new_write_percent = 0;
    repeat (20) @(posedge clk);
    begin
      automatic longint page = longint'(aw.addr) >> 12;

      // Not looked up before its data is in
      query(DrainWritesToPage, page, 0, busy);
      check(!busy, "drain: a write waiting for its data shows for its page");
      query(DrainXlatToFrame, 0, page, busy);
      check(!busy, "drain: a write waiting for its data shows for its frame");

      // Looked up, with the near write held back
      near_ready_percent = 0;
      hold_w = 1'b0;
      repeat (20) @(posedge clk);
      query(DrainWritesToPage, page, 0, busy);
      check(busy, "drain: a looked-up write does not show for its page");
      query(DrainWritesToPage, page + 1, 0, busy);
      check(!busy, "drain: a write shows for another page");
      query(DrainXlatToFrame, 0, page, busy);
      check(busy, "drain: a write holding a translation does not show for its frame");
      query(DrainXlatToFrame, 0, page + 1, busy);
      check(!busy, "drain: a translation shows for another frame");
      near_ready_percent = 100;
      wait_idle(2000, "drain");
      query(DrainWritesToPage, page, 0, busy);
      check(!busy, "drain: a finished write still shows");
    end

    // Random traffic with retries, jobs, errors and backpressure
    near_only = 1'b0;
    meta_ready_percent = 85;
    near_ready_percent = 80;
    host_ready_percent = 80;
    retry_percent = 10;
    near_latency_min = 5;
    near_latency_max = 60;
    read_budget = 3000;
    write_budget = 1500;
    new_read_percent = 60;
    new_write_percent = 40;
    while (read_budget > 0 || write_budget > 0) @(posedge clk);
    wait_idle(100000, "random");
    $display("random: %0d reads and %0d writes, %0d lookups, %0d retries, %0d dropped, %0d jobs",
             reads_done, writes_done, lookups, retries, stale_lookups, jobs_started);

    // A near memory that raises AWREADY only a cycle after it has seen
    // AWVALID with WVALID, or with beats of that AW already taken. Host W
    // beats that waited for AWREADY would hang here.
    begin
      automatic int writes_before = writes_done;
      automatic int early_before = near_w_early;
      near_aw_after_w = 1'b1;
      read_budget = 300;
      write_budget = 600;
      while (read_budget > 0 || write_budget > 0) @(posedge clk);
      wait_idle(20000, "AW ready after W");
      near_aw_after_w = 1'b0;
      check(near_w_beats.size() == 0, "AW ready after W: near W beats left without an AW");
      check(near_w_early > early_before, "AW ready after W: no near W beat was taken before its AW");
      $display("AW ready after W: %0d writes, %0d near W beats taken before their AW",
               writes_done - writes_before, near_w_early - early_before);
    end

    // Full pressure on the read buffer and trackers, random bursts and then
    // single lines at the 60-cycle latency of the throughput target
    read_budget = 2000;
    new_read_percent = 100;
    meta_ready_percent = 100;
    host_ready_percent = 100;
    near_ready_percent = 100;
    retry_percent = 0;
    near_only = 1'b1;
    for (int round = 0; round < 2; round++) begin
      automatic longint start = longint'(cycle);
      automatic int beats_before = r_beats;
      automatic int reads_before = reads_done;
      automatic longint cycles_before = read_cycles;
      single_line = (round == 1);
      if (single_line) begin
        near_in_order = 1'b1;
        near_latency_min = 60;
        near_latency_max = 60;
      end
      read_budget = 2000;
      while (read_budget > 0) @(posedge clk);
      wait_idle(100000, "pressure");
      $display("pressure: %0d R beats in %0d cycles, %0.2f per cycle%s", r_beats - beats_before,
               longint'(cycle) - start, real'(r_beats - beats_before) / real'(longint'(cycle) - start),
               single_line ? " (single-line reads, 60-cycle latency)" : "");
      $display("pressure: mean AR to last R %0.1f cycles", real'(read_cycles - cycles_before) /
               real'(reads_done - reads_before));
    end
    single_line = 1'b0;
    near_only = 1'b0;
    near_in_order = 1'b0;
    meta_ready_percent = 85;
    near_latency_min = 5;
    near_latency_max = 60;

    // A write to a ZERO page that waits on RetryNoLock, and a read of the same
    // line behind it, which must see the write's data, not zeros
    begin
      host_ax_t wr_ax;
      host_ax_t rd_ax;
      retry_percent = 0;
      meta_ready_percent = 100;
      nolock_page = 13;
      wr_ax = '0;
      wr_ax.id = 8'd3;
      wr_ax.addr = HostAddrW'(13 * 4096);
      wr_ax.size = SizeLine;
      wr_ax.burst = BurstIncr;
      rd_ax = wr_ax;
      rd_ax.id = 8'd4;
      rd_ax.addr = HostAddrW'(13 * 4096 + 16);
      rd_ax.size = 3'd3;
      rd_ax.len = 8'd5;
      watch_write = serial;
      directed_aws.push_back(wr_ax);
      @(posedge clk);
      directed_ars.push_back(rd_ax);
      wait_idle(5000, "zero page hazard");
      check(nolock_answers == 1, "zero page hazard: the write never got its RetryNoLock");
      check(first_read_lookup.exists(13) && watch_write_b >= 0 &&
            first_read_lookup[13] > watch_write_b - 3 && first_read_lookup[13] > nolock_unlock_cycle,
            $sformatf("zero page hazard: the read looked up at %0d, before the write finished at %0d",
                      first_read_lookup.exists(13) ? first_read_lookup[13] : -1, watch_write_b));
      retry_percent = 10;
      meta_ready_percent = 85;
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    read_budget = 400;
    write_budget = 200;
    new_read_percent = 60;
    new_write_percent = 40;
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    rst_early_n = 1'b0;
    #0.2;
    check(!ar_ready && !aw_ready && !w_ready && !r_valid && !b_valid && !meta_req.valid &&
          !near_req.ar_valid && !near_req.aw_valid && !near_req.w_valid && !err.valid,
          "a valid or ready output is high right after reset is asserted");
    read_budget = 0;
    write_budget = 0;
    repeat (4) @(negedge clk);
    clear_models();
    @(negedge clk);
    check(!ar_ready && !aw_ready && !w_ready && !r_valid && !b_valid && !meta_req.valid,
          "a valid or ready output is high in reset");
    @(posedge clk);
    rst_early_n <= 1'b1;
    @(negedge clk);
    check(!ar_ready && !aw_ready && !w_ready && !r_valid && !b_valid && !meta_req.valid,
          "a valid or ready output is high in the second synchronizing cycle");
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    begin
      host_ax_t first_ax;
      first_ax = '0;
      first_ax.id = 8'd9;
      first_ax.addr = HostAddrW'(2 * 4096 + 128);
      first_ax.size = SizeLine;
      first_ax.burst = BurstIncr;
      ar = first_ax;
      ar_valid = 1'b1;
      @(posedge clk);
      check(ar_ready, "AR not accepted in the first cycle after reset");
    end
    read_budget = 600;
    write_budget = 300;
    while (read_budget > 0 || write_budget > 0) @(posedge clk);
    wait_idle(100000, "after reset");
    $display("reset in mid-traffic: %0d reads and %0d writes checked in all", reads_done, writes_done);

    // A multi-line read served by forwarded lines, and a younger write to its
    // last line, which must not look up before that line has come in
    begin
      host_ax_t rd_ax;
      host_ax_t wr_ax;
      retry_percent = 0;
      meta_ready_percent = 100;
      war_page = 10;
      rd_ax = '0;
      rd_ax.id = 8'd5;
      rd_ax.addr = HostAddrW'(10 * 4096 + 3 * 64);
      rd_ax.size = SizeLine;
      rd_ax.burst = BurstIncr;
      rd_ax.len = 8'd7;
      wr_ax = rd_ax;
      wr_ax.id = 8'd6;
      wr_ax.addr = HostAddrW'(10 * 4096 + 10 * 64);
      wr_ax.len = 8'd0;
      directed_ars.push_back(rd_ax);
      @(posedge clk);
      directed_aws.push_back(wr_ax);
      wait_idle(5000, "forwarded read hazard");
      check(war_last_forward >= 0 && war_write_lookup > war_last_forward,
            $sformatf("forwarded read hazard: the write looked up at %0d, its read's last line came at %0d",
                      war_write_lookup, war_last_forward));
      war_page = -1;
      retry_percent = 10;
      meta_ready_percent = 85;
    end

    // Backpressure in one direction against requests of the other. BREADY is
    // held low until every write tracker and the B register are full and one
    // more AW waits in its stage, then W is withheld with the trackers full,
    // then RREADY is held low with every read slot taken and one more AR
    // staged. Requests that share no line with the staged one must complete
    // meanwhile. One that shares a line waits, and the reference model checks
    // that its data follows the acceptance order.
    retry_percent = 0;
    meta_ready_percent = 100;
    near_ready_percent = 100;
    host_ready_percent = 100;
    near_latency_min = 5;
    near_latency_max = 20;
    begin
      automatic int reads_before;
      automatic int writes_before;

      // BREADY low, 32 trackers and the B register full, one AW staged
      hold_b = 1'b1;
      for (int k = 0; k < WriteTrackers + 2; k++) directed_aws.push_back(line_ax(1, 1, k, 1));
      repeat (600) @(posedge clk);
      check(writes_open == WriteTrackers + 2 && w_queue.size() == 1 && b_valid && !aw_valid,
            $sformatf("B held: %0d writes open and %0d W beats left, expected %0d and 1",
                      writes_open, w_queue.size(), WriteTrackers + 2));
      for (int k = 0; k < 2; k++) begin
        reads_before = reads_done;
        directed_ars.push_back(line_ax(2, UnrelatedReadPage[k], UnrelatedReadLine[k], 1));
        wait_done(1'b1, reads_before);
        check(reads_done > reads_before,
              $sformatf("B held: a read of page %0d line %0d waits for a staged write to page 1",
                        UnrelatedReadPage[k], UnrelatedReadLine[k]));
      end
      directed_ars.push_back(line_ax(2, 1, WriteTrackers + 1, 1));
      repeat (300) @(posedge clk);
      hold_b = 1'b0;
      wait_idle(5000, "B held");

      // W withheld, 32 trackers full, one AW staged
      hold_w = 1'b1;
      for (int k = 0; k < WriteTrackers + 1; k++) directed_aws.push_back(line_ax(3, 1, k, 1));
      repeat (300) @(posedge clk);
      check(writes_open == WriteTrackers + 1 && !aw_valid,
            $sformatf("W held: %0d writes open, not %0d", writes_open, WriteTrackers + 1));
      for (int k = 0; k < 2; k++) begin
        reads_before = reads_done;
        directed_ars.push_back(line_ax(4, UnrelatedReadPage[k], UnrelatedReadLine[k], 1));
        wait_done(1'b1, reads_before);
        check(reads_done > reads_before,
              $sformatf("W held: a read of page %0d line %0d waits for W beats of page 1",
                        UnrelatedReadPage[k], UnrelatedReadLine[k]));
      end
      directed_ars.push_back(line_ax(4, 1, WriteTrackers, 1));
      repeat (300) @(posedge clk);
      hold_w = 1'b0;
      wait_idle(5000, "W held");

      // RREADY low, every read slot taken, one AR staged
      hold_r = 1'b1;
      directed_ars.push_back(line_ax(5, 2, 0, ReadSlots));
      directed_ars.push_back(line_ax(6, 3, 0, 1));
      while (directed_ars.size() != 0 || ar_valid) @(posedge clk);
      repeat (100) @(posedge clk);
      check(reads_open == 2 && r_valid, $sformatf("R held: %0d reads open, not 2", reads_open));
      for (int k = 0; k < 2; k++) begin
        writes_before = writes_done;
        directed_aws.push_back(line_ax(7, UnrelatedWritePage[k], UnrelatedWriteLine[k], 1));
        wait_done(1'b0, writes_before);
        check(writes_done > writes_before,
              $sformatf("R held: a write to page %0d line %0d waits for a staged read of page 3",
                        UnrelatedWritePage[k], UnrelatedWriteLine[k]));
      end
      directed_aws.push_back(line_ax(7, 3, 0, 1));
      repeat (300) @(posedge clk);
      hold_r = 1'b0;
      wait_idle(5000, "R held");

      // Random traffic on four pages under long stalls of each channel, so
      // that stages often allocate ahead of an older one in the other stage
      near_only = 1'b1;
      retry_percent = 10;
      stall_bursts = 1'b1;
      read_budget = 1500;
      write_budget = 1500;
      new_read_percent = 50;
      new_write_percent = 50;
      while (read_budget > 0 || write_budget > 0) @(posedge clk);
      stall_bursts = 1'b0;
      wait_idle(100000, "stall bursts");
      near_only = 1'b0;
    end
    retry_percent = 10;
    meta_ready_percent = 85;
    near_ready_percent = 80;
    host_ready_percent = 80;
    near_latency_max = 60;

    // Disabled block: every request answers SLVERR
    cfg.enable = 1'b0;
    read_budget = 50;
    write_budget = 50;
    new_write_percent = 30;
    new_read_percent = 30;
    while (read_budget > 0 || write_budget > 0) @(posedge clk);
    wait_idle(20000, "disabled");
    cfg.enable = 1'b1;

    check(near_read_errors == 0 || err_reports_near > 0, "near SLVERR was never reported");
    check(near_write_errors == 0 || err_reports_near > 0, "near B SLVERR was never reported");
    check(capacity_errors == 0 || err_reports_capacity > 0, "write wait timeout was never reported");
    check(capacity_errors > 0 && near_read_errors > 0 && near_write_errors > 0,
          "the random phase missed an error case");
    $display("errors seen: %0d near read, %0d near write, %0d capacity; reports: %0d near, %0d capacity",
             near_read_errors, near_write_errors, capacity_errors, err_reports_near, err_reports_capacity);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "FAIL: watchdog");
  end
endmodule
