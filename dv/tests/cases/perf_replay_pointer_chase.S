#include "ooe_perf.h"

// Replayed share of issues on the pointer chase kernel, with the governor at its reset
// settings.
#define ooe_main perf_kernel
#include "kernel_pointer_chase.S"
#undef ooe_main

PERF_MAIN(PERF_REPLAY)
