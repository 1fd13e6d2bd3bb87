# Setup at the slow corner and hold at the fast corner after clock tree
# synthesis, with placement parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set report $::env(REPORTS_DIR)/cts_timing_WC.txt
report_checks -path_delay max -scenes WC -group_path_count 10 -format end > $report
set report $::env(REPORTS_DIR)/cts_timing_BC.txt
report_checks -path_delay min -scenes BC -group_path_count 10 -format end > $report
