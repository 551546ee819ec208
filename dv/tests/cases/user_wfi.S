#include "ooe_test.h"

// WFI in user mode is illegal with mstatus.TW clear too.
  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  li t0, 0x200000
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret

user_code:
  TEST_TRAP(1, CAUSE_ILLEGAL, 0x10500073, wfi)
  OOE_SET_HOOK(to_machine)
  ecall

machine_again:
  OOE_CLEAR_HOOK
  ret

to_machine:
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  la t1, machine_again
  csrw mepc, t1
  j ooe_trap_return
