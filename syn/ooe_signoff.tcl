# SETUP
# Runs inside the layout flow's environment on the unit's final database.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The unit is signed off against the project's constraint file as it stands,
# with the clock propagated through the routed tree.
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
set report [open $::env(OOE_SIGNOFF_REPORT) w]
set failures 0

# Extracted parasitics are used where the flow wrote them, and otherwise the
# placement estimate, which the report names.
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts $report [format "%-28s %12s" parasitics extracted]
} else {
  estimate_parasitics -placement
  puts $report [format "%-28s %12s" parasitics estimated]
}

proc check {channel name value pass} {
  upvar failures failures
  if {$pass} {
    puts $channel [format "%-28s %12s  pass" $name $value]
  } else {
    puts $channel [format "%-28s %12s  FAIL" $name $value]
    incr failures
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
check $report unrouted_nets $unrouted [expr {$unrouted == 0}]

# The router's last violation count is taken from its log, and a missing count fails.
set violations missing
set log_file $::env(LOG_DIR)/5_2_route.log
if {[file exists $log_file]} {
  set channel [open $log_file]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set violations $count
    }
  }
  close $channel
}
check $report router_drc_violations $violations [expr {$violations eq "0"}]

# TIMING
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  check $report "setup_slack_ps_$corner" [format %.1f $setup] [expr {$setup >= 0}]
  check $report "hold_slack_ps_$corner" [format %.1f $hold] [expr {$hold >= 0}]
}
set cells [llength [get_cells *]]
puts $report [format "%-28s %12s" instances $cells]
close $report

foreach corner $::env(CORNERS) {
  puts "CORNER $corner"
  report_checks -path_delay max -corner $corner -digits 1
  report_checks -path_delay min -corner $corner -digits 1
}

if {$failures > 0} {
  puts "signoff: $failures check(s) failed"
  exit 1
}
