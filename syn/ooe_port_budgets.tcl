# SETUP
# Runs in OpenSTA on the netlist that make synth-core links. The project's
# constraint file is read as for the engine, with an empty budget table, so
# that only the engine's own ports are constrained.
foreach library $::env(OOE_LIBS) {
  read_liberty $library
}
if {![file exists $::env(OOE_LINKED_NETLIST)]} {
  error "linked netlist $::env(OOE_LINKED_NETLIST) is missing, so make synth-core must run first"
}
read_verilog $::env(OOE_LINKED_NETLIST)
link_design -no_black_boxes ooe_core

set empty_table $::env(OOE_BUDGET_REPORT).empty
set channel [open $empty_table w]
puts $channel "set port_budgets {}"
close $channel
set ::env(OOE_UNIT) core
set ::env(OOE_PORT_BUDGETS) $empty_table
set ::env(OOE_PRE_PLACEMENT) 0
read_sdc $::env(OOE_SDC)
set cycle [get_property [get_clocks clk] period]

# Reset arrival at a unit's rst_n pin. The engine port gets the input delay
# of every engine input, and each level of own logic above a unit has a fixed
# share of the cycle to buffer the reset down to it.
set engine_port_delay 625.0
set reset_port_delay $engine_port_delay
set reset_level_delay 375.0
proc reset_arrival {depth} {
  return [expr {$::reset_port_delay + $depth * $::reset_level_delay}]
}

# A bit that nothing launches in the engine (a constant) is settled at the
# edge, so an input of that kind is split at 0. A unit still drives such an
# output through its own logic, which its own run times, so the output keeps
# the default four fifths of the cycle (or less where the far side needs it
# earlier). A bit that nothing captures is split at the end of
# the cycle on an output (output delay 0) and halfway from its arrival to the
# end of the cycle on an input, so that a path through the unit to an unused
# output still fits.

# Bits of one port are given one budget when their splits differ by no more
# than this, which keeps the table small. A unit can then miss its budgets
# before placement by up to the tolerance on a path through it.
set group_tolerance 20.0
set constant_output_split [expr {0.8 * $cycle}]

# Pairs of a placed reduced-size unit and its full-size row (load_queue_16:load_queue).
set reduced_pairs {}
foreach pair $::env(OOE_REDUCED_PAIRS) {
  lappend reduced_pairs {*}[split $pair :]
}

# UNIT INSTANCES
# The map of the link step names each unit instance in the netlist of its
# parent (top or a unit), so the full path of an instance is built from its
# parent's paths.
set map_rows {}
set channel [open $::env(OOE_UNIT_MAP) r]
foreach line [split [read $channel] "\n"] {
  if {[llength $line] == 3} {
    lappend map_rows [list [lindex $line 0] [string map {\\ {}} [lindex $line 1]] [lindex $line 2]]
  } elseif {[lindex $line 0] eq "missing"} {
    error "unit [lindex $line 1] is not linked"
  }
}
close $channel

set paths_of [dict create top [list {}]]
set pending $map_rows
while {[llength $pending]} {
  set left {}
  foreach row $pending {
    lassign $row parent instance unit
    if {![dict exists $paths_of $parent]} {
      lappend left $row
      continue
    }
    foreach prefix [dict get $paths_of $parent] {
      set path [expr {$prefix eq "" ? $instance : "$prefix/$instance"}]
      dict lappend paths_of $unit $path
      dict set unit_at $path $unit
      dict set place_of $path [list [expr {$parent eq "top" ? "core" : $parent}] $instance]
      dict set depth_at $path [llength [split $path /]]
    }
  }
  if {[llength $left] == [llength $pending]} {
    error "unit map rows without a parent: $left"
  }
  set pending $left
}

# The hierarchical names of OpenSTA escape brackets of generate blocks.
proc sta_name {path} {
  return [string map {[ \\[ ] \\]} $path]
}
proc plain_name {name} {
  return [string map {\\ {}} $name]
}

# The unit instance that holds a leaf pin, the innermost one.
proc holder {pin_name} {
  set parts [split [plain_name $pin_name] /]
  for {set count [expr {[llength $parts] - 1}]} {$count > 0} {incr count -1} {
    set path [join [lrange $parts 0 [expr {$count - 1}]] /]
    if {[dict exists $::unit_at $path]} {
      return $path
    }
  }
  return {}
}

# RESET MODEL
# The reset is timed from each unit's rst_n pin at its budgeted arrival, with
# the slew of a buffered net, rather than through the one unbuffered net of the
# netlist.
set_false_path -from [get_ports rst_n]
set reset_loads [sta::net_load_pins [get_nets rst_n]]
set loads_at_depth [dict create]
foreach load $reset_loads {
  set path [holder [get_full_name $load]]
  dict lappend loads_at_depth [expr {$path eq "" ? 0 : [dict get $depth_at $path]}] $load
}
dict for {depth loads} $loads_at_depth {
  set_input_delay [reset_arrival $depth] -clock clk $loads
}
set_assigned_transition 20 $reset_loads

# BOUNDARY PINS
# A hierarchical pin has no timing vertex, so its arrival is that of the
# net's driver and its required time is the earliest of the loads on the far
# side of the pin. There is no wire delay before placement.
proc worst_arrival {pins} {
  set worst {}
  foreach pin $pins {
    foreach property {arrival_max_rise arrival_max_fall} {
      set value [get_property $pin $property]
      if {[string is double -strict $value] && $value > -1e20 && ($worst eq "" || $value > $worst)} {
        set worst $value
      }
    }
  }
  return $worst
}

