#include "ooe_test.h"

  .text
  .globl ooe_main
ooe_main:
  la s0, buffer

  // loads of every width and sign
  TEST_CASE(1, a0, 0xfffffffffffffff0, lb a0, 0(s0))
  TEST_CASE(2, a0, 0xf0, lbu a0, 0(s0))
  TEST_CASE(3, a0, 0xffffffffffff80f0, lh a0, 0(s0))
  TEST_CASE(4, a0, 0x80f0, lhu a0, 0(s0))
  TEST_CASE(5, a0, 0xffffffff8a7b80f0, lw a0, 0(s0))
  TEST_CASE(6, a0, 0x8a7b80f0, lwu a0, 0(s0))
  TEST_CASE(7, a0, 0x012345678a7b80f0, ld a0, 0(s0))
  TEST_CASE(8, a0, 0x23, lb a0, 6(s0))
  TEST_CASE(9, a0, 0x0123, lh a0, 6(s0))
  TEST_CASE(10, a0, 0x01234567, lw a0, 4(s0))
  TEST_CASE(11, a0, 0x7f, lb a0, 15(s0))
  TEST_CASE(12, a0, 0x7fff, lh a0, 14(s0))
  TEST_CASE(13, a0, 0x7fffffff, lw a0, 12(s0))
  TEST_CASE(14, a0, -8, la s1, buffer_end; ld a0, -8(s1))

  // stores of every width
  TEST_CASE(20, a0, 0x55, li a1, 0x155; sb a1, 16(s0); lbu a0, 16(s0))
  TEST_CASE(21, a0, 0xffffffffffffbeef, li a1, 0x1beef; sh a1, 18(s0); lh a0, 18(s0))
  TEST_CASE(22, a0, 0xdeadbeef, li a1, 0xdeadbeef; sw a1, 20(s0); lwu a0, 20(s0))
  TEST_CASE(23, a0, 0xdeadbeef0000beef, li a1, 0xdeadbeef0000beef; sd a1, 24(s0); ld a0, 24(s0))

  // store-to-load forwarding, whole and partial
  TEST_CASE(30, a0, 0x1122334455667788, li a1, 0x1122334455667788; sd a1, 32(s0); ld a0, 32(s0))
  TEST_CASE(31, a0, 0x55667788, sd a1, 40(s0); lwu a0, 40(s0))
  TEST_CASE(32, a0, 0x11223344, lwu a0, 44(s0))
  TEST_CASE(33, a0, 0x112233445566aa88, li a2, 0xaa; sb a2, 49(s0); sd a1, 48(s0); sb a2, 49(s0); ld a0, 48(s0))
  TEST_CASE(34, a0, 0x11223344cafeaa88, li a2, 0xcafe; sh a2, 50(s0); ld a0, 48(s0))
  TEST_CASE(35, a0, 0x00000000cafeaa88, sw zero, 52(s0); ld a0, 48(s0))
  TEST_CASE(36, a0, 0x00000000cafeaa88, sd zero, 56(s0); sb a2, 56(s0); sh a2, 58(s0); ld a0, 48(s0))
  TEST_CASE(37, a0, 0x00000000cafe00fe, ld a0, 56(s0))

  // two stores to one byte, younger wins
  TEST_CASE(40, a0, 0x22, li a1, 0x11; li a2, 0x22; sb a1, 64(s0); sb a2, 64(s0); lbu a0, 64(s0))

  // forwarding from committed stores: store, long delay, load
  li TESTNUM, 41
  li a1, 0x0a0b0c0d0e0f1011
  sd a1, 72(s0)
  li t0, 100
1:
  addi t0, t0, -1
  bnez t0, 1b
  lw a0, 76(s0)
  OOE_CHECK(a0, 0x0a0b0c0d)

  // load between stores to the same address
  TEST_CASE(42, a0, 0x33, li a1, 0x33; li a2, 0x44; sb a1, 80(s0); lbu a0, 80(s0); sb a2, 80(s0))
  TEST_CASE(43, a0, 0x44, lbu a0, 80(s0))

  // store data from a long-latency op
  TEST_CASE(44, a0, 7, li a1, 49; li a2, 7; divu a3, a1, a2; sd a3, 88(s0); ld a0, 88(s0))
  // store address from a long-latency op
  TEST_CASE(45, a0, 0x99, li a1, 800; li a2, 8; divu a3, a1, a2; add a3, a3, s0; li a4, 0x99; sb a4, 0(a3); lbu a0, 100(s0))

  // stride over many lines, with write-back of dirty lines
  li TESTNUM, 50
  la s1, big
  li t0, 0
  li t1, 512
2:
  slli t2, t0, 6
  add t2, t2, s1
  sd t0, 0(t2)
  sd t0, 8(t2)
  addi t0, t0, 1
  bne t0, t1, 2b
  li t0, 0
  li a0, 0
3:
  slli t2, t0, 6
  add t2, t2, s1
  ld t3, 8(t2)
  add a0, a0, t3
  addi t0, t0, 1
  bne t0, t1, 3b
  OOE_CHECK(a0, 130816)
  ret

  .data
  .align 6
buffer:
  .dword 0x012345678a7b80f0
  .dword 0x7fffffffffffffff
  .fill 14, 8, 0
  .dword -8
buffer_end:
  .align 12
big:
  .fill 4096, 8, 0
