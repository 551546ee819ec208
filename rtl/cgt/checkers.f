-f rtl/cgt/cgt.f
rtl/cgt/ooe_cgt_checker.sv