set load_slacks [dict create]
proc net_loads {net} {
  set key [get_full_name $net]
  foreach driver [sta::net_driver_pins $net] {
    set key [get_full_name $driver]
    break
  }
  if {![dict exists $::load_slacks $key]} {
    set rows {}
    foreach load [sta::net_load_pins $net] {
      set slack [get_property $load slack_max]
      if {![string is double -strict $slack] || $slack > 1e20} {
        set slack {}
      }
      lappend rows [plain_name [get_full_name $load]] $slack
    }
    dict set ::load_slacks $key $rows
  }
  return [dict get $::load_slacks $key]
}

# Each side of a boundary with slack to spare first keeps a fixed reserve, up
# to half the slack, because placement adds a port buffer and wire on both
# sides whatever their logic depth. A side whose logic before the boundary is
# a few cells would otherwise get only a few picoseconds.
set placement_reserve 75.0

# A feedthrough of a parent keeps less, because a path can cross several of
# them and each takes its reserve from the same slack.
set feedthrough_reserve 30.0

proc split_time {arrival required} {
  set arrival [expr {max($arrival, 0.0)}]
  set slack [expr {$required - $arrival}]
  set reserve [expr {min(max($slack / 2.0, 0.0), $::placement_reserve)}]
  return [expr {$arrival + $reserve + ($slack - 2.0 * $reserve) * $arrival / ($::cycle - $slack)}]
}

# PASS-THROUGH NETS
# A parent's own logic (syn/ooe_own_logic.tcl) gives no port to a net that
# joins only black-box pins and ports of the parent. Such a net is followed
# here through the buffers that synthesis puts on it, at the parent's level,
# and is passing when no other cell of the parent is on it. A pin without a
# net gets no port either.
set component_of [dict create]
set component_passes [dict create]
set component_count 0
proc net_component {net} {
  set name [get_full_name $net]
  if {[dict exists $::component_of $name]} {
    return [dict get $::component_of $name]
  }
  set id [incr ::component_count]
  dict set ::component_of $name $id
  set own 0
  set box_pins {}
  set pending [list $net]
  while {[llength $pending]} {
    set pending [lassign $pending current]
    foreach pin [get_pins -quiet -of_objects $current] {
      set cell [get_cells -of_objects $pin]
      if {[get_property $cell is_hierarchical]} {
        set path [plain_name [get_full_name $cell]]
        set pin_name [string range [plain_name [get_full_name $pin]] [string length $path/] end]
        if {$pin_name ne "clk"} {
          lappend box_pins [list $path $pin_name [get_property $pin direction]]
        }
      } elseif {[get_property $cell is_buffer]} {
        foreach other [get_pins -of_objects $cell] {
          set other_net [get_nets -quiet -of_objects $other]
          if {[llength $other_net] && ![dict exists $::component_of [get_full_name $other_net]]} {
            dict set ::component_of [get_full_name $other_net] $id
            lappend pending $other_net
          }
        }
      } else {
        set own 1
      }
    }
  }
  dict set ::component_passes $id [expr {!$own && [llength $box_pins] > 0}]
  return $id
}

# The window of each pin: the latest arrival on its net and the earliest
# required time of its loads on the receiving side. Each pin is also a side of
# its net's component (a driver for an output, a receiver for an input).
proc pin_window {path direction net} {
  set prefix $path/
  set prefix_length [string length $prefix]
  set arrival [worst_arrival [sta::net_driver_pins $net]]
  set slack {}
  foreach {load load_slack} [net_loads $net] {
    set inside [string equal -length $prefix_length $prefix $load]
    if {$load_slack ne "" && $inside == ($direction eq "in") && ($slack eq "" || $load_slack < $slack)} {
      set slack $load_slack
    }
  }
  set required {}
  if {$arrival ne "" && $slack ne ""} {
    set required [expr {$arrival + $slack}]
  }
  return [list $arrival $required]
}

set linked_pins {}
set pin_nets {}
set sides [dict create]
set boundary_pins 0
dict for {path unit} $unit_at {
  set instance [get_cells -quiet $path]
  if {![llength $instance]} {
    set instance [get_cells [sta_name $path]]
  }
  set prefix $path/
  set prefix_length [string length $prefix]
  foreach pin [get_pins -of_objects $instance] {
    set name [string range [plain_name [get_full_name $pin]] $prefix_length end]
    if {![regexp {^(.*?)(?:\[([0-9]+)\])?$} $name -> port bit]} {
      error "pin name $name not parsed"
    }
    if {$port eq "clk"} {
      continue
    }
    set direction [expr {[get_property $pin direction] eq "input" ? "in" : "out"}]
    incr boundary_pins
    dict set directions $unit $port $direction
    lassign [dict get $place_of $path] parent child
    set net [get_nets -quiet -of_objects $pin]
    set id {}
    if {![llength $net]} {
      dict set pin_passing $parent $child $port $bit 1
    } else {
      set id [net_component $net]
      if {[dict get $component_passes $id]} {
        dict set pin_passing $parent $child $port $bit 1
      }
    }
    lassign {{} {}} arrival required
    if {[llength $net] && $port ne "rst_n"} {
      lassign [pin_window $path $direction $net] arrival required
    }
    if {$port ne "rst_n"} {
      lappend pin_nets [list $path $unit $port $bit $direction $net]
    }
    if {$id ne ""} {
      dict lappend sides $id [list $path $unit $port $bit [expr {$direction eq "out"}] $arrival $required $net]
    }
    if {$port ne "rst_n"} {
      lappend linked_pins [list $path $unit $port $bit $direction $arrival $required]
    }
  }
}

