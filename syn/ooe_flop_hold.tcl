yosys -import

# The RTL is read by Yosys's own front end, not slang. The netlist that the
# slang front end gives fails top-level programs that pass on the RTL (loads
# return wrong data), while one read by read_verilog passes them.
# Clock gates stay black boxes, so the netlist keeps each gate's enable as a
# port that the flop-hold count can see.
set gate_model rtl/common/ooe_clock_gate.v
set rtl_files [lsearch -all -inline -not -exact [exec sh syn/ooe_flist.sh . rtl/ooe_core.f] ./$gate_model]
yosys read_verilog -lib $gate_model
yosys read_verilog -sv -Irtl/include {*}$rtl_files
hierarchy -top ooe_core
yosys proc
yosys flatten
yosys opt_clean

# WORD-LEVEL NETLIST WITH ENABLE FLOPS
# Read registers are kept out of the memories, so each stays a flop with its own enable.
yosys opt
yosys wreduce
yosys memory -nomap -nordff
yosys opt_dff
yosys opt_clean
yosys stat

yosys write_rtlil $::env(OOE_FLOP_HOLD_RTLIL)
