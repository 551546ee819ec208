rtl/front/ooe_decode_buffer.v
rtl/front/ooe_free_list.v
rtl/front/ooe_rename_checkpoint.v
rtl/front/ooe_rename.v
rtl/front/ooe_dispatch.v
rtl/front/ooe_predict_stage.v
rtl/front/ooe_front.v
