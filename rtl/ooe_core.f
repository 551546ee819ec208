+incdir+rtl/include
-f rtl/common/common.f
-f rtl/predict/predict.f
-f rtl/predict/governor.f
rtl/predict/ooe_store_set_ram.v
rtl/predict/ooe_store_set.v
-f rtl/front/front.f
-f rtl/commit/commit.f
-f rtl/issue/issue.f
-f rtl/regfile/regfile.f
-f rtl/exec/exec.f
-f rtl/lsu/lsu.f
-f rtl/dcache/dcache.f
-f rtl/viq/viq.f
-f rtl/cgt/cgt.f
rtl/core/ooe_core.v
