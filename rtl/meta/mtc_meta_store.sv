// Tag, entry and flag storage of the metadata cache
module mtc_meta_store
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays)
) (
    input logic clk_i,
    input logic rst_ni,

    // set read in stage 0
    input  logic                     read_i,
    input  logic     [  SetBits-1:0] read_set_i,
    output way_row_t [CacheWays-1:0] row_o,

    // flags of the stage 1 set
    input  logic       [  SetBits-1:0] set_i,
    output way_flags_t [CacheWays-1:0] flags_o,
    output logic       [    PlruW-1:0] plru_o,
    input  logic                       flags_write_i,
    input  way_flags_t [CacheWays-1:0] flags_i,
    input  logic       [    PlruW-1:0] plru_i,

    // one way written in the cycle after stage 1 decides it
    input  logic                   write_i,
    input  logic     [SetBits-1:0] write_set_i,
    input  logic     [   WayW-1:0] write_way_i,
    input  way_row_t               write_row_i,
    output logic                   busy_o,

    input  logic                 clear_i,
    input  logic                 scan_read_i,
    input  logic [  SetBits-1:0] scan_set_i,
    output logic [CacheWays-1:0] scan_dirty_o,
    output logic                 dirtied_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Sets = CacheEntries / CacheWays;
  localparam int unsigned TagW = PageW - SetBits;
  localparam int unsigned RowW = TagW + $bits(meta_fields_t);

  // Pending write. The RAMs keep only the tag bits this cache size needs.
  logic               write_q;
  logic [SetBits-1:0] write_set_q;
  logic [   WayW-1:0] write_way_q;
  logic [   RowW-1:0] write_row_q;
  logic [SetBits-1:0] read_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      write_set_q <= write_set_i;
      write_way_q <= write_way_i;
      write_row_q <= {write_row_i.tag[TagW-1:0], write_row_i.fields};
    end
    if (read_i) read_set_q <= read_set_i;
  end

  assign busy_o = write_q;

  // Way RAMs
  logic [CacheWays-1:0][RowW-1:0] ram_row;

  for (genvar way = 0; way < CacheWays; way++) begin : g_way
    logic            enable;
    logic [RowW-1:0] read_data;

    assign enable = read_i || (write_q && (write_way_q == WayW'(way)));

    mtc_ram_sp #(
        .Width(RowW),
        .Depth(Sets)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (enable),
        .write_i     (write_q),
        .addr_i      (write_q ? write_set_q : read_set_i),
        .write_data_i(write_row_q),
        .read_data_o (read_data)
    );

    assign ram_row[way] = read_data;

    // A read in the cycle before a write of the same set returns the old row,
    // so the stage 1 copy takes the row being written instead.
    logic [RowW-1:0] stored;

    assign stored = (write_q && (write_set_q == read_set_q) && (write_way_q == WayW'(way)))
        ? write_row_q : ram_row[way];
    assign row_o[way] = '{tag: TagBits'(stored[RowW-1-:TagW]), fields: stored[RowW-TagW-1:0]};
  end

  // Flags. Every flag of a set sits in a masked register file that holds
  // eight sets a word, read in stage 0 so the flags arrive with the stage 1
  // set. A copy of valid and dirty, written alongside, gives the flush scan
  // its own read port.
  typedef struct packed {
    logic [CacheWays-1:0] valid;
    logic [CacheWays-1:0] dirty;
    logic [CacheWays-1:0] referenced;
    logic [CacheWays-1:0] incompressible;
    logic [PlruW-1:0]     plru;
  } set_bits_t;

  typedef struct packed {
    logic [CacheWays-1:0] valid;
    logic [CacheWays-1:0] dirty;
  } scan_bits_t;

  localparam int unsigned SetBitsW = $bits(set_bits_t);
  localparam int unsigned ScanBitsW = $bits(scan_bits_t);
  localparam int unsigned SetsPerWord = FlagSetsPerWord;
  localparam int unsigned SlotW = FlagSlotW;
  localparam int unsigned FlagWords = Sets / SetsPerWord;
  localparam int unsigned FlagWordW = $clog2(FlagWords);

  // Words written since the last clear
  logic [FlagWords-1:0] word_written_q;
  logic [FlagWordW-1:0] write_word;
  logic [    SlotW-1:0] write_slot;
  logic                 write_fresh;

  assign write_word  = set_i[SetBits-1:SlotW];
  assign write_slot  = set_i[SlotW-1:0];
  assign write_fresh = !word_written_q[write_word];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_written_q <= '0;
    end else if (clear_i) begin
      word_written_q <= '0;
    end else if (flags_write_i) begin
      word_written_q[write_word] <= 1'b1;
    end
  end

  // Write data and masks
  set_bits_t                                   write_bits;
  scan_bits_t                                  write_scan;
  logic       [SetsPerWord-1:0][ SetBitsW-1:0] bits_data;
  logic       [SetsPerWord-1:0][ SetBitsW-1:0] bits_mask;
  logic       [SetsPerWord-1:0][ScanBitsW-1:0] scan_data;
  logic       [SetsPerWord-1:0][ScanBitsW-1:0] scan_mask;
  logic                                        bits_write;

  always_comb begin
    for (int way = 0; way < CacheWays; way++) begin
      write_bits.valid[way]          = flags_i[way].valid;
      write_bits.dirty[way]          = flags_i[way].dirty;
      write_bits.referenced[way]     = flags_i[way].referenced;
      write_bits.incompressible[way] = flags_i[way].incompressible;
    end
    write_bits.plru  = plru_i;
    write_scan.valid = write_bits.valid;
    write_scan.dirty = write_bits.dirty;
  end

  // The first write of a word after a clear writes all of it, with the other
  // seven sets empty, so a clear only has to reset word_written_q.
  for (genvar slot = 0; slot < SetsPerWord; slot++) begin : g_slot
    logic selected;

    assign selected        = (write_slot == SlotW'(slot));
    assign bits_data[slot] = selected ? write_bits : '0;
    assign scan_data[slot] = selected ? write_scan : '0;
    assign bits_mask[slot] = (selected || write_fresh) ? '1 : '0;
    assign scan_mask[slot] = (selected || write_fresh) ? '1 : '0;
  end

  assign bits_write = flags_write_i && !clear_i;

  // Stage 0 read
  logic      [SetsPerWord-1:0][SetBitsW-1:0] ram_word;
  logic      [      SlotW-1:0]               read_slot_q;
  logic                                      read_fresh_q;
  set_bits_t                                 ram_bits;

  mtc_ram_1r1w_mask #(
      .Width(SetsPerWord * SetBitsW),
      .Depth(FlagWords)
  ) u_bits (
      .clk_i       (clk_i),
      .write_i     (bits_write),
      .write_addr_i(write_word),
      .write_data_i(bits_data),
      .write_mask_i(bits_mask),
      .read_i      (read_i),
      .read_addr_i (read_set_i[SetBits-1:SlotW]),
      .read_data_o (ram_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fresh_q <= 1'b1;
    end else if (read_i) begin
      read_fresh_q <= !word_written_q[read_set_i[SetBits-1:SlotW]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) read_slot_q <= read_set_i[SlotW-1:0];
  end

  // A word not written since the clear holds stale bits and reads as empty
  assign ram_bits = read_fresh_q ? '0 : set_bits_t'(ram_word[read_slot_q]);

  // Stage 1 writes the flags while stage 0 reads the next set, and the RAM
  // returns the old word for that row, so the write is kept and used instead.
  set_bits_t bypass_bits_q;
  logic      bypass_q;
  set_bits_t bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else if (read_i) begin
      bypass_q <= bits_write && (set_i == read_set_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i && bits_write) bypass_bits_q <= write_bits;
  end

  assign bits = bypass_q ? bypass_bits_q : ram_bits;

  for (genvar way = 0; way < CacheWays; way++) begin : g_flags
    assign flags_o[way] = '{
            valid: bits.valid[way],
            dirty: bits.dirty[way],
            referenced: bits.referenced[way],
            incompressible: bits.incompressible[way]
        };
  end

  assign plru_o = bits.plru;

  // Entries made dirty. The flags are registered first and compared a cycle
  // later to keep the check off the stage 1 path. A way rewritten with a new
  // row counts even when its flags were already dirty, because a fill may
  // replace a dirty victim with another dirty entry.
  logic [CacheWays-1:0] new_dirty_q;
  logic [CacheWays-1:0] old_dirty_q;
  logic [CacheWays-1:0] rewritten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_dirty_q <= '0;
      old_dirty_q <= '0;
      rewritten_q <= '0;
    end else begin
      for (int way = 0; way < CacheWays; way++) begin
        new_dirty_q[way] <= bits_write && flags_i[way].valid && flags_i[way].dirty;
        old_dirty_q[way] <= flags_o[way].valid && flags_o[way].dirty;
        rewritten_q[way] <= write_i && (write_way_i == WayW'(way));
      end
    end
  end

  assign dirtied_o = |(new_dirty_q & (~old_dirty_q | rewritten_q));

  // Flush scan copy. The scan holds a word while it steps through its eight
  // sets, so scan_dirty_o follows scan_set_i within the word last read.
  logic       [SetsPerWord-1:0][ScanBitsW-1:0] scan_word;
  logic                                        scan_fresh_q;
  scan_bits_t                                  scan_bits;

  mtc_ram_1r1w_mask #(
      .Width(SetsPerWord * ScanBitsW),
      .Depth(FlagWords)
  ) u_scan (
      .clk_i       (clk_i),
      .write_i     (bits_write),
      .write_addr_i(write_word),
      .write_data_i(scan_data),
      .write_mask_i(scan_mask),
      .read_i      (scan_read_i),
      .read_addr_i (scan_set_i[SetBits-1:SlotW]),
      .read_data_o (scan_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_fresh_q <= 1'b1;
    end else if (scan_read_i) begin
      scan_fresh_q <= !word_written_q[scan_set_i[SetBits-1:SlotW]];
    end
  end

  assign scan_bits    = scan_fresh_q ? '0 : scan_bits_t'(scan_word[scan_set_i[SlotW-1:0]]);
  assign scan_dirty_o = scan_bits.valid & scan_bits.dirty;

  `MTC_ASSERT(NoReadDuringWrite, !(read_i && write_q), clk_i, rst_ni)
  `MTC_ASSERT(NoFlagWriteOnClear, !(clear_i && flags_write_i), clk_i, rst_ni)
  `MTC_ASSERT_INIT(WholeWords, FlagWords * SetsPerWord == Sets)
endmodule
