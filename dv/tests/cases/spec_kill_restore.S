#include "ooe_test.h"

// Needs hit speculation only. Loads that hit feed branches that go either
// way at random, so the branches mispredict about half the time. A second load
// waits one to four ops behind each first load, so its tag verifies near the
// cycle in which the branch on the first load resolves and its kill restores
// the graph from the checkpoint.
#define WORDS 256
#define ITERATIONS 512

// expected sums
#define SUM_NOT_TAKEN 0x1858
#define SUM_DATA 0xa67539dfcc76020

  .text
  .globl ooe_main
ooe_main:
  // random words from a 64-bit LCG
  li TESTNUM, 1
  la s0, words
  li t0, 0
  li t1, WORDS
  li t2, 0x5851f42d4c957f2d
  li t3, 0x14057b7ef767814f
  li t4, 1
1:
  mul t4, t4, t2
  add t4, t4, t3
  slli t5, t0, 3
  add t5, t5, s0
  sd t4, 0(t5)
  addi t0, t0, 1
  bne t0, t1, 1b

  // one pass to warm the lines
  li t0, 0
2:
  slli t5, t0, 3
  add t5, t5, s0
  ld t4, 0(t5)
  addi t0, t0, 1
  bne t0, t1, 2b
  fence

  li TESTNUM, 2
  li s2, ITERATIONS
  li s3, 0
  li s6, 0
  li s7, 0
3:
  // body 0: second load 1 op behind the first
  add a0, s0, s3
  ld t0, 0(a0)
  addi a1, a0, 8
  ld t1, 0(a1)
  andi t2, t0, 1
  beqz t2, 4f
  addi s6, s6, 3
4:
  add s7, s7, t1
  addi s3, s3, 8
  andi s3, s3, WORDS * 8 - 1

  // body 1: second load 2 ops behind the first
  add a0, s0, s3
  ld t0, 0(a0)
  addi a1, a0, 16
  addi a1, a1, -8
  ld t1, 0(a1)
  srli t2, t0, 7
  andi t2, t2, 1
  bnez t2, 5f
  addi s6, s6, 5
5:
  add s7, s7, t1
  addi s3, s3, 8
  andi s3, s3, WORDS * 8 - 1

  // body 2: second load 3 ops behind the first
  add a0, s0, s3
  ld t0, 0(a0)
  addi a1, a0, 24
  addi a1, a1, -8
  addi a1, a1, -8
  ld t1, 0(a1)
  srli t2, t0, 13
  andi t2, t2, 1
  beqz t2, 6f
  addi s6, s6, 7
6:
  add s7, s7, t1
  addi s3, s3, 8
  andi s3, s3, WORDS * 8 - 1

  // body 3: second load 4 ops behind the first
  add a0, s0, s3
  ld t0, 0(a0)
  addi a1, a0, 32
  addi a1, a1, -8
  addi a1, a1, -8
  addi a1, a1, -8
  ld t1, 0(a1)
  srli t2, t0, 21
  andi t2, t2, 1
  bnez t2, 7f
  addi s6, s6, 11
7:
  add s7, s7, t1
  addi s3, s3, 8
  andi s3, s3, WORDS * 8 - 1
  addi s2, s2, -1
  bnez s2, 3b

  li TESTNUM, 3
  OOE_CHECK(s6, SUM_NOT_TAKEN)
  li TESTNUM, 4
  OOE_CHECK(s7, SUM_DATA)
  ret

  .bss
  .align 12
words:
  .fill WORDS + 1, 8, 0
