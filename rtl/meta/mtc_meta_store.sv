// Tag and entry storage of the metadata cache, with per-way flag flops
module mtc_meta_store
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // set read in stage 0
  input  logic                             read_i,
  input  logic [SetW-1:0]                  read_set_i,
  output way_row_t [CacheWays-1:0]         row_o,

  // flags of the stage 1 set
  input  logic [SetW-1:0]                  set_i,
  output way_flags_t [CacheWays-1:0]       flags_o,
  output logic [PlruW-1:0]                 plru_o,
  input  logic                             flags_write_i,
  input  way_flags_t [CacheWays-1:0]       flags_i,
  input  logic [PlruW-1:0]                 plru_i,

  // one way written in the cycle after stage 1 decides it
  input  logic                             write_i,
  input  logic [SetW-1:0]                  write_set_i,
  input  logic [WayW-1:0]                  write_way_i,
  input  way_row_t                         write_row_i,
  output logic                             busy_o,

  input  logic                             clear_i,
  input  logic [SetW-1:0]                  scan_set_i,
  output logic [CacheWays-1:0]             scan_dirty_o
);
  `include "mtc_assert.svh"

  localparam int unsigned RowW = $bits(way_row_t);

  // Pending write
  logic            write_q;
  logic [SetW-1:0] write_set_q;
  logic [WayW-1:0] write_way_q;
  way_row_t        write_row_q;
  logic [SetW-1:0] read_set_q;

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

  // Flags
  logic [CacheWays-1:0] valid_q          [CacheSets];
  logic [CacheWays-1:0] dirty_q          [CacheSets];
  logic [CacheWays-1:0] referenced_q     [CacheSets];
  logic [CacheWays-1:0] incompressible_q [CacheSets];
  logic [PlruW-1:0]     plru_q           [CacheSets];

  for (genvar way = 0; way < CacheWays; way++) begin : g_flags
    assign flags_o[way] = '{
      valid: valid_q[set_i][way],
      dirty: dirty_q[set_i][way],
      referenced: referenced_q[set_i][way],
      incompressible: incompressible_q[set_i][way]
    };
  end

  assign plru_o       = plru_q[set_i];
  assign scan_dirty_o = valid_q[scan_set_i] & dirty_q[scan_set_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < CacheSets; set++) begin
        valid_q[set]          <= '0;
        dirty_q[set]          <= '0;
        referenced_q[set]     <= '0;
        incompressible_q[set] <= '0;
        plru_q[set]           <= '0;
      end
    end else if (clear_i) begin
      for (int set = 0; set < CacheSets; set++) begin
        valid_q[set] <= '0;
        dirty_q[set] <= '0;
      end
    end else if (flags_write_i) begin
      for (int way = 0; way < CacheWays; way++) begin
        valid_q[set_i][way]          <= flags_i[way].valid;
        dirty_q[set_i][way]          <= flags_i[way].dirty;
        referenced_q[set_i][way]     <= flags_i[way].referenced;
        incompressible_q[set_i][way] <= flags_i[way].incompressible;
      end
      plru_q[set_i] <= plru_i;
    end
  end

  `MTC_ASSERT(NoReadDuringWrite, !(read_i && write_q), clk_i, rst_ni)
endmodule
