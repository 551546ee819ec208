#include "ooe_test.h"

// A chain of divides holds the head while independent work fills the ROB.
#define INDEPENDENT \
  addi a1, a1, 1; addi a2, a2, 2; addi a3, a3, 3; addi a4, a4, 4; \
  xor a5, a5, a1; add a6, a6, a2; sub a7, a7, a3; or s2, s2, a4

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, buffer
  li s1, 20
  li a0, -1
1:
  li t1, 3
  divu a0, a0, t1
  divu a0, a0, t1
  mul a0, a0, t1
  divu a0, a0, t1
  mul a0, a0, t1
  mul a0, a0, t1
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  INDEPENDENT
  sd a1, 0(s0)
  sd a2, 8(s0)
  ld t2, 0(s0)
  add a3, a3, t2
  addi s1, s1, -1
  bnez s1, 1b
  la t0, result
  sd a0, 0(t0)
  sd a3, 8(t0)
  sd a5, 16(t0)
  sd a6, 24(t0)
  OOE_CHECK(a1, 320)
  OOE_CHECK(a2, 640)
  OOE_CHECK(a6, 102720)
  ret

  .data
  .align 6
buffer:
  .fill 8, 8, 0
result:
  .fill 4, 8, 0
