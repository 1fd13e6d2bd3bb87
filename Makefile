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
	slang -f $(RTL_F) --top $(TOP) -q -Werror --error-limit=50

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

# Synthesis and timing of the whole block in the stock flow, in a work folder
# outside the repository
FLOW_WORK ?= $(or $(TMPDIR),/tmp)/mtc-flow
FLOW_MAKE = $(MAKE) -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  MTC_ROOT=$(CURDIR) NUM_CORES=$(JOBS) WORK_HOME=$(FLOW_WORK)

synth:
	mkdir -p $(FLOW_WORK)
	TMPDIR=/tmp $(FLOW_MAKE) synth
	TMPDIR=/tmp $(FLOW_MAKE) floorplan
	python3 syn/report.py $(FLOW_WORK)

pnr:
	mkdir -p $(FLOW_WORK)
	TMPDIR=/tmp $(FLOW_MAKE)
	python3 syn/report.py $(FLOW_WORK)

# Proofs from dv/formal/proofs.list, two at a time. A failed, undecided or
# timed-out proof fails the target unless it is listed as a known issue.
formal:
	mkdir -p $(BUILD)/formal
	python3 dv/run_tests.py --build $(abspath $(BUILD))/formal --jobs 2 --timeout 900 \
	  dv/formal/proofs.list

# Line and branch coverage of the RTL over the whole test list
COVERAGE_BUILD := $(BUILD)/cov
coverage:
	$(MAKE) $(addprefix bench-,$(BENCHES)) BUILD=$(COVERAGE_BUILD) \
	  VERILATOR_TB_FLAGS='$(VERILATOR_TB_FLAGS) --coverage-line --coverage-user'
	rm -rf $(COVERAGE_BUILD)/data && mkdir -p $(COVERAGE_BUILD)/data
	-python3 dv/run_tests.py --build $(COVERAGE_BUILD) --coverage $(COVERAGE_BUILD)/data dv/tests.list
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat
	verilator_coverage --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat
	python3 dv/coverage_report.py $(COVERAGE_BUILD)/merged.info dv/coverage_exclusions.txt dv/known_misses.txt

# Deliberate one-line faults from dv/mutants.tsv, each on a copy of the RTL
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs 3 --build-jobs 2

# Equivalence of mutants that cannot change behaviour, proved with SAT
equivalence:
	TMPDIR=/tmp yosys -q -p "read_slang dv/formal/eq_alloc_divide_step.sv --top eq_alloc_divide_step; \
	  prep -top eq_alloc_divide_step; chformal -lower; sat -prove-asserts -verify"
	@echo "equivalence eq_alloc_divide_step: PASS"
