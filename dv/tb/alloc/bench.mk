# Allocator: rings, prefetch, bitmap checks, save and restore
BENCHES += alloc

ALLOC_SOURCES := rtl/pkg/mtc_pkg.sv rtl/common/mtc_fifo.sv rtl/common/mtc_ram_1r1w.sv \
  rtl/alloc/mtc_alloc_layout.sv rtl/alloc/mtc_alloc_divide.sv rtl/alloc/mtc_alloc_bitmap.sv \
  rtl/alloc/mtc_alloc_refill.sv rtl/alloc/mtc_alloc_port.sv rtl/alloc/mtc_alloc_errors.sv \
  rtl/alloc/mtc_alloc_prefetch.sv rtl/alloc/mtc_alloc_command.sv rtl/alloc/mtc_alloc_answer.sv \
  rtl/alloc/mtc_alloc_classes.sv rtl/alloc/mtc_alloc_stage.sv \
  rtl/alloc/mtc_alloc.sv dv/tb/alloc/tb_alloc.sv

bench-alloc: $(BUILD)/alloc/Vtb_alloc

$(BUILD)/alloc/Vtb_alloc: $(ALLOC_SOURCES)
	mkdir -p $(BUILD)/alloc
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  +incdir+rtl/common --top-module tb_alloc -Mdir $(BUILD)/alloc $(ALLOC_SOURCES)
