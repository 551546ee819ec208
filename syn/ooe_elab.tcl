yosys -import

# The clock gate's latch is the one intended latch, so it is read as a black box here.
read_slang -f rtl/ooe_core.f --top ooe_core --blackboxed-module ooe_clock_gate
hierarchy -top ooe_core
yosys proc

# Module-level loop indices are assigned in several processes but read by none
# once the loops are unrolled, so unused drivers are removed before the check.
yosys opt_clean

# UNDRIVEN, MULTIPLY DRIVEN AND LOOPS
yosys check -assert

# LATCHES AND INITIAL VALUES
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -assert-none a:init
