// Extended Hamming (128,120) decoder: corrects one bit, detects two
module mtc_secded_dec (
    input  mtc_pkg::meta_entry_t        entry_i,
    output mtc_pkg::meta_fields_t       fields_o,
    output logic                        corrected_o,
    output logic                        uncorrectable_o,
    output logic                  [7:0] syndrome_o
);
  `include "mtc_assert.svh"
  import mtc_pkg::*;

  logic [EntryDataW-1:0] data;
  logic [EntryDataW-1:0] flip;
  logic [           6:0] position;
  logic                  parity;

  assign data = entry_i.fields;

  always_comb begin
    position = entry_i.check[6:0];
    for (int unsigned index = 0; index < EntryDataW; index++) begin
      position = position ^ ({7{data[index]}} & mtc_secded_pkg::data_position(index));
    end
    parity = ^{entry_i.check, data};

    for (int unsigned index = 0; index < EntryDataW; index++) begin
      flip[index] = parity && (position == mtc_secded_pkg::data_position(index));
    end
  end

  assign fields_o        = data ^ flip;
  assign corrected_o     = parity;
  assign uncorrectable_o = !parity && (position != '0);
  assign syndrome_o      = {parity, position};
endmodule
