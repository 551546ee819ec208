yosys -import

# Clock gates and RAM wrappers stay black boxes, as the ASAP7 cells and macros
# behind them do, and the testbenches compile their own models beside the netlist.
read_slang -f rtl/ooe_core.f --top ooe_core --blackboxed-module ooe_clock_gate \
  --blackboxed-module ooe_ram_1p --blackboxed-module ooe_ram_1r1w
hierarchy -top ooe_core
yosys proc
flatten
opt_clean

# Register arrays are mapped to flops before synth, because its write-priority
# pass runs for hours on the many write ports of the flattened engine.
memory_collect
memory_map
opt_clean

# GENERIC GATES
synth -flatten -top ooe_core -noabc
opt_clean -purge
tee -o $::env(OOE_GATE_STAT) stat

write_verilog -noattr $::env(OOE_GATE_NETLIST)
