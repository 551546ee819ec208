read_verilog -sv -Ibuild/eqy/m10/include -lib rtl/common/ooe_ram_1p.v rtl/dcache/ooe_dcache_data.v rtl/dcache/ooe_dcache_mshr.v rtl/dcache/ooe_dcache_writeback.v
read_verilog -sv -Ibuild/eqy/m10/include rtl/dcache/ooe_dcache_plru.v rtl/dcache/ooe_dcache_tags.v rtl/dcache/ooe_dcache_ctrl.v rtl/dcache/ooe_dcache.v
hierarchy -top ooe_dcache
script dv/mutants/eqy/aiger.ys
write_aiger -zinit build/eqy/m10/gold.aig

design -reset
read_verilog -sv -Ibuild/eqy/m10/include -lib rtl/common/ooe_ram_1p.v rtl/dcache/ooe_dcache_data.v rtl/dcache/ooe_dcache_mshr.v rtl/dcache/ooe_dcache_writeback.v
read_verilog -sv -Ibuild/eqy/m10/include rtl/dcache/ooe_dcache_plru.v build/eqy/m10/ooe_dcache_tags.v rtl/dcache/ooe_dcache_ctrl.v rtl/dcache/ooe_dcache.v
hierarchy -top ooe_dcache
script dv/mutants/eqy/aiger.ys
write_aiger -zinit build/eqy/m10/gate.aig
