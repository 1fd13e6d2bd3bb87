// CRC-32 (zlib convention) over up to Bytes bytes a cycle, combinational
module mtc_crc32 #(
    parameter int unsigned Bytes = 8
) (
    input  logic [               31:0] state_i,
    input  logic [        Bytes*8-1:0] data_i,
    input  logic [$clog2(Bytes+1)-1:0] count_i,
    output logic [               31:0] state_o
);
  `include "mtc_assert.svh"

  // The state is the register value before the final inversion, so a stream
  // starts from 32'hFFFF_FFFF and its CRC is ~state. Byte 0 of data_i is the
  // first stream byte, and only the first count_i bytes are taken.
  localparam logic [31:0] Poly = 32'hEDB8_8320;

  always_comb begin
    logic [31:0] crc;
    crc = state_i;
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      if (byte_index < count_i) begin
        crc = crc ^ {24'd0, data_i[byte_index*8+:8]};
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ Poly) : (crc >> 1);
        end
      end
    end
    state_o = crc;
  end
endmodule
