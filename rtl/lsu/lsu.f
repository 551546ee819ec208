rtl/lsu/ooe_load_queue.v
rtl/lsu/ooe_store_queue.v
rtl/lsu/ooe_load_pipe.v
rtl/lsu/ooe_store_pipe.v
rtl/lsu/ooe_lsu_atomic.v
rtl/lsu/ooe_lsu.v
