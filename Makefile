# Domestic-MTC build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := mtc_top
RTL_F := rtl/mtc.f
VLT := rtl/lint/verilator.vlt

# Reduced size configuration, shared with the layout configuration
include syn/reduced.mk

VERILATOR ?= verilator
TB_OPT ?= -O2
VERILATOR_TB_FLAGS := --cc --exe --build -j $(JOBS) --assert --timing \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -CFLAGS "$(TB_OPT) -std=c++17" -LDFLAGS "-llz4 -lz"

export BUILD VERILATOR VERILATOR_TB_FLAGS JOBS

# Bench builds go through ccache where it is installed. The mutant copies of
# the tree share one cache, and their paths are hashed relative to the tree.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint format test test-small elab model coverage formal mutants synth synth-units pnr gates clean

all: lint elab test

# Lint every shipped file list with Verilator and slang, and check that every
# RTL file is formatted with the committed Verible settings
RTL_SOURCES := $(shell grep -v '^+' $(RTL_F)) rtl/common/mtc_assert.svh
VERIBLE_FLAGS := --flagfile=rtl/lint/verible.flags
lint:
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(RTL_F) --top-module $(TOP)
	slang -f $(RTL_F) --top $(TOP) -q -Werror --error-limit=50
	@for file in $(RTL_SOURCES); do \
	  verible-verilog-format $(VERIBLE_FLAGS) --verify $$file > /dev/null || \
	    { echo "$$file is not formatted (make format)"; exit 1; }; \
	done

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(RTL_SOURCES)

# Yosys reads the whole design and checks it structurally
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Every bench registers itself in dv/tb/*/bench.mk
BENCHES :=
include $(wildcard dv/tb/*/bench.mk)

test: $(addprefix bench-,$(BENCHES))
	python3 dv/run_tests.py --build $(BUILD) dv/tests.list

# The reduced-size tests alone, which make coverage leaves out
test-small: bench-top_small
	python3 dv/run_tests.py --build $(BUILD) --only top_small_ dv/tests.list

model:
	$(MAKE) -C model

# Long random corruption runs outside CI, both tests on every seed, one log per run
SOAK_SEEDS ?= 20
SOAK_FIRST ?= 100
SOAK_ROUNDS ?= 200
SOAK_TESTS ?= corrupt_random corrupt_mixed
.PHONY: soak
soak: bench-top
	mkdir -p $(BUILD)/soak
	@failed=0; runs=0; \
	for seed in $$(seq $(SOAK_FIRST) $$(($(SOAK_FIRST) + $(SOAK_SEEDS) - 1))); do \
	  for test in $(SOAK_TESTS); do \
	    log=$(BUILD)/soak/$${test}_$$seed.log; runs=$$((runs + 1)); \
	    if $(BUILD)/top/Vmtc_top +test=$$test +seed=$$seed +rounds=$(SOAK_ROUNDS) \
	        +verilator+rand+reset+2 > $$log 2>&1; then \
	      echo "PASS $$test seed $$seed"; \
	    else \
	      echo "FAIL $$test seed $$seed: $$(grep -m1 '^FAIL' $$log)"; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "soak: $$failed of $$runs runs failed"; test $$failed -eq 0

clean:
	rm -rf $(BUILD)

# Synthesis and timing in the stock flow, in a work folder outside the
# repository. MTC_UNIT picks one unit instead of the whole block.
MTC_UNIT ?= mtc_top
SYNTH_UNITS := mtc_host mtc_meta mtc_decomp mtc_comp mtc_alloc mtc_migrate mtc_ctrl mtc_near_arb
FLOW_WORK ?= /tmp/mtc-flow-$(MTC_UNIT)
FLOW_MAKE = $(MAKE) -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  MTC_ROOT=$(CURDIR) MTC_UNIT=$(MTC_UNIT) NUM_CORES=$(JOBS) WORK_HOME=$(FLOW_WORK)

