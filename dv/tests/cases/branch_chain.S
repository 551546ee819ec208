#include "ooe_test.h"

// Twenty branches wait on one divide, more than there are checkpoints.
  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  li s0, 0
  li s1, 50
  li s2, 1000
1:
  li t1, 7
  divu t0, s2, t1
  divu t0, t0, t1
  beqz t0, 9f
  addi s0, s0, 1
  beq t0, zero, 9f
  addi s0, s0, 1
  bltz t0, 9f
  addi s0, s0, 1
  blt t0, zero, 9f
  addi s0, s0, 1
  bgeu zero, t0, 9f
  addi s0, s0, 1
  beqz t0, 9f
  addi s0, s0, 1
  beq t0, zero, 9f
  addi s0, s0, 1
  bltz t0, 9f
  addi s0, s0, 1
  blt t0, zero, 9f
  addi s0, s0, 1
  bgeu zero, t0, 9f
  addi s0, s0, 1
  beqz t0, 9f
  addi s0, s0, 1
  beq t0, zero, 9f
  addi s0, s0, 1
  bltz t0, 9f
  addi s0, s0, 1
  blt t0, zero, 9f
  addi s0, s0, 1
  bgeu zero, t0, 9f
  addi s0, s0, 1
  beqz t0, 9f
  addi s0, s0, 1
  beq t0, zero, 9f
  addi s0, s0, 1
  bltz t0, 9f
  addi s0, s0, 1
  blt t0, zero, 9f
  addi s0, s0, 1
  // the last one is taken half of the time
  andi t2, s1, 1
  bnez t2, 2f
  addi s0, s0, 100
2:
  addi s1, s1, -1
  bnez s1, 1b
  OOE_CHECK(s0, 3450)
  ret
9:
  j ooe_fail
