#include "ooe_test.h"

// Strided sums with interrupts enabled and both kinds of speculation on. Each
// pass posts an interrupt with its own delay, so it lands at a different
// point of the loop, and the test list adds random ones. Loads on the stride
// are predicted or hit-speculated, and an add on each load may be waiting for
// a reissue when an interrupt is taken.
#define ELEMENTS 2048
#define PASSES 6

// expected sums of 3i + 1, every element and every eighth
#define SUM_UNIT 6290432
#define SUM_LINE 783616

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, array
  li t0, 0
  li t1, ELEMENTS
  mv t2, s0
1:
  slli t3, t0, 1
  add t3, t3, t0
  addi t3, t3, 1
  sd t3, 0(t2)
  addi t2, t2, 8
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  la s2, ooe_mailbox
  li s3, PASSES
  li t4, ELEMENTS * 8
  add t4, t4, s0

  // pass number in s3, the interrupt delay grows with it
2:
  li t0, OOE_MBOX_MEIP | OOE_MBOX_DELAY(40)
  slli a5, s3, 21
  add t0, t0, a5
  sd t0, 0(s2)

  // unit stride, four accumulators
  li TESTNUM, 2
  mv t2, s0
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
3:
  ld t3, 0(t2)
  ld t5, 8(t2)
  ld t6, 16(t2)
  ld a4, 24(t2)
  add a0, a0, t3
  add a1, a1, t5
  add a2, a2, t6
  add a3, a3, a4
  addi t2, t2, 32
  bne t2, t4, 3b
  add a0, a0, a1
  add a2, a2, a3
  add a0, a0, a2
  OOE_CHECK(a0, SUM_UNIT)

  // one element per line
  li TESTNUM, 3
  mv t2, s0
  li a0, 0
4:
  ld t3, 0(t2)
  add a0, a0, t3
  addi t2, t2, 64
  bne t2, t4, 4b
  OOE_CHECK(a0, SUM_LINE)
  addi s3, s3, -1
  bnez s3, 2b

  // every pass took its interrupt
  li TESTNUM, 4
  csrci mstatus, MSTATUS_MIE
  ld t0, ooe_irq_count
  li t1, PASSES
  bltu t0, t1, ooe_fail
  ret

  .bss
  .align 12
array:
  .fill ELEMENTS, 8, 0
