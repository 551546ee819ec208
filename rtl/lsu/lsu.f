rtl/lsu/ooe_load_queue.v
rtl/lsu/ooe_lq_order_check.v
rtl/lsu/ooe_lq_oldest_pick.v
rtl/lsu/ooe_store_queue.v
rtl/lsu/ooe_sq_forward.v
rtl/lsu/ooe_sq_drain_merge.v
rtl/lsu/ooe_sq_window.v
rtl/lsu/ooe_load_pipe.v
rtl/lsu/ooe_load_align.v
rtl/lsu/ooe_load_slot_reserve.v
rtl/lsu/ooe_store_pipe.v
rtl/lsu/ooe_lsu_atomic.v
rtl/lsu/ooe_lsu_load.v
rtl/lsu/ooe_lsu.v
