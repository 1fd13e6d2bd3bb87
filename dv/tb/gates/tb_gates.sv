// Gate-level bench of the synthesized top, started from X
`timescale 1ns / 10ps
module tb_gates;
  localparam int HostAddrW = 39;
  localparam int NearAddrW = 37;
  localparam int FarAddrW = 38;
  localparam int LineW = 512;
  localparam int FarDataW = 256;
  localparam int NearLines = 2048;
  localparam int QueueDepth = 64;

  // Register offsets, as in the register header
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegCmd = 12'h014;
  localparam logic [11:0] RegCmdStatus = 12'h018;
  localparam logic [11:0] RegPageCount = 12'h080;
  localparam logic [11:0] RegTableBaseLo = 12'h084;
  localparam logic [11:0] RegFrameBaseLo = 12'h08C;
  localparam logic [11:0] RegFrameCount = 12'h094;
  localparam logic [11:0] RegRingBaseLo = 12'h098;
  localparam logic [11:0] RegBitmapBaseLo = 12'h0A0;
  localparam logic [31:0] IdValue = 32'h4D54_4301;
  localparam logic [31:0] OpInit = 32'd4;

  // Layout inside the modelled near memory
  localparam logic [31:0] PageCount = 32'd64;
  localparam logic [31:0] TableBase = 32'h0000_0000;
  localparam logic [31:0] RingBase = 32'h0000_8000;
  localparam logic [31:0] BitmapBase = 32'h0000_C000;
  localparam logic [31:0] FrameBase = 32'h0001_0000;
  localparam logic [31:0] FrameCount = 32'd8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic [7:0] host_awid = '0;
  logic [HostAddrW-1:0] host_awaddr = '0;
  logic host_awvalid = 1'b0;
  logic host_awready;
  logic [LineW-1:0] host_wdata = '0;
  logic [LineW/8-1:0] host_wstrb = '0;
  logic host_wvalid = 1'b0;
  logic host_wready;
  logic [7:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;
  logic host_bready = 1'b0;
  logic [7:0] host_arid = '0;
  logic [HostAddrW-1:0] host_araddr = '0;
  logic host_arvalid = 1'b0;
  logic host_arready;
  logic [7:0] host_rid;
  logic [LineW-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_ruser;
  logic host_rvalid;
  logic host_rready = 1'b0;

  logic [7:0] near_awid;
  logic [NearAddrW-1:0] near_awaddr;
  logic [7:0] near_awlen;
  logic [2:0] near_awsize;
  logic [1:0] near_awburst;
  logic near_awvalid;
  logic near_awready;
  logic [LineW-1:0] near_wdata;
  logic [LineW/8-1:0] near_wstrb;
  logic near_wlast;
  logic near_wvalid;
  logic near_wready;
  logic [7:0] near_bid = '0;
  logic near_bvalid = 1'b0;
  logic near_bready;
  logic [7:0] near_arid;
  logic [NearAddrW-1:0] near_araddr;
  logic [7:0] near_arlen;
  logic [2:0] near_arsize;
  logic [1:0] near_arburst;
  logic near_arvalid;
  logic near_arready;
  logic [7:0] near_rid = '0;
  logic [LineW-1:0] near_rdata = '0;
  logic near_rlast = 1'b0;
  logic near_rvalid = 1'b0;
  logic near_rready;

  logic [3:0] far_awid;
  logic [FarAddrW-1:0] far_awaddr;
  logic [7:0] far_awlen;
  logic [2:0] far_awsize;
  logic [1:0] far_awburst;
  logic far_awvalid;
  logic [FarDataW-1:0] far_wdata;
  logic [FarDataW/8-1:0] far_wstrb;
  logic far_wlast;
  logic far_wvalid;
  logic far_bready;
  logic [3:0] far_arid;
  logic [FarAddrW-1:0] far_araddr;
  logic [7:0] far_arlen;
  logic [2:0] far_arsize;
  logic [1:0] far_arburst;
  logic far_arvalid;
  logic far_rready;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  mtc_top u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .host_awid_i   (host_awid),
    .host_awaddr_i (host_awaddr),
    .host_awlen_i  (8'd0),
    .host_awsize_i (3'd6),
    .host_awburst_i(2'd1),
    .host_awlock_i (1'b0),
    .host_awcache_i(4'd0),
    .host_awprot_i (3'd0),
    .host_awqos_i  (4'd0),
    .host_awvalid_i(host_awvalid),
    .host_awready_o(host_awready),
    .host_wdata_i  (host_wdata),
    .host_wstrb_i  (host_wstrb),
    .host_wlast_i  (1'b1),
    .host_wvalid_i (host_wvalid),
    .host_wready_o (host_wready),
    .host_bid_o    (host_bid),
    .host_bresp_o  (host_bresp),
    .host_bvalid_o (host_bvalid),
    .host_bready_i (host_bready),
    .host_arid_i   (host_arid),
    .host_araddr_i (host_araddr),
    .host_arlen_i  (8'd0),
    .host_arsize_i (3'd6),
    .host_arburst_i(2'd1),
    .host_arlock_i (1'b0),
    .host_arcache_i(4'd0),
    .host_arprot_i (3'd0),
    .host_arqos_i  (4'd0),
    .host_arvalid_i(host_arvalid),
    .host_arready_o(host_arready),
    .host_rid_o    (host_rid),
    .host_rdata_o  (host_rdata),
    .host_rresp_o  (host_rresp),
    .host_rlast_o  (host_rlast),
    .host_ruser_o  (host_ruser),
    .host_rvalid_o (host_rvalid),
    .host_rready_i (host_rready),
    .near_awid_o   (near_awid),
    .near_awaddr_o (near_awaddr),
    .near_awlen_o  (near_awlen),
    .near_awsize_o (near_awsize),
    .near_awburst_o(near_awburst),
    .near_awvalid_o(near_awvalid),
    .near_awready_i(near_awready),
    .near_wdata_o  (near_wdata),
    .near_wstrb_o  (near_wstrb),
    .near_wlast_o  (near_wlast),
    .near_wvalid_o (near_wvalid),
    .near_wready_i (near_wready),
    .near_bid_i    (near_bid),
    .near_bresp_i  (2'd0),
    .near_bvalid_i (near_bvalid),
    .near_bready_o (near_bready),
    .near_arid_o   (near_arid),
    .near_araddr_o (near_araddr),
    .near_arlen_o  (near_arlen),
    .near_arsize_o (near_arsize),
    .near_arburst_o(near_arburst),
    .near_arvalid_o(near_arvalid),
    .near_arready_i(near_arready),
    .near_rid_i    (near_rid),
    .near_rdata_i  (near_rdata),
    .near_rresp_i  (2'd0),
    .near_rlast_i  (near_rlast),
    .near_rvalid_i (near_rvalid),
    .near_rready_o (near_rready),
    .far_awid_o    (far_awid),
    .far_awaddr_o  (far_awaddr),
    .far_awlen_o   (far_awlen),
    .far_awsize_o  (far_awsize),
    .far_awburst_o (far_awburst),
    .far_awvalid_o (far_awvalid),
    .far_awready_i (1'b0),
    .far_wdata_o   (far_wdata),
    .far_wstrb_o   (far_wstrb),
    .far_wlast_o   (far_wlast),
    .far_wvalid_o  (far_wvalid),
    .far_wready_i  (1'b0),
    .far_bid_i     (4'd0),
    .far_bresp_i   (2'd0),
    .far_bvalid_i  (1'b0),
    .far_bready_o  (far_bready),
    .far_arid_o    (far_arid),
    .far_araddr_o  (far_araddr),
    .far_arlen_o   (far_arlen),
    .far_arsize_o  (far_arsize),
    .far_arburst_o (far_arburst),
    .far_arvalid_o (far_arvalid),
    .far_arready_i (1'b0),
    .far_rid_i     (4'd0),
    .far_rdata_i   ('0),
    .far_rresp_i   (2'd0),
    .far_rlast_i   (1'b0),
    .far_rvalid_i  (1'b0),
    .far_rready_o  (far_rready),
    .apb_psel_i    (apb_psel),
    .apb_penable_i (apb_penable),
    .apb_pwrite_i  (apb_pwrite),
    .apb_paddr_i   (apb_paddr),
    .apb_pwdata_i  (apb_pwdata),
    .apb_pstrb_i   (4'hf),
    .apb_prdata_o  (apb_prdata),
    .apb_pready_o  (apb_pready),
    .apb_pslverr_o (apb_pslverr),
    .irq_o         (irq)
  );

  // Control outputs
  // Handshakes, PSLVERR and the interrupt must be known in every cycle. The
  // IDs, responses, lengths and LAST of a channel are checked while its VALID
  // is high, because AXI leaves them free otherwise.
  wire [16:0] handshakes = {
    host_awready, host_wready, host_bvalid, host_arready, host_rvalid,
    near_awvalid, near_wvalid, near_bready, near_arvalid, near_rready,
    far_awvalid, far_wvalid, far_bready, far_arvalid, far_rready, apb_pready, irq
  };
  wire [10:0] host_b_fields = {host_bid, host_bresp, host_bvalid};
  wire [12:0] host_r_fields = {host_rid, host_rresp, host_rlast, host_ruser, host_rvalid};
  wire [21:0] near_aw_fields = {near_awid, near_awlen, near_awsize, near_awburst, near_awvalid};
  wire [65:0] near_w_fields = {near_wstrb, near_wlast, near_wvalid};
  wire [21:0] near_ar_fields = {near_arid, near_arlen, near_arsize, near_arburst, near_arvalid};
  wire [17:0] far_aw_fields = {far_awid, far_awlen, far_awsize, far_awburst, far_awvalid};
  wire [33:0] far_w_fields = {far_wstrb, far_wlast, far_wvalid};
  wire [17:0] far_ar_fields = {far_arid, far_arlen, far_arsize, far_arburst, far_arvalid};
  wire [1:0] apb_fields = {apb_pslverr, apb_pready};
  logic reset_held_unknown;
  int unknown_cycles = 0;

  // A qualified group passes while its VALID, the lowest bit, is low
  function automatic logic group_unknown(input logic [65:0] fields);
    return fields[0] !== 1'b0 && $isunknown(fields);
  endfunction

  task automatic check_controls;
    logic [9:0] unknown;
    unknown = {
      $isunknown(handshakes),
      group_unknown(66'(host_b_fields)),
      group_unknown(66'(host_r_fields)),
      group_unknown(66'(near_aw_fields)),
      group_unknown(66'(near_w_fields)),
      group_unknown(66'(near_ar_fields)),
      group_unknown(66'(far_aw_fields)),
      group_unknown(66'(far_w_fields)),
      group_unknown(66'(far_ar_fields)),
      $isunknown(apb_fields)
    };
    checks++;
    if (unknown != '0) begin
      errors++;
      unknown_cycles++;
      $display("FAIL cycle %0d: control outputs unknown, groups %b, handshakes %b (reset %b)", cycle,
               unknown, handshakes, rst_n);
    end
  endtask

  initial begin
    @(negedge clk);
    forever begin
      #1;
      check_controls();
      if (far_awvalid === 1'b1 || far_wvalid === 1'b1 || far_arvalid === 1'b1) begin
        errors++;
        $display("FAIL cycle %0d: far-tier request with migration disabled", cycle);
      end
      @(negedge clk);
    end
  end

  // Near-tier memory. Every channel is driven at the falling edge, and the
  // transfers seen just before it are the ones taken at the rising edge.
  logic [LineW-1:0] near_mem[NearLines];
  logic [7:0] ar_id[QueueDepth];
  logic [NearAddrW-1:0] ar_addr[QueueDepth];
  logic [7:0] ar_len[QueueDepth];
  int ar_head = 0, ar_tail = 0, r_beat = 0;
  logic [NearAddrW-1:0] aw_addr[QueueDepth];
  logic [7:0] aw_id[QueueDepth];
  int aw_head = 0, aw_tail = 0, w_beat = 0;
  logic [7:0] b_id[QueueDepth];
  int b_head = 0, b_tail = 0;
  logic ar_fire = 1'b0, aw_fire = 1'b0, w_fire = 1'b0, r_fire = 1'b0, b_fire = 1'b0;
  logic [7:0] taken_arid, taken_arlen, taken_awid;
  logic [NearAddrW-1:0] taken_araddr, taken_awaddr;
  logic [LineW-1:0] taken_wdata;
  logic [LineW/8-1:0] taken_wstrb;
  logic taken_wlast;

  function automatic int line_of(input logic [NearAddrW-1:0] addr, input int beat);
    logic [NearAddrW-1:0] line;
    line = (addr >> 6) + NearAddrW'(beat);
    if (line >= NearLines) begin
      errors++;
      $display("FAIL near access outside the model at %h", addr);
      return 0;
    end
    return int'(line);
  endfunction

  initial begin
    for (int line = 0; line < NearLines; line++) near_mem[line] = '0;
  end

  assign near_arready = (ar_tail - ar_head) < QueueDepth;
  assign near_awready = (aw_tail - aw_head) < QueueDepth;
  assign near_wready = aw_tail != aw_head;

  always @(negedge clk) begin
    int line;

    if (ar_fire) begin
      ar_id[ar_tail%QueueDepth] = taken_arid;
      ar_addr[ar_tail%QueueDepth] = taken_araddr;
      ar_len[ar_tail%QueueDepth] = taken_arlen;
      ar_tail++;
    end
    if (r_fire) begin
      if (near_rlast) begin
        ar_head++;
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
    if (aw_fire) begin
      aw_id[aw_tail%QueueDepth] = taken_awid;
      aw_addr[aw_tail%QueueDepth] = taken_awaddr;
      aw_tail++;
    end
    if (w_fire) begin
      line = line_of(aw_addr[aw_head%QueueDepth], w_beat);
      for (int lane = 0; lane < LineW / 8; lane++) begin
        if (taken_wstrb[lane]) near_mem[line][8*lane+:8] = taken_wdata[8*lane+:8];
      end
      if (taken_wlast) begin
        b_id[b_tail%QueueDepth] = aw_id[aw_head%QueueDepth];
        b_tail++;
        aw_head++;
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (b_fire) b_head++;

    near_rvalid = ar_head != ar_tail;
    if (near_rvalid) begin
      near_rid = ar_id[ar_head%QueueDepth];
      near_rdata = near_mem[line_of(ar_addr[ar_head%QueueDepth], r_beat)];
      near_rlast = r_beat == int'(ar_len[ar_head%QueueDepth]);
    end
    near_bvalid = b_head != b_tail;
    if (near_bvalid) near_bid = b_id[b_head%QueueDepth];

    // Payloads are taken here, with the handshake they belong to, because the
    // design may present the next request right after the rising edge
    #1;
    ar_fire = near_arvalid === 1'b1 && near_arready;
    aw_fire = near_awvalid === 1'b1 && near_awready;
    w_fire = near_wvalid === 1'b1 && near_wready;
    r_fire = near_rvalid && near_rready === 1'b1;
    b_fire = near_bvalid && near_bready === 1'b1;
    {taken_arid, taken_araddr, taken_arlen} = {near_arid, near_araddr, near_arlen};
    {taken_awid, taken_awaddr} = {near_awid, near_awaddr};
    {taken_wdata, taken_wstrb, taken_wlast} = {near_wdata, near_wstrb, near_wlast};
  end

  // Bus tasks
  typedef enum {
    WaitApb,
    WaitAw,
    WaitW,
    WaitB,
    WaitAr,
    WaitR
  } wait_e;

  function automatic logic signal_of(input wait_e which);
    case (which)
      WaitApb: return apb_pready;
      WaitAw:  return host_awready;
      WaitW:   return host_wready;
      WaitB:   return host_bvalid;
      WaitAr:  return host_arready;
      default: return host_rvalid;
    endcase
  endfunction

  task automatic wait_for(input wait_e which, input string what);
    int start;
    start = cycle;
    #1;
    while (signal_of(which) !== 1'b1) begin
      if (cycle - start > 20000) begin
        errors++;
        $display("FAIL cycle %0d: no %s", cycle, what);
        $finish;
      end
      @(negedge clk);
      #1;
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    @(negedge clk);
    apb_penable = 1'b1;
    wait_for(WaitApb, "APB ready");
    read_data = apb_prdata;
    checks++;
    if (apb_pslverr !== 1'b0) begin
      errors++;
      $display("FAIL APB %s of %h answered PSLVERR", write ? "write" : "read", addr);
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] ignored;
    apb_access(1'b1, addr, data, ignored);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic host_write(input logic [HostAddrW-1:0] addr, input logic [LineW-1:0] data,
                            input logic [LineW/8-1:0] strobes);
    @(negedge clk);
    host_awid = 8'h11;
    host_awaddr = addr;
    host_awvalid = 1'b1;
    wait_for(WaitAw, "AWREADY");
    @(negedge clk);
    host_awvalid = 1'b0;
    host_wdata = data;
    host_wstrb = strobes;
    host_wvalid = 1'b1;
    wait_for(WaitW, "WREADY");
    @(negedge clk);
    host_wvalid = 1'b0;
    host_bready = 1'b1;
    wait_for(WaitB, "B");
    checks++;
    if (host_bid !== 8'h11 || host_bresp !== 2'd0) begin
      errors++;
      $display("FAIL write %h: BID %h BRESP %0d", addr, host_bid, host_bresp);
    end
    @(negedge clk);
    host_bready = 1'b0;
  endtask

  task automatic host_read(input logic [HostAddrW-1:0] addr, input logic [LineW-1:0] expected);
    @(negedge clk);
    host_arid = 8'h22;
    host_araddr = addr;
    host_arvalid = 1'b1;
    wait_for(WaitAr, "ARREADY");
    @(negedge clk);
    host_arvalid = 1'b0;
    host_rready = 1'b1;
    wait_for(WaitR, "R");
    checks++;
    if (host_rid !== 8'h22 || host_rresp !== 2'd0 || host_ruser !== 1'b0 || host_rlast !== 1'b1
        || host_rdata !== expected) begin
      errors++;
      $display("FAIL read %h: RID %h RRESP %0d RUSER %b RLAST %b", addr, host_rid, host_rresp,
               host_ruser, host_rlast);
      $display("  data     %h", host_rdata);
      $display("  expected %h", expected);
    end
    @(negedge clk);
    host_rready = 1'b0;
  endtask

  // Test
  logic [LineW-1:0] pattern;
  logic [LineW-1:0] second;
  logic [LineW-1:0] merged;
  logic [LineW/8-1:0] low_half;
  logic [31:0] value;

  initial begin
    for (int word = 0; word < LineW / 32; word++) begin
      pattern[32*word+:32] = 32'hA5C3_0000 + 32'(word * 32'h0101);
      second[32*word+:32] = 32'h5A3C_0000 + 32'(word * 32'h1001);
    end
    low_half = {{(LineW / 16) {1'b0}}, {(LineW / 16) {1'b1}}};
    merged = {pattern[LineW-1:LineW/2], second[LineW/2-1:0]};

    // Reset from X
    // With +reset_held_unknown the reset pin stays X, and the reset check
    // must fail. This shows that the check sees the netlist.
    reset_held_unknown = $test$plusargs("reset_held_unknown");
    if (reset_held_unknown) rst_n = 1'bx;
    repeat (8) @(negedge clk);
    if (!reset_held_unknown) rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // With +reset_check the run ends after the reset check, because the host
    // test takes hours in the event-driven simulator on the whole block
    if ($test$plusargs("reset_check") || reset_held_unknown) begin
      repeat (12) @(negedge clk);
      #2;
      if (errors == 0)
        $display("PASS gates reset-check: control outputs known in %0d cycles", checks);
      else
        $display("FAIL gates reset-check: control outputs unknown in %0d of %0d cycles",
                 unknown_cycles, checks);
      $finish;
    end

    // Cold start
    apb_read(RegId, value);
    checks++;
    if (value !== IdValue) begin
      errors++;
      $display("FAIL ID reads %h", value);
    end
    apb_write(RegPageCount, PageCount);
    apb_write(RegTableBaseLo, TableBase);
    apb_write(RegFrameBaseLo, FrameBase);
    apb_write(RegFrameCount, FrameCount);
    apb_write(RegRingBaseLo, RingBase);
    apb_write(RegBitmapBaseLo, BitmapBase);
    apb_write(RegCmd, OpInit);
    value = '0;
    while (value[1] !== 1'b1) begin
      repeat (8) @(negedge clk);
      apb_read(RegCmdStatus, value);
    end
    checks++;
    if (value[2] !== 1'b0) begin
      errors++;
      $display("FAIL INIT ended with CMD_STATUS %h", value);
    end
    apb_write(RegCtrl, 32'd1);
    $display("cycle %0d: enabled", cycle);

    // A ZERO page reads as zeros, and a write gives it a frame
    host_read(39'h0000_5040, '0);
    host_write(39'h0000_3080, pattern, '1);
    host_read(39'h0000_3080, pattern);
    host_read(39'h0000_30C0, '0);
    host_write(39'h0000_3080, second, low_half);
    host_read(39'h0000_3080, merged);
    host_write(39'h0000_3FC0, second, '1);
    host_read(39'h0000_3FC0, second);
    host_read(39'h0000_3080, merged);

    repeat (20) @(negedge clk);
    if (errors == 0) $display("PASS gates: %0d checks, %0d cycles", checks, cycle);
    else $display("FAIL gates: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL gates: time-out at cycle %0d", cycle);
    $finish;
  end
endmodule
