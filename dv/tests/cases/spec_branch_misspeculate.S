#include "ooe_test.h"

// Branches on data from loads over lines that are often cold. A branch on
// an ALU result mispredicts a few cycles after a load selected near it fails
// its check, so a redirect and a misspeculate often land in one cycle. The
// values follow a fixed pseudo-random sequence, x = x * 1103515245 + 12345
// mod 2^31, and the loop counts the odd values and sums the rest.
#define WORDS 8192

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, values
  li t0, 0
  li t1, WORDS
  li t2, 1
  li t3, 1103515245
  li t4, 0x7fffffff
  li t6, 12345
1:
  mul t2, t2, t3
  add t2, t2, t6
  and t2, t2, t4
  slli t5, t0, 3
  add t5, t5, s0
  sd t2, 0(t5)
  addi t0, t0, 1
  bne t0, t1, 1b

  li TESTNUM, 2
  li t0, 0
  li a0, 0
  li a1, 0
  li s1, WORDS - 8
2:
  slli t5, t0, 3
  add t5, t5, s0
  ld t6, 0(t5)
  ld a2, 64(t5)
  andi a3, t6, 1
  beqz a3, 3f
  addi a0, a0, 1
  j 4f
3:
  add a1, a1, a2
4:
  addi t0, t0, 5
  blt t0, s1, 2b
  OOE_CHECK(a0, 818)
  li TESTNUM, 3
  OOE_CHECK(a1, 870798079596)
  ret

  .bss
  .align 12
values:
  .fill WORDS, 8, 0
