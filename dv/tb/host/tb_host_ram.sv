// Write buffer RAM on the register-file macro models, against a reference array
module tb_host_ram;
  localparam int unsigned Width = 576;
  localparam int unsigned Depth = 64;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Lanes = 72;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;

  logic             write;
  logic [AddrW-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic [Width-1:0] write_mask;
  logic             read;
  logic [AddrW-1:0] read_addr;
  logic [Width-1:0] read_data;

  mtc_ram_1r1w_mask #(
    .Width(Width),
    .Depth(Depth)
  ) u_ram (
    .clk_i       (clk),
    .write_i     (write),
    .write_addr_i(write_addr),
    .write_data_i(write_data),
    .write_mask_i(write_mask),
    .read_i      (read),
    .read_addr_i (read_addr),
    .read_data_o (read_data)
  );

  // The macro path must be the one under test
  initial begin
    if ($bits(u_ram.g_macro.row_data) != Width) $fatal(1, "RAM is not tiled from 64-bit macros");
  end

  logic [Width-1:0] reference [Depth];
  logic [Width-1:0] expected;
  logic             expect_valid;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int k = 0; k < Width; k += 32) word[k+:32] = $urandom();
    return word;
  endfunction

  // Byte-lane masks as the write buffer makes them, plus some single bits
  function automatic logic [Width-1:0] random_mask();
    logic [Width-1:0] mask;
    int               pick;
    pick = $urandom_range(0, 9);
    mask = '0;
    if (pick == 0) begin
      mask = '1;
    end else if (pick == 1) begin
      mask[$urandom_range(0, Width - 1)] = 1'b1;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if ($urandom_range(0, 1) == 1) mask[8*lane+:8] = 8'hff;
      end
    end
    return mask;
  endfunction

  initial begin
    int seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    write = 1'b0;
    read = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    write_mask = '0;
    expect_valid = 1'b0;

    // Fill every word
    for (int a = 0; a < Depth; a++) begin
      @(negedge clk);
      write = 1'b1;
      write_addr = AddrW'(a);
      write_data = random_word();
      write_mask = '1;
      reference[a] = write_data;
    end

    // Random masked writes and reads, both ports busy
    for (int step = 0; step < 20000; step++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          if (errors < 10) $display("FAIL step %0d: read of word %0d differs", step, read_addr);
        end
      end
      read = $urandom_range(0, 3) != 0;
      read_addr = AddrW'($urandom_range(0, Depth - 1));
      write = $urandom_range(0, 3) != 0;
      write_addr = ($urandom_range(0, 3) == 0) ? read_addr : AddrW'($urandom_range(0, Depth - 1));
      write_data = random_word();
      write_mask = random_mask();

      // A read meeting a write on one word returns the old word
      expect_valid = read;
      expected = reference[read_addr];
      if (write) reference[write_addr] = (reference[write_addr] & ~write_mask) | (write_data & write_mask);
    end

    @(negedge clk);
    if (checks < 10000) begin
      $display("FAIL: only %0d reads checked", checks);
      errors++;
    end
    if (errors == 0) $display("PASS: %0d reads checked", checks);
    else $display("FAIL: %0d of %0d reads differ", errors, checks);
    if (errors != 0) $fatal(1, "host_ram failed");
    $finish;
  end
endmodule
