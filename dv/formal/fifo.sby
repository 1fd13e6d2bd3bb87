[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I common mtc_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../rtl/common/mtc_fifo.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_fifo.sv
