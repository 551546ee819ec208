// Case (c) of the replay protocol: a branch issued with no pending tags is removed within two cycles of its select, and its redirect or checkpoint release follows its resolution. Reached today, with the removal monitor bound into the IQ0 slice.
#include "ooe_test.h"

// Dense runs of branches whose operands are ready: eight branches in ten ops,
// most predictable and one on a random bit, so the queue holds many untagged
// branches at once and the checkpoints turn over quickly. The operands of the
// second run come from loads that hit long before, whose tags are verified.
#define ROUNDS 800

#define BRANCH(cond, a, b, counter) \
  cond a, b, 1f; \
  addi counter, counter, 1; \
1:

#define BRANCH_ZERO(cond, a, counter) \
  cond a, 1f; \
  addi counter, counter, 1; \
1:

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r_c_data
  li a0, 0x853c49e6748fea9b
  li s2, ROUNDS
  li s3, 0
  li s4, 0
  li a1, 1
  li a2, 2
  sd a1, 0(s0)
  sd a2, 8(s0)
7:
  slli t1, a0, 13
  xor a0, a0, t1
  srli t1, a0, 7
  xor a0, a0, t1
  slli t1, a0, 17
  xor a0, a0, t1
  andi t0, a0, 1
  BRANCH(beq, a1, a1, s3)
  BRANCH(bne, a1, a2, s3)
  BRANCH(blt, a1, a2, s3)
  BRANCH_ZERO(bnez, t0, s4)
  BRANCH(bgeu, a2, a1, s3)
  BRANCH_ZERO(bnez, a1, s3)
  BRANCH(bltu, a1, a2, s3)
  BRANCH(bge, a2, a1, s3)
  addi s2, s2, -1
  bnez s2, 7b

  li TESTNUM, 2
  ld a3, 0(s0)
  ld a4, 8(s0)
  li s2, ROUNDS
  li s5, 0
8:
  BRANCH(beq, a3, a3, s5)
  BRANCH(bne, a3, a4, s5)
  BRANCH(blt, a3, a4, s5)
  BRANCH(bge, a4, a3, s5)
  addi s2, s2, -1
  bnez s2, 8b

  // every fixed branch is taken, the random one goes by bit 0
  li TESTNUM, 3
  li a0, 0x853c49e6748fea9b
  li s2, ROUNDS
  li t4, 0
3:
  slli t1, a0, 13
  xor a0, a0, t1
  srli t1, a0, 7
  xor a0, a0, t1
  slli t1, a0, 17
  xor a0, a0, t1
  andi t0, a0, 1
  xori t0, t0, 1
  add t4, t4, t0
  addi s2, s2, -1
  bnez s2, 3b
  OOE_CHECK(s3, 0)
  OOE_CHECK_REG(s4, t4)
  OOE_CHECK(s5, 0)
  ret

  .data
  .align 6
r_c_data:
  .dword 0, 0
