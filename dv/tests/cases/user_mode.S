#include "ooe_test.h"

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  li t0, 0x5
  csrw mcounteren, t0
  // TW set, so Spike also traps WFI in user mode
  li t0, 0x200000
  csrs mstatus, t0

  la t0, user_code
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret

user_code:
  la s0, buffer
  TEST_TRAP(1, CAUSE_ECALL_U, 0, ecall)
  ld t1, 32(t0)
  srli t1, t1, 11
  andi t1, t1, 3
  OOE_CHECK(t1, 0)
  TEST_TRAP(2, CAUSE_ILLEGAL, 0x30002673, csrr a2, mstatus)
  TEST_TRAP(3, CAUSE_ILLEGAL, 0x30200073, mret)
  TEST_TRAP(4, CAUSE_ILLEGAL, 0x10500073, wfi)
  TEST_TRAP(5, CAUSE_ILLEGAL, 0xc0102673, csrr a2, time)
  TEST_TRAP(6, CAUSE_ILLEGAL, 0xc0059073, csrw cycle, a1)
  TEST_TRAP(7, CAUSE_ILLEGAL, 0xb0302673, csrr a2, 0xb03)
  la a0, 1f
  TEST_TRAP_CAUSE(8, CAUSE_BREAKPOINT, 1: ebreak)
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a0)
  TEST_TRAP(9, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR, li a1, OOE_FAULT_ADDR; ld a2, 0(a1))
  TEST_TRAP(10, CAUSE_STORE_MISALIGNED, 2, sw a1, 2(zero))

  // counters enabled in mcounteren are readable
  rdcycle a2
  rdinstret a3

  // user loads, stores and atomics
  TEST_CASE(20, a2, 0x5a, li a1, 0x5a; sb a1, 0(s0); lbu a2, 0(s0))
  TEST_CASE(21, a2, 0x5a, li a1, 3; amoadd.d a2, a1, (s0))
  TEST_CASE(22, a2, 0, lr.d a3, (s0); sc.d a2, a3, (s0))

  // back to machine mode through ecall
  OOE_SET_HOOK(to_machine)
  ecall

machine_again:
  li TESTNUM, 30
  csrr a2, mstatus
  srli a2, a2, 11
  andi a2, a2, 3
  OOE_CHECK(a2, 0)
  OOE_CLEAR_HOOK
  ret

to_machine:
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  la t1, machine_again
  csrw mepc, t1
  j ooe_trap_return

  .data
  .align 6
buffer:
  .fill 8, 8, 0
