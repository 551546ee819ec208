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
set component_box_pins [dict create]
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
  dict set ::component_box_pins $id $box_pins
  return $id
}

# The window of each bit of a unit port: its latest arrival and earliest
# required time over every instance, and the tightest split of one instance.
set windows [dict create]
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
    if {![llength $net]} {
      dict set pin_passing $parent $child $port $bit 1
    } else {
      set id [net_component $net]
      if {[dict get $component_passes $id]} {
        dict set pin_passing $parent $child $port $bit 1
      }
    }
    if {$port eq "rst_n"} {
      continue
    }
    set arrival {}
    set required {}
    if {[llength $net]} {
      set arrival [worst_arrival [sta::net_driver_pins $net]]
      set slack {}
      foreach {load load_slack} [net_loads $net] {
        set inside [string equal -length $prefix_length $prefix $load]
        if {$load_slack ne "" && $inside == ($direction eq "in") && ($slack eq "" || $load_slack < $slack)} {
          set slack $load_slack
        }
      }
      if {$arrival ne "" && $slack ne ""} {
        set required [expr {$arrival + $slack}]
      }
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
}

# PARENT PORTS
# A port of a parent (or of the engine, for core) on a passing net is left out
# of the parent's own logic as well. Its row is still written, because the
# parent's own timing run has the port, and is marked through.
set engine_ports [dict create]
set port_through [dict create]
set component_ports [dict create]
proc parent_port {unit port bit direction net} {
  set id [net_component $net]
  dict lappend ::component_ports $id [list $unit $port $bit $direction]
  if {[dict get $::component_passes $id]} {
    dict set ::port_through $unit $port $bit 1
  }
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

# SPLITS
# After the reserve, the slack of a bit's window is shared between the two
# sides in proportion to their delays, the arrival and the cycle less the
# required time. Along a path
# through a unit the split then grows by at least the path's delay, so a unit
# with paths between its ports keeps its share as well. Where the instances of
# a unit have no common window, the bit takes the tightest split for its own
# side (latest for an input, earliest for an output).
set splits [dict create]
set conflicts {}
set untimed 0
dict for {unit ports} $directions {
  set depth 0
  foreach path [dict get $paths_of $unit] {
    set depth [expr {max($depth, [dict get $depth_at $path])}]
  }
  dict for {port direction} $ports {
    if {$port eq "rst_n"} {
      dict set splits $unit $port [list $direction [list [list [format %.1f [reset_arrival $depth]] {}]]]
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

    # Bits whose splits lie within the group tolerance share one row at the
    # middle of their range, and a port of one group names no bits.
    if {[llength $bit_splits] == 1 && [lindex $bit_splits 0 0] eq ""} {
      set split [lindex $bit_splits 0 1]
      dict set splits $unit $port [list $direction [list [list [format %.1f $split] {}]]]
      continue
    }
    set groups {}
    set members {}
    foreach entry [lsort -real -index 1 $bit_splits] {
      lassign $entry bit split
      if {[llength $members] && $split - $first > $group_tolerance} {
        lappend groups [list [format %.1f [expr {($first + $last) / 2.0}]] [lsort -integer $members]]
        set members {}
      }
      if {![llength $members]} {
        set first $split
      }
      lappend members $bit
      set last $split
    }
    lappend groups [list [format %.1f [expr {($first + $last) / 2.0}]] [lsort -integer $members]]
    if {[llength $groups] == 1} {
      set groups [list [list [lindex $groups 0 0] {}]]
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
      if {$port ne "rst_n"} {
        lassign [dict get $windows $unit $port $bit] late early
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
# PASS-THROUGH BOUNDARIES
# A passing net has no port in between, so its driving side must be budgeted
# to arrive no later than each receiving side expects. The arrival is the
# cycle less the output delay of a child's pin or the input delay of the
# parent's port, and the expected time is the input delay of a child's pin or
# the cycle less the output delay of the parent's port. A net with an untimed
# bit on it is not counted, and a late net is reported like a split outside
# its window, because both come from the same windows.
set passing_nets 0
set passing_untimed 0
set passing_late {}
set worst_passing_gap {}
proc budget_time {row} {
  lassign $row direction delay
  return [expr {$direction eq "out" ? $::cycle - $delay : $delay}]
}
proc timed {unit port bit} {
  if {$unit eq "core" || $port eq "rst_n"} {
    return 1
  }
  foreach {reduced full} $::reduced_pairs {
    if {$unit eq $reduced} {
      set unit $full
    }
  }
  lassign [dict get $::windows $unit $port $bit] late early
  return [expr {$late ne "" && $early ne ""}]
}
dict for {id passes} $component_passes {
  if {!$passes} {
    continue
  }
  set sides {}
  foreach entry [dict get $component_box_pins $id] {
    lassign $entry path name direction
    regexp {^(.*?)(?:\[([0-9]+)\])?$} $name -> port bit
    lappend sides child [dict get $unit_at $path] $port $bit [expr {$direction eq "output"}]
  }
  if {[dict exists $component_ports $id]} {
    foreach entry [dict get $component_ports $id] {
      lassign $entry unit port bit direction
      lappend sides parent $unit $port $bit [expr {$direction eq "in"}]
    }
  }
  set arrival {}
  set expected {}
  set untimed_side 0
  set names {}
  foreach {side unit port bit drives} $sides {
    set row [written_budget $unit $port $bit]
    if {$row eq ""} {
      lappend broken [list $unit $port$bit - - missing]
      continue
    }
    if {![timed $unit $port $bit]} {
      set untimed_side 1
    }
    set time [budget_time $row]
    if {$drives} {
      set arrival [expr {$arrival eq "" ? $time : max($arrival, $time)}]
      set names [linsert $names 0 $unit/$port$bit]
    } else {
      set expected [expr {$expected eq "" ? $time : min($expected, $time)}]
      lappend names $unit/$port$bit
    }
  }
  if {$arrival eq "" || $expected eq ""} {
    continue
  }
  if {$untimed_side} {
    incr passing_untimed
    continue
  }
  incr passing_nets
  set gap [expr {$arrival - $expected}]
  if {$worst_passing_gap eq "" || $gap > $worst_passing_gap} {
    set worst_passing_gap $gap
  }
  if {$gap > $group_tolerance} {
    lappend passing_late [list $gap [lrange $names 0 1]]
  }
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
puts $channel "passing_nets_checked $passing_nets"
puts $channel "passing_nets_untimed $passing_untimed"
puts $channel "passing_nets_late [llength $passing_late]"
puts $channel "worst_passing_gap_ps [expr {$worst_passing_gap eq "" ? "-" : [format %.1f $worst_passing_gap]}]"
puts $channel "sum_rule_failures [llength $broken]"
foreach row $broken {
  puts $channel "broken $row"
}
foreach row [lrange [lsort -real -decreasing -index 0 $passing_late] 0 49] {
  lassign $row gap names
  puts $channel [format "late %8.1f %s" $gap [join $names " to "]]
}
foreach row [lsort -real -index 3 $conflicts] {
  lassign $row unit port direction late early
  puts $channel [format "conflict %-18s %-40s %-3s arrival %8.1f required %8.1f" $unit $port $direction $late $early]
}
close $channel
file delete $empty_table
puts [exec cat $::env(OOE_BUDGET_REPORT) | head -8]
if {[llength $broken] || $checked == 0} {
  exit 1
}
