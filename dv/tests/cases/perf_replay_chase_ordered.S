#include "ooe_perf.h"

// Replayed share of issues on the walk of the address-ordered list, with the
// governor at its reset settings. The counters bracket the walk alone.
#define CHASE_MEASURE PERF_REPLAY
#include "kernel_chase_ordered.S"

  .bss
  .align 6
perf_start:
  .fill 6, 8, 0