# PARENT PORTS
# A port of a parent (or of the engine, for core) on a passing net is left out
# of the parent's own logic as well. Its row is still written, because the
# parent's own timing run has the port, and is marked through.
set engine_ports [dict create]
set port_through [dict create]
proc parent_port {unit port bit direction net} {
  set id [net_component $net]
  if {[dict get $::component_passes $id]} {
    dict set ::port_through $unit $port $bit 1
  }
  set arrival {}
  if {$port ne "rst_n"} {
    set arrival [worst_arrival [sta::net_driver_pins $net]]
  }
  dict lappend ::sides $id [list - $unit $port $bit [expr {$direction eq "in"}] $arrival {} $net]
}
foreach port [get_ports *] {
  set name [get_full_name $port]
  regexp {^(.*?)(?:\[([0-9]+)\])?$} $name -> base bit
  if {$base eq "clk"} {
    continue
  }
  set direction [expr {[get_property $port direction] eq "input" ? "in" : "out"}]
  dict set engine_ports $base $bit $direction
  set net [get_nets -quiet $name]
  if {[llength $net]} {
    parent_port core $base $bit $direction $net
  }
}
foreach parent [lsort -unique [lmap row $map_rows {lindex $row 0}]] {
  if {$parent eq "top"} {
    continue
  }
  foreach path [dict get $paths_of $parent] {
    set instance [get_cells -quiet $path]
    if {![llength $instance]} {
      set instance [get_cells [sta_name $path]]
    }
    foreach pin [get_pins -of_objects $instance] {
      set name [string range [plain_name [get_full_name $pin]] [string length $path/] end]
      regexp {^(.*?)(?:\[([0-9]+)\])?$} $name -> port bit
      if {$port eq "clk" || [catch {[$pin term] net} net] || $net eq "NULL" || $net eq ""} {
        continue
      }
      set direction [expr {[get_property $pin direction] eq "input" ? "in" : "out"}]
      parent_port $parent $port $bit $direction $net
    }
  }
}

# BOUNDARY PAIRS
# Every driving side of a component and every receiving side on it form a
# pair, whose budgets must keep the driver's arrival no later than the
# receiver expects. On a passing net nothing of the parent lies in between.
# On any other net the parent's own logic joins the pair's two ports with a
# feedthrough (buffers only), and the receiver must expect the bit no earlier
# than the driver's arrival plus the buffers' linked delay. Such a pair also
# gets a reserve for the parent, a third of the window's slack up to the
# feedthrough reserve, because placement adds a port buffer and wire on both
# of the parent's ports. The reserve is annotated as wire delay in front of the
# receiving side's loads and the engine is timed again, so that every window
# along the paths through the feedthrough gives up its share of it.
set pairs {}
set pin_shift [dict create]
set port_shift [dict create]
set annotations {}
proc side_key {side} {
  lassign $side path unit port bit
  return [list $unit $port $bit]
}
# The required time of a port of a parent on its receiving side is that of
# its own pin one level up, and an engine output is required at the cycle less
# its output delay.
set port_required [dict create]
foreach entry $linked_pins {
  lassign $entry path unit port bit direction late early
  if {$early ne ""} {
    set key [list $unit $port $bit]
    if {![dict exists $port_required $key] || $early < [dict get $port_required $key]} {
      dict set port_required $key $early
    }
  }
}
proc side_required {side} {
  lassign $side path unit port bit drives arrival required
  if {$path ne "-"} {
    return $required
  }
  if {$unit eq "core"} {
    return [expr {$::cycle - $::engine_port_delay}]
  }
  set key [list $unit $port $bit]
  return [expr {[dict exists $::port_required $key] ? [dict get $::port_required $key] : ""}]
}

set feedthrough_pairs 0
set passing_pairs 0
dict for {id entries} $sides {
  set drivers {}
  set receivers {}
  foreach side $entries {
    if {[lindex $side 4]} {
      lappend drivers $side
    } else {
      lappend receivers $side
    }
  }
  if {![llength $drivers] || ![llength $receivers]} {
    continue
  }
  set passes [dict get $component_passes $id]
  set latest {}
  set earliest {}
  set longest 0.0
  set known 1
  foreach driver $drivers {
    set arrival [lindex $driver 5]
    if {$arrival eq ""} {
      set known 0
    } elseif {$latest eq "" || $arrival > $latest} {
      set latest $arrival
    }
  }
  foreach receiver $receivers {
    set required [side_required $receiver]
    if {$required eq ""} {
      set known 0
    } elseif {$earliest eq "" || $required < $earliest} {
      set earliest $required
    }
  }
  set component_pairs {}
  foreach driver $drivers {
    foreach receiver $receivers {
      set delay 0.0
      if {!$passes && [lindex $driver 5] ne "" && [lindex $receiver 5] ne ""} {
        set delay [expr {max([lindex $receiver 5] - [lindex $driver 5], 0.0)}]
      }
      set longest [expr {max($longest, $delay)}]
      lappend component_pairs [list [side_key $driver] [side_key $receiver] $delay]
    }
  }
  set reserve 0.0
  if {!$passes} {
    set reserve $feedthrough_reserve
    if {$known} {
      set reserve [expr {min(max(($earliest - $latest - $longest) / 3.0, 0.0), $feedthrough_reserve)}]
    }
    foreach receiver $receivers {
      lassign $receiver path unit port bit
      if {$unit ne "core" && $port ne "rst_n"} {
        lappend annotations [list $receiver $reserve]
      }
    }
  }
  foreach pair $component_pairs {
    lassign $pair driver receiver delay
    if {$driver eq $receiver} {
      continue
    }
    set kind [expr {$passes ? "passing" : "feedthrough"}]
    incr ${kind}_pairs
    lappend pairs [list $driver $receiver [expr {$delay + $reserve}] $delay $kind]
  }
}