synth:
	mkdir -p $(FLOW_WORK)
	TMPDIR=/tmp $(FLOW_MAKE) synth
	$(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl > $(FLOW_WORK)/sta.log 2>&1
	python3 syn/report.py $(FLOW_WORK)

synth-units:
	status=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) synth MTC_UNIT=$$unit FLOW_WORK=/tmp/mtc-flow-$$unit || status=1; \
	done; exit $$status

# Layout. The block is far past 40,000 cells, so plain make pnr lays out every
# unit at the reduced sizes of syn/reduced.mk, each in its own work folder,
# LAYOUT_PARALLEL at a time, and fails if any of them misses. MTC_UNIT picks
# one unit, at full size unless MTC_REDUCED=1.
LAYOUT_UNITS := mtc_rst_sync mtc_near_arb mtc_ctrl mtc_alloc mtc_meta mtc_host mtc_migrate \
  mtc_comp mtc_decomp
LAYOUT_PARALLEL ?= 2
LAYOUT_JOBS ?= $(shell echo $$(( $(JOBS) / $(LAYOUT_PARALLEL) > 1 ? $(JOBS) / $(LAYOUT_PARALLEL) : 1 )))

# PNR_STOP=cts stops after clock tree synthesis and times the placed design
# with placement parasitics
PNR_STOP ?=
ifeq ($(MTC_UNIT),mtc_top)
pnr:
	mkdir -p $(FLOW_WORK)
	-$(MAKE) -k -j $(LAYOUT_PARALLEL) $(addprefix layout-,$(LAYOUT_UNITS))
	python3 syn/report.py --layout $(addprefix $(FLOW_WORK)/,$(LAYOUT_UNITS))

# Each unit's flow runs as a make of its own, without the -j and -k of this
# one, because the stock flow's rules expect its steps one at a time
layout-%:
	mkdir -p $(FLOW_WORK)/$*
	MAKEFLAGS= $(MAKE) pnr MTC_UNIT=$* MTC_REDUCED=1 JOBS=$(LAYOUT_JOBS) FLOW_WORK=$(FLOW_WORK)/$* \
	  > $(FLOW_WORK)/$*/pnr.log 2>&1
else
pnr:
	mkdir -p $(FLOW_WORK)
