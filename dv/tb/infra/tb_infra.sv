// Self-checking bench of the shared FIFO, CRC engine, SECDED codec and near-port arbiter
module tb_infra;
  import mtc_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;

  task automatic expect_equal(input string what, input logic [511:0] seen, input logic [511:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("FAIL %s: seen %h expected %h", what, seen, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // CRC reference, table driven
  // ---------------------------------------------------------------------------
  logic [31:0] crc_table [256];

  function automatic logic [31:0] crc_update(input logic [31:0] crc, input logic [7:0] data);
    return crc_table[(crc ^ {24'd0, data}) & 32'hff] ^ (crc >> 8);
  endfunction

  initial begin
    for (int value = 0; value < 256; value++) begin
      logic [31:0] entry;
      entry = 32'(value);
      for (int step = 0; step < 8; step++) entry = entry[0] ? (entry >> 1) ^ 32'hEDB88320 : entry >> 1;
      crc_table[value] = entry;
    end
  end

  logic [31:0]  crc_state;
  logic [255:0] crc_data;
  logic [5:0]   crc_count;
  logic [31:0]  crc_next;

  mtc_crc32 #(
    .Bytes(32)
  ) u_crc (
    .state_i(crc_state),
    .data_i (crc_data),
    .count_i(crc_count),
    .state_o(crc_next)
  );

  task automatic test_crc();
    logic [31:0] model;
    string check_string = "123456789";
    crc_state = 32'hFFFF_FFFF;
    crc_data  = '0;
    for (int index = 0; index < 9; index++) crc_data[index*8+:8] = check_string[index];
    crc_count = 6'd9;
    #1;
    expect_equal("crc check value", {480'd0, ~crc_next}, {480'd0, 32'hCBF43926});

    for (int trial = 0; trial < 2000; trial++) begin
      crc_state = $urandom();
      for (int word = 0; word < 8; word++) crc_data[word*32+:32] = $urandom();
      crc_count = 6'($urandom_range(0, 32));
      model = crc_state;
      for (int index = 0; index < int'(crc_count); index++) model = crc_update(model, crc_data[index*8+:8]);
      #1;
      expect_equal("crc random", {480'd0, crc_next}, {480'd0, model});
    end
  endtask

  // ---------------------------------------------------------------------------
  // SECDED codec
  // ---------------------------------------------------------------------------
  meta_fields_t secded_fields;
  meta_entry_t  secded_entry;
  meta_entry_t  secded_received;
  meta_fields_t secded_decoded;
  logic         secded_corrected;
  logic         secded_uncorrectable;
  logic [7:0]   secded_syndrome;

  mtc_secded_enc u_enc (
    .fields_i(secded_fields),
    .entry_o (secded_entry)
  );

  mtc_secded_dec u_dec (
    .entry_i        (secded_received),
    .fields_o       (secded_decoded),
    .corrected_o    (secded_corrected),
    .uncorrectable_o(secded_uncorrectable),
    .syndrome_o     (secded_syndrome)
  );

  task automatic test_secded();
    secded_fields = '0;
    #1;
    expect_equal("secded zero entry", {384'd0, secded_entry}, 512'd0);
    for (int trial = 0; trial < 300; trial++) begin
      int first;
      int second;
      for (int word = 0; word < 4; word++) secded_fields[word*30+:30] = 30'($urandom());
      #1;
      secded_received = secded_entry;
      #1;
      expect_equal("secded clean", {389'd0, secded_corrected, secded_uncorrectable, secded_decoded},
                   {389'd0, 1'b0, 1'b0, secded_fields});
      first = $urandom_range(0, 127);
      secded_received = secded_entry;
      secded_received[first] = ~secded_received[first];
      #1;
      expect_equal("secded single", {389'd0, secded_corrected, secded_uncorrectable, secded_decoded},
                   {389'd0, 1'b1, 1'b0, secded_fields});
      second = (first + $urandom_range(1, 127)) % 128;
      secded_received[second] = ~secded_received[second];
      #1;
      expect_equal("secded double", {510'd0, secded_corrected, secded_uncorrectable}, {510'd0, 2'b01});
    end
  endtask

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  logic        fifo_push;
  logic        fifo_pop;
  logic [15:0] fifo_in;
  logic [15:0] fifo_out;
  logic        fifo_full;
  logic        fifo_empty;
  logic [2:0]  fifo_count;
  logic [15:0] fifo_model[$];

  mtc_fifo #(
    .Width(16),
    .Depth(5)
  ) u_fifo (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .clear_i(1'b0),
    .push_i (fifo_push),
    .data_i (fifo_in),
    .full_o (fifo_full),
    .pop_i  (fifo_pop),
    .data_o (fifo_out),
    .empty_o(fifo_empty),
    .count_o(fifo_count)
  );

  task automatic test_fifo();
    for (int cycle = 0; cycle < 3000; cycle++) begin
      @(negedge clk);
      expect_equal("fifo count", {509'd0, fifo_count}, 512'(fifo_model.size()));
      fifo_push = !fifo_full && ($urandom_range(0, 2) != 0);
      fifo_pop  = !fifo_empty && ($urandom_range(0, 2) != 0);
      fifo_in   = 16'($urandom());
      if (fifo_pop) expect_equal("fifo data", {496'd0, fifo_out}, {496'd0, fifo_model[0]});
      @(posedge clk);
      if (fifo_pop) void'(fifo_model.pop_front());
      if (fifo_push) fifo_model.push_back(fifo_in);
    end
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Near-port arbiter against a reordering memory
  // ---------------------------------------------------------------------------
  near_req_t [3:0] src_req;
  near_rsp_t [3:0] src_rsp;
  near_req_t       mem_req;
  near_rsp_t       mem_rsp;

  mtc_near_arb u_arb (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .src_req_i (src_req),
    .src_rsp_o (src_rsp),
    .near_req_o(mem_req),
    .near_rsp_i(mem_rsp)
  );

  typedef struct {
    logic [7:0] id;
    int         beats;
    int         delay;
  } pending_t;

  typedef struct {
    logic [7:0] source_tag;
    bit         last;
  } w_beat_t;

  pending_t read_pending[$];
  pending_t write_pending[$];
  pending_t write_data_order[$];
  int       write_beats_seen;
  int       write_beats_ahead;
  bit       sparse_writes;
  int       reads_issued[4];
  int       reads_returned[4];
  int       writes_issued[4];
  int       writes_returned[4];
  int       beats_returned[4];
  int       meta_wait;
  int       background_wait;
  int       worst_meta_wait;
  int       worst_background_wait;
  int       aw_wait;
  int       worst_aw_wait;
  bit       arb_running;

  // Sources: random AR and AW with the source number in the data, tags
  // counting. A source queues the W beats of an AW as it presents the AW and
  // holds a beat until it is taken, as AXI4 lets a master do.
  task automatic drive_sources();
    logic [NearTagW-1:0] ar_tag[4];
    logic [NearTagW-1:0] aw_tag[4];
    int                  w_left[4];
    int                  w_queue[4][$];
    bit                  ar_fired[4];
    bit                  aw_fired[4];
    bit                  w_fired[4];
    for (int source = 0; source < 4; source++) begin
      ar_tag[source] = '0;
      aw_tag[source] = '0;
      ar_fired[source] = 1'b0;
      aw_fired[source] = 1'b0;
      w_fired[source] = 1'b0;
      w_left[source] = 0;
    end
    src_req = '0;
    for (int source = 0; source < 4; source++) begin
      src_req[source].r_ready = 1'b1;
      src_req[source].b_ready = 1'b1;
    end
    while (arb_running) begin
      @(negedge clk);
      // Handshakes seen at the last edge take effect now, to avoid racing the memory
      for (int source = 0; source < 4; source++) begin
        if (ar_fired[source]) src_req[source].ar_valid = 1'b0;
        if (aw_fired[source]) src_req[source].aw_valid = 1'b0;
        if (w_fired[source]) src_req[source].w_valid = 1'b0;
      end
      for (int source = 0; source < 4; source++) begin
        src_req[source].r_ready = 1'b1;
        src_req[source].b_ready = 1'b1;
        if (!src_req[source].ar_valid && $urandom_range(0, 3) == 0) begin
          src_req[source].ar_valid = 1'b1;
          src_req[source].ar.id = {2'b00, ar_tag[source]};
          src_req[source].ar.len = 8'($urandom_range(0, 3));
          src_req[source].ar.size = SizeLine;
          src_req[source].ar.burst = BurstIncr;
          src_req[source].ar.addr = NearAddrW'({source, 20'h0});
          src_req[source].ar_background = (source == NearSrcMig) && ($urandom_range(0, 1) == 0);
        end
        if (!src_req[source].aw_valid && w_queue[source].size() < 4
            && $urandom_range(0, sparse_writes ? 31 : 3) == 0) begin
          src_req[source].aw_valid = 1'b1;
          src_req[source].aw.id = {2'b00, aw_tag[source]};
          src_req[source].aw.len = 8'($urandom_range(0, 3));
          src_req[source].aw.size = SizeLine;
          src_req[source].aw.burst = BurstIncr;
          src_req[source].aw.addr = NearAddrW'({source, 20'h0});
          src_req[source].aw_background = (source == NearSrcMig) && ($urandom_range(0, 1) == 0);
          w_queue[source].push_back({aw_tag[source], 8'(int'(src_req[source].aw.len) + 1)});
          if (w_queue[source].size() == 1) w_left[source] = int'(src_req[source].aw.len) + 1;
          aw_tag[source]++;
        end
        if (!src_req[source].w_valid) begin
          src_req[source].w_valid = (w_queue[source].size() > 0) && ($urandom_range(0, 3) != 0);
        end
        if (w_queue[source].size() > 0) begin
          src_req[source].w.data = {480'd0, 8'(source), 8'(w_queue[source][0] >> 8), 16'(w_left[source])};
          src_req[source].w.last = (w_left[source] == 1);
          src_req[source].w.strb = '1;
        end
      end
      @(posedge clk);
      for (int source = 0; source < 4; source++) begin
        ar_fired[source] = src_req[source].ar_valid && src_rsp[source].ar_ready;
        aw_fired[source] = src_req[source].aw_valid && src_rsp[source].aw_ready;
        w_fired[source]  = src_req[source].w_valid && src_rsp[source].w_ready;
        if (ar_fired[source]) begin
          ar_tag[source]++;
          reads_issued[source]++;
        end
        if (w_fired[source]) begin
          w_left[source]--;
          if (w_left[source] == 0) begin
            void'(w_queue[source].pop_front());
            if (w_queue[source].size() > 0) w_left[source] = w_queue[source][0] & 8'hff;
          end
        end
        if (aw_fired[source]) writes_issued[source]++;
      end
    end
  endtask

  // Memory: accepts with random stalls, answers out of order across IDs. In
  // every other phase of 500 cycles writes are sparse and AWREADY waits until
  // WVALID has been seen since the last AW, as an AXI4 slave may. W beats can
  // come before their AW, so beats are bound to AWs in order as both arrive.
  task automatic run_memory();
    w_beat_t w_early[$];
    bit      w_seen;
    int      cycle;
    w_seen = 1'b0;
    cycle = 0;
    mem_rsp = '0;
    while (arb_running) begin
      @(negedge clk);
      cycle++;
      sparse_writes = ((cycle / 500) % 2 == 1);
      mem_rsp.ar_ready = ($urandom_range(0, 3) != 0);
      mem_rsp.aw_ready = ($urandom_range(0, 3) != 0) && (w_seen || !sparse_writes);
      mem_rsp.w_ready  = ($urandom_range(0, 3) != 0);
      mem_rsp.r_valid  = 1'b0;
      mem_rsp.b_valid  = 1'b0;
      if (read_pending.size() > 0) begin
        int pick;
        pick = $urandom_range(0, read_pending.size() - 1);
        // keep per-ID order by answering the oldest entry of the chosen ID
        for (int index = 0; index < pick; index++) begin
          if (read_pending[index].id == read_pending[pick].id) begin
            pick = index;
            break;
          end
        end
        mem_rsp.r_valid = 1'b1;
        mem_rsp.r.id = read_pending[pick].id;
        mem_rsp.r.data = {504'd0, read_pending[pick].id};
        mem_rsp.r.last = (read_pending[pick].beats == 1);
        mem_rsp.r.resp = RespOkay;
      end
      if (write_pending.size() > 0 && $urandom_range(0, 1) == 0) begin
        mem_rsp.b_valid = 1'b1;
        mem_rsp.b.id = write_pending[0].id;
        mem_rsp.b.resp = RespOkay;
      end
      @(posedge clk);
      if (mem_req.ar_valid && mem_rsp.ar_ready) begin
        read_pending.push_back('{id: mem_req.ar.id, beats: int'(mem_req.ar.len) + 1, delay: 0});
      end
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        for (int index = 0; index < read_pending.size(); index++) begin
          if (read_pending[index].id == mem_rsp.r.id) begin
            read_pending[index].beats--;
            if (read_pending[index].beats == 0) read_pending.delete(index);
            break;
          end
        end
      end
      if (mem_req.w_valid) w_seen = 1'b1;
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        write_data_order.push_back('{id: mem_req.aw.id, beats: int'(mem_req.aw.len) + 1, delay: 0});
        w_seen = 1'b0;
      end
      if (mem_req.w_valid && mem_rsp.w_ready) begin
        w_early.push_back('{source_tag: {mem_req.w.data[25:24], mem_req.w.data[21:16]},
                            last: mem_req.w.last});
        if (write_data_order.size() == 0) write_beats_ahead++;
      end
      while (write_data_order.size() > 0 && w_early.size() > 0) begin
        checks++;
        if (w_early[0].source_tag != write_data_order[0].id) begin
          errors++;
          $display("FAIL arbiter: W beat of source and tag %h under AW of id %h",
                   w_early[0].source_tag, write_data_order[0].id);
        end
        write_data_order[0].beats--;
        if (w_early[0].last != (write_data_order[0].beats == 0)) begin
          errors++;
          $display("FAIL arbiter: WLAST misplaced");
        end
        void'(w_early.pop_front());
        if (write_data_order[0].beats == 0) begin
          write_pending.push_back(write_data_order[0]);
          void'(write_data_order.pop_front());
        end
      end
      if (mem_rsp.b_valid && mem_req.b_ready) void'(write_pending.pop_front());
    end
  endtask

  // Routing of R and B back to the sources, and waiting times
  task automatic watch_sources();
    while (arb_running) begin
      @(posedge clk);
      for (int source = 0; source < 4; source++) begin
        if (src_rsp[source].r_valid) begin
          checks++;
          if (src_rsp[source].r.data[7:6] != 2'(source) || src_rsp[source].r.id[7:6] != 2'b00) begin
            errors++;
            $display("FAIL arbiter: R of id %h routed to source %0d", src_rsp[source].r.data[7:0], source);
          end
          beats_returned[source]++;
          if (src_rsp[source].r.last) reads_returned[source]++;
        end
        if (src_rsp[source].b_valid) writes_returned[source]++;
      end
      if (src_req[NearSrcMeta].ar_valid && !src_rsp[NearSrcMeta].ar_ready) meta_wait++;
      else meta_wait = 0;
      if (src_req[NearSrcMig].ar_valid && src_req[NearSrcMig].ar_background && !src_rsp[NearSrcMig].ar_ready)
        background_wait++;
      else background_wait = 0;
      if (mem_req.aw_valid && !mem_rsp.aw_ready) aw_wait++;
      else aw_wait = 0;
      if (aw_wait > worst_aw_wait) worst_aw_wait = aw_wait;
      if (meta_wait > worst_meta_wait) worst_meta_wait = meta_wait;
      if (background_wait > worst_background_wait) worst_background_wait = background_wait;
    end
  endtask

  task automatic test_arbiter();
    arb_running = 1'b1;
    fork
      drive_sources();
      run_memory();
      watch_sources();
      begin
        repeat (8000) @(posedge clk);
        arb_running = 1'b0;
      end
    join
    for (int source = 0; source < 4; source++) begin
      checks++;
      if (reads_issued[source] == 0 || writes_issued[source] == 0) begin
        errors++;
        $display("FAIL arbiter: source %0d starved (reads %0d writes %0d)", source, reads_issued[source],
                 writes_issued[source]);
      end
      $display("source %0d: reads %0d/%0d, writes %0d/%0d", source, reads_returned[source],
               reads_issued[source], writes_returned[source], writes_issued[source]);
    end
    // A memory that waits for WVALID before AWREADY must not stall the port
    $display("%0d W beats taken ahead of their AW, worst near AW wait %0d cycles", write_beats_ahead,
             worst_aw_wait);
    checks++;
    if (worst_aw_wait > 100) begin
      errors++;
      $display("FAIL arbiter: a near AW waited %0d cycles", worst_aw_wait);
    end
    checks++;
    if (write_beats_ahead == 0) begin
      errors++;
      $display("FAIL arbiter: no W beat went ahead of its AW");
    end
    // A stalled grant is held, so metadata waits at most for the channel to move twice
    $display("worst metadata AR wait %0d cycles, worst background AR wait %0d cycles", worst_meta_wait,
             worst_background_wait);
    checks++;
    if (worst_background_wait > 200) begin
      errors++;
      $display("FAIL arbiter: background traffic waited %0d cycles", worst_background_wait);
    end
  endtask

  initial begin
    fifo_push = 1'b0;
    fifo_pop = 1'b0;
    fifo_in = '0;
    src_req = '0;
    // Every source keeps RREADY and BREADY high from reset, as the arbiter asserts
    for (int source = 0; source < 4; source++) begin
      src_req[source].r_ready = 1'b1;
      src_req[source].b_ready = 1'b1;
    end
    mem_rsp = '0;
    for (int source = 0; source < 4; source++) begin
      reads_issued[source] = 0;
      reads_returned[source] = 0;
      writes_issued[source] = 0;
      writes_returned[source] = 0;
      beats_returned[source] = 0;
    end
    write_beats_ahead = 0;
    aw_wait = 0;
    worst_aw_wait = 0;
    sparse_writes = 1'b0;
    meta_wait = 0;
    background_wait = 0;
    worst_meta_wait = 0;
    worst_background_wait = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    test_crc();
    test_secded();
    test_fifo();
    test_arbiter();
    $display("infra: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "infra bench failed");
    $finish;
  end
endmodule