# A receiving pin's loads are those inside its unit, and a parent's output
# port's loads are those outside the parent. The pin's window then starts and
# ends the reserve later than its net's driver and loads show.
set unannotated {}
foreach entry $annotations {
  lassign $entry receiver reserve
  lassign $receiver path unit port bit drives arrival required net
  if {$path eq "-"} {
    set prefix [lindex [dict get $paths_of $unit] 0]/
    set inside 0
    dict set port_shift [list $unit $port $bit] $reserve
  } else {
    set prefix $path/
    set inside 1
    dict set pin_shift [list $path $port $bit] $reserve
  }
  if {$reserve <= 0.0} {
    continue
  }
  set loads {}
  foreach load [sta::net_load_pins $net] {
    if {[string equal -length [string length $prefix] $prefix [plain_name [get_full_name $load]]] == $inside} {
      lappend loads $load
    }
  }
  set drivers [sta::net_driver_pins $net]
  if {[llength $loads] && [llength $drivers]} {
    if {[catch {set_assigned_delay -net -max -from $drivers -to $loads $reserve} message]} {
      lappend unannotated [list {*}[side_key $receiver] $message]
    }
  }
}
set load_slacks [dict create]
set pin_windows {}
foreach entry $pin_nets {
  lassign $entry path unit port bit direction net
  set window {{} {}}
  if {[llength $net]} {
    set window [pin_window $path $direction $net]
  }
  lappend pin_windows [list $path $unit $port $bit $direction {*}$window]
}

# WINDOWS
# The window of each bit of a unit port: its latest arrival and earliest
# required time over every instance, and the tightest split of one instance.
set linked_windows [dict create]
foreach entry $linked_pins {
  lassign $entry path unit port bit direction arrival required
  if {$arrival ne "" && $required ne ""} {
    lassign {{} {}} low high
    if {[dict exists $linked_windows $unit $port $bit]} {
      lassign [dict get $linked_windows $unit $port $bit] low high
    }
    dict set linked_windows $unit $port $bit [list [expr {$low eq "" ? $arrival : max($low, $arrival)}] \
      [expr {$high eq "" ? $required : min($high, $required)}]]
  }
}
set windows [dict create]
foreach entry $pin_windows {
  lassign $entry path unit port bit direction arrival required
  set shift 0.0
  foreach {name key} [list pin_shift [list $path $port $bit] port_shift [list $unit $port $bit]] {
    if {[dict exists [set $name] $key]} {
      set shift [expr {max($shift, [dict get [set $name] $key])}]
    }
  }
  if {$arrival ne ""} {
    set arrival [expr {$arrival + $shift}]
  }
  if {$required ne ""} {
    set required [expr {$required + $shift}]
  }
  set late {}
  set early {}
  set tight {}
  if {[dict exists $windows $unit $port $bit]} {
    lassign [dict get $windows $unit $port $bit] late early tight
  }
  if {$arrival ne "" && ($late eq "" || $arrival > $late)} {
    set late $arrival
  }
  if {$required ne "" && ($early eq "" || $required < $early)} {
    set early $required
  }
  if {$arrival ne "" && $required ne ""} {
    set split [split_time $arrival $required]
    if {$tight eq "" || ($direction eq "in" ? $split > $tight : $split < $tight)} {
      set tight $split
    }
  }
  dict set windows $unit $port $bit [list $late $early $tight]
}

# SPLITS
# After the reserve, the slack of a bit's window is shared between the two
# sides in proportion to their delays, the arrival and the cycle less the
# required time. Along a path
# through a unit the split then grows by at least the path's delay, so a unit
# with paths between its ports keeps its share as well. Where the instances of
# a unit have no common window, the bit takes the tightest split for its own
# side (latest for an input, earliest for an output).
set preferred [dict create]
set group_values [dict create]
set conflicts {}
set missed [dict create]
set untimed 0
dict for {unit ports} $directions {
  set depth 0
  foreach path [dict get $paths_of $unit] {
    set depth [expr {max($depth, [dict get $depth_at $path])}]
  }
  dict for {port direction} $ports {
    if {$port eq "rst_n"} {
      dict set preferred [list $unit $port {}] [format %.1f [reset_arrival $depth]]
      continue
    }
    set bit_splits {}
    dict for {bit window} [dict get $windows $unit $port] {
      lassign $window late early tight
      if {$late ne "" && $early ne ""} {
        if {$late <= $early} {
          set split [split_time $late $early]
        } else {
          set split $tight
          lappend conflicts [list $unit $port$bit $direction $late $early]
          dict set missed [list $unit $port $bit] 1
        }
      } elseif {$late eq ""} {
        incr untimed
        if {$direction eq "out"} {
          set split [expr {$early ne "" ? min($early, $constant_output_split) : $constant_output_split}]
        } else {
          set split 0.0
        }
      } else {
        incr untimed
        set split [expr {$direction eq "in" ? ($late + $cycle) / 2.0 : $cycle}]
      }
      lappend bit_splits [list $bit $split]
    }

    # Bits whose splits lie within the group tolerance share one value at the
    # middle of their range, which keeps the table small.
    set members {}
    set values {}
    foreach entry [lsort -real -index 1 $bit_splits] {
      lassign $entry bit split
      if {[llength $members] && $split - $first > $group_tolerance} {
        set value [format %.1f [expr {($first + $last) / 2.0}]]
        lappend values $value
        foreach member $members {
          dict set preferred [list $unit $port $member] $value
        }
        set members {}
      }
      if {![llength $members]} {
        set first $split
      }
      lappend members $bit
      set last $split
    }
    set value [format %.1f [expr {($first + $last) / 2.0}]]
    lappend values $value
    foreach member $members {
      dict set preferred [list $unit $port $member] $value
    }
    dict set group_values [list $unit $port] $values
  }
}

