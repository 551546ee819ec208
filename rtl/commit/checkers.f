rtl/commit/ooe_commit_checker.sv
rtl/commit/ooe_sleep_ctrl_checker.sv
rtl/commit/ooe_csr_checker.sv
