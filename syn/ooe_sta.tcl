# SETUP
# Runs inside the layout flow's environment, so LIB_FILES, the LEFs and RESULTS_DIR are set.
source $::env(PLATFORM_TCL)
foreach library $::env(LIB_FILES) {
  read_liberty $library
}
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}

# BLACK BOXES
# A black-box module is read from its own unit's netlist, so that the paths
# through its ports are timed. Its cells sit below its instance and are not
# counted as the unit's. The netlist reader takes no parameter values on an
# instance, so they are dropped from the black-box instances, whose own
# netlists were synthesized with the same values.
set top_netlist $::env(RESULTS_DIR)/1_2_yosys.v
set box_netlists {}
if {[info exists ::env(OOE_BLACKBOX_NETLISTS)]} {
  set box_netlists $::env(OOE_BLACKBOX_NETLISTS)
}
if {[llength $box_netlists]} {
  set channel [open $top_netlist r]
  set text [read $channel]
  close $channel
  foreach box $::env(SYNTH_BLACKBOXES) {
    regsub -all "$box #\\(.*?\\)\\s+(\\S+)\\s+\\(" $text "$box \\1 (" text
  }
  set top_netlist $::env(RESULTS_DIR)/1_2_yosys_boxes.v
  set channel [open $top_netlist w]
  puts -nonewline $channel $text
  close $channel
}
read_verilog $top_netlist
foreach netlist $box_netlists {
  if {![file exists $netlist]} {
    error "black-box netlist $netlist is missing, so its unit must be synthesized first"
  }

  # A black box with black boxes of its own is read from a copy without their parameter lists.
  set channel [open $netlist r]
  set text [read $channel]
  close $channel
  set inner [lsort -unique [regexp -all -inline {ooe_[A-Za-z0-9_]+(?= #\()} $text]]
  if {[llength $inner]} {
    foreach box $inner {
      regsub -all "$box #\\(.*?\\)\\s+(\\S+)\\s+\\(" $text "$box \\1 (" text
    }
    set netlist $::env(RESULTS_DIR)/[file tail [file dirname [file dirname $netlist]]]_boxes.v
    set channel [open $netlist w]
    puts -nonewline $channel $text
    close $channel
  }
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# REPORTS
set report $::env(OOE_STA_REPORT)
set cells 0
set box_cells 0
set box_instances {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[regexp {^(.*?[^\\])/} $name -> instance]} {
    incr box_cells
    if {[lsearch -exact $box_instances $instance] < 0} {
      lappend box_instances $instance
    }
  } else {
    incr cells
  }
}
set worst [sta::worst_slack -max]

set channel [open $report w]
puts $channel "unit $::env(DESIGN_NICKNAME)"
puts $channel "cells $cells"
puts $channel "worst_setup_slack_ps [format %.1f $worst]"
puts $channel "black_box_instances [llength $box_instances] [join $box_instances { }]"
puts $channel "black_box_cells $box_cells"
close $channel

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 >> $report
report_tns -digits 1 >> $report
report_check_types -max_slew -max_capacitance -violators >> $report
puts "[string repeat = 60]\n[exec head -3 $report]"
