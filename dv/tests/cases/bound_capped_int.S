#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is not
// in the cache, then the word it points to, which is predicted from its
// stride and hits, so every op on the word holds its tag until the pointer
// returns from the L2. The cap gate keeps such rows at most the cap less the
// queue's ports, 2 in IQ0 and 3 in IQ1. CAP - 2 multiplies on the word and a
// wake word go to IQ0, and CAP - 3 ALU ops on the word then go to IQ1,
// because IQ0 has fewer rows free or held while its multiplies wait for the
// wake word. The ALU ops issue at once and fill IQ1 up to that limit. The
// wake word comes from a load whose address is the quotient of a long divide,
// and once it arrives the multiplies issue one a cycle until IQ0 is at its
// limit too. Ops that need none of the tags fill the rows left in both queues
// and issue only after the last multiply, so the ALU ops, multiplies and
// divides behind them come to dispatch with both queues capped.
//
// CAP must equal the cap of the build and RESERVE the test runs with. The
// loop has no branch that mispredicts before the predicted load, because the
// predictor does not see branch kills.
#ifndef CAP
#define CAP 22
#endif
#define STEPS 10
#define DIVISOR 0x2000003
#define WAKE_WORDS 64
#define HASH 0x9e3779b97f4a7c15

// expected sum
#define SUM_VALUES 0x6a8c

  .text
  .globl ooe_main
ooe_main:
  // value table, 3i + 1, left in the cache
  li TESTNUM, 1
  la s0, values
  li t0, 0
  li t1, STEPS
1:
  slli t2, t0, 1
  add t2, t2, t0
  addi t2, t2, 1
  sd t2, 0(s0)
  addi s0, s0, 8
  addi t0, t0, 1
  bne t0, t1, 1b

  // wake words, i + 1, left in the cache
  la s0, wake
  li t0, 1
  li t1, WAKE_WORDS + 1
1:
  sd t0, 0(s0)
  addi s0, s0, 8
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li TESTNUM, 2
  la s0, pointers
  li s1, 0
  li s2, 0
  li s3, 3
  li s4, 5
  li s5, 7
  li s6, 11
  li s9, HASH
  li s10, DIVISOR

  // step number in s1
2:
  mul t0, s1, s9
  srli t0, t0, 58
  la t1, wake
  sh3add t0, t0, t1
  mul t0, t0, s10
  addi t0, t0, 5
  divu s8, t0, s10
  ld a3, 0(s8)
  ld a0, 0(s0)
  ld a1, 0(a0)

  // multiplies on the word and the wake word
  .set entry, 0
  .rept CAP - 2
  .if entry % 4 == 0
  mul t0, a1, a3
  .elseif entry % 4 == 1
  mul t1, a1, a3
  .elseif entry % 4 == 2
  mul t2, a1, a3
  .else
  mul t3, a1, a3
  .endif
  .set entry, entry + 1
  .endr

  // ALU ops on the word
  .set entry, 0
  .rept CAP - 3
  .if entry % 4 == 0
  sh1add a4, a1, s3
  .elseif entry % 4 == 1
  sh1add a5, a1, s4
  .elseif entry % 4 == 2
  sh1add a6, a1, s5
  .else
  sh1add a7, a1, s6
  .endif
  .set entry, entry + 1
  .endr

  // fill, issued after the last multiply on the word
  mul a2, a3, s3
  add t4, a2, s4
  add t5, a2, s5
  add t6, a2, s6
  add t4, t4, a2
  add t5, t5, a2
  mul a0, a3, s4
  mul a0, a3, s5
  mul a0, a3, s6

  // ops that find the queues capped
  addi t4, zero, 1
  addi t5, zero, 2
  addi t6, zero, 3
  addi t4, zero, 4
  addi t5, zero, 5
  addi t6, zero, 6
  addi t4, zero, 7
  addi t5, zero, 8
  mul t4, s3, s4
  mul t6, s3, s6
  mul t4, s4, s5
  mul t6, s3, s6
  divu t5, s4, s3
  divu t5, s5, s3
  divu t5, s6, s4
  divu t5, s6, s3

  // sums
  add t0, t0, t1
  add t2, t2, t3
  add a4, a4, a5
  add a6, a6, a7
  add t0, t0, t2
  add a4, a4, a6
  add a0, a0, a2
  add t4, t4, t5
  add s2, s2, t0
  add s2, s2, a4
  add s2, s2, a0
  add s2, s2, t4
  add s2, s2, t6
  addi s0, s0, 64
  addi s1, s1, 1
  li t0, STEPS
  bne s1, t0, 2b

  li TESTNUM, 3
  OOE_CHECK(s2, SUM_VALUES)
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
  .fill STEPS, 8, 0
  .align 6
wake:
  .fill WAKE_WORDS, 8, 0
