#include "ooe_test.h"

// One add takes its operands from two loads that both own tags. The two
// arrays together are twice the cache, so lines are cold on the first pass
// and partly warm on the second, and the checks fail and pass in turn. The
// second load's address goes through a short chain on the first load's data,
// so the add holds both tags and can be invalidated by either load.
#define WORDS 4096

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, left
  la s1, right
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 3
  add t3, t2, s0
  add t4, t2, s1
  sd t0, 0(t3)
  slli t5, t0, 1
  sd t5, 0(t4)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  // stride of one line on cold lines, then again on warm lines
  li s3, 2
  li a0, 0
2:
  li t0, 0
3:
  slli t2, t0, 3
  add t3, t2, s0
  ld t5, 0(t3)
  add t4, t2, s1
  add t4, t4, t5
  sub t4, t4, t5
  ld t6, 0(t4)
  add a1, t5, t6
  add a0, a0, a1
  addi t0, t0, 8
  blt t0, t1, 3b
  addi s3, s3, -1
  bnez s3, 2b
  // sum over i = 0, 8, ..., 4088 of 3i, twice
  OOE_CHECK(a0, 6279168)

  // every word once, with the lines half warm
  li TESTNUM, 2
  li t0, 0
  li a0, 0
4:
  slli t2, t0, 3
  add t3, t2, s0
  add t4, t2, s1
  ld t5, 0(t3)
  ld t6, 0(t4)
  add a1, t5, t6
  add a0, a0, a1
  addi t0, t0, 1
  bne t0, t1, 4b
  OOE_CHECK(a0, 25159680)
  ret

  .bss
  .align 12
left:
  .fill WORDS, 8, 0
  .align 12
right:
  .fill WORDS, 8, 0
