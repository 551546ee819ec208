rtl/cgt/ooe_cgt_checker.sv
