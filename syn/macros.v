// Simulation models of the ASAP7 memory macros, black boxes to synthesis

module fakeregfile_64x64 (
  input               wclk,
  input               rclk,
  input               wen_in,
  input      [5:0]    waddr_in,
  input      [63:0]   wdata_in,
  input      [63:0]   wmask_in,
  input               ren_in,
  input      [5:0]    raddr_in,
  output reg [63:0]   rdata_out
);
  reg [63:0] storage [0:63];
  integer row;

  // An unknown enable or address on a write corrupts the whole array, so a
  // run from X cannot hide a bad write.
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (row = 0; row < 64; row = row + 1) storage[row] <= {64{1'bx}};
    end else if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row written on the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end
endmodule

module fakeregfile_128x64 (
  input               wclk,
  input               rclk,
  input               wen_in,
  input      [6:0]    waddr_in,
  input      [63:0]   wdata_in,
  input      [63:0]   wmask_in,
  input               ren_in,
  input      [6:0]    raddr_in,
  output reg [63:0]   rdata_out
);
  reg [63:0] storage [0:127];
  integer row;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (row = 0; row < 128; row = row + 1) storage[row] <= {64{1'bx}};
    end else if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row written on the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end
endmodule

module fakeram7_64x256 (
  input               clk,
  input               ce_in,
  input               we_in,
  input      [5:0]    addr_in,
  input      [255:0]  wd_in,
  output reg [255:0]  rd_out
);
  reg [255:0] storage [0:63];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (row = 0; row < 64; row = row + 1) storage[row] <= {256{1'bx}};
    end else if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end
endmodule

module fakeram7_128x64 (
  input               clk,
  input               ce_in,
  input               we_in,
  input      [6:0]    addr_in,
  input      [63:0]   wd_in,
  output reg [63:0]   rd_out
);
  reg [63:0] storage [0:127];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (row = 0; row < 128; row = row + 1) storage[row] <= {64{1'bx}};
    end else if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end
endmodule

module fakeram7_256x256 (
  input               clk,
  input               ce_in,
  input               we_in,
  input      [7:0]    addr_in,
  input      [255:0]  wd_in,
  output reg [255:0]  rd_out
);
  reg [255:0] storage [0:255];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (row = 0; row < 256; row = row + 1) storage[row] <= {256{1'bx}};
    end else if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end
endmodule

module fakeram7_2048x39 (
  input               clk,
  input               ce_in,
  input               we_in,
  input      [10:0]   addr_in,
  input      [38:0]   wd_in,
  output reg [38:0]   rd_out
);
  reg [38:0] storage [0:2047];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (row = 0; row < 2048; row = row + 1) storage[row] <= {39{1'bx}};
    end else if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end
endmodule
