rtl/dcache/ooe_dcache_checker.sv
