rtl/predict/ooe_lap_train.v
rtl/predict/ooe_lap_checkpoints.v
rtl/predict/ooe_lap.v
