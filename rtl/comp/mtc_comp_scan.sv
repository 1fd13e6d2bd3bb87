// Scanner and hash table of the compressor. Every cycle it reads the next page word,
// hashes the four bytes at each of its eight positions and looks them up in sixteen
// 1R1W banks while inserting the same positions. Each entry holds its key bytes and the
// page epoch, so hits are verified at lookup. The table is cleared once after reset and
// then scrubbed one index a cycle between pages, so an epoch never meets its own stale
// entries when it comes round again.
module mtc_comp_scan
  import mtc_pkg::*;
  import mtc_comp_pkg::*;
#(
    parameter int unsigned HashEntries = mtc_comp_pkg::HashEntries
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input logic                  abort_i,
    input logic [WordCountW-1:0] retire_i,
    input logic [LineCountW-1:0] lines_i,

    // page buffer scan port
    output logic             read_o,
    output logic [WordW-1:0] read_word_o,
    input  logic [PairW-1:0] read_pair_i,

    // window slot of one scanned word
    output logic                     slot_write_o,
    output logic         [WordW-1:0] slot_word_o,
    output window_slot_t             slot_o
);
  `include "mtc_assert.svh"

  localparam int unsigned HashEntryW = $bits(hash_entry_t);
  localparam int unsigned Lanes = WordBytes;
  localparam int unsigned BankEntries = HashEntries / HashBanks;
  localparam int unsigned IndexW = $clog2(BankEntries);

  // A power of two from two entries per bank up to the width of the hash
  localparam bit HashEntriesLegal = (HashEntries >= 2 * HashBanks) &&
      (HashEntries <= (1 << HashW)) && ((HashEntries & (HashEntries - 1)) == 0);

  // The bench builds report this elaboration error only as a warning and go on, so the
  // initial assertion below repeats the check at time zero
  if (!HashEntriesLegal) begin : g_illegal_size
    $error("HashEntries must be a power of two from 32 to 4,096");
  end

  typedef enum logic [1:0] {
    ScanClear,
    ScanIdle,
    ScanRun
  } scan_state_e;

  // A scrub pass counts as done for an epoch only if it started after that epoch's last
  // page ended. Pages do not start while the last finished pass began PassPages or more
  // page starts ago, which keeps every reuse of an epoch behind a whole pass.
  localparam int unsigned Epochs = (1 << EpochW) - 1;
  localparam int unsigned PassPages = Epochs - 2;
  localparam int unsigned PassPagesW = EpochW;

  scan_state_e                                  state_q;
  logic                                         pending_q;
  logic        [    EpochW-1:0]                 epoch_q;
  logic        [    IndexW-1:0]                 clear_index_q;
  logic        [PassPagesW-1:0]                 pass_pages_q;
  logic        [PassPagesW-1:0]                 swept_pages_q;
  logic                                         scrub;
  logic                                         go;
  logic        [WordCountW-1:0]                 issue_word_q;
  logic                                         issue;
  logic                                         drained;

  logic                                         s1_valid_q;
  logic        [     WordW-1:0]                 s1_word_q;

  logic                                         s2_valid_q;
  logic        [     WordW-1:0]                 s2_word_q;
  logic        [     PairW-1:0]                 s2_data_q;
  logic        [     Lanes-1:0][      KeyW-1:0] s2_key_q;
  logic        [     Lanes-1:0][     HashW-1:0] s2_hash_q;

  logic                                         s3_valid_q;
  logic        [     WordW-1:0]                 s3_word_q;
  logic        [     PairW-1:0]                 s3_data_q;
  logic        [     Lanes-1:0][      KeyW-1:0] s3_key_q;
  logic        [     Lanes-1:0][     BankW-1:0] s3_bank_q;
  logic        [     Lanes-1:0]                 s3_won_q;

  logic        [     Lanes-1:0]                 eligible;
  logic        [     Lanes-1:0]                 lookup_won;
  logic        [     Lanes-1:0]                 insert_won;
  logic        [ HashBanks-1:0]                 bank_read;
  logic        [ HashBanks-1:0][    IndexW-1:0] bank_read_index;
  logic        [ HashBanks-1:0]                 bank_write;
  logic        [ HashBanks-1:0][    IndexW-1:0] bank_write_index;
  logic        [ HashBanks-1:0][HashEntryW-1:0] bank_write_entry;
  hash_entry_t [ HashBanks-1:0]                 bank_entry;

  // Issue control. The scan may follow the page load, and the pair read needs the word
  // after the issued one, which wraps to word 0 at the page end.
  assign issue = (state_q == ScanRun) && !abort_i && !issue_word_q[WordW] &&
                 (issue_word_q < retire_i + WordCountW'(WindowSlots)) &&
                 (lines_i[LineW] || (issue_word_q + 1'b1 < {lines_i, 3'd0}));
  assign drained = issue_word_q[WordW] && !s1_valid_q && !s2_valid_q && !s3_valid_q;
  assign scrub = (state_q == ScanIdle);
  assign go = (state_q == ScanIdle) && (start_i || pending_q) && !abort_i &&
              (swept_pages_q < PassPagesW'(PassPages));
  assign read_o = issue;
  assign read_word_o = issue_word_q[WordW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ScanClear;
      pending_q     <= 1'b0;
      epoch_q       <= '0;
      clear_index_q <= '0;
      pass_pages_q  <= '0;
      swept_pages_q <= '0;
      issue_word_q  <= '0;
    end else begin
      if (go) begin
        pass_pages_q  <= pass_pages_q + 1'b1;
        swept_pages_q <= swept_pages_q + 1'b1;
      end
      if (scrub) begin
        clear_index_q <= clear_index_q + 1'b1;
        if (clear_index_q == '1) begin
          swept_pages_q <= pass_pages_q + PassPagesW'(go);
          pass_pages_q  <= '0;
        end
      end

      unique case (state_q)
        ScanClear: begin
          clear_index_q <= clear_index_q + 1'b1;
          if (start_i) pending_q <= 1'b1;
          if (abort_i) pending_q <= 1'b0;
          if (clear_index_q == IndexW'(BankEntries - 1)) begin
            state_q       <= ScanIdle;
            epoch_q       <= '0;
            pass_pages_q  <= '0;
            swept_pages_q <= '0;
          end
        end
        ScanIdle: begin
          if (start_i) pending_q <= 1'b1;
          if (abort_i) pending_q <= 1'b0;
          if (go) begin
            state_q      <= ScanRun;
            pending_q    <= 1'b0;
            epoch_q      <= (epoch_q == '1) ? EpochW'(1) : epoch_q + 1'b1;
            issue_word_q <= '0;
          end
        end
        ScanRun: begin
          if (issue) issue_word_q <= issue_word_q + 1'b1;
          if (abort_i || drained) state_q <= ScanIdle;
        end
        default: state_q <= ScanClear;
      endcase
    end
  end

  // Keys and hashes of the eight positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q && !abort_i;
      s3_valid_q <= s2_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) s1_word_q <= issue_word_q[WordW-1:0];
    if (s1_valid_q) begin
      s2_word_q <= s1_word_q;
      s2_data_q <= read_pair_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_key_q[lane]  <= KeyW'(read_pair_i >> (8 * lane));
        s2_hash_q[lane] <= key_hash(KeyW'(read_pair_i >> (8 * lane)));
      end
    end
  end

  // Bank arbitration. The earliest position of a bank looks up and the latest inserts.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      eligible[lane] = s2_valid_q && ({s2_word_q, 3'(lane)} <= PosW'(LastMatchStart));
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      lookup_won[lane] = eligible[lane];
      insert_won[lane] = eligible[lane];
      for (int other = 0; other < Lanes; other++) begin
        if (eligible[other] && (s2_hash_q[other][BankW-1:0] == s2_hash_q[lane][BankW-1:0])) begin
          if (other < lane) lookup_won[lane] = 1'b0;
          if (other > lane) insert_won[lane] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    hash_entry_t entry;
    bank_read        = '0;
    bank_read_index  = '0;
    bank_write       = '0;
    bank_write_index = '0;
    bank_write_entry = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      entry.epoch    = epoch_q;
      entry.position = {s2_word_q, 3'(lane)};
      entry.key      = s2_key_q[lane];
      if (lookup_won[lane]) begin
        bank_read[s2_hash_q[lane][BankW-1:0]]       = 1'b1;
        bank_read_index[s2_hash_q[lane][BankW-1:0]] = s2_hash_q[lane][BankW+:IndexW];
      end
      if (insert_won[lane]) begin
        bank_write[s2_hash_q[lane][BankW-1:0]]       = 1'b1;
        bank_write_index[s2_hash_q[lane][BankW-1:0]] = s2_hash_q[lane][BankW+:IndexW];
        bank_write_entry[s2_hash_q[lane][BankW-1:0]] = entry;
      end
    end

    // Clear and scrub write an invalid epoch to one index of every bank
    if (state_q == ScanClear || scrub) begin
      bank_write       = '1;
      bank_write_index = {HashBanks{clear_index_q}};
      bank_write_entry = '0;
    end
  end

  for (genvar bank = 0; bank < HashBanks; bank++) begin : g_bank
    mtc_ram_1r1w #(
        .Width(HashEntryW),
        .Depth(BankEntries)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_write_index[bank]),
        .write_data_i(bank_write_entry[bank]),
        .read_i      (bank_read[bank]),
        .read_addr_i (bank_read_index[bank]),
        .read_data_o (bank_entry[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_word_q <= s2_word_q;
      s3_data_q <= s2_data_q;
      s3_key_q  <= s2_key_q;
      s3_won_q  <= lookup_won;
      for (int lane = 0; lane < Lanes; lane++) begin
        s3_bank_q[lane] <= s2_hash_q[lane][BankW-1:0];
      end
    end
  end

  // Verify candidates against their key bytes
  always_comb begin
    hash_entry_t entry;
    slot_o.data = s3_data_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      entry = bank_entry[s3_bank_q[lane]];
      slot_o.hit[lane] = s3_won_q[lane] && (entry.epoch == epoch_q) && (entry.key == s3_key_q[lane]);
      slot_o.after_key[lane] = entry.position + PosW'(MinMatch);
    end
  end

  // A slot still goes out in an abort cycle, which keeps the abort off the write enables of
  // the finder's window. The finder drops it, because its counts restart with the next page.
  assign slot_write_o = s3_valid_q;
  assign slot_word_o  = s3_word_q;

  // Checks
  `MTC_ASSERT_INIT(hash_entries_legal, HashEntriesLegal)
  `MTC_ASSERT(epoch_never_zero_in_scan, state_q == ScanRun |-> epoch_q != '0, clk_i, rst_ni)
  `MTC_ASSERT(no_start_while_running, start_i |-> state_q != ScanRun, clk_i, rst_ni)
  `MTC_ASSERT(scrub_never_on_insert, scrub |-> !s2_valid_q, clk_i, rst_ni)

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    logic [PosW-1:0] position;
    logic [PosW-1:0] source;
    assign position = {s3_word_q, 3'(lane)};
    assign source   = bank_entry[s3_bank_q[lane]].position;
    `MTC_ASSERT(hit_is_older, slot_write_o && slot_o.hit[lane] |-> source < position, clk_i, rst_ni)
  end
endmodule
