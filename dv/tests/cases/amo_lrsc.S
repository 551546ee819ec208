#include "ooe_test.h"

#define TEST_AMO(n, inst, old, src, new, width) \
  li t1, old; \
  sd t1, 0(s0); \
  TEST_CASE(n, a2, old, li a1, src; inst a2, a1, (s0)); \
  ld t1, 0(s0); \
  OOE_CHECK(t1, new)

  .text
  .globl ooe_main
ooe_main:
  la s0, word

  TEST_AMO(1, amoadd.d, 5, 7, 12, d)
  TEST_AMO(2, amoswap.d, 5, -1, -1, d)
  TEST_AMO(3, amoxor.d, 0xff00, 0x0ff0, 0xf0f0, d)
  TEST_AMO(4, amoor.d, 0xff00, 0x0ff0, 0xfff0, d)
  TEST_AMO(5, amoand.d, 0xff00, 0x0ff0, 0x0f00, d)
  TEST_AMO(6, amomin.d, -3, 4, -3, d)
  TEST_AMO(7, amomax.d, -3, 4, 4, d)
  TEST_AMO(8, amominu.d, -3, 4, 4, d)
  TEST_AMO(9, amomaxu.d, -3, 4, -3, d)
  TEST_AMO(10, amoadd.d.aqrl, -1, 1, 0, d)

  // word forms sign-extend the old value and leave the upper word alone
  TEST_CASE(20, a2, 0xffffffff80000000, li t1, 0x1234567880000000; sd t1, 0(s0); li a1, 1; amoadd.w a2, a1, (s0))
  TEST_CASE(21, t1, 0x1234567880000001, ld t1, 0(s0))
  TEST_CASE(22, a2, 0x12345678, li a1, -1; addi s1, s0, 4; amoswap.w a2, a1, (s1))
  TEST_CASE(23, t1, 0xffffffff80000001, ld t1, 0(s0))
  TEST_CASE(24, a2, 0xffffffff80000001, li a1, 5; amomin.w a2, a1, (s0))
  TEST_CASE(25, a2, 0xffffffff80000001, li a1, 5; amomaxu.w a2, a1, (s0))
  TEST_CASE(26, t1, 0xffffffff80000001, ld t1, 0(s0))
  TEST_CASE(27, a2, 0xffffffff80000001, li a1, 5; amomax.w a2, a1, (s0))
  TEST_CASE(28, t1, 0xffffffff00000005, ld t1, 0(s0))
  TEST_CASE(29, a2, 5, li a1, 3; amominu.w a2, a1, (s0))
  TEST_CASE(30, a2, 3, li a1, 0xc; amoor.w a2, a1, (s0))
  TEST_CASE(31, a2, 0xf, li a1, 0x5; amoand.w a2, a1, (s0))
  TEST_CASE(32, a2, 5, li a1, 0x6; amoxor.w a2, a1, (s0))
  TEST_CASE(33, t1, 0xffffffff00000003, ld t1, 0(s0))

  // LR/SC success
  TEST_CASE(40, a2, 0, li t1, 100; sd t1, 0(s0); lr.d a3, (s0); addi a3, a3, 1; sc.d a2, a3, (s0))
  TEST_CASE(41, t1, 101, ld t1, 0(s0))
  TEST_CASE(42, a2, 0, lr.w a3, (s0); addi a3, a3, 1; sc.w a2, a3, (s0))
  TEST_CASE(43, t1, 102, ld t1, 0(s0))

  // SC without a reservation, a second SC, and an SC to another address fail
  TEST_CASE(50, a2, 1, li a1, 9; sc.d a2, a1, (s0))
  TEST_CASE(51, a2, 1, lr.d a3, (s0); sc.d a4, a1, (s0); sc.d a2, a1, (s0))
  TEST_CASE(52, t1, 9, ld t1, 0(s0))
  TEST_CASE(53, a2, 1, addi s1, s0, 8; lr.d a3, (s0); sc.d a2, a1, (s1))
  TEST_CASE(54, t1, 0, ld t1, 8(s0))

  // a store to another line between LR and SC keeps the reservation
  TEST_CASE(55, a2, 0, lr.d a3, (s0); sd a1, 64(s0); li a1, 11; sc.d a2, a1, (s0))
  TEST_CASE(56, t1, 11, ld t1, 0(s0))

  // an atomic increment loop
  li TESTNUM, 60
  sd zero, 0(s0)
  li t0, 50
1:
  lr.d t1, (s0)
  addi t1, t1, 2
  sc.d t2, t1, (s0)
  bnez t2, 1b
  li a1, 1
  amoadd.d zero, a1, (s0)
  addi t0, t0, -1
  bnez t0, 1b
  ld t1, 0(s0)
  OOE_CHECK(t1, 150)

  // AMO on a line just stored to and then loaded
  TEST_CASE(61, a0, 0x1005, li a1, 0x1000; sd a1, 128(s0); addi s1, s0, 128; li a2, 5; amoadd.d zero, a2, (s1); ld a0, 128(s0))
  ret

  .data
  .align 6
word:
  .fill 32, 8, 0
