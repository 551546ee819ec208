rtl/exec/ooe_int_cluster_checker.sv
