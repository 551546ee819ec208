#include "ooe_test.h"

// One add takes its operands from two loads that both own tags. The first
// load reads a cold table at word i ^ 1, which the LAP cannot follow, so it is
// hit-speculated and misses on its first access to each line. The second load
// takes its base from a chain of 20 multiplies, so it is predicted, its access
// delivers from a warm table long before it verifies, and its checks fail
// from the step where a word is skipped, every 16 steps. On such a step the
// add is reissued by the first load's miss, issues again on the fill, and is
// reissued by the second load's check while that load still waits for its
// base. With hit speculation off the first load owns no tag and no row is
// invalidated twice.
#define STEPS 512
#define FIRST_WORDS (STEPS + 8)
#define SECOND_WORDS (STEPS + STEPS / 16 + 16)

// expected sum
#define SUM_VALUES 0x10a900

  .text
  .globl ooe_main
ooe_main:
  // second table, 5k + 7
  li TESTNUM, 1
  la s1, second
  li t0, 0
  li t1, SECOND_WORDS
1:
  slli t2, t0, 3
  add t3, t2, s1
  slli t5, t0, 2
  add t5, t5, t0
  addi t5, t5, 7
  sd t5, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li TESTNUM, 2
  la s0, first
  la s2, out
  li s4, 0
  li s5, STEPS
  li s7, 1
2:
  xori t0, s4, 1
  slli t0, t0, 3
  add a0, t0, s0

  // late base of the second load
  srli t1, s4, 4
  add t1, t1, s4
  slli t1, t1, 3
  mul t2, t1, s7
  .rept 19
  mul t2, t2, s7
  .endr
  add a1, t2, s1

  ld t3, 0(a0)
  ld t4, 0(a1)
  add a2, t3, t4
  xor a2, a2, s4
  sd a2, 0(s2)
  addi s2, s2, 8
  addi s4, s4, 1
  bne s4, s5, 2b
  fence

  // sum over i of (first[i ^ 1] + second[i + i / 16]) ^ i
  li TESTNUM, 3
  la s2, out
  li s4, 0
  li s6, 0
3:
  ld t0, 0(s2)
  add s6, s6, t0
  addi s2, s2, 8
  addi s4, s4, 1
  bne s4, s5, 3b
  OOE_CHECK(s6, SUM_VALUES)
  ret

  // first table, 3k + 1, never touched before the loop
  .data
  .align 12
first:
  .set word, 0
  .rept FIRST_WORDS
  .dword word * 3 + 1
  .set word, word + 1
  .endr

  .bss
  .align 12
second:
  .fill SECOND_WORDS, 8, 0
  .align 12
out:
  .fill STEPS, 8, 0
