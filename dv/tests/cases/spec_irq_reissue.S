#include "ooe_test.h"

// Software interrupts are raised while a pointer chase over cold lines keeps
// reissues pending, so the interrupt is taken with invalidated rows in the
// queues. The chase result and the interrupt count are checked.
#define NODES 1024

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, nodes
  li t0, 0
  li t1, NODES
  li t5, 389
1:
  mul t2, t0, t5
  addi t2, t2, 17
  andi t2, t2, NODES - 1
  slli t2, t2, 6
  add t2, t2, s0
  slli t3, t0, 6
  add t3, t3, s0
  sd t2, 0(t3)
  addi t4, t0, 5
  sd t4, 8(t3)
  addi t0, t0, 1
  bne t0, t1, 1b

  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  la s2, ooe_mailbox
  li s3, 6

2:
  li t0, OOE_MBOX_MSIP | OOE_MBOX_DELAY(40)
  slli a2, s3, 18
  add t0, t0, a2
  sd t0, 0(s2)
  mv t2, s0
  li t0, 400
  li a0, 0
3:
  ld t3, 8(t2)
  ld t2, 0(t2)
  add a1, t3, t3
  add a0, a0, a1
  addi t0, t0, -1
  bnez t0, 3b
  li TESTNUM, 2
  OOE_CHECK(a0, 410384)
  addi s3, s3, -1
  bnez s3, 2b

  li TESTNUM, 3
  ld t0, ooe_irq_count
  beqz t0, ooe_fail
  csrci mstatus, MSTATUS_MIE
  ret

  .bss
  .align 12
nodes:
  .fill NODES * 8, 8, 0
