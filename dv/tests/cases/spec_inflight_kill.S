#include "ooe_test.h"

// Each load feeds a chain of three multiplies and a divide, and a second divide
// takes the loaded value as its divisor. The loads are hit-speculated on lines
// that are cold on the first pass and half warm on the second, so many checks
// fail while the chain is already selected on the speculative wakeup and must
// be killed and reissued. Word i of the array, one per line, holds 7i + 3.
#define LINES 768

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, lines
  li t0, 0
  li t1, LINES
  li t4, 7
1:
  slli t2, t0, 6
  add t3, s0, t2
  mul t5, t0, t4
  addi t5, t5, 3
  sd t5, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li s5, 0x0123456789abcdef
  li s3, 2
  li a0, 0
  li a1, 0
2:
  li t0, 0
3:
  slli t2, t0, 6
  add t3, s0, t2
  ld t5, 0(t3)
  mul t6, t5, t5
  mul t6, t6, t5
  mulhu a2, t6, s5
  add t6, t6, a2
  divu a3, t6, t5
  remu a4, s5, t5
  add a0, a0, a3
  xor a1, a1, t6
  add a1, a1, a4
  addi t0, t0, 1
  blt t0, t1, 3b
  addi s3, s3, -1
  bnez s3, 2b
  OOE_CHECK(a0, 0x375ac2342)

  li TESTNUM, 2
  OOE_CHECK(a1, 0x13bfcc)
  ret

  .bss
  .align 12
lines:
  .fill LINES * 8, 8, 0
