rtl/common/ooe_ram_1p.v
rtl/dcache/ooe_dcache_plru.v
rtl/dcache/ooe_dcache_tags.v
rtl/dcache/ooe_dcache_data.v
rtl/dcache/ooe_dcache_mshr.v
rtl/dcache/ooe_dcache_writeback.v
rtl/dcache/ooe_dcache_ctrl.v
rtl/dcache/ooe_dcache.v
