# Decompressor testbench and the full fuzz run
BENCHES += decomp

DECOMP_DIR := $(BUILD)/decomp
DECOMP_TB := $(DECOMP_DIR)/decomp_tb
DECOMP_RTL := rtl/pkg/mtc_pkg.sv rtl/common/mtc_secded_pkg.sv \
  $(filter-out %_pkg.sv,$(wildcard rtl/common/*.sv)) \
  $(wildcard rtl/decomp/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard rtl/decomp/*.sv))
DECOMP_CPP := dv/tb/decomp/decomp_tb.cpp dv/tb/decomp/lz4_ref.cpp dv/tb/decomp/stream_gen.cpp \
  dv/tb/common/corpus.cpp
FUZZ_STREAMS ?= 200000
FUZZ_SEED ?= 1

.PHONY: bench-decomp fuzz fuzz-decomp

bench-decomp: $(DECOMP_TB)

$(DECOMP_TB): $(DECOMP_RTL) $(DECOMP_CPP) $(wildcard dv/tb/decomp/*.h dv/tb/common/*.h)
	mkdir -p $(DECOMP_DIR)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) +incdir+rtl/common --top-module mtc_decomp \
	  -Mdir $(DECOMP_DIR) -o decomp_tb \
	  -CFLAGS -I$(CURDIR)/dv/tb/common -CFLAGS -I$(CURDIR)/dv/tb/decomp \
	  $(DECOMP_RTL) $(addprefix $(CURDIR)/,$(DECOMP_CPP))

# Sharded over every core, with one summary line per figure at the end. Other
# benches add their own fuzz runs as further prerequisites of fuzz.
fuzz: fuzz-decomp

fuzz-decomp: $(DECOMP_TB)
	set -o pipefail; $(DECOMP_TB) --mode fuzz --seed $(FUZZ_SEED) --count $(FUZZ_STREAMS) \
	  --jobs $(JOBS) --print 1000000 | tee $(DECOMP_DIR)/fuzz.log
