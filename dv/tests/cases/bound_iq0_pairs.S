#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is not
// in the cache, then the word it points to, which is predicted from its
// stride and hits. 2P divides to x0 on the word fill IQ1, so the P pairs of a
// multiply and an ALU op that follow go to IQ0. The pairs also need a load
// from a table of wake words, whose address is the quotient of a long divide
// started at the top of the step, so they are woken together and issue one
// pair a cycle while their tag waits for the pointer. The multiply behind them
// waits at dispatch.
//
// After WARM steps that train the predictor, P falls by one every second step
// from P_LAST to P_FIRST, so the step with 2P equal to the queue depth fills
// IQ0 at any INT_IQ_DEPTH. P falls rather than rises, because with P rising
// the load misspeculated in the early steps on the 24-row build, which do not
// fill the queues, and was no longer predicted when the step that fits came. With a RESERVE of
// 0 the cap gate lets the last pair issue, and IQ0 is then full of issued rows
// that hold the tag until the pointer returns. The blocks are entered part way
// down by a computed jump, and the loop has no other branch that mispredicts
// before the predicted load, because the predictor does not see branch kills.
#ifndef RESERVE
#define RESERVE 2
#endif
#define P_FIRST 8
#define P_LAST 16
#define WARM 8
#define STEPS (WARM + (P_LAST - P_FIRST + 1) * 2)
#define DIVISOR 0x2000003
#define WAKE_WORDS 64
#define HASH 0x9e3779b97f4a7c15

// expected sum
#define SUM_VALUES 0x1bce1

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
  li s1, 0
  li s2, 0
  li s3, 3
  li s9, HASH
  li s10, DIVISOR
  li s11, 1000

  // step number in s1, P in s7
2:
  addi s7, s1, -WARM
  max s7, s7, zero
  srli s7, s7, 1
  li t0, P_LAST
  sub s7, t0, s7
  mul t0, s1, s9
  srli t0, t0, 58
  la t1, wake
  sh3add t0, t0, t1
  mul t0, t0, s10
  addi t0, t0, 5
  divu s8, t0, s10
  slli t4, s7, 3
  la t5, 5f
  sub t5, t5, t4
  la t6, 6f
  sub t6, t6, t4
  ld a3, 0(s8)
  ld a0, 0(s0)
  ld a1, 0(a0)
  jr t5

  // divides to x0 on the word, entered 2P from the end
  .rept 2 * P_LAST
  divu zero, a1, s3
  .endr
5:
  jr t6

  // pairs on the word and the wake word, entered P from the end
  .rept P_LAST
  mul t0, a1, a3
  add a4, a1, a3
  .endr
6:

  // the multiply that waits, then the sums
  mul t2, s11, s3
  add s2, s2, t0
  add s2, s2, a4
  add s2, s2, t2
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
