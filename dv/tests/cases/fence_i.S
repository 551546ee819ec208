#include "ooe_test.h"

// Self-modifying code: the buffer holds "addi a0, a0, imm; ret" and is
// rewritten between calls.
#define ADDI_A0(imm) (0x00050513 | ((imm) << 20))

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s0, code

  li TESTNUM, 1
  li a0, 0
  jalr ra, s0
  OOE_CHECK(a0, 1)

  li TESTNUM, 2
  li t1, ADDI_A0(2)
  sw t1, 0(s0)
  fence.i
  li a0, 0
  jalr ra, s0
  OOE_CHECK(a0, 2)

  // rewrite inside a loop, each pass runs the previous pass's code
  li TESTNUM, 3
  li s1, 1
  li a0, 0
1:
  jalr ra, s0
  addi s1, s1, 1
  slli t1, s1, 20
  li t2, 0x00050513
  or t1, t1, t2
  sw t1, 0(s0)
  fence.i
  li t3, 20
  blt s1, t3, 1b
  jalr ra, s0
  OOE_CHECK(a0, 211)

  // code written to a fresh line far from the first
  li TESTNUM, 4
  la s2, code2
  li t1, ADDI_A0(7)
  sw t1, 0(s2)
  li t1, 0x00008067
  sw t1, 4(s2)
  fence.i
  li a0, 1
  jalr ra, s2
  OOE_CHECK(a0, 8)

  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .align 6
code:
  .word ADDI_A0(1)
  .word 0x00008067
  .align 12
code2:
  .word 0
  .word 0