ifeq ($(PNR_STOP),cts)
	TMPDIR=/tmp $(FLOW_MAKE) cts
	$(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/cts_sta.tcl > $(FLOW_WORK)/cts_sta.log 2>&1
	python3 syn/report.py --placed $(FLOW_WORK)
else
	TMPDIR=/tmp $(FLOW_MAKE)
	$(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl > $(FLOW_WORK)/pnr_sta.log 2>&1
	python3 syn/report.py --layout $(FLOW_WORK)
endif
endif

# The netlist of make synth with the ASAP7 cell models. Icarus starts it from
# X and checks that every control output is known through reset, then again
# with the reset pin held at X, where the check must fail. For the block,
# Verilator then runs the host test on the same netlist, because Icarus takes
# hours for it. Every cell is first written out as its Liberty function,
# because Verilator was still elaborating 870,000 cell instances after an
# hour. A unit (MTC_UNIT=mtc_ctrl) runs only the reset checks.
GATES_NETLIST ?= $(FLOW_WORK)/results/asap7/$(MTC_UNIT)/base/1_2_yosys.v
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
CELL_LIBERTY := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
  SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib)
GATES := $(BUILD)/gates/$(MTC_UNIT)
GATES_VERILATOR := $(VERILATOR) --binary --timing --x-initial unique --x-assign unique -fno-dfg \
  -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --output-split 20000 --output-split-cfuncs 2000 \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

gates:
	@test -f $(GATES_NETLIST) || { echo "gates: no netlist $(GATES_NETLIST)"; exit 1; }
	mkdir -p $(GATES)
ifeq ($(MTC_UNIT),mtc_top)
	iverilog -g2012 -o $(GATES)/tb.vvp -s tb_gates $(CELL_MODELS) syn/macros.v \
	  $(GATES_NETLIST) dv/tb/gates/tb_gates.sv
	vvp -n $(GATES)/tb.vvp +reset_check | tee $(GATES)/reset_check.log
	vvp -n $(GATES)/tb.vvp +reset_held_unknown | tee $(GATES)/x_check.log
	grep -q "^PASS gates reset-check" $(GATES)/reset_check.log
	grep -q "^FAIL gates reset-check" $(GATES)/x_check.log
	python3 dv/tb/gates/liberty_cells.py $(GATES_NETLIST) $(CELL_LIBERTY) > $(GATES)/netlist.v
	$(GATES_VERILATOR) --top-module tb_gates -Mdir $(GATES)/verilator syn/macros.v \
	  $(GATES)/netlist.v dv/tb/gates/tb_gates.sv
	$(GATES)/verilator/Vtb_gates +verilator+rand+reset+2 | tee $(GATES)/run.log
	grep -q "^PASS gates:" $(GATES)/run.log
else
	python3 dv/tb/gates/unit_bench.py $(CURDIR) $(MTC_UNIT) $(GATES)/tb_gates_unit.sv \
	  $(GATES)/packages.f
	iverilog -g2012 -o $(GATES)/tb.vvp -s tb_gates_unit $(CELL_MODELS) syn/macros.v \
	  -c $(GATES)/packages.f $(GATES_NETLIST) $(GATES)/tb_gates_unit.sv
	vvp -n $(GATES)/tb.vvp | tee $(GATES)/run.log
	vvp -n $(GATES)/tb.vvp +reset_held_unknown | tee $(GATES)/x_check.log
	grep -q "^PASS gates" $(GATES)/run.log
	grep -q "^PASS gates x-check" $(GATES)/x_check.log
endif

# Proofs from dv/formal/proofs.list, two at a time. A failed, undecided or
# timed-out proof fails the target unless it is listed as a known issue.
formal:
	mkdir -p $(BUILD)/formal
	python3 dv/run_tests.py --build $(abspath $(BUILD))/formal --jobs 3 --timeout 1800 \
	  dv/formal/proofs.list

# Line and branch coverage of the RTL over the whole test list. The
# instrumented benches are compiled at -O1 and split into small files, because
# the top bench with line coverage does not finish compiling at -O2.
COVERAGE_BUILD := $(BUILD)/cov
COVERAGE_VERILATOR := $(VERILATOR) --coverage-line --coverage-user --output-split 20000 \
  --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
# The reduced-size top bench runs in make test only, because its coverage
# repeats the full bench's at smaller counts and its build is one of the longest
coverage:
	$(MAKE) $(addprefix bench-,$(filter-out top_small,$(BENCHES))) BUILD=$(COVERAGE_BUILD) TB_OPT=-O1 \
	  VERILATOR='$(COVERAGE_VERILATOR)'
	rm -rf $(COVERAGE_BUILD)/data && mkdir -p $(COVERAGE_BUILD)/data
	python3 dv/run_tests.py --build $(COVERAGE_BUILD) --coverage $(COVERAGE_BUILD)/data \
	  --skip top_small_ --timeout 2400 dv/tests.list
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat
	verilator_coverage --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/data/*.dat
	python3 dv/coverage_report.py $(COVERAGE_BUILD)/merged.info dv/coverage_exclusions.txt \
	  dv/known_misses.txt $(COVERAGE_BUILD)/merged.dat

# Deliberate one-line faults from dv/mutants.tsv, each on a copy of the RTL
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs 3 --build-jobs 2

# Equivalence of mutants that cannot change behaviour, proved with SAT
equivalence:
	TMPDIR=/tmp yosys -q -p "read_slang dv/formal/eq_alloc_divide_step.sv --top eq_alloc_divide_step; \
	  prep -top eq_alloc_divide_step; chformal -lower; sat -prove-asserts -verify"
	@echo "equivalence eq_alloc_divide_step: PASS"
