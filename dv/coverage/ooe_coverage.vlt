`verilator_config

// Testbench code is not measured, so it is built without counters.
coverage_off -file "dv/*"
