# A parent is laid out without its black boxes. Each black-box instance is
# removed and its connections become ports of the parent, which the port
# budgets of the constraint file then time like any other unit port.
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

# The engine clock reached each black box straight from the clock port, so the
# copy that would leave as an output is dropped to keep a data port off the
# clock tree.
delete -port $top/w:*_clk
opt_clean

# Stubs of the removed modules
foreach box $::env(OOE_BOXES) {
  delete =$box
}
write_rtlil $rtlil
