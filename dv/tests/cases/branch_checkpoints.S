#include "ooe_test.h"

// Fourteen branches wait on a divide, with fourteen more that resolve at once
// between them, so more than twelve branches are unresolved while younger
// ones mispredict. A call and return sit in the middle, and the last branch
// on the divide is taken every other iteration.
#define SLOW_BRANCH \
  beqz t0, 9f

#define FAST_BRANCH \
  andi t1, s1, 1; \
  beqz t1, 1f; \
  addi s0, s0, 1; \
1:

#define PAIR \
  SLOW_BRANCH; \
  FAST_BRANCH

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  li TESTNUM, 1
  li s0, 0
  li s1, 60
  li s2, 1000000
  li s3, 3
2:
  divu t0, s2, s3
  divu t0, t0, s3
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  call bump
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  PAIR
  // t0 is odd, so this is taken when s1 is even
  xor t2, t0, s1
  andi t2, t2, 1
  bnez t2, 3f
  addi s0, s0, 7
3:
  addi s1, s1, -1
  bnez s1, 2b
  OOE_CHECK(s0, 750)
  mv ra, s11
  ret
9:
  j ooe_fail

bump:
  addi s0, s0, 2
  ret
