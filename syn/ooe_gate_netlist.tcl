yosys -import

# Clock gates and RAM wrappers stay black boxes, as the ASAP7 cells and macros
# behind them do, and the testbenches compile their own models beside the netlist.
read_slang -f rtl/ooe_core.f --top ooe_core --blackboxed-module ooe_clock_gate \
  --blackboxed-module ooe_ram_1p --blackboxed-module ooe_ram_1r1w
hierarchy -top ooe_core

# GENERIC GATES
# Each uniquified module is mapped on its own and the engine is flattened
# afterwards, which takes far less time and memory than mapping it flat.
synth -top ooe_core -noabc
flatten
opt_clean -purge
tee -o $::env(OOE_GATE_STAT) stat

write_verilog -noattr $::env(OOE_GATE_NETLIST)
