// Sequences R5 and S6 of the replay protocol: a branch with no tags is removed from its queue before it resolves, and its redirect must still fire once. Reached today, the branch row leaving by the normal removal rule.
#include "ooe_test.h"

// Branches on xorshift bits go each way at random, so about half are
// mispredicted. The operands are ready at dispatch, or come from a divide so
// the branch resolves long after its removal would be allowed. A mispredicted
// path stores into a sentinel word and counts into s7, which must stay 0.
#define ROUNDS 800

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r5_sentinel
  li a0, 0x9e3779b97f4a7c15
  li s2, ROUNDS
  li s3, 0
  li s4, 0
  li s5, 0
  li s7, 0
  li a5, 7
1:
  slli t1, a0, 13
  xor a0, a0, t1
  srli t1, a0, 7
  xor a0, a0, t1
  slli t1, a0, 17
  xor a0, a0, t1

  // ready operand
  andi t0, a0, 1
  bnez t0, 2f
  addi s3, s3, 1
  j 3f
2:
  addi s4, s4, 1
3:
  // operand from a divide
  divu t2, a0, a5
  andi t2, t2, 2
  beqz t2, 4f
  addi s5, s5, 1
  j 5f
4:
  beqz t2, 5f
  sd a0, 0(s0)
  addi s7, s7, 1
5:
  addi s2, s2, -1
  bnez s2, 1b

  // expected counts without branches
  li TESTNUM, 2
  li a0, 0x9e3779b97f4a7c15
  li s2, ROUNDS
  li t4, 0
  li t5, 0
6:
  slli t1, a0, 13
  xor a0, a0, t1
  srli t1, a0, 7
  xor a0, a0, t1
  slli t1, a0, 17
  xor a0, a0, t1
  andi t0, a0, 1
  add t4, t4, t0
  divu t2, a0, a5
  srli t2, t2, 1
  andi t2, t2, 1
  add t5, t5, t2
  addi s2, s2, -1
  bnez s2, 6b
  OOE_CHECK_REG(s4, t4)
  add t0, s3, s4
  OOE_CHECK(t0, ROUNDS)
  OOE_CHECK_REG(s5, t5)
  OOE_CHECK(s7, 0)
  ld t0, 0(s0)
  OOE_CHECK(t0, 0)
  ret

  .bss
  .align 6
r5_sentinel:
  .fill 8, 8, 0
