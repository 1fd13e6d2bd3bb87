// Address of the next beat of a host burst, within its 4 KiB page
module mtc_host_step (
    input  logic [11:0] addr_i,
    input  logic [ 2:0] size_i,
    input  logic        fixed_i,
    input  logic [11:0] wrap_mask_i,
    output logic [11:0] addr_o
);
  `include "mtc_assert.svh"

  logic [11:0] bytes;
  logic [11:0] incremented;

  assign bytes       = 12'd1 << size_i;
  assign incremented = (addr_i & ~(bytes - 12'd1)) + bytes;
  assign addr_o      = fixed_i ? addr_i : ((addr_i & ~wrap_mask_i) | (incremented & wrap_mask_i));
endmodule
