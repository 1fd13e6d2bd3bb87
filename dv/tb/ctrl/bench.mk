# Control and error unit: registers, log, counters, interrupts, commands
BENCHES += ctrl

CTRL_SOURCES := rtl/pkg/mtc_pkg.sv rtl/ctrl/mtc_ctrl_stats.sv rtl/ctrl/mtc_ctrl_log.sv \
  rtl/ctrl/mtc_ctrl.sv dv/tb/ctrl/tb_ctrl.sv

bench-ctrl: $(BUILD)/ctrl/Vtb_ctrl

$(BUILD)/ctrl/Vtb_ctrl: $(CTRL_SOURCES)
	mkdir -p $(BUILD)/ctrl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  +incdir+rtl/common --top-module tb_ctrl -Mdir $(BUILD)/ctrl $(CTRL_SOURCES)
