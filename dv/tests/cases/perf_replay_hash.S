#include "ooe_perf.h"

// Replayed share of issues on the hash kernel, with the governor at its reset
// settings.
#define ooe_main perf_kernel
#include "kernel_hash.S"
#undef ooe_main

PERF_MAIN(PERF_REPLAY)
