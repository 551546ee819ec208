rtl/viq/ooe_tag_pool.v
rtl/viq/ooe_viq.v
