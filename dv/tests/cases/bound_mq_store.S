#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is
// not in the cache, then four words from where it points. All four loads
// are predicted from their strides and their accesses hit, so sixteen stores
// of the first word issue long before the pointer returns from the L2 and
// take, with the four loads, every row of the memory queue. Four more stores
// wait at dispatch. When the pointer returns, the four loads issue for their
// address checks one a cycle, and until the first of them verifies, every
// row of the queue is issued.
#define STEPS 64
#define WORDS (STEPS * 4)
#define STORES 20

// expected sums
#define SUM_STORED 0x76700
#define SUM_OTHERS 0x120c0

  .text
  .globl ooe_main
ooe_main:
  // value table, 3i + 1, and the output, left in the cache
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
  la s1, output
  li t0, STEPS * STORES
2:
  sd zero, 0(s1)
  addi s1, s1, 8
  addi t0, t0, -1
  bnez t0, 2b
  fence

  // twenty stores of the first predicted word, the other three summed
  li TESTNUM, 2
  la s0, pointers
  la s1, output
  li s2, STEPS
  li s3, 0
3:
  ld a0, 0(s0)
  ld a1, 0(a0)
  ld a2, 8(a0)
  ld a3, 16(a0)
  ld a4, 24(a0)
  sd a1, 0(s1)
  sd a1, 8(s1)
  sd a1, 16(s1)
  sd a1, 24(s1)
  sd a1, 32(s1)
  sd a1, 40(s1)
  sd a1, 48(s1)
  sd a1, 56(s1)
  sd a1, 64(s1)
  sd a1, 72(s1)
  sd a1, 80(s1)
  sd a1, 88(s1)
  sd a1, 96(s1)
  sd a1, 104(s1)
  sd a1, 112(s1)
  sd a1, 120(s1)
  sd a1, 128(s1)
  sd a1, 136(s1)
  sd a1, 144(s1)
  sd a1, 152(s1)
  add s3, s3, a2
  add s3, s3, a3
  add s3, s3, a4
  addi s0, s0, 64
  addi s1, s1, STORES * 8
  addi s2, s2, -1
  bnez s2, 3b
  li TESTNUM, 3
  OOE_CHECK(s3, SUM_OTHERS)

  // read the output back
  li TESTNUM, 4
  la s1, output
  li s2, STEPS * STORES
  li s3, 0
4:
  ld t0, 0(s1)
  add s3, s3, t0
  addi s1, s1, 8
  addi s2, s2, -1
  bnez s2, 4b
  OOE_CHECK(s3, SUM_STORED)
  ret

  // one pointer per line, never touched before the loop
  .data
  .align 6
pointers:
  .set step, 0
  .rept STEPS
  .dword values + 32 * step
  .fill 7, 8, 0
  .set step, step + 1
  .endr

  .bss
  .align 6
values:
  .fill WORDS, 8, 0
output:
  .fill STEPS * STORES, 8, 0
