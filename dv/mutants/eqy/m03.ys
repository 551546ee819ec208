read_verilog -sv -Irtl/include -lib rtl/common/ooe_ram_1r1w.v
read_verilog -sv -Irtl/include rtl/commit/ooe_rob.v
chparam -set ROB_DEPTH 64 ooe_rob
hierarchy -top ooe_rob
script dv/mutants/eqy/aiger.ys
write_aiger -zinit build/eqy/m03/gold.aig

design -reset
read_verilog -sv -Irtl/include -lib rtl/common/ooe_ram_1r1w.v
read_verilog -sv -Irtl/include build/eqy/m03/ooe_rob.v
chparam -set ROB_DEPTH 64 ooe_rob
hierarchy -top ooe_rob
script dv/mutants/eqy/aiger.ys
write_aiger -zinit build/eqy/m03/gate.aig
