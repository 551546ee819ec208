rtl/core/ooe_core_checker.sv
