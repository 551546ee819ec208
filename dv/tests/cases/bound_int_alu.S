#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is not
// in the cache, then the word it points to, which is predicted from its
// stride and hits. M multiplies on the word go to IQ0 and M - 1 ALU ops on it
// to IQ1, where they issue and stay unverified until the pointer returns from
// the L2. Five ops that need none of those tags then take the last rows of
// both queues: a multiply and a branch in IQ0, and a divide to x0 and two ALU
// ops in IQ1. They wait for a load from a table of wake words, whose address
// is the quotient of a long divide started at the top of the step, so they
// issue in one cycle with the divider idle. The op behind them waits at
// dispatch. The wake word is picked by a hash of the step number, so that its
// load is not predicted and does not wake them early.
//
// M rises by one every second step from M_FIRST to M_LAST, so the step with M
// equal to the queue depth less 2 fills both queues at any INT_IQ_DEPTH when
// RESERVE is 0. The blocks of multiplies and ALU ops are entered part way down
// by a computed jump, and the loop has no other branch that mispredicts before
// the predicted load, because the predictor does not see branch kills.
#ifndef RESERVE
#define RESERVE 2
#endif
#ifndef WAIT_OP
#define WAIT_OP add t4, t4, t5
#endif
#define M_FIRST 12
#define M_LAST 30
#define STEPS ((M_LAST - M_FIRST + 1) * 2)
#define BLOCK 30

#define DIVISOR 0x2000003
#define WAKE_WORDS 64
#define HASH 0x9e3779b97f4a7c15

// expected sum
#define SUM_VALUES 0x125b3

  .text
  .globl ooe_main
ooe_main:
#if RESERVE != 2
  li t0, RESERVE << 4
  csrw CSR_MSPECCTL, t0
#endif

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
  li s2, 0
  li s3, 3
  li s4, 5
  li s5, 7
  li s6, 11
  li s1, 0
  li s9, HASH
  li s10, DIVISOR

  // step number in s1, M in s7
2:
  srli s7, s1, 1
  addi s7, s7, M_FIRST
  mul t0, s1, s9
  srli t0, t0, 58
  la t1, wake
  sh3add t0, t0, t1
  mul t0, t0, s10
  addi t0, t0, 5
  divu s8, t0, s10
  ld a3, 0(s8)
  slli t4, s7, 2
  la t5, 5f
  sub t5, t5, t4
  la t6, 6f
  addi t4, t4, -4
  sub t6, t6, t4
  ld a0, 0(s0)
  ld a1, 0(a0)
  jr t5

  // multiplies on the word, entered M from the end
  .set entry, 0
  .rept BLOCK
  .if entry % 4 == 0
  mul t0, a1, s3
  .elseif entry % 4 == 1
  mul t1, a1, s4
  .elseif entry % 4 == 2
  mul t2, a1, s5
  .else
  mul t3, a1, s6
  .endif
  .set entry, entry + 1
  .endr
5:
  jr t6

  // ALU ops on the word, entered M - 1 from the end
  .set entry, 0
  .rept BLOCK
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
6:

  // ops without tags, woken by the wake word, then the op that waits
  mul a2, a3, s3
  beq a3, zero, 9f
  divu zero, a3, s10
  add t4, a3, s4
  add t5, a3, s5
  WAIT_OP

  // sums
  add t0, t0, t1
  add t2, t2, t3
  add a4, a4, a5
  add a6, a6, a7
  add t0, t0, t2
  add a4, a4, a6
  add s2, s2, t0
  add s2, s2, a4
  add s2, s2, a3
  addi s0, s0, 64
  addi s1, s1, 1
  li t0, STEPS
  bne s1, t0, 2b

  li TESTNUM, 3
  OOE_CHECK(s2, SUM_VALUES)
  ret
9:
  j ooe_fail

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
