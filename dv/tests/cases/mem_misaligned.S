#include "ooe_test.h"

#define TEST_MISALIGNED(n, cause, offset, code...) \
  addi a0, s0, offset; \
  TEST_TRAP_CAUSE(n, cause, code); \
  ld t1, 16(t0); \
  OOE_CHECK_REG(t1, a0)

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  la s0, buffer
  li a1, 0x5555
  TEST_MISALIGNED(1, CAUSE_LOAD_MISALIGNED, 1, lh a2, 1(s0))
  TEST_MISALIGNED(2, CAUSE_LOAD_MISALIGNED, 3, lhu a2, 3(s0))
  TEST_MISALIGNED(3, CAUSE_LOAD_MISALIGNED, 2, lw a2, 2(s0))
  TEST_MISALIGNED(4, CAUSE_LOAD_MISALIGNED, 1, lwu a2, 1(s0))
  TEST_MISALIGNED(5, CAUSE_LOAD_MISALIGNED, 4, ld a2, 4(s0))
  TEST_MISALIGNED(6, CAUSE_LOAD_MISALIGNED, 7, ld a2, 7(s0))
  TEST_MISALIGNED(7, CAUSE_STORE_MISALIGNED, 1, sh a1, 1(s0))
  TEST_MISALIGNED(8, CAUSE_STORE_MISALIGNED, 2, sw a1, 2(s0))
  TEST_MISALIGNED(9, CAUSE_STORE_MISALIGNED, 4, sd a1, 4(s0))
  TEST_MISALIGNED(10, CAUSE_LOAD_MISALIGNED, 4, addi a3, s0, 4; lr.d a2, (a3))
  TEST_MISALIGNED(11, CAUSE_LOAD_MISALIGNED, 2, addi a3, s0, 2; lr.w a2, (a3))
  TEST_MISALIGNED(12, CAUSE_STORE_MISALIGNED, 4, addi a3, s0, 4; sc.d a2, a1, (a3))
  TEST_MISALIGNED(13, CAUSE_STORE_MISALIGNED, 1, addi a3, s0, 1; amoadd.w a2, a1, (a3))
  TEST_MISALIGNED(14, CAUSE_STORE_MISALIGNED, 6, addi a3, s0, 6; amoswap.d a2, a1, (a3))

  // the trapping op writes nothing
  TEST_CASE(20, a2, 77, li a2, 77; lh a2, 1(s0))
  TEST_CASE(21, a2, 0, ld a2, 0(s0))

  // misaligned load after a store to the same bytes
  TEST_CASE(22, a2, 0x1234, li a2, 0x1234; sd a1, 8(s0); lw a2, 10(s0))

  // a predicted-aligned load that turns misaligned: the same load walks
  // aligned addresses, then one misaligned
  li TESTNUM, 23
  la t0, ooe_trap_record
  sd zero, 0(t0)
  li t3, 0
  li t4, 8
1:
  add a3, s0, t3
  ld a2, 0(a3)
  addi t3, t3, 8
  bne t3, t4, 2f
  addi t3, t3, 3
2:
  li t5, 35
  blt t3, t5, 1b
  la t0, ooe_trap_record
  ld t1, 0(t0)
  OOE_CHECK(t1, 3)
  OOE_CLEAR_HOOK
  ret

  .data
  .align 6
buffer:
  .fill 16, 8, 0
