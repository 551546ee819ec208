rtl/regfile/ooe_regfile_slice.v
rtl/regfile/ooe_regfile.v
rtl/regfile/ooe_bypass.v
