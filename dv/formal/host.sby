[tasks]
prove

[options]
mode bmc
vcd off
depth 13

[engines]
abc bmc3

[script]
read_verilog -lib macros.v
read_slang -D SYNTHESIS -D FORMAL -I common mtc_pkg.sv mtc_fifo.sv mtc_ram_1r1w.sv mtc_ram_1r1w_mask.sv mtc_host_burst.sv mtc_host_decode.sv mtc_host_step.sv mtc_host_pick.sv mtc_host_oldest.sv mtc_host_slots.sv mtc_host_lookup.sv mtc_host_stage.sv mtc_host_read_data.sv mtc_host_read.sv mtc_host_write_data.sv mtc_host_write.sv mtc_host.sv fv_host.sv --top fv_host
prep -top fv_host

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/common/mtc_fifo.sv
../../rtl/common/mtc_ram_1r1w.sv
../../rtl/common/mtc_ram_1r1w_mask.sv
../../rtl/host/mtc_host_burst.sv
../../rtl/host/mtc_host_decode.sv
../../rtl/host/mtc_host_step.sv
../../rtl/host/mtc_host_pick.sv
../../rtl/host/mtc_host_oldest.sv
../../rtl/host/mtc_host_slots.sv
../../rtl/host/mtc_host_lookup.sv
../../rtl/host/mtc_host_stage.sv
../../rtl/host/mtc_host_read_data.sv
../../rtl/host/mtc_host_read.sv
../../rtl/host/mtc_host_write_data.sv
../../rtl/host/mtc_host_write.sv
../../rtl/host/mtc_host.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_host.sv
../../syn/macros.v
