# SETUP
# Runs in OpenSTA on the file that joins the top's netlist with the units'
# netlists. A partial run links a unit whose netlist is missing as a black
# box, so paths into it are not timed, and the report lists it.
foreach library $::env(OOE_LIBS) {
  read_liberty $library
}
if {![file exists $::env(OOE_LINKED_NETLIST)]} {
  error "linked netlist $::env(OOE_LINKED_NETLIST) is missing"
}
read_verilog $::env(OOE_LINKED_NETLIST)
if {$::env(OOE_PARTIAL)} {
  link_design ooe_core
} else {
  link_design -no_black_boxes ooe_core
}
read_sdc $::env(OOE_SDC)

# UNIT INSTANCES
# The instances of the top's netlist that are units, from the map that the
# link step writes. Any other cell of the top belongs to the glue.
set unit_of {}
set missing {}
set channel [open $::env(OOE_UNIT_MAP) r]
foreach line [split [read $channel] "\n"] {
  if {[lindex $line 0] eq "missing"} {
    lappend missing [lindex $line 1]
  } elseif {[llength $line] == 3 && [lindex $line 0] eq "top"} {
    dict set unit_of [string map {\\ {}} [lindex $line 1]] [lindex $line 2]
  }
}
close $channel

# Instances of one generate loop (the register-file slices) are one owner.
proc owner {pin_name} {
  upvar unit_of unit_of
  set first [string map {\\ {}} [lindex [split $pin_name /] 0]]
  if {[dict exists $unit_of $first]} {
    regsub -all {\[[0-9]+\]} $first {[*]} first
    return $first
  }
  return top
}

# CELL COUNTS
set count_of {}
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    dict incr count_of [get_property $cell ref_name]
  }
}
set cells 0
set flops 0
set macros 0
set area 0.0
dict for {master count} $count_of {
  set library_cell [lindex [get_lib_cells -quiet */$master] 0]
  if {$library_cell eq ""} {
    continue
  }
  incr cells $count
  if {[string match fake* $master]} {
    incr macros $count
  } elseif {[string match *DFF* $master]} {
    incr flops $count
  }
  set area [expr {$area + $count * [get_property $library_cell area]}]
}
set worst [sta::worst_slack -max]

# Endpoints with negative setup slack, counted up to 100,000.
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]]

# PATHS BETWEEN UNITS
# The worst path of each pair of owners among the worst endpoints, where an
# owner is a unit instance or the top's own glue.
set pairs {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 5000 \
    -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set key "[owner $start] [owner $end]"
  set slack [get_property $path_end slack]
  if {![dict exists $pairs $key] || $slack < [lindex [dict get $pairs $key] 0]} {
    dict set pairs $key [list $slack $start $end $path_end]
  }
}

# The owners that a path passes through, in order.
proc route {path_end} {
  upvar unit_of unit_of
  set owners {}
  foreach point [get_property $path_end points] {
    set here [owner [get_full_name [get_property $point pin]]]
    if {[lindex $owners end] ne $here} {
      lappend owners $here
    }
  }
  return [join $owners " > "]
}

# REPORTS
set channel [open $::env(OOE_STA_REPORT) w]
puts $channel "unit core"
puts $channel "cells $cells"
puts $channel "flops $flops"
puts $channel "macros $macros"
puts $channel "area_um2 [format %.1f $area]"
puts $channel "unit_instances [dict size $unit_of]"
puts $channel "missing_units [llength $missing] [join $missing { }]"
puts $channel "worst_setup_slack_ps [format %.1f $worst]"
puts $channel "failing_endpoints $failing"
puts $channel "owner_pairs [dict size $pairs]"
set rows {}
dict for {key value} $pairs {
  lappend rows [concat $value $key]
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack start end path_end from to
  puts $channel [format "pair %-34s %-34s %9.1f %s -> %s" $from $to $slack $start $end]
  puts $channel "route [route $path_end]"
}
close $channel

report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 >> $::env(OOE_STA_REPORT)
report_tns -digits 1 >> $::env(OOE_STA_REPORT)
puts "[string repeat = 60]\n[exec head -9 $::env(OOE_STA_REPORT)]"
