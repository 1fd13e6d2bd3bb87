[tasks]
prove

[options]
mode prove
depth 12

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I common mtc_pkg.sv mtc_fifo.sv mtc_near_arb_pick.sv mtc_near_arb.sv fv_near_arb.sv --top fv_near_arb
prep -top fv_near_arb

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/common/mtc_fifo.sv
../../rtl/common/mtc_near_arb_pick.sv
../../rtl/common/mtc_near_arb.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_near_arb.sv
