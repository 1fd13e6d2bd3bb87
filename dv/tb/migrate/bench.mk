# Migration engine against behavioural neighbours
BENCHES += migrate

MIGRATE_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_fifo.sv \
  $(addprefix rtl/migrate/,mtc_migrate_pkg.sv mtc_migrate_job.sv mtc_migrate_stream.sv \
  mtc_migrate_frame_writer.sv mtc_migrate_near.sv mtc_migrate_far.sv mtc_migrate_demote.sv \
  mtc_migrate_bucket.sv mtc_migrate_free.sv mtc_migrate_sweep.sv mtc_migrate.sv) \
  dv/tb/migrate/tb_migrate.sv

bench-migrate: $(BUILD)/migrate/Vtb_migrate

$(BUILD)/migrate/Vtb_migrate: $(MIGRATE_SOURCES)
	mkdir -p $(BUILD)/migrate
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  +incdir+rtl/common --top-module tb_migrate -Mdir $(BUILD)/migrate $(MIGRATE_SOURCES)
