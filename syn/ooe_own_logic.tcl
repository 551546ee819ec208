yosys -import
set rtlil $::env(OOE_RTLIL)
set top $::env(OOE_TOP)
read_rtlil $rtlil

proc selected {args} {
  return [tee -q -s result.string select -list {*}$args]
}

# BLACK-BOX INSTANCES
# The slang front end keeps a box under its module name. The engine top is
# read by Yosys's own front end, whose boxes carry their parameter values
# ($paramod\ooe_viq\DEPTH=24...).
set patterns {}
foreach box $::env(OOE_BOXES) {
  lappend patterns $box "\$paramod?$box" "\$paramod?$box?*"
}
set cells {}
foreach pattern $patterns {
  lappend cells $top/t:$pattern
}

# The own logic is flattened first, as synthesis would, so that a box below a
# submodule (a register-file slice in ooe_regfile) comes up to the top and
# every net of the parent is seen whole. The clean-up merges each port of a
# flattened submodule into its net, so that the gated clock has one name.
yosys proc
flatten
opt_clean
select -set boxes {*}$cells

# GATED CLOCK
# A box clock made inside the parent (the engine clock gate's output) must
# still reach the children, so that net leaves as one output port under its
# own name (gclk).
set clock_nets [selected @boxes {%x:+[clk]} @boxes %d $top/i:* %d]
foreach net $clock_nets {
  expose $net
}

# PASS-THROUGH NETS
# A net that joins only black-box pins and ports of the parent carries no logic
# of the parent. It is a wire of the assembly one level up, so neither its box
# pins nor the parent's ports on it become ports of the own logic. Its timing
# is budgeted at the children's pins.
#
# The nets are taken from a copy mapped to generic gates, with undriven bits
# tied low, so that logic which synthesis removes (an unused field, a bit
# masked by a constant) does not keep a port that the budget table, made from
# the synthesized engine, has no row for.
set json [file rootname $rtlil]_own_logic.json
set box_list [file rootname $rtlil]_own_logic_boxes.txt
design -save own_logic
techmap
opt -fast
setundef -zero
opt_clean -purge
write_json -noscopeinfo $json
design -load own_logic
select -set boxes {*}$cells
set channel [open $box_list w]
foreach cell [selected @boxes] {
  puts $channel [string range $cell [string length $top/] end]
}
close $channel
set drops [exec python3 [file dirname [file normalize [info script]]]/ooe_pass_through.py \
  --json $json --top $top --boxes $box_list 2>@ stderr]
file delete $json $box_list

expose -evert -sep _ @boxes

proc pattern {name} {
  return [string map {\\ \\\\ [ \\[ ] \\] * \\* ? \\?} $name]
}
set whole {}
set split {}
foreach line [split $drops "\n"] {
  lassign [split $line "\t"] name bits
  if {$bits eq "all"} {
    lappend whole $top/w:[pattern $name]
  } else {
    lappend split $name $bits
  }
}

# A port that keeps some of its bits is cut into one port a bit (name[bit]).
foreach {name bits} $split {
  splitnets -ports -format {[]} $top/w:[pattern $name]
  foreach bit $bits {
    lappend whole $top/w:[pattern $name\[$bit\]]
  }
}
if {[llength $whole]} {
  delete -port {*}$whole
}

# Every black box takes the engine clock straight from the clock port or the
# gated clock. That connection is dropped rather than made an output per box,
# to keep a data port off the clock tree.
delete -port $top/w:*_clk
opt_clean

# Stubs of the removed modules
foreach pattern $patterns {
  delete =$pattern
}
write_rtlil $rtlil
