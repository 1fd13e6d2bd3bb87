# Top-level bench: C++ harness and reference model around mtc_top
BENCHES += top

TOP_TB_DIR := dv/tb/top
TOP_TB_SOURCES := $(wildcard $(TOP_TB_DIR)/*.cpp) dv/tb/common/corpus.cpp
TOP_TB_HEADERS := $(wildcard $(TOP_TB_DIR)/*.h) dv/tb/common/corpus.h sw/mtc_regs.h
TOP_RTL := $(shell grep -v '^+' $(RTL_F))
TOP_COVER := dv/cover/mtc_cover.sv
TOP_PROBES := $(TOP_TB_DIR)/near_source_probe.sv

bench-top: $(BUILD)/top/Vmtc_top

$(BUILD)/top/Vmtc_top: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(TOP_RTL) $(RTL_F) $(TOP_COVER) $(TOP_PROBES)
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(VERILATOR_TB_FLAGS) -f $(RTL_F) $(TOP_COVER) $(TOP_PROBES) --top-module $(TOP) -Mdir $(BUILD)/top/obj \
	  -CFLAGS "-I$(abspath $(TOP_TB_DIR)) -I$(abspath dv/tb/common) -I$(abspath sw)" \
	  -o $(abspath $(BUILD)/top/Vmtc_top) $(abspath $(TOP_TB_SOURCES))
