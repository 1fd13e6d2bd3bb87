`verilator_config
// The package is shared by every unit, and each unit uses part of it
lint_off -rule UNUSEDPARAM -file "*/mtc_pkg.sv"
// Count outputs of shared FIFOs are left open where a unit has no use for them
lint_off -rule PINCONNECTEMPTY
// The synchronizer chain is meant to be reset asynchronously and shifted synchronously
lint_off -rule SYNCASYNCNET -file "*/mtc_rst_sync.sv"
// APB registers are word aligned, so the byte address bits are ignored
lint_off -rule UNUSEDSIGNAL -file "*/mtc_ctrl.sv" -match "*paddr_i*"
// The control unit only needs the status of its own metadata answers
lint_off -rule UNUSEDSIGNAL -file "*/mtc_ctrl.sv" -match "*meta_rsp_i*"
// The host port reads only its own fields of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/mtc_host*.sv" -match "*cfg_i*"
// Lock, cache, protection and QoS attributes do not change how a host burst is served
lint_off -rule UNUSEDSIGNAL -file "*/mtc_host_decode.sv" -match "*ax_i*"
// Host trackers are addressed by tag, so the job number of an answer or a fill is not needed
lint_off -rule UNUSEDSIGNAL -file "*/mtc_host_*.sv" -match "*meta_rsp_i*"
lint_off -rule UNUSEDSIGNAL -file "*/mtc_host_lookup.sv" -match "*wake_i*"
// The metadata unit reads only its own fields of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/mtc_meta*.sv" -match "*cfg_i*"
// A table block number is the entry address without its offset in the 4 KiB block
lint_off -rule UNUSEDSIGNAL -file "*/mtc_meta_pkg.sv" -match "*addr*"
// Allocator submodules take the whole configuration and read only the layout fields
lint_off -rule UNUSEDSIGNAL -file "*/mtc_alloc_*.sv" -match "*cfg_i*"
// The background flags of the merged near request steer the arbiter only and never leave the block
lint_off -rule UNUSEDSIGNAL -file "*/mtc_top.sv" -match "*near_req*"
// Size parameters keep the names of the package constants they default to
lint_off -rule VARHIDDEN -file "*/mtc_host*.sv"
lint_off -rule VARHIDDEN -file "*/mtc_meta*.sv"
lint_off -rule VARHIDDEN -file "*/mtc_ctrl*.sv"
lint_off -rule VARHIDDEN -file "*/mtc_top.sv"
lint_off -rule VARHIDDEN -file "*/mtc_comp*.sv" -match "*'HashEntries'*"
// Size parameters of the allocator and the migration engine share the name of the package constant they default to,
// and the migration modules derive their own job number width from theirs
lint_off -rule VARHIDDEN -file "*" -match "*'PrefetchDepth'"
lint_off -rule VARHIDDEN -file "*" -match "*'Jobs'"
lint_off -rule VARHIDDEN -file "*/mtc_migrate*.sv" -match "*'JobW'"
