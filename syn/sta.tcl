# Timing of the synthesized netlist at the slow corner, before placement
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Only data pins are timed here. The synchronized reset is one unbuffered net
# until placement, so its recovery and removal checks wait for the layout.
set sta_recovery_removal_checks_enabled 0

set report $::env(REPORTS_DIR)/synth_timing.txt
report_checks -path_delay max -group_path_count 2000 -endpoint_path_count 1 \
  -format summary > $report
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -format full >> $report
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report
