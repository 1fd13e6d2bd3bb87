# Host port and request tracker against a metadata responder and a near-tier model
BENCHES += host

HOST_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_fifo.sv rtl/common/mtc_ram_1r1w.sv rtl/common/mtc_ram_1r1w_mask.sv \
  $(addprefix rtl/host/,mtc_host_burst.sv mtc_host_decode.sv mtc_host_step.sv mtc_host_pick.sv mtc_host_oldest.sv mtc_host_slots.sv \
  mtc_host_lookup.sv mtc_host_stage.sv mtc_host_read_data.sv mtc_host_read.sv mtc_host_write_data.sv \
  mtc_host_write.sv mtc_host.sv) dv/tb/host/tb_host.sv

bench-host: $(BUILD)/host/Vtb_host

$(BUILD)/host/Vtb_host: $(HOST_SOURCES)
	mkdir -p $(BUILD)/host
	$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  -CFLAGS -O1 +incdir+rtl/common --top-module tb_host -Mdir $(BUILD)/host $(HOST_SOURCES)

# Write buffer RAM tiled from the register-file macro models
BENCHES += host_ram

HOST_RAM_SOURCES := syn/macros.v rtl/common/mtc_ram_1r1w_mask.sv dv/tb/host/tb_host_ram.sv

bench-host_ram: $(BUILD)/host_ram/Vtb_host_ram

$(BUILD)/host_ram/Vtb_host_ram: $(HOST_RAM_SOURCES)
	mkdir -p $(BUILD)/host_ram
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  -DSYNTHESIS +incdir+rtl/common --top-module tb_host_ram -Mdir $(BUILD)/host_ram $(HOST_RAM_SOURCES)
