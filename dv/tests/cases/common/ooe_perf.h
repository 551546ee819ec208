#ifndef OOE_PERF_H
#define OOE_PERF_H

#include "ooe_test.h"

// PERFORMANCE COUNTERS
#define CSR_MHPM_ISSUES        0xb03
#define CSR_MHPM_REISSUES      0xb04
#define CSR_MHPM_MISSPECULATED 0xb05
#define CSR_MHPM_HIT_SPEC      0xb06

// MSPECCTL VALUES, row reserve kept at its reset value of 2
#define PERF_SPEC_ON           0x20
#define PERF_SPEC_OFF          0x23

// LIMITS of the specification, as integer ratios
#define PERF_REPLAY_LIMIT      6     // replayed issues, percent of issues
#define PERF_SPEEDUP_LIMIT     106   // ops per cycle on, percent of off

// RECORD KINDS, word 0 of ooe_perf
#define PERF_KIND_REPLAY       1
#define PERF_KIND_SPEEDUP      2
#define PERF_CASE              100

// Snapshot of the counters that a measurement uses, to perf_start
#define PERF_SNAPSHOT \
  la t0, perf_start; \
  csrr t1, mcycle; \
  sd t1, 0(t0); \
  csrr t1, minstret; \
  sd t1, 8(t0); \
  csrr t1, CSR_MHPM_ISSUES; \
  sd t1, 16(t0); \
  csrr t1, CSR_MHPM_REISSUES; \
  sd t1, 24(t0); \
  csrr t1, CSR_MHPM_MISSPECULATED; \
  sd t1, 32(t0); \
  csrr t1, CSR_MHPM_HIT_SPEC; \
  sd t1, 40(t0)

// Stores the change of one counter since the snapshot to word n of ooe_perf
#define PERF_DELTA(csr, offset, word) \
  csrr t1, csr; \
  ld t2, offset(t0); \
  sub t1, t1, t2; \
  sd t1, (8 * (word))(t3)

// Replay record: issues, replayed issues, misspeculated tags, hit-speculated
// loads, cycles and ops of one call of the kernel. Fails when the replayed
// share is above the limit.
#define PERF_REPLAY(kernel) \
  PERF_SNAPSHOT; \
  call kernel; \
  la t0, perf_start; \
  la t3, ooe_perf; \
  PERF_DELTA(CSR_MHPM_ISSUES, 16, 1); \
  PERF_DELTA(CSR_MHPM_REISSUES, 24, 2); \
  PERF_DELTA(CSR_MHPM_MISSPECULATED, 32, 3); \
  PERF_DELTA(CSR_MHPM_HIT_SPEC, 40, 4); \
  PERF_DELTA(mcycle, 0, 5); \
  PERF_DELTA(minstret, 8, 6); \
  li t1, PERF_KIND_REPLAY; \
  sd t1, 0(t3); \
  li TESTNUM, PERF_CASE; \
  ld a0, 8(t3); \
  ld a1, 16(t3); \
  li t1, PERF_REPLAY_LIMIT; \
  mul a0, a0, t1; \
  li t1, 100; \
  mul a1, a1, t1; \
  bleu a1, a0, 91f; \
  j ooe_fail; \
91:

// Speedup record: cycles and ops with speculation off, then on, then the
// hit-speculated loads and replayed issues of the run with it on. Each
// setting runs the kernel once to warm the cache and the predictors, and
// once measured. Fails when ops per cycle do not rise by the limit.
#define PERF_SPEEDUP(kernel) \
  li t1, PERF_SPEC_OFF; \
  csrw CSR_MSPECCTL, t1; \
  call kernel; \
  PERF_SNAPSHOT; \
  call kernel; \
  la t0, perf_start; \
  la t3, ooe_perf; \
  PERF_DELTA(mcycle, 0, 1); \
  PERF_DELTA(minstret, 8, 2); \
  li t1, PERF_SPEC_ON; \
  csrw CSR_MSPECCTL, t1; \
  call kernel; \
  PERF_SNAPSHOT; \
  call kernel; \
  la t0, perf_start; \
  la t3, ooe_perf; \
  PERF_DELTA(mcycle, 0, 3); \
  PERF_DELTA(minstret, 8, 4); \
  PERF_DELTA(CSR_MHPM_HIT_SPEC, 40, 5); \
  PERF_DELTA(CSR_MHPM_REISSUES, 24, 6); \
  li t1, PERF_KIND_SPEEDUP; \
  sd t1, 0(t3); \
  li TESTNUM, PERF_CASE; \
  ld a0, 8(t3); \
  ld a1, 16(t3); \
  ld a2, 24(t3); \
  ld a3, 32(t3); \
  mul a4, a3, a0; \
  li t1, 100; \
  mul a4, a4, t1; \
  mul a5, a1, a2; \
  li t1, PERF_SPEEDUP_LIMIT; \
  mul a5, a5, t1; \
  bgeu a4, a5, 92f; \
  j ooe_fail; \
92:

// Driver: ooe_main runs one measurement of the kernel named perf_kernel
#define PERF_MAIN(measurement) \
  .text; \
  .globl ooe_main; \
ooe_main: \
  addi sp, sp, -16; \
  sd ra, 8(sp); \
  measurement(perf_kernel); \
  ld ra, 8(sp); \
  addi sp, sp, 16; \
  ret; \
  .bss; \
  .align 6; \
perf_start: \
  .fill 6, 8, 0

#endif
