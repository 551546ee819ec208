# SETUP
# Runs inside the layout flow's environment, so LIB_FILES, the LEFs and RESULTS_DIR are set.
source $::env(PLATFORM_TCL)
foreach library $::env(LIB_FILES) {
  read_liberty $library
}
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# REPORTS
set report $::env(OOE_STA_REPORT)
set cells [llength [get_cells *]]
set worst [sta::worst_slack -max]

set channel [open $report w]
puts $channel "unit $::env(DESIGN_NICKNAME)"
puts $channel "cells $cells"
puts $channel "worst_setup_slack_ps [format %.1f $worst]"
close $channel

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 >> $report
report_tns -digits 1 >> $report
report_check_types -max_slew -max_capacitance -violators >> $report
puts "[string repeat = 60]\n[exec head -3 $report]"
