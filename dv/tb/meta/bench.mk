# Metadata unit bench and SECDED codec bench
BENCHES += meta secded

META_TB_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_secded_pkg.sv rtl/common/mtc_fifo.sv \
  rtl/common/mtc_ram_sp.sv rtl/common/mtc_secded_enc.sv rtl/common/mtc_secded_dec.sv \
  $(shell grep '^rtl/meta/' $(RTL_F)) dv/tb/meta/tb_meta.sv
SECDED_TB_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_secded_pkg.sv rtl/common/mtc_secded_enc.sv \
  rtl/common/mtc_secded_dec.sv dv/tb/secded/tb_secded.sv

bench-meta: $(BUILD)/meta/Vtb_meta

$(BUILD)/meta/Vtb_meta: $(META_TB_SOURCES)
	mkdir -p $(BUILD)/meta
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -O2 \
	  +incdir+rtl/common --top-module tb_meta -Mdir $(BUILD)/meta $(META_TB_SOURCES)

bench-secded: $(BUILD)/meta/secded/Vtb_secded

$(BUILD)/meta/secded/Vtb_secded: $(SECDED_TB_SOURCES)
	mkdir -p $(BUILD)/meta/secded
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  +incdir+rtl/common --top-module tb_secded -Mdir $(BUILD)/meta/secded $(SECDED_TB_SOURCES)
