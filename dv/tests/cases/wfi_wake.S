#include "ooe_test.h"

// WFI wakes on a pending interrupt whether or not mstatus.MIE is set.
  .text
  .globl ooe_main
ooe_main:
  la s0, ooe_mailbox
  la s1, ooe_irq_count

  // MIE clear: wake and go on without a trap
  li TESTNUM, 1
  li t0, MIP_MSIP
  csrw mie, t0
  li t0, OOE_MBOX_MSIP | OOE_MBOX_DELAY(200)
  sd t0, 0(s0)
  wfi
  csrr t1, mip
  andi t1, t1, MIP_MSIP
  OOE_CHECK(t1, MIP_MSIP)
  ld t1, 0(s1)
  OOE_CHECK(t1, 0)
  sd zero, 0(s0)
1:
  csrr t1, mip
  andi t1, t1, MIP_MSIP
  bnez t1, 1b

  // MIE set: wake and take the interrupt
  li TESTNUM, 2
  li t0, MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li t0, OOE_MBOX_MEIP | OOE_MBOX_DELAY(300)
  sd t0, 0(s0)
  wfi
  li t2, 100000
2:
  ld t1, 0(s1)
  bnez t1, 3f
  addi t2, t2, -1
  bnez t2, 2b
  j ooe_fail
3:
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)

  // WFI with an interrupt already pending does not sleep
  li TESTNUM, 3
  csrci mstatus, MSTATUS_MIE
  li t0, OOE_MBOX_MEIP
  sd t0, 0(s0)
4:
  csrr t1, mip
  beqz t1, 4b
  wfi
  sd zero, 0(s0)
  ret