# SOLVE
# The bits on boundary pairs are set in order from driver to receiver. A bit
# keeps its grouped split where its pairs allow it. A driver is pulled down
# where a receiver's window needs it earlier, and a receiver is pushed up to
# its drivers' arrival plus each pair's share, or plus the linked delay alone
# where its window leaves no room. A moved bit takes a group value of its port
# within half the tolerance where one fits. Engine ports and rst_n are fixed.
# A bit whose window cannot hold a split that keeps its pairs consistent is a
# miss of the linked timing and is listed.
set infinity 1e30
proc grid_up {value} {
  return [expr {ceil($value * 10.0 - 1e-6) / 10.0}]
}
proc grid_down {value} {
  return [expr {floor($value * 10.0 + 1e-6) / 10.0}]
}
proc fixed_value {key} {
  lassign $key unit port bit
  if {$unit eq "core"} {
    set direction [dict get $::engine_ports $port $bit]
    return [expr {$direction eq "in" ? $::engine_port_delay : $::cycle - $::engine_port_delay}]
  }
  if {$port eq "rst_n"} {
    return [dict get $::preferred $key]
  }
  return {}
}
proc own_window {key} {
  lassign $key unit port bit
  set late -$::infinity
  set early $::infinity
  if {[dict exists $::windows $unit $port $bit]} {
    lassign [dict get $::windows $unit $port $bit] low high
    if {$low ne ""} {
      set late $low
    }
    if {$high ne ""} {
      set early $high
    }
  }
  return [list $late $early]
}

set into [dict create]
set from [dict create]
set waiting [dict create]
foreach pair $pairs {
  lassign $pair driver receiver share delay
  dict lappend into $receiver [list $driver $share $delay]
  dict lappend from $driver [list $receiver $share $delay]
  dict incr waiting $receiver
  if {![dict exists $waiting $driver]} {
    dict set waiting $driver 0
  }
}
set order {}
set ready {}
dict for {key count} $waiting {
  if {!$count} {
    lappend ready $key
  }
}
while {[llength $ready]} {
  set ready [lassign $ready key]
  lappend order $key
  if {[dict exists $from $key]} {
    foreach edge [dict get $from $key] {
      set receiver [lindex $edge 0]
      dict incr waiting $receiver -1
      if {![dict get $waiting $receiver]} {
        lappend ready $receiver
      }
    }
  }
}
if {[llength $order] != [dict size $waiting]} {
  error "boundary pairs form a loop through [expr {[dict size $waiting] - [llength $order]}] bits"
}

# Bounds from the windows (soft) and from the fixed bits (hard), carried
# forward and backward along the pairs.
foreach key $order {
  set fixed [fixed_value $key]
  lassign [own_window $key] late early
  set low [expr {$fixed ne "" ? $fixed : $late}]
  set hard_low [expr {$fixed ne "" ? $fixed : -$infinity}]
  if {[dict exists $into $key]} {
    foreach edge [dict get $into $key] {
      lassign $edge driver share delay
      set low [expr {max($low, [dict get $soft_low $driver] + $share)}]
      set hard_low [expr {max($hard_low, [dict get $fixed_low $driver] + $delay)}]
    }
  }
  dict set soft_low $key [expr {$fixed ne "" ? $fixed : $low}]
  dict set fixed_low $key $hard_low
}
# A driver that nothing launches in the engine is a constant there, and is
# most often tied off in its own unit as well, while its receivers' logic
# from the pin is real. Such a driver is therefore pulled down to its
# receivers' splits rather than pushing them up. So is an output that comes
# back into its own unit (store_match_id to merge_id in the MSHR file),
# because the loads inside the unit do not count for the output's window.
set constant_pairs 0
set loop_pairs 0
foreach key [lreverse $order] {
  set fixed [fixed_value $key]
  lassign [own_window $key] late early
  set high [expr {$fixed ne "" ? $fixed : $early}]
  set hard_high [expr {$fixed ne "" ? $fixed : $infinity}]
  if {[dict exists $from $key]} {
    foreach edge [dict get $from $key] {
      lassign $edge receiver share delay
      set high [expr {min($high, [dict get $soft_high $receiver] - $share)}]
      set loop [expr {[lindex $receiver 0] eq [lindex $key 0]}]
      if {$fixed eq "" && ($late <= -$infinity || $loop)} {
        incr [expr {$loop ? "loop_pairs" : "constant_pairs"}]
        if {[dict exists $preferred $receiver] && [fixed_value $receiver] eq ""} {
          set high [expr {min($high, max([dict get $preferred $receiver] - $share, 0.0))}]
        }
      }
      set hard_high [expr {min($hard_high, [dict get $fixed_high $receiver] - $delay)}]
    }
  }
  dict set soft_high $key [expr {$fixed ne "" ? $fixed : $high}]
  dict set fixed_high $key $hard_high
}

