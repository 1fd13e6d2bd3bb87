# Structural checks of the whole design
yosys -import
set files [exec sed -n {/^[^+]/p} rtl/mtc.f]
yosys read_verilog -lib syn/macros.v
yosys read_slang -D SYNTHESIS -I rtl/common {*}$files --top mtc_top
yosys hierarchy -check -top mtc_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit
yosys stat -top mtc_top

# No input of the block reaches an output through logic alone (AMBA AXI,
# section A3.2.1). Memories are mapped to flops first, so that an address
# that reaches a read port is seen. The select follows whole wires, so it can
# name a path that a single bit does not take, but it misses none outside
# the macros, whose models register their read data.
yosys memory_map
yosys opt_clean
yosys select -assert-none o:* %cie* i:* %i
