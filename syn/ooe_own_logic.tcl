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

# A box below a submodule of the top (a register-file slice in ooe_regfile)
# is brought up to the top first. The clean-up merges each port of a
# flattened submodule into its net, so that the gated clock has one name.
if {[llength [selected {*}[string map [list "$top/" "*/"] $cells]]] > [llength [selected {*}$cells]]} {
  yosys proc
  flatten
  opt_clean
}
select -set boxes {*}$cells

# GATED CLOCK
# A box clock made inside the parent (the engine clock gate's output) must
# still reach the children, so that net leaves as one output port under its
# own name (gclk).
set clock_nets [selected @boxes {%x:+[clk]} @boxes %d $top/i:* %d]
foreach net $clock_nets {
  expose $net
}

expose -evert -sep _ @boxes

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
