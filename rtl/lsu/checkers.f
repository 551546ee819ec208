rtl/lsu/ooe_lsu_checker.sv
rtl/lsu/ooe_store_pipe_vector_checker.sv
rtl/lsu/ooe_store_queue_vector_checker.sv
