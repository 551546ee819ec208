#include "ooe_test.h"

// Software, timer and external interrupts through the mailbox, their
// priority, and vectored mode.
#define WAIT_FOR_IRQ(count) \
  li t2, 100000; \
  la t0, ooe_irq_count; \
1: \
  ld t1, 0(t0); \
  li t3, count; \
  beq t1, t3, 2f; \
  addi t2, t2, -1; \
  bnez t2, 1b; \
  j ooe_fail; \
2:

  .text
  .globl ooe_main
ooe_main:
  la s0, ooe_mailbox
  la s1, ooe_irq_count
  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE

  // software interrupt
  li TESTNUM, 1
  li t0, OOE_MBOX_MSIP
  sd t0, 0(s0)
  WAIT_FOR_IRQ(1)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x8000000000000003)

  // external interrupt after a delay
  li TESTNUM, 2
  li t0, OOE_MBOX_MEIP | OOE_MBOX_DELAY(50)
  sd t0, 0(s0)
  WAIT_FOR_IRQ(2)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)

  // timer interrupt from mtimecmp
  li TESTNUM, 3
  rdtime t0
  addi t0, t0, 40
  sd t0, 8(s0)
  WAIT_FOR_IRQ(3)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x8000000000000007)

  // all three pending while disabled: MEI is taken first
  li TESTNUM, 4
  csrci mstatus, MSTATUS_MIE
  li t0, OOE_MBOX_MSIP | OOE_MBOX_MTIP | OOE_MBOX_MEIP
  sd t0, 0(s0)
  li t2, MIP_MSIP | MIP_MTIP | MIP_MEIP
3:
  csrr t1, mip
  and t1, t1, t2
  bne t1, t2, 3b
  csrsi mstatus, MSTATUS_MIE
  WAIT_FOR_IRQ(4)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)

  // MSI ahead of MTI
  li TESTNUM, 5
  csrci mstatus, MSTATUS_MIE
  li t0, OOE_MBOX_MSIP | OOE_MBOX_MTIP
  sd t0, 0(s0)
  li t2, MIP_MSIP | MIP_MTIP
4:
  csrr t1, mip
  and t1, t1, t2
  bne t1, t2, 4b
  csrsi mstatus, MSTATUS_MIE
  WAIT_FOR_IRQ(5)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x8000000000000003)

  // a pending interrupt that mie masks is not taken
  li TESTNUM, 6
  li t0, MIP_MTIP
  csrw mie, t0
  li t0, OOE_MBOX_MSIP
  sd t0, 0(s0)
  li t2, 200
5:
  addi t2, t2, -1
  bnez t2, 5b
  ld t1, 0(s1)
  OOE_CHECK(t1, 5)
  csrr t1, mip
  andi t1, t1, MIP_MSIP
  OOE_CHECK(t1, MIP_MSIP)
  sd zero, 0(s0)

  // vectored mode: every vector jumps to the common entry
  li TESTNUM, 7
  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  la t0, vectors
  ori t0, t0, 1
  csrw mtvec, t0
  li t0, OOE_MBOX_MEIP
  sd t0, 0(s0)
  WAIT_FOR_IRQ(6)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)
  la t0, ooe_trap_entry
  csrw mtvec, t0
  csrci mstatus, MSTATUS_MIE
  ret

  .align 8
vectors:
  .rept 17
  j ooe_trap_entry
  .endr
