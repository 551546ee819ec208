#include "ooe_perf.h"

// Ops per cycle of the pool list kernel with speculation off and on.
#define ooe_main perf_kernel
#include "kernel_pool_list.S"
#undef ooe_main

PERF_MAIN(PERF_SPEEDUP)
