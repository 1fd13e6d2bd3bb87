# Compressor testbench
BENCHES += comp

COMP_DIR := $(BUILD)/comp
COMP_TB := $(COMP_DIR)/comp_tb
COMP_RTL := rtl/pkg/mtc_pkg.sv rtl/common/mtc_secded_pkg.sv \
  $(filter-out %_pkg.sv,$(wildcard rtl/common/*.sv)) \
  $(wildcard rtl/comp/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard rtl/comp/*.sv))
COMP_CPP := dv/tb/comp/comp_tb.cpp dv/tb/decomp/lz4_ref.cpp dv/tb/common/corpus.cpp

.PHONY: bench-comp

bench-comp: $(COMP_TB)

$(COMP_TB): $(COMP_RTL) $(COMP_CPP) $(wildcard dv/tb/decomp/*.h dv/tb/common/*.h)
	mkdir -p $(COMP_DIR)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) +incdir+rtl/common --top-module mtc_comp \
	  -Mdir $(COMP_DIR) -o comp_tb \
	  -CFLAGS -I$(CURDIR)/dv/tb/common -CFLAGS -I$(CURDIR)/dv/tb/decomp \
	  $(COMP_RTL) $(addprefix $(CURDIR)/,$(COMP_CPP))
