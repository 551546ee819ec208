#include "ooe_test.h"

// Strided sums over a 64 KiB array: unit stride, one line, and four lines.
#define ELEMENTS 8192

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, array
  li t0, 0
  li t1, ELEMENTS
  mv t2, s0
1:
  slli t3, t0, 1
  add t3, t3, t0
  addi t3, t3, 1
  sd t3, 0(t2)
  addi t2, t2, 8
  addi t0, t0, 1
  bne t0, t1, 1b

  // unit stride, four accumulators
  li TESTNUM, 2
  mv t2, s0
  li t4, ELEMENTS * 8
  add t4, t4, s0
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
2:
  ld t3, 0(t2)
  ld t5, 8(t2)
  ld t6, 16(t2)
  ld a4, 24(t2)
  add a0, a0, t3
  add a1, a1, t5
  add a2, a2, t6
  add a3, a3, a4
  addi t2, t2, 32
  bne t2, t4, 2b
  add a0, a0, a1
  add a2, a2, a3
  add a0, a0, a2
  OOE_CHECK(a0, 100659200)

  // one element per line: elements 0, 8, 16, ...
  li TESTNUM, 3
  mv t2, s0
  li a0, 0
3:
  ld t3, 0(t2)
  add a0, a0, t3
  addi t2, t2, 64
  bne t2, t4, 3b
  OOE_CHECK(a0, 12571648)

  // every fourth line, three passes
  li TESTNUM, 4
  li s1, 3
  li a0, 0
4:
  mv t2, s0
5:
  ld t3, 0(t2)
  add a0, a0, t3
  addi t2, t2, 256
  bne t2, t4, 5b
  addi s1, s1, -1
  bnez s1, 4b
  OOE_CHECK(a0, 9401088)
  ret

  .bss
  .align 12
array:
  .fill ELEMENTS, 8, 0
