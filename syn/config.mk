# OpenROAD flow configuration of the whole block on ASAP7
# MTC_UNIT picks one unit of the block (mtc_meta, for example) from the same
# sources, constraints and macros
MTC_UNIT ?= mtc_top
export DESIGN_NAME = $(MTC_UNIT)
export DESIGN_NICKNAME = $(MTC_UNIT)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MTC_ROOT)/,$(shell sed -n '/^[^+]/p' $(MTC_ROOT)/rtl/mtc.f))
export VERILOG_INCLUDE_DIRS = $(MTC_ROOT)/rtl/common
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(MTC_ROOT)/syn/constraints.sdc

# MTC_REDUCED=1 lays out the reduced configuration of syn/reduced.mk. Each
# unit takes the counts it has, and slang ignores the others.
MTC_REDUCED ?= 0
ifeq ($(MTC_REDUCED),1)
include $(MTC_ROOT)/syn/reduced.mk
export VERILOG_TOP_PARAMS = $(subst =, ,$(MTC_REDUCED_PARAMS))
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Each module above the platform's keep size is mapped on its own. Flat, the
# whole block hands ABC one netlist of 785,000 gates, which its speed script
# had not mapped after three hours.
export SYNTH_HIERARCHICAL = 1

MTC_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(MTC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MTC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Narrow FIFOs of wide payloads stay as flops; every array over 4,096 bits
# that is storage proper goes through the RAM wrappers to macros
export SYNTH_MEMORY_MAX_BITS = 8192

# Die size
# A unit with more port bits than a 40% die edge can hold is given a square
# die instead, with 0.12 um of edge per port bit. The pin placer keeps two M4
# or M5 tracks between pins, about 0.096 um, and we add a quarter for routing.
# The arbiter's pins go on two layers each way, which halves its die edge,
# because its router ran out of memory on the mostly empty die of one layer.
MTC_PORT_BITS_mtc_near_arb = 6192
MTC_PORT_BITS_mtc_migrate = 6396
MTC_PIN_LAYERS_mtc_near_arb = 2
MTC_PORT_BITS := $(MTC_PORT_BITS_$(MTC_UNIT))
MTC_PIN_LAYERS := $(or $(MTC_PIN_LAYERS_$(MTC_UNIT)),1)
ifeq ($(MTC_PIN_LAYERS),2)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
ifneq ($(MTC_PORT_BITS),)
MTC_DIE_SIDE := $(shell echo $$(( $(MTC_PORT_BITS) * 3 / (100 * $(MTC_PIN_LAYERS)) + 1 )))
export DIE_AREA = 0 0 $(MTC_DIE_SIDE) $(MTC_DIE_SIDE)
MTC_CORE_EDGE := $(shell echo $$(( $(MTC_DIE_SIDE) - 2 )))
export CORE_AREA = 2 2 $(MTC_CORE_EDGE) $(MTC_CORE_EDGE)
else
export CORE_UTILIZATION = 40
endif
# Register-file pins sit on M4 along one long edge, and with 2 um halos the
# 4 um channels between the host's write line macros overflowed in global
# routing, so each macro keeps 5 um clear
export MACRO_PLACE_HALO = 5 5

# Hold is repaired with 20 ps to spare, because the first routed arbiter came
# out 0.8 ps short at the fast corner once the wires were extracted
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(MTC_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MTC_ROOT)/syn/repair.tcl
export GDS_ALLOW_EMPTY = fake.*
