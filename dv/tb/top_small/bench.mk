# Top-level bench built at the reduced size configuration
BENCHES += top_small

TOP_SMALL_TB_DIR := dv/tb/top
TOP_SMALL_TB_SOURCES := $(wildcard $(TOP_SMALL_TB_DIR)/*.cpp) dv/tb/common/corpus.cpp
TOP_SMALL_TB_HEADERS := $(wildcard $(TOP_SMALL_TB_DIR)/*.h) dv/tb/common/corpus.h sw/mtc_regs.h
TOP_SMALL_RTL := $(shell grep -v '^+' $(RTL_F))
TOP_SMALL_COVER := dv/cover/mtc_cover.sv dv/tb/top/near_source_probe.sv

bench-top_small: $(BUILD)/top_small/Vmtc_top

$(BUILD)/top_small/Vmtc_top: $(TOP_SMALL_TB_SOURCES) $(TOP_SMALL_TB_HEADERS) $(TOP_SMALL_RTL) $(RTL_F) \
    $(TOP_SMALL_COVER) syn/reduced.mk
	mkdir -p $(BUILD)/top_small
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(addprefix -G,$(MTC_REDUCED_PARAMS)) -f $(RTL_F) $(TOP_SMALL_COVER) \
	  --top-module $(TOP) -Mdir $(BUILD)/top_small/obj \
	  -CFLAGS "-I$(abspath $(TOP_SMALL_TB_DIR)) -I$(abspath dv/tb/common) -I$(abspath sw)" \
	  -o $(abspath $(BUILD)/top_small/Vmtc_top) $(abspath $(TOP_SMALL_TB_SOURCES))
