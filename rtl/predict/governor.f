rtl/predict/ooe_governor.v
