rtl/commit/ooe_rob.v
rtl/commit/ooe_retire.v
rtl/commit/ooe_csr.v
rtl/commit/ooe_trace.v
rtl/commit/ooe_commit.v
