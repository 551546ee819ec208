#include "ooe_perf.h"

// Ops per cycle of the row table kernel with speculation off and on.
#define ooe_main perf_kernel
#include "kernel_row_table.S"
#undef ooe_main

PERF_MAIN(PERF_SPEEDUP)
