rtl/regfile/ooe_bypass_checker.sv
