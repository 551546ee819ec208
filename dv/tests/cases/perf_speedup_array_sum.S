#include "ooe_perf.h"

// Ops per cycle of the array sum kernel with speculation off and on.
#define ooe_main perf_kernel
#include "kernel_array_sum.S"
#undef ooe_main

PERF_MAIN(PERF_SPEEDUP)
