rtl/common/ooe_ram_1r1w.v
rtl/common/ooe_clock_gate.v
rtl/common/ooe_sleep_ctrl.v
