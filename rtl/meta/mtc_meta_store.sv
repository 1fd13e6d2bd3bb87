// Tag, entry and flag storage of the metadata cache
module mtc_meta_store
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // set read in stage 0
    input  logic                     read_i,
    input  logic     [     SetW-1:0] read_set_i,
    output way_row_t [CacheWays-1:0] row_o,

    // flags of the stage 1 set
    input  logic       [     SetW-1:0] set_i,
    output way_flags_t [CacheWays-1:0] flags_o,
    output logic       [    PlruW-1:0] plru_o,
    input  logic                       flags_write_i,
    input  way_flags_t [CacheWays-1:0] flags_i,
    input  logic       [    PlruW-1:0] plru_i,

    // one way written in the cycle after stage 1 decides it
    input  logic                write_i,
    input  logic     [SetW-1:0] write_set_i,
    input  logic     [WayW-1:0] write_way_i,
    input  way_row_t            write_row_i,
    output logic                busy_o,

    input  logic                 clear_i,
    input  logic [     SetW-1:0] scan_set_i,
    output logic [CacheWays-1:0] scan_dirty_o
);
  `include "mtc_assert.svh"

  localparam int unsigned RowW = $bits(way_row_t);

  // Pending write
  logic                write_q;
  logic     [SetW-1:0] write_set_q;
  logic     [WayW-1:0] write_way_q;
  way_row_t            write_row_q;
  logic     [SetW-1:0] read_set_q;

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
      write_row_q <= write_row_i;
    end
    if (read_i) read_set_q <= read_set_i;
  end

  assign busy_o = write_q;

  // Way RAMs
  way_row_t [CacheWays-1:0] ram_row;

  for (genvar way = 0; way < CacheWays; way++) begin : g_way
    logic            enable;
    logic [RowW-1:0] read_data;

    assign enable = read_i || (write_q && (write_way_q == WayW'(way)));

    mtc_ram_sp #(
        .Width(RowW),
        .Depth(CacheSets)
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
    assign row_o[way] = (write_q && (write_set_q == read_set_q) && (write_way_q == WayW'(way)))
        ? write_row_q : ram_row[way];
  end

  // Flags. Valid and dirty stay in flops for the single-cycle clear and the
  // scan port. Referenced, incompressible and PLRU live in a register file
  // read in stage 0, so they arrive with the stage 1 set.
  typedef struct packed {
    logic [CacheWays-1:0] referenced;
    logic [CacheWays-1:0] incompressible;
    logic [PlruW-1:0]     plru;
  } set_bits_t;

  localparam int unsigned SetBitsW = $bits(set_bits_t);

  logic [CacheSets-1:0][CacheWays-1:0] valid_q;
  logic [CacheSets-1:0][CacheWays-1:0] dirty_q;
  logic [CacheWays-1:0]                valid;
  logic [CacheWays-1:0]                dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else if (flags_write_i) begin
      for (int way = 0; way < CacheWays; way++) begin
        valid_q[set_i][way] <= flags_i[way].valid;
        dirty_q[set_i][way] <= flags_i[way].dirty;
      end
    end
  end

  assign valid        = valid_q[set_i];
  assign dirty        = dirty_q[set_i];
  assign scan_dirty_o = valid_q[scan_set_i] & dirty_q[scan_set_i];

  // Set bits RAM
  set_bits_t write_bits;
  set_bits_t ram_bits;
  set_bits_t bypass_bits_q;
  logic      bypass_q;
  set_bits_t bits;

  always_comb begin
    for (int way = 0; way < CacheWays; way++) begin
      write_bits.referenced[way]     = flags_i[way].referenced;
      write_bits.incompressible[way] = flags_i[way].incompressible;
    end
    write_bits.plru = plru_i;
  end

  mtc_ram_1r1w #(
      .Width(SetBitsW),
      .Depth(CacheSets)
  ) u_bits (
      .clk_i       (clk_i),
      .write_i     (flags_write_i),
      .write_addr_i(set_i),
      .write_data_i(write_bits),
      .read_i      (read_i),
      .read_addr_i (read_set_i),
      .read_data_o (ram_bits)
  );

  // Stage 1 writes the flags while stage 0 reads the next set, and the RAM
  // returns the old word for that row, so the write is kept and used instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else if (read_i) begin
      bypass_q <= flags_write_i && (set_i == read_set_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i && flags_write_i) bypass_bits_q <= write_bits;
  end

  assign bits = bypass_q ? bypass_bits_q : ram_bits;

  // Rows that were never written read as X from the macros. An empty set
  // starts its PLRU at zero and the bits of an empty way read as zero, so
  // nothing downstream sees them.
  for (genvar way = 0; way < CacheWays; way++) begin : g_flags
    assign flags_o[way] = '{
            valid: valid[way],
            dirty: dirty[way],
            referenced: valid[way] && bits.referenced[way],
            incompressible: valid[way] && bits.incompressible[way]
        };
  end

  assign plru_o = (valid == '0) ? '0 : bits.plru;

  `MTC_ASSERT(NoReadDuringWrite, !(read_i && write_q), clk_i, rst_ni)
endmodule
