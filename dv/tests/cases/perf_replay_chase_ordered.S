#include "ooe_perf.h"

// Replayed share of issues on the walk of the address-ordered list, with the
// governor at its reset settings. The walk runs twice with a hash loop between
// the calls, and the counters bracket the second call alone.
#define PROBES 500
#define PROBE_SLOT_BITS 17
#define PROBE_HASH_MULT 0x9e3779b97f4a7c15

#define CHASE_TWICE(walk) \
  call walk; \
  call chase_evict; \
  PERF_REPLAY(walk)
#define CHASE_MEASURE CHASE_TWICE
#include "kernel_chase_ordered.S"

// Probes of a 2 MiB table of 16-byte slots, which evict the nodes of the first
// call, so every node of the measured call misses.
  .text
chase_evict:
  la t0, probe_table
  li t1, PROBE_HASH_MULT
  li t2, 1
  li t3, PROBES + 1
1:
  mul t4, t2, t1
  srli t4, t4, 64 - PROBE_SLOT_BITS
  slli t4, t4, 4
  add t4, t4, t0
  ld t5, 0(t4)
  ld t6, 8(t4)
  beq t5, t2, 2f
  addi t6, t6, 1
2:
  sd t2, 0(t4)
  sd t6, 8(t4)
  addi t2, t2, 1
  bne t2, t3, 1b
  ret

  .bss
  .align 6
perf_start:
  .fill 6, 8, 0
  .align 12
probe_table:
  .fill (1 << PROBE_SLOT_BITS) * 2, 8, 0
