yosys -import

# CELL MODELS
# Verilator cannot run the platform's Verilog models, which are built on
# UDPs, so the cells are written out from their Liberty functions instead.
# Cells without a function (the clock gates) are left out and modelled by the
# gate-level testbench.
foreach library $::env(OOE_GATE_LIBS) {
  read_liberty -ignore_miss_func $library
}
write_verilog -noattr $::env(OOE_GATE_CELLS)