proc snap {key value low high} {
  lassign $key unit port bit
  set best $value
  set distance [expr {$::group_tolerance / 2.0}]
  foreach candidate [dict get $::group_values [list $unit $port]] {
    if {$candidate >= $low - 1e-6 && $candidate <= $high + 1e-6 && abs($candidate - $value) <= $distance} {
      set best $candidate
      set distance [expr {abs($candidate - $value)}]
    }
  }
  return $best
}

set final [dict create]
set moved 0
set misses {}
set impossible {}
foreach key $order {
  set fixed [fixed_value $key]
  if {$fixed ne ""} {
    dict set final $key $fixed
    continue
  }
  set need -$infinity
  set need_hard [dict get $fixed_low $key]
  if {[dict exists $into $key]} {
    foreach edge [dict get $into $key] {
      lassign $edge driver share delay
      set need [expr {max($need, [dict get $final $driver] + $share)}]
      set need_hard [expr {max($need_hard, [dict get $final $driver] + $delay)}]
    }
  }
  set need_hard [grid_up $need_hard]
  set hard_high [grid_down [dict get $fixed_high $key]]
  if {$need_hard > $hard_high} {
    lappend impossible [list {*}$key $need_hard $hard_high]
  }
  set feasible [expr {[dict get $soft_low $key] <= [dict get $soft_high $key]}]
  set high $hard_high
  if {$feasible} {
    set high [expr {min($high, [grid_down [dict get $soft_high $key]])}]
  }
  set low [expr {max($need_hard, min([grid_up $need], $high))}]
  set value [dict get $preferred $key]
  if {$value > $high} {
    set value [snap $key $high $low $high]
  } elseif {$value < $low} {
    set value [snap $key $low $low $high]
  }
  set value [expr {max($value, $need_hard)}]
  if {$value != [dict get $preferred $key]} {
    incr moved
  }
  dict set final $key $value
  if {!$feasible} {
    lassign [own_window $key] late early
    lappend misses [list {*}$key $late $early $value]
    dict set missed $key 1
  }
}

# The split of every bit, grouped by value for the table.
set splits [dict create]
dict for {unit ports} $directions {
  dict for {port direction} $ports {
    set bits_of [dict create]
    foreach bit [expr {$port eq "rst_n" ? [list {}] : [dict keys [dict get $windows $unit $port]]}] {
      set key [list $unit $port $bit]
      set value [expr {[dict exists $final $key] ? [dict get $final $key] : [dict get $preferred $key]}]
      dict lappend bits_of [format %.1f $value] $bit
    }
    set groups {}
    dict for {value bits} $bits_of {
      lappend groups [list $value [expr {[dict size $bits_of] == 1 ? {} : [lsort -integer $bits]}]]
    }
    dict set splits $unit $port [list $direction $groups]
  }
}

# The reduced-size units that are placed take the budgets of their full-size
# rows, whose ports have the same names.
foreach {reduced full} $reduced_pairs {
  if {[dict exists $splits $full]} {
    dict set splits $reduced [dict get $splits $full]
  }
}

# TABLE
# A unit port with split T gets input delay T or output delay (cycle - T).
# A parent laid out as its own logic has a port for each pin of its black
# boxes (instance name, "_", pin), which takes the mirror of the child's.
foreach row $map_rows {
  lassign $row parent instance unit
  dict lappend children_of [expr {$parent eq "top" ? "core" : $parent}] [list $instance $unit]
}
foreach {reduced full} $reduced_pairs {
  if {[dict exists $children_of $full]} {
    set rows {}
    foreach child [dict get $children_of $full] {
      lassign $child instance unit
      foreach {small large} $reduced_pairs {
        if {$unit eq $large} {
          set unit $small
        }
      }
      lappend rows [list $instance $unit]
    }
    dict set children_of $reduced $rows
  }
}

foreach {reduced full} $reduced_pairs {
  foreach name {port_through pin_passing} {
    if {[dict exists [set $name] $full]} {
      dict set $name $reduced [dict get [set $name] $full]
    }
  }
}

proc delay_of {direction split} {
  return [format %.1f [expr {$direction eq "in" ? $split : $::cycle - $split}]]
}

proc port_bits {unit port} {
  foreach {reduced full} $::reduced_pairs {
    if {$unit eq $reduced} {
      set unit $full
    }
  }
  if {$port eq "rst_n"} {
    return [list {}]
  }
  return [dict keys [dict get $::windows $unit $port]]
}

# The bits of a group (none for every bit of the port) that are in a set, and
# the others.
proc divide_bits {all_bits bits chosen} {
  if {![llength $bits]} {
    set bits $all_bits
  }
  set inside {}
  set outside {}
  foreach bit $bits {
    if {[dict exists $chosen $bit]} {
      lappend inside $bit
    } else {
      lappend outside $bit
    }
  }
  return [list $inside $outside]
}

# A row for every bit of a port names no bits.
proc row_bits {all_bits bits} {
  if {[llength $bits] == [llength $all_bits]} {
    return {}
  }
  return [lsort -integer $bits]
}

proc add_rows {unit direction port delay all_bits bits marked_bits} {
  lassign [divide_bits $all_bits $bits $marked_bits] marked kept
  if {[llength $kept]} {
    dict lappend ::table $unit [list $direction $port $delay [row_bits $all_bits $kept]]
  }
  if {[llength $marked]} {
    dict lappend ::table $unit [list $direction $port $delay [row_bits $all_bits $marked] through]
  }
}

