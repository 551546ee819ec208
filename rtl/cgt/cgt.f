rtl/cgt/ooe_cgt.v
