yosys -import

# The RTL is read by Yosys's own front end, not slang. Slang keeps the MSHR
# store masks as a memory whose byte-lane writes are written out as
# part-selects with a negative start, which Verilator 5.052 simulates as if
# the start were 0. read_verilog splits that memory into registers.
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
