rtl/viq/ooe_tag_pool_checker.sv
rtl/viq/ooe_viq_checker.sv