set table [dict create]
dict for {unit ports} $splits {
  dict for {port entry} $ports {
    lassign $entry direction groups
    set through {}
    if {[dict exists $port_through $unit $port]} {
      set through [dict get $port_through $unit $port]
    }
    foreach group $groups {
      lassign $group split bits
      add_rows $unit $direction $port [delay_of $direction $split] [port_bits $unit $port] $bits $through
    }
  }
}

# The engine's own ports keep a fifth of the cycle, and core names each.
dict for {port bits} $engine_ports {
  set through {}
  if {[dict exists $port_through core $port]} {
    set through [dict get $port_through core $port]
  }
  set direction [lindex [dict values $bits] 0]
  add_rows core $direction $port [format %.1f $engine_port_delay] [dict keys $bits] {} $through
}

# A box pin on a passing net gets no port, so its parent has no row for it.
dict for {parent children} $children_of {
  foreach child [lsort -unique $children] {
    lassign $child instance unit
    dict for {port entry} [dict get $splits $unit] {
      lassign $entry direction groups
      set passing {}
      if {[dict exists $pin_passing $parent $instance $port]} {
        set passing [dict get $pin_passing $parent $instance $port]
      }
      set mirror [expr {$direction eq "in" ? "out" : "in"}]
      set all_bits [port_bits $unit $port]
      foreach group $groups {
        lassign $group split bits
        set kept [lindex [divide_bits $all_bits $bits $passing] 1]
        if {[llength $kept]} {
          dict lappend table $parent [list $mirror ${instance}_$port [delay_of $mirror $split] [row_bits $all_bits $kept]]
        }
      }
    }
  }
}

set channel [open $::env(OOE_PORT_BUDGETS_OUT) w]
puts $channel "# Generated by syn/ooe_port_budgets.tcl (make synth-budgets) on commit $::env(OOE_COMMIT)."
puts $channel "# Unit, then direction, port, maximum delay in ps and the bits that it covers (none for every bit)."
puts $channel "# A row marked through names a port that the unit's own logic leaves out."
puts $channel "set port_budgets {"
foreach unit [lsort [dict keys $table]] {
  puts $channel "  $unit {"
  foreach row [lsort -index 1 [dict get $table $unit]] {
    puts $channel "    {$row}"
  }
  puts $channel "  }"
}
puts $channel "}"
close $channel

# SUM RULE
# The written table is read back, and at every boundary bit of the linked
# engine the driving side's output delay and the receiving side's input delay
# must add up to no more than the cycle. A missing row fails as well, and so
# does a parent's row for a pin on a passing net.
unset -nocomplain port_budgets
source $::env(OOE_PORT_BUDGETS_OUT)
set written_table $port_budgets
set written [dict create]
dict for {unit rows} $written_table {
  foreach row $rows {
    lassign $row direction port delay bits
    if {![llength $bits]} {
      set bits *
    }
    foreach bit $bits {
      dict set written $unit $port $bit [list $direction $delay]
    }
  }
}
proc written_budget {unit port bit} {
  foreach key [list $bit *] {
    if {[dict exists $::written $unit $port $key]} {
      return [dict get $::written $unit $port $key]
    }
  }
  return {}
}

