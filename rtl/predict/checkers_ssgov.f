-f rtl/predict/store_set.f
-f rtl/predict/governor.f
rtl/predict/ooe_store_set_checker.sv
rtl/predict/ooe_governor_checker.sv
