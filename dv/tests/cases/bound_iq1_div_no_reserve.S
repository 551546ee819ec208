#include "ooe_test.h"

// Needs address prediction. RESERVE is 0, so the cap of IQ1 is its depth.
// Each step loads a pointer from a line that is not in the cache, then the
// word it points to, which is predicted from its stride and hits.
// Multiplies on the word fill IQ0, so the 21 ALU ops on it that follow go to
// IQ1 and hold it unverified until the pointer returns from the L2. Groups of
// a divide to x0 and two ALU ops that need none of them then take the last
// three rows of IQ1, issue together, and leave it full of issued rows for a
// cycle while the next divide waits at dispatch. A divide to x0 does not
// enter the divider, so one can issue every cycle.
#define RESERVE 0
#define STEPS 64
#define WORDS STEPS

// expected sums
#define SUM_VALUES 0x2b6374c40
#define SUM_QUOTIENTS 0x4d3b

  .text
  .globl ooe_main
ooe_main:
  li t0, RESERVE << 4
  csrw CSR_MSPECCTL, t0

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

  // multiplies and ALU ops on every predicted word, then divides
  li TESTNUM, 2
  la s0, pointers
  li s1, STEPS
  li s2, 0
  li s3, 3
  li s4, 5
  li s5, 7
  li s6, 11
  li s9, 1000
  li s10, 7
  li s11, 0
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
  sh1add a4, a1, s3
  sh1add a5, a1, s4
  sh1add a6, a1, s5
  sh1add a7, a1, s6
  xor a4, a4, s3
  xor a5, a5, s4
  xor a6, a6, s5
  xor a7, a7, s6
  sh1add a4, a4, s3
  sh1add a5, a5, s4
  sh1add a6, a6, s5
  sh1add a7, a7, s6
  xor a4, a4, s3
  xor a5, a5, s4
  xor a6, a6, s5
  xor a7, a7, s6
  sh1add a4, a4, s3
  sh1add a5, a5, s4
  sh1add a6, a6, s5
  sh1add a7, a7, s6
  xor a4, a4, s3
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu zero, s9, s10
  add a2, s3, s4
  add a2, s3, s5
  divu a3, s9, s10
  add s11, s11, a3
  add t0, t0, t1
  add t2, t2, t3
  add a4, a4, a5
  add a6, a6, a7
  add t0, t0, t2
  add a4, a4, a6
  add s2, s2, t0
  add s2, s2, a4
  addi s9, s9, 37
  addi s0, s0, 64
  addi s1, s1, -1
  bnez s1, 2b

  li TESTNUM, 3
  OOE_CHECK(s2, SUM_VALUES)
  li TESTNUM, 4
  OOE_CHECK(s11, SUM_QUOTIENTS)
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