set checked 0
set passing_bits 0
set broken {}
set worst_sum {}
set outside 0
set worst_outside 0.0
foreach row $map_rows {
  lassign $row parent instance unit
  set parent [expr {$parent eq "top" ? "core" : $parent}]
  dict for {port direction} [dict get $directions $unit] {
    set bits [expr {$port eq "rst_n" ? [list {}] : [dict keys [dict get $windows $unit $port]]}]
    foreach bit $bits {
      set child_row [written_budget $unit $port $bit]
      set parent_row [written_budget $parent ${instance}_$port $bit]
      if {[dict exists $pin_passing $parent $instance $port $bit]} {
        incr passing_bits
        if {$child_row eq "" || $parent_row ne ""} {
          lappend broken [list $unit $port$bit $parent ${instance}_$port$bit [expr {$child_row eq "" ? "missing" : "passing"}]]
          continue
        }
      } else {
        if {$child_row eq "" || $parent_row eq "" || [lindex $child_row 0] eq [lindex $parent_row 0]} {
          lappend broken [list $unit $port$bit $parent ${instance}_$port$bit missing]
          continue
        }
        set sum [expr {[lindex $child_row 1] + [lindex $parent_row 1]}]
        incr checked
        if {$worst_sum eq "" || $sum > $worst_sum} {
          set worst_sum $sum
        }
        if {$sum > $cycle + 0.05} {
          lappend broken [list $unit $port$bit $parent ${instance}_$port$bit $sum]
        }
      }

      # A split outside the bit's linked window leaves one side short.
      if {$port ne "rst_n" && [dict exists $linked_windows $unit $port $bit]} {
        lassign [dict get $linked_windows $unit $port $bit] late early
        set split [expr {$direction eq "in" ? [lindex $child_row 1] : $cycle - [lindex $child_row 1]}]
        set excess 0.0
        if {$late ne "" && $split < $late} {
          set excess [expr {$late - $split}]
        }
        if {$early ne "" && $split > $early} {
          set excess [expr {max($excess, $split - $early)}]
        }
        if {$excess > 0.05} {
          incr outside
          set worst_outside [expr {max($worst_outside, $excess)}]
        }
      }
    }
  }
}
# BOUNDARY PAIRS
# Every pair is checked on the written rows. The driver's arrival is the cycle
# less the output delay of a child's pin or the input delay of a parent's
# port, and the receiver's expected time is the input delay of a child's pin
# or the cycle less the output delay of a parent's port. On a passing net the
# receiver must expect the bit no earlier than it arrives, and across a
# feedthrough of the parent no earlier than its arrival plus the linked delay
# of the buffers. Values are written to 0.1 ps, so a pair fails by 0.1 ps or
# more. The share that the parent keeps for placement is reported.
proc budget_time {row} {
  lassign $row direction delay
  return [expr {$direction eq "out" ? $::cycle - $delay : $delay}]
}
proc pair_name {key} {
  lassign $key unit port bit
  return $unit/$port[expr {$bit eq "" ? "" : "\[$bit\]"}]
}
set pair_failures {}
set worst_pair_margin [dict create passing {} feedthrough {}]
set short_feedthroughs 0
set least_parent_share {}
foreach pair $pairs {
  lassign $pair driver receiver share delay kind
  set times {}
  foreach key [list $driver $receiver] {
    set row [written_budget {*}$key]
    if {$row eq ""} {
      lappend broken [list {*}$key - - missing]
      break
    }
    lappend times [budget_time $row]
  }
  if {[llength $times] != 2} {
    continue
  }
  lassign $times arrival expected
  set margin [expr {$expected - $arrival - $delay}]
  set worst [dict get $worst_pair_margin $kind]
  if {$worst eq "" || $margin < $worst} {
    dict set worst_pair_margin $kind $margin
  }
  if {$margin < -0.05} {
    lappend pair_failures [list $margin [pair_name $driver] [pair_name $receiver] $kind]
  }
  if {$kind eq "feedthrough"} {
    set parent_share [expr {$expected - $arrival - $delay}]
    if {$least_parent_share eq "" || $parent_share < $least_parent_share} {
      set least_parent_share $parent_share
    }
    if {$parent_share < $share - $delay - 0.05} {
      incr short_feedthroughs
    }
  }
}
foreach entry $unannotated {
  lappend broken [list {*}[lrange $entry 0 2] - "reserve not annotated: [lindex $entry 3]"]
}
foreach entry $impossible {
  lappend broken [list {*}[lrange $entry 0 2] - [format "no split between %.1f and %.1f" {*}[lrange $entry 3 4]]]
}

foreach {reduced full} $reduced_pairs {
  if {[lsort [dict get $written_table $reduced]] ne [lsort [dict get $written_table $full]]} {
    lappend broken [list $reduced * $full * differs]
  }
}

# REPORT
set channel [open $::env(OOE_BUDGET_REPORT) w]
puts $channel "boundary_pins $boundary_pins"
puts $channel "table_rows [llength [concat {*}[dict values $written_table]]]"
puts $channel "untimed_bits $untimed"
puts $channel "conflict_bits [llength $conflicts]"
puts $channel "boundary_bits_outside_window $outside"
puts $channel "worst_excess_outside_window_ps [format %.1f $worst_outside]"
puts $channel "boundaries_checked $checked"
puts $channel "worst_boundary_sum_ps [format %.1f $worst_sum]"
puts $channel "passing_bits $passing_bits"
puts $channel "passing_pairs_checked $passing_pairs"
puts $channel "feedthrough_pairs_checked $feedthrough_pairs"
foreach kind {passing feedthrough} {
  set margin [dict get $worst_pair_margin $kind]
  puts $channel "worst_${kind}_margin_ps [expr {$margin eq "" ? "-" : [format %.1f $margin]}]"
}
puts $channel "least_feedthrough_share_ps [expr {$least_parent_share eq "" ? "-" : [format %.1f $least_parent_share]}]"
puts $channel "feedthroughs_short_of_reserve $short_feedthroughs"
puts $channel "reserves_annotated [expr {[llength $annotations] - [llength $unannotated]}]"
puts $channel "pairs_from_constant_drivers $constant_pairs"
puts $channel "pairs_back_into_own_unit $loop_pairs"
puts $channel "pair_failures [llength $pair_failures]"
puts $channel "bits_moved_for_pairs $moved"
puts $channel "bits_without_consistent_split [llength $misses]"
puts $channel "window_misses [dict size $missed]"
puts $channel "sum_rule_failures [llength $broken]"
foreach row $broken {
  puts $channel "broken $row"
}
foreach row [lsort -real -index 0 $pair_failures] {
  lassign $row margin driver receiver kind
  puts $channel [format "late %8.1f %s to %s (%s)" [expr {-$margin}] $driver $receiver $kind]
}
foreach row [lsort -real -index 5 $misses] {
  lassign $row unit port bit late early value
  set shown {}
  foreach time [list $late $early] {
    lappend shown [expr {abs($time) >= $infinity ? "-" : [format %.1f $time]}]
  }
  puts $channel [format "miss %-18s %-40s arrival %8s required %8s split %8.1f" $unit $port[expr {$bit eq "" ? "" : "\[$bit\]"}] {*}$shown $value]
}
foreach row [lsort -real -index 3 $conflicts] {
  lassign $row unit port direction late early
  puts $channel [format "conflict %-18s %-40s %-3s arrival %8.1f required %8.1f" $unit $port $direction $late $early]
}
close $channel
file delete $empty_table
puts [exec grep -v {^\(broken\|late\|miss\|conflict\) } $::env(OOE_BUDGET_REPORT)]
if {[llength $broken] || [llength $pair_failures] || $checked == 0 || $passing_pairs == 0} {
  exit 1
}
