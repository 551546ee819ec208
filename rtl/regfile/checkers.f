rtl/regfile/ooe_bypass_checker.sv
rtl/regfile/ooe_regfile_checker.sv
