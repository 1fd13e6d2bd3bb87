`verilator_config
// The package is shared by every unit, and each unit uses part of it
lint_off -rule UNUSEDPARAM -file "*/mtc_pkg.sv"
