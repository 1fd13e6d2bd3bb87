[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I common mtc_pkg.sv mtc_meta_pkg.sv mtc_fifo.sv mtc_ram_sp.sv mtc_ram_1r1w_mask.sv mtc_meta_store.sv mtc_meta_lock.sv mtc_meta_arbiter.sv mtc_meta_release.sv mtc_meta_match.sv mtc_meta_pipe.sv fv_meta_answers.sv --top fv_meta_answers
prep -top fv_meta_answers

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/meta/mtc_meta_pkg.sv
../../rtl/common/mtc_fifo.sv
../../rtl/common/mtc_ram_sp.sv
../../rtl/common/mtc_ram_1r1w_mask.sv
../../rtl/meta/mtc_meta_store.sv
../../rtl/meta/mtc_meta_lock.sv
../../rtl/meta/mtc_meta_arbiter.sv
../../rtl/meta/mtc_meta_release.sv
../../rtl/meta/mtc_meta_match.sv
../../rtl/meta/mtc_meta_pipe.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_meta_answers.sv
