rtl/exec/ooe_clz64.v
rtl/exec/ooe_popcount64.v
rtl/exec/ooe_alu.v
rtl/exec/ooe_branch_unit.v
rtl/exec/ooe_multiplier.v
rtl/exec/ooe_divider.v
rtl/exec/ooe_int_cluster.v
