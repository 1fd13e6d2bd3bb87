# Setup at the slow corner and hold at the fast corner after clock tree
# synthesis, with placement parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/cts_timing.txt
report_worst_slack -max -corner WC -digits 1 > $report
report_worst_slack -min -corner BC -digits 1 >> $report
report_checks -path_delay max -corner WC -group_path_count 10 -format summary >> $report
report_checks -path_delay min -corner BC -group_path_count 10 -format summary >> $report
