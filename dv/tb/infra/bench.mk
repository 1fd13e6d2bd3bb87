# Shared modules: FIFO, CRC, SECDED, near-port arbiter
BENCHES += infra

INFRA_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_secded_pkg.sv rtl/common/mtc_fifo.sv \
  rtl/common/mtc_crc32.sv rtl/common/mtc_secded_enc.sv rtl/common/mtc_secded_dec.sv \
  rtl/common/mtc_near_arb_pick.sv rtl/common/mtc_near_arb.sv dv/tb/infra/tb_infra.sv

bench-infra: $(BUILD)/infra/Vtb_infra

$(BUILD)/infra/Vtb_infra: $(INFRA_SOURCES)
	mkdir -p $(BUILD)/infra
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  +incdir+rtl/common --top-module tb_infra -Mdir $(BUILD)/infra $(INFRA_SOURCES)
