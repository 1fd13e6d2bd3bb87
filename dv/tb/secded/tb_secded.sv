// SECDED (128,120) codec against a position-by-position model of the code
module tb_secded;
  import mtc_pkg::*;

  int errors = 0;
  int checks = 0;

  meta_fields_t fields;
  meta_entry_t  encoded;
  meta_entry_t  received;
  meta_fields_t decoded;
  logic         corrected;
  logic         uncorrectable;
  logic [7:0]   syndrome;

  mtc_secded_enc u_enc (
    .fields_i(fields),
    .entry_o (encoded)
  );

  mtc_secded_dec u_dec (
    .entry_i        (received),
    .fields_o       (decoded),
    .corrected_o    (corrected),
    .uncorrectable_o(uncorrectable),
    .syndrome_o     (syndrome)
  );

  // Code position of every bit of the stored entry: data bit i at the i-th
  // position of 1..127 that is not a power of two, check bit k < 7 at 2^k,
  // and the overall parity bit at position 0.
  int position [EntryW];

  initial begin
    int data_index = 0;
    for (int candidate = 1; candidate < 128; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        position[data_index] = candidate;
        data_index++;
      end
    end
    for (int check = 0; check < 7; check++) position[EntryDataW + check] = 1 << check;
    position[EntryW - 1] = 0;
  end

  function automatic meta_entry_t model_encode(input meta_fields_t data);
    logic [EntryW-1:0] word;
    word = '0;
    word[EntryDataW-1:0] = data;
    for (int index = 0; index < EntryDataW; index++) begin
      if (data[index]) begin
        for (int check = 0; check < 7; check++) begin
          if (position[index][check]) word[EntryDataW+check] = ~word[EntryDataW+check];
        end
      end
    end
    word[EntryW-1] = ^word[EntryW-2:0];
    return word;
  endfunction

  task automatic expect_bits(input string what, input logic [255:0] seen, input logic [255:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors < 20) $display("FAIL %s: seen %h expected %h", what, seen, expected);
    end
  endtask

  task automatic check_clean(input meta_fields_t data);
    fields = data;
    #1;
    expect_bits("encoder check bits", 256'(encoded), 256'(model_encode(data)));
    received = encoded;
    #1;
    expect_bits("clean decode", {126'd0, corrected, uncorrectable, 8'(syndrome), decoded},
                {126'd0, 2'b00, 8'd0, data});
  endtask

  task automatic check_single(input meta_fields_t data, input int flipped);
    received = model_encode(data);
    received[flipped] = ~received[flipped];
    #1;
    expect_bits($sformatf("single error at bit %0d", flipped),
                {126'd0, corrected, uncorrectable, decoded}, {126'd0, 2'b10, data});
    expect_bits($sformatf("single error syndrome at bit %0d", flipped),
                256'(syndrome[6:0]), 256'(position[flipped]));
  endtask

  task automatic check_double(input meta_fields_t data, input int first, input int second);
    received = model_encode(data);
    received[first] = ~received[first];
    received[second] = ~received[second];
    #1;
    expect_bits($sformatf("double error at bits %0d and %0d", first, second),
                {254'd0, corrected, uncorrectable}, {254'd0, 2'b01});
  endtask

  function automatic meta_fields_t random_fields();
    logic [EntryDataW-1:0] data;
    for (int word = 0; word < 4; word++) data[word*30+:30] = 30'($urandom());
    return data;
  endfunction

  initial begin
    meta_fields_t data;
    #1;

    // Zero entry is a codeword
    check_clean('0);
    expect_bits("zero codeword", 256'(encoded), 256'd0);

    // Every single error corrected, on patterned and random entries
    for (int trial = 0; trial < 24; trial++) begin
      data = (trial == 0) ? '0 : (trial == 1) ? '1 : random_fields();
      check_clean(data);
      for (int flipped = 0; flipped < EntryW; flipped++) check_single(data, flipped);
    end

    // Every double error detected
    for (int trial = 0; trial < 3; trial++) begin
      data = (trial == 0) ? '0 : random_fields();
      for (int first = 0; first < EntryW; first++) begin
        for (int second = first + 1; second < EntryW; second++) check_double(data, first, second);
      end
    end

    for (int trial = 0; trial < 2000; trial++) check_clean(random_fields());

    $display("tb_secded: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_secded FAILED");
    $display("tb_secded PASSED");
    $finish;
  end
endmodule
