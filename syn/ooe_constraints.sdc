# CLOCK
set clock_period 3125
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# PORT BUDGETS
# A boundary between two units gets one split time T from the linked engine
# timing (syn/ooe_port_budgets.tcl). The receiving side's input delay is T and
# the driving side's output delay is the cycle less T, so the two add up to the
# cycle. The table names each unit's ports, and the ports of a parent's own
# logic for the pins of its black boxes. Every other port (the engine's own,
# and a unit outside the table) keeps a fifth of the cycle on each side.
set input_max  [expr {0.2 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]

# Hold budget of a boundary. The driving unit holds each output for 25 ps past
# the edge (a fast-corner DFFHQNx1 gives 32.2 ps from clock to output at its
# smallest slew and load), and the receiving unit counts on no more.
set input_min  25
set output_min -25

set data_inputs [all_inputs -no_clocks]

# The engine's own logic sends the gated clock (gclk) from its clock gate to
# every unit. That port is part of the clock tree, not data, so it takes no
# port budget. The clock reaches it and the gated flops through the gate.
set data_outputs {}
foreach port [all_outputs] {
  if {[get_name $port] ne "gclk"} {
    lappend data_outputs $port
  }
}

# Every unit hangs on the engine's one balanced clock tree, so a neighbouring
# unit's flops see the edge when this unit's own flops do. Port delays are
# therefore taken from the clock pin of one of the unit's flops. Before clock
# tree synthesis that pin is ideal and the budgets are those of the clock
# port. Without the reference, every flop fed straight from a port fails hold
# by the tree's insertion delay after CTS. A unit without flops keeps the port.
set reference_pins [all_registers -edge_triggered -clock_pins]
set reference {}
if {[llength $reference_pins]} {
  set reference [list -reference_pin [lindex $reference_pins 0]]
}

set_input_delay  -max $input_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $input_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference $data_outputs
set_output_delay -min $output_min -clock clk {*}$reference $data_outputs

# The flow copies this file into its results folder, so the table is found
# through OOE_ROOT, and every run that reads the file must name its unit. A row
# names the bits that it covers, or none for the whole port.
if {[info exists ::env(OOE_PORT_BUDGETS)]} {
  set budget_table $::env(OOE_PORT_BUDGETS)
} else {
  set budget_table $::env(OOE_ROOT)/syn/ooe_port_budget_table.tcl
}
source $budget_table

# Port names made from a generate-block instance keep its brackets escaped,
# and a port that the own-logic step cut into bits has them in its name.
proc budget_ports {name} {
  set ports [get_ports -quiet $name]
  if {![llength $ports] && [regexp {^(.*?)(\[[0-9]+\])?$} $name -> base bit]} {
    set ports [get_ports -quiet [string map {[ \\[ ] \\]} $base]$bit]
    if {![llength $ports]} {
      set ports [get_ports -quiet [string map {[ \\[ ] \\]} $name]]
    }
  }
  return $ports
}

# A parent's row for a pin of a black box (instance, "_", pin) is timed
# through the child wherever the netlist holds that instance, which is the
# parent's own timing run. OpenSTA keeps the instance and its pins, and
# OpenROAD links the child flat under the instance name.
proc box_pin {name bits} {
  set bit [expr {[llength $bits] ? "\[[lindex $bits 0]\]" : ""}]
  set start 0
  while {[set split [string first _ $name $start]] > 0} {
    set instance [string range $name 0 [expr {$split - 1}]]
    set pin [string range $name [expr {$split + 1}] end]
    foreach candidate [list $instance [string map {[ \\[ ] \\]} $instance]] {
      if {[llength [get_cells -quiet $candidate]] && ([llength [get_pins -quiet $candidate/$pin$bit]] \
          || [llength [get_pins -quiet $candidate/$pin]])} {
        return 1
      }
      if {![dict exists $::box_cells $candidate]} {
        dict set ::box_cells $candidate [llength [get_cells -quiet $candidate/*]]
      }
      if {[dict get $::box_cells $candidate]} {
        return 1
      }
    }
    set start [expr {$split + 1}]
  }
  return 0
}
set box_cells [dict create]

# A reduced-size unit takes the rows of its full-size unit, so a row can name
# only bits past the end of a narrower port.
proc port_exists {name} {
  return [expr {[llength [budget_ports $name]] || [llength [get_ports -quiet [string map {[ \\[ ] \\]} $name]\\\[*\\\]]]}]
}

# Every row must name ports of the unit, except a row for a box pin in a
# netlist that holds the box and a row marked through, whose port the
# parent's own logic leaves out. Every data port must have a row. A unit that
# the table does not name (a reduced-size run, or the whole engine) keeps a
# fifth of the cycle on every port.
set unit $::env(OOE_UNIT)
if {[dict exists $port_budgets $unit]} {
  set covered [dict create]
  set unmatched {}
  foreach row [dict get $port_budgets $unit] {
    lassign $row direction port delay bits mark
    if {[llength $bits]} {
      set ports {}
      foreach bit $bits {
        lappend ports {*}[budget_ports $port\[$bit\]]
      }
    } else {
      set ports [budget_ports $port]
    }
    if {![llength $ports]} {
      if {$mark ne "through" && ![box_pin $port $bits] && ![port_exists $port]} {
        lappend unmatched $port
      }
      continue
    }
    foreach object $ports {
      dict set covered [get_full_name $object] 1
    }
    if {$direction eq "in"} {
      set_input_delay -max $delay -clock clk {*}$reference $ports
    } else {
      set_output_delay -max $delay -clock clk {*}$reference $ports
    }
  }
  if {[llength $unmatched]} {
    set unmatched [lsort -unique $unmatched]
    error "port budget rows of $unit name no port: [llength $unmatched] ports ([lrange $unmatched 0 9])"
  }
  set uncovered {}
  foreach object [concat $data_inputs $data_outputs] {
    if {![dict exists $covered [get_full_name $object]]} {
      lappend uncovered [get_full_name $object]
    }
  }
  if {[llength $uncovered]} {
    error "no port budget row for [llength $uncovered] data port bits of $unit ([lrange $uncovered 0 9])"
  }
} else {
  puts "ooe_constraints: no port budget rows for $unit, every data port keeps [format %.0f $input_max] ps"
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# EXCEPTIONS
# Before placement the synchronous reset is one unbuffered net to every flop,
# so its delay means nothing and only the data pins are timed. The layout
# flow leaves OOE_PRE_PLACEMENT unset and times the reset once it is buffered.
# After placement rst_n is a budgeted input like any other. It reaches the
# engine port at 625 ps, as every engine input does, and each level of own
# logic buffers it down to its units within 375 ps, so a unit's rst_n arrives
# at 1,000 ps under the engine, 1,375 ps under a parent and 1,750 ps two
# parents down (lap_train and lap_checkpoints). The table carries these
# arrivals and their mirrors on the parents' ports.
set reset_port [get_ports -quiet rst_n]
if {[info exists ::env(OOE_PRE_PLACEMENT)] && $::env(OOE_PRE_PLACEMENT) && [llength $reset_port]} {
  set_false_path -from $reset_port
}
