yosys -import

# Clock gates stay black boxes, so the netlist keeps each gate's enable as a
# port that the flop-hold count can see.
read_slang -f rtl/ooe_core.f --top ooe_core --blackboxed-module ooe_clock_gate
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
