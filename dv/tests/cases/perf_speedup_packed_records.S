#include "ooe_perf.h"

// Ops per cycle of the packed records kernel with speculation off and on.
#define ooe_main perf_kernel
#include "kernel_packed_records.S"
#undef ooe_main

PERF_MAIN(PERF_SPEEDUP)
