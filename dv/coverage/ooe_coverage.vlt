`verilator_config

// Testbench code is not measured, so it is built without counters.
coverage_off -file "dv/*"

// Checkers are simulation only. The register-file slices repeat one word block
// 2,544 times, and their counters took about 40% of a coverage run.
coverage_off -file "rtl/*/*_checker.sv"
coverage_off -file "rtl/regfile/ooe_regfile_slice.v"
