# Domestic-MTC build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := mtc_top
RTL_F := rtl/mtc.f
VLT := rtl/lint/verilator.vlt

VERILATOR ?= verilator
VERILATOR_TB_FLAGS := --cc --exe --build -j $(JOBS) --assert --timing \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -CFLAGS "-O2 -std=c++17" -LDFLAGS "-llz4 -lz"

export BUILD VERILATOR VERILATOR_TB_FLAGS JOBS

.PHONY: all lint test elab model coverage formal mutants synth pnr clean

all: lint elab test

# Lint every shipped file list with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(RTL_F) --top-module $(TOP)
	slang -f $(RTL_F) --top $(TOP) -Weverything -Wno-unused -Wno-implicit-conv --error-limit=50

# Yosys reads the whole design and checks it structurally
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Every bench registers itself in dv/tb/*/bench.mk
BENCHES :=
include $(wildcard dv/tb/*/bench.mk)

test: $(addprefix bench-,$(BENCHES))
	python3 dv/run_tests.py --build $(BUILD) dv/tests.list

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
