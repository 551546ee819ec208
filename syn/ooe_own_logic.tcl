yosys -import
set rtlil $::env(OOE_RTLIL)
set top $::env(OOE_TOP)
read_rtlil $rtlil

# BLACK-BOX INSTANCES
set boxes {}
foreach box $::env(OOE_BOXES) {
  lappend boxes $top/t:$box
}
expose -evert -sep _ {*}$boxes

# Every black box takes the engine clock straight from the clock port. That
# connection is dropped rather than made an output, to keep a data port off
# the clock tree.
delete -port $top/w:*_clk
opt_clean

# Stubs of the removed modules
foreach box $::env(OOE_BOXES) {
  delete =$box
}
write_rtlil $rtlil
