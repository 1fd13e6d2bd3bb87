[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I common mtc_pkg.sv mtc_meta_pkg.sv mtc_meta_lock.sv fv_meta_lock.sv --top fv_meta_lock
prep -top fv_meta_lock

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/meta/mtc_meta_pkg.sv
../../rtl/meta/mtc_meta_lock.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_meta_lock.sv
