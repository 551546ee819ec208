#include "ooe_test.h"

// mcycle stands still while WFI has the engine clock stopped. The timer wakes
// the engine, with MIE clear so that no interrupt is taken, and the testbench
// compares every mcycle read with its own count of cycles awake.
#define SLEEP_TICKS 400

  .text
  .globl ooe_main
ooe_main:
  la s0, ooe_mailbox
  li t0, MIP_MTIP
  csrw mie, t0

  li TESTNUM, 1
  rdtime s1
  csrr s2, mcycle
  addi t0, s1, SLEEP_TICKS
  sd t0, 8(s0)
  wfi
  csrr s3, mcycle
  rdtime s4

  // the clock was stopped for most of the sleep, so mcycle moved by fewer
  // cycles than mtime ticks
  li TESTNUM, 2
  sub t0, s4, s1
  li t1, SLEEP_TICKS
  bltu t0, t1, 1f
  sub t1, s3, s2
  bltu t1, t0, 2f
1:
  j ooe_fail
2:
  li t0, -1
  sd t0, 8(s0)
  csrw mie, zero
  ret
