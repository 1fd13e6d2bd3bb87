// Extended Hamming (128,120) encoder for metadata entries
module mtc_secded_enc (
    input  mtc_pkg::meta_fields_t fields_i,
    output mtc_pkg::meta_entry_t  entry_o
);
  `include "mtc_assert.svh"
  import mtc_pkg::*;

  logic [ EntryDataW-1:0] data;
  logic [EntryCheckW-1:0] check;

  assign data = fields_i;

  always_comb begin
    check = '0;
    for (int unsigned index = 0; index < EntryDataW; index++) begin
      check[6:0] = check[6:0] ^ ({7{data[index]}} & mtc_secded_pkg::data_position(index));
    end
    check[7] = ^{data, check[6:0]};
  end

  assign entry_o = '{check: check, fields: fields_i};
endmodule
