#include "ooe_test.h"

// An interrupt taken while an exception handler runs with MIE set again.
  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(nesting_hook)
  li t0, MIP_MSIP
  csrw mie, t0
  li TESTNUM, 1
  ecall
  ld t0, ooe_irq_count
  OOE_CHECK(t0, 1)
  li TESTNUM, 2
  la t0, nested_seen
  ld t0, 0(t0)
  OOE_CHECK(t0, 1)
  OOE_CLEAR_HOOK
  ret

nesting_hook:
  // save the exception state, then let an interrupt in
  la t1, saved
  csrr t2, mepc
  sd t2, 0(t1)
  csrr t2, mstatus
  sd t2, 8(t1)
  la t1, ooe_mailbox
  li t2, OOE_MBOX_MSIP
  sd t2, 0(t1)
  csrsi mstatus, MSTATUS_MIE
  la t1, ooe_irq_count
  li t2, 100000
1:
  ld a7, 0(t1)
  bnez a7, 2f
  addi t2, t2, -1
  bnez t2, 1b
  j ooe_fail
2:
  csrci mstatus, MSTATUS_MIE
  la t1, nested_seen
  li t2, 1
  sd t2, 0(t1)
  li a7, 0
  la t1, saved
  ld t2, 0(t1)
  addi t2, t2, 4
  csrw mepc, t2
  ld t2, 8(t1)
  csrw mstatus, t2
  // ooe_trap_return restores t0 to t2 from the save area, which the nested
  // interrupt reused, so restore them here
  csrr t0, mscratch
  li t1, 0
  li t2, 0
  mret

  .data
  .align 6
saved:
  .dword 0, 0
nested_seen:
  .dword 0
