// Tracker fields of a host AR or AW
module mtc_host_decode
  import mtc_pkg::*;
(
    input  host_ax_t  ax_i,
    output host_txn_t txn_o
);
  `include "mtc_assert.svh"

mtc_host_burst u_burst (
      .addr_i      (ax_i.addr[11:0]),
      .len_i       (ax_i.len),
      .size_i      (ax_i.size),
      .burst_i     (ax_i.burst),
      .size_o      (txn_o.size),
      .fixed_o     (txn_o.fixed),
      .wrap_mask_o (txn_o.wrap_mask),
      .first_line_o(txn_o.first),
      .last_line_o (txn_o.last),
      .start_line_o(txn_o.start),
      .line_count_o(txn_o.count)
  );

  assign txn_o.id   = ax_i.id;
  assign txn_o.page = ax_i.addr[HostAddrW-1:12];
  assign txn_o.addr = ax_i.addr[11:0];
  assign txn_o.len  = ax_i.len;
endmodule
