+incdir+rtl/include
dv/coverage/ooe_cover_rows.sv
dv/coverage/ooe_cover_core.sv
dv/coverage/ooe_cover_viq.sv
dv/coverage/ooe_cover_bypass.sv
dv/coverage/ooe_cover_issue_queue.sv
dv/coverage/ooe_cover_load_pipe.sv
dv/coverage/ooe_cover_lap.sv
dv/coverage/ooe_cover_branch_unit.sv
dv/coverage/ooe_cover_order_check.sv
dv/coverage/ooe_cover_dcache.sv
dv/coverage/ooe_cover_int_cluster.sv
