rtl/lsu/ooe_lsu_checker.sv
