# Setup and hold slack of the routed design at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Recovery and removal at the reset pins are part of the verdict. They are
# reported in the path group asynchronous beside setup and hold.
set sta_recovery_removal_checks_enabled 1

foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/pnr_timing_$corner.txt
  report_checks -path_delay max -scenes $corner -group_path_count 3 -format end > $report
  report_checks -path_delay min -scenes $corner -group_path_count 3 -format end >> $report
}

set routed [open $::env(REPORTS_DIR)/pnr_routed.txt w]
puts $routed "routed [design_is_routed]"
close $routed
