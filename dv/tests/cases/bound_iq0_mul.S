#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is
// not in the cache, then the word it points to. That load is predicted from
// its stride and its access hits, so four chains of multiplies on the word
// issue long before the pointer returns from the L2 and hold IQ0 with
// unverified rows. The last multiplies of the step wait at dispatch.
#define STEPS 64
#define WORDS STEPS

// expected sum
#define SUM_PRODUCTS 0x1d048621c0

  .text
  .globl ooe_main
ooe_main:
  // value table, 3i + 1, left in the cache
  li TESTNUM, 1
  la s0, values
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 1
  add t2, t2, t0
  addi t2, t2, 1
  sd t2, 0(s0)
  addi s0, s0, 8
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  // multiplies on every predicted word
  li TESTNUM, 2
  la s0, pointers
  li s1, STEPS
  li s2, 0
  li s3, 3
  li s4, 5
  li s5, 7
  li s6, 11
2:
  ld a0, 0(s0)
  ld a1, 0(a0)
  mul t0, a1, s3
  mul t1, a1, s4
  mul t2, a1, s5
  mul t3, a1, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  mul t0, t0, s3
  mul t1, t1, s4
  mul t2, t2, s5
  mul t3, t3, s6
  add t0, t0, t1
  add t2, t2, t3
  add s2, s2, t0
  add s2, s2, t2
  addi s0, s0, 64
  addi s1, s1, -1
  bnez s1, 2b

  li TESTNUM, 3
  OOE_CHECK(s2, SUM_PRODUCTS)
  ret

  // one pointer per line, never touched before the loop
  .data
  .align 6
pointers:
  .set step, 0
  .rept STEPS
  .dword values + 8 * step
  .fill 7, 8, 0
  .set step, step + 1
  .endr

  .bss
  .align 6
values:
  .fill WORDS, 8, 0
