rtl/common/ooe_clock_gate.v
rtl/predict/ooe_store_set_ram.v
rtl/predict/ooe_store_set.v
