#include "ooe_test.h"

// Interrupts land in the middle of a copy loop with many loads and stores
// in flight, behind a full-width divide. The sum of the copy is checked at
// the end.
#define WORDS 2048

  .text
  .globl ooe_main
ooe_main:
  la s0, source
  la s1, target
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 3
  add t2, t2, s0
  sd t0, 0(t2)
  addi t0, t0, 1
  bne t0, t1, 1b

  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  la s2, ooe_mailbox
  li s3, 8

2:
  // raise an interrupt that lands during the copy
  li t0, OOE_MBOX_MSIP | OOE_MBOX_DELAY(30)
  slli a2, s3, 20
  add t0, t0, a2
  sd t0, 0(s2)

  // An all-ones dividend takes every divider iteration, so in most passes the
  // interrupt is taken with the divide or the remainder still in flight.
  li a4, -1
  divu a5, a4, s3
  remu a6, a4, s3

  li t0, 0
  li a0, 0
3:
  slli t2, t0, 3
  add t3, t2, s0
  add t4, t2, s1
  ld t5, 0(t3)
  ld t6, 8(t3)
  sd t5, 0(t4)
  sd t6, 8(t4)
  add a0, a0, t5
  add a0, a0, t6
  addi t0, t0, 2
  bne t0, t1, 3b
  li TESTNUM, 1
  OOE_CHECK(a0, 2096128)
  li TESTNUM, 4
  mul t2, a5, s3
  add t2, t2, a6
  OOE_CHECK_REG(t2, a4)
  addi s3, s3, -1
  bnez s3, 2b

  // every copy arrived
  li TESTNUM, 2
  li t0, 0
  li a0, 0
4:
  slli t2, t0, 3
  add t2, t2, s1
  ld t5, 0(t2)
  add a0, a0, t5
  addi t0, t0, 1
  bne t0, t1, 4b
  OOE_CHECK(a0, 2096128)

  // quotient and remainder of the sum
  li TESTNUM, 5
  divu a1, a0, t1
  OOE_CHECK(a1, 1023)
  remu a1, a0, t1
  OOE_CHECK(a1, 1024)
  neg a2, a0
  li a3, 2047
  div a1, a2, a3
  OOE_CHECK(a1, -1024)
  li TESTNUM, 3
  ld t0, ooe_irq_count
  beqz t0, ooe_fail
  csrci mstatus, MSTATUS_MIE
  ret

  .bss
  .align 12
source:
  .fill WORDS, 8, 0
target:
  .fill WORDS, 8, 0
