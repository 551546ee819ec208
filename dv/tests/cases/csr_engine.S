#include "ooe_test.h"

// Engine-specific CSR behaviour that Spike does not share.
  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  TEST_CASE(1, a0, 0x20, csrr a0, CSR_MSPECCTL)
  TEST_CASE(2, a0, 0x53, li a1, 0x53; csrw CSR_MSPECCTL, a1; csrr a0, CSR_MSPECCTL)
  TEST_CASE(3, a0, 0x20, li a1, 0x20; csrw CSR_MSPECCTL, a1; csrr a0, CSR_MSPECCTL)
  TEST_CASE(4, a0, 0, csrr a0, CSR_MOOESTATUS)
  TEST_CASE(5, a0, 0, csrw CSR_MOOESTATUS, zero; csrr a0, CSR_MOOESTATUS)
  TEST_CASE(6, a0, 0x10888, li a1, -1; csrw mie, a1; csrr a0, mie)
  csrw mie, zero
  TEST_CASE(7, a0, 0x8000000000000010, li a1, 0x80000000000000f0; csrw mcause, a1; csrr a0, mcause)
  TEST_CASE(8, a0, 0x8000000000101101, csrwi misa, 0; csrr a0, misa)
  TEST_TRAP(9, CAUSE_ILLEGAL, 0xc0302673, csrr a2, 0xc03)

  // minstret: a write sets the value the next op reads
  TEST_CASE(20, a0, 100, li a1, 100; csrw minstret, a1; csrr a0, minstret)
  TEST_CASE(21, a0, 1, csrr a1, minstret; csrr a0, minstret; sub a0, a0, a1)
  TEST_CASE(22, a0, 0, csrwi mcountinhibit, 4; csrr a1, minstret; nop; csrr a0, minstret; sub a0, a0, a1)
  csrwi mcountinhibit, 0

  // an SC of another size than its LR fails, and a trap clears the
  // reservation
  la s0, word
  TEST_CASE(30, a2, 1, lr.d a3, (s0); sc.w a2, a3, (s0))
  TEST_CASE(31, a2, 1, lr.d a3, (s0); ecall; sc.d a2, a3, (s0))
  TEST_CASE(32, a2, 1, la t1, 1f; csrw mepc, t1; li t1, MSTATUS_MPP; csrs mstatus, t1; lr.d a3, (s0); mret; 1: sc.d a2, a3, (s0))

  // the flush after a CSR write or FENCE.I clears the reservation, a CSR
  // read does not
  TEST_CASE(33, a2, 1, lr.d a3, (s0); csrw mscratch, a3; sc.d a2, a3, (s0))
  TEST_CASE(34, a2, 1, lr.d a3, (s0); fence.i; sc.d a2, a3, (s0))
  TEST_CASE(35, a2, 0, lr.d a3, (s0); csrr a4, mscratch; sc.d a2, a3, (s0))
  OOE_CLEAR_HOOK
  ret

  .data
  .align 6
word:
  .dword 0
