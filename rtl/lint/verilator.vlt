`verilator_config
// The package is shared by every unit, and each unit uses part of it
lint_off -rule UNUSEDPARAM -file "*/mtc_pkg.sv"
// Count outputs of shared FIFOs are left open where a unit has no use for them
lint_off -rule PINCONNECTEMPTY
// The synchronizer chain is meant to be reset asynchronously and shifted synchronously
lint_off -rule SYNCASYNCNET -file "*/mtc_rst_sync.sv"
