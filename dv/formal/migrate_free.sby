[tasks]
prove

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I common mtc_pkg.sv mtc_migrate_pkg.sv mtc_fifo.sv mtc_migrate_free.sv fv_migrate_free.sv --top fv_migrate_free
prep -top fv_migrate_free

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/migrate/mtc_migrate_pkg.sv
../../rtl/common/mtc_fifo.sv
../../rtl/migrate/mtc_migrate_free.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_migrate_free.sv
