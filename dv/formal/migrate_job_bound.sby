[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D FV_JOB_BOUND -I common mtc_pkg.sv mtc_migrate_pkg.sv mtc_migrate_job.sv fv_migrate_job.sv --top fv_migrate_job
prep -top fv_migrate_job

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/migrate/mtc_migrate_pkg.sv
../../rtl/migrate/mtc_migrate_job.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_migrate_job.sv
