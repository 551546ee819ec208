-f rtl/predict/predict.f
rtl/predict/ooe_lap_checker.sv
