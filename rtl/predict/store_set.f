rtl/common/ooe_ram_1r1w.v
rtl/predict/ooe_store_set.v
