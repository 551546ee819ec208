#include "ooe_test.h"

// WFI between an LR and its SC. WFI flushes the engine when it retires, and a
// commit-time flush clears the reservation, so the SC must fail, return 1 and
// leave memory alone, whether the wake takes the interrupt or not.
#define OLD_VALUE 0x1234
#define NEW_VALUE 0x5678

  .text
  .globl ooe_main
ooe_main:
  la s0, ooe_mailbox
  la s1, ooe_irq_count
  la s2, word

  // no WFI: the SC succeeds
  li TESTNUM, 1
  li t0, OLD_VALUE
  sd t0, 0(s2)
  li t2, NEW_VALUE
  lr.d t0, (s2)
  sc.d t1, t2, (s2)
  OOE_CHECK(t1, 0)
  ld t1, 0(s2)
  OOE_CHECK(t1, NEW_VALUE)

  // MIE clear: WFI wakes on MSIP and the SC runs without a trap
  li TESTNUM, 2
  li t0, OLD_VALUE
  sd t0, 0(s2)
  li t0, MIP_MSIP
  csrw mie, t0
  li t0, OOE_MBOX_MSIP | OOE_MBOX_DELAY(200)
  sd t0, 0(s0)
  li t2, NEW_VALUE
  lr.d t0, (s2)
  wfi
  sc.d t1, t2, (s2)
  OOE_CHECK(t1, 1)
  li TESTNUM, 3
  ld t1, 0(s2)
  OOE_CHECK(t1, OLD_VALUE)
  ld t1, 0(s1)
  OOE_CHECK(t1, 0)
  sd zero, 0(s0)
1:
  csrr t1, mip
  andi t1, t1, MIP_MSIP
  bnez t1, 1b

  // MIE set: WFI wakes on MEIP and the interrupt is taken at the SC
  li TESTNUM, 4
  li t0, MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li t0, OOE_MBOX_MEIP | OOE_MBOX_DELAY(300)
  sd t0, 0(s0)
  li t2, NEW_VALUE
  lr.w t0, (s2)
  wfi
  sc.w t1, t2, (s2)
  csrci mstatus, MSTATUS_MIE
  OOE_CHECK(t1, 1)
  li TESTNUM, 5
  ld t1, 0(s2)
  OOE_CHECK(t1, OLD_VALUE)
  ld t1, 0(s1)
  OOE_CHECK(t1, 1)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)
  ret

  .data
  .align 6
word:
  .dword 0
