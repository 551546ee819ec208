#include "ooe_test.h"

// An interrupt that is pending and enabled when an op that raises an
// exception reaches the head of the reorder buffer is taken first, at that
// op's pc. Each case enables the interrupt with a CSR write, whose flush
// leaves the faulting op as the first op to reach the head.
#define RAISE_AND_WAIT_MSIP \
  li t0, OOE_MBOX_MSIP; \
  sd t0, 0(s0); \
  li t2, MIP_MSIP; \
1: \
  csrr t1, mip; \
  and t1, t1, t2; \
  beqz t1, 1b

// the exception came second, after the handler counted the interrupt
#define CHECK_ORDER(count, cause) \
  ld t1, 0(s1); \
  OOE_CHECK(t1, count); \
  ld t1, 0(s2); \
  OOE_CHECK(t1, count); \
  ld t1, 8(s2); \
  OOE_CHECK(t1, cause); \
  ld t1, 8(s1); \
  OOE_CHECK(t1, 0x8000000000000003)

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -16
  sd ra, 0(sp)
  OOE_SET_HOOK(order_hook)
  la s0, ooe_mailbox
  la s1, ooe_irq_count
  la s2, order_record

  // ECALL behind the write of mstatus.MIE
  li TESTNUM, 1
  li t0, MIP_MSIP
  csrw mie, t0
  RAISE_AND_WAIT_MSIP
  csrsi mstatus, MSTATUS_MIE
  ecall
  csrci mstatus, MSTATUS_MIE
  CHECK_ORDER(1, CAUSE_ECALL_M)

  // misaligned load behind the write of mie
  li TESTNUM, 2
  csrw mie, zero
  csrsi mstatus, MSTATUS_MIE
  RAISE_AND_WAIT_MSIP
  li t0, MIP_MSIP
  la a1, data
  csrw mie, t0
  ld a0, 3(a1)
  csrci mstatus, MSTATUS_MIE
  CHECK_ORDER(2, CAUSE_LOAD_MISALIGNED)

  // illegal instruction behind the write of mstatus.MIE
  li TESTNUM, 3
  RAISE_AND_WAIT_MSIP
  csrsi mstatus, MSTATUS_MIE
  .word 0
  csrci mstatus, MSTATUS_MIE
  CHECK_ORDER(3, CAUSE_ILLEGAL)

  // load access fault behind the write of mstatus.MIE
  li TESTNUM, 4
  RAISE_AND_WAIT_MSIP
  li a1, OOE_FAULT_ADDR
  csrsi mstatus, MSTATUS_MIE
  ld a0, 0(a1)
  csrci mstatus, MSTATUS_MIE
  CHECK_ORDER(4, CAUSE_LOAD_ACCESS)

  // EBREAK behind the write of mstatus.MIE
  li TESTNUM, 5
  RAISE_AND_WAIT_MSIP
  csrsi mstatus, MSTATUS_MIE
  ebreak
  csrci mstatus, MSTATUS_MIE
  CHECK_ORDER(5, CAUSE_BREAKPOINT)

  csrw mie, zero
  OOE_CLEAR_HOOK
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

// Records the interrupt count and the cause, and resumes after the op.
order_hook:
  la t1, ooe_irq_count
  ld t2, 0(t1)
  la t1, order_record
  sd t2, 0(t1)
  csrr t2, mcause
  sd t2, 8(t1)
  csrr t2, mepc
  addi t2, t2, 4
  csrw mepc, t2
  j ooe_trap_return

  .data
  .align 6
order_record:
  .dword 0, 0
data:
  .dword 0x0123456789abcdef, 0
