rtl/predict/ooe_lap_checker.sv
rtl/predict/ooe_store_set_checker.sv
rtl/predict/ooe_governor_checker.sv
