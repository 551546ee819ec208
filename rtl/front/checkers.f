rtl/front/ooe_front_checker.sv
