rtl/front/ooe_front_checker.sv
rtl/front/ooe_predict_stage_checker.sv
