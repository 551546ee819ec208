#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is not
// in the cache, then the word it points to, which is predicted from its
// stride and hits, so every op on the word holds its tag until the pointer
// returns from the L2. Both integer queues are filled before any of their
// rows issues. Eleven multiplies on the word and a wake word go to IQ0, and a
// divide on the word and a link of a chain of loads from the wake word goes
// to IQ1. A multiply, a branch, a divide and two ALU ops on the end of the
// chain come next, and then 31 ALU ops on the word and the wake word. ALU ops
// are steered to the queue with more free rows, so the two on the chain end
// go to IQ1, and the 31 split eleven to IQ0 and twenty to IQ1.
//
// Once the wake word arrives, IQ0 issues a pair a cycle and stops at its cap
// (22 held rows), and IQ1 issues two a cycle, the divide adding a third select
// when its link arrives, and stops at the cap less one (21). The ops on the
// chain end need no tag and are selected together once the last link
// arrives, one on every port, so both queues are full of issued rows for a
// cycle while an ALU op, a multiply or a divide waits at dispatch.
//
// The link that the divide reads is swept over the steps, because IQ1 reaches
// 21 only when the divide is selected in the last cycle that the cap gate
// allows or the one before. The blocks are entered by a computed jump after
// the predicted load, and the loop has no other branch that mispredicts
// before it, because the predictor does not see branch kills.
#define WARM 4
#define VARIANTS 9
#define REPEATS_SHIFT 1
#define STEPS (WARM + (VARIANTS << REPEATS_SHIFT))
#define CHAIN 6
#define DIVISOR 0x2000003
#define WAKE_WORDS 64
#define HASH 0x9e3779b97f4a7c15
#define BLOCK_SHIFT 9

// expected sum
#define SUM_VALUES 0x25a0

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

  // wake words point to their own chain of CHAIN links, which ends in i + 1
  la s0, wake
  la s1, links
  li t0, 1
  li t1, WAKE_WORDS + 1
1:
  sd s1, 0(s0)
  li t2, CHAIN - 1
2:
  addi t3, s1, 8
  sd t3, 0(s1)
  mv s1, t3
  addi t2, t2, -1
  bnez t2, 2b
  sd t0, 0(s1)
  addi s1, s1, 8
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

  // step number in s1, block address in t5
2:
  addi t5, s1, -WARM
  max t5, t5, zero
  srli t5, t5, REPEATS_SHIFT
  slli t5, t5, BLOCK_SHIFT
  la t6, blocks
  add t5, t5, t6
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

  jr t5

  // SWEPT BLOCKS
  // Block v divides on the word and link v / 3 + 2 of the chain, and the
  // first op to find the queues capped is an ALU op, a multiply or a divide
  // as v % 3 is 0, 1 or 2.
  .balign 1 << BLOCK_SHIFT
blocks:
  .set variant, 0
  .rept VARIANTS
  .balign 1 << BLOCK_SHIFT

  // chain from the wake word
  .set link, 0
  .rept CHAIN
  .if link == 0
  ld a2, 0(a3)
  .elseif link == variant / 3 + 2
  ld s7, 0(a2)
  .elseif link == variant / 3 + 3
  ld a2, 0(s7)
  .else
  ld a2, 0(a2)
  .endif
  .set link, link + 1
  .endr

  // multiplies and a branch to IQ0, divides to IQ1
  .set entry, 0
  .rept 11
  .if entry % 2 == 0
  mulhu t0, a1, a3
  .else
  mulhu t1, a1, a3
  .endif
  .set entry, entry + 1
  .endr
  mul s8, a2, s5
  beqz a2, 9f
  divu s11, a1, s7
  divu t6, a2, s3

  // IQ1 fill, steered there while IQ0 has fewer free rows
  add t4, a2, s3
  add t5, a2, s4

  // ALU ops on the word and the wake word
  .set entry, 0
  .rept 31
  .if entry % 4 == 0
  minu a4, a1, a3
  .elseif entry % 4 == 1
  minu a5, a1, a3
  .elseif entry % 4 == 2
  minu a6, a1, a3
  .else
  minu a7, a1, a3
  .endif
  .set entry, entry + 1
  .endr

  // ops that find the queues capped
  .if variant % 3 == 1
  mul tp, s3, s6
  .elseif variant % 3 == 2
  divu tp, s6, s3
  .endif
  addi tp, zero, 1
  addi tp, zero, 2
  addi tp, zero, 3
  addi tp, zero, 4
  mul tp, s3, s4
  mul tp, s3, s6
  divu tp, s4, s3
  divu tp, s6, s3
  j 3f
9:
  j ooe_fail
  .set variant, variant + 1
  .endr

  // sums
3:
  add t0, t0, t1
  add a4, a4, a5
  add a6, a6, a7
  add t4, t4, t5
  add t6, t6, s8
  add t6, t6, s11
  add t0, t0, a4
  add a6, a6, t4
  add s2, s2, t0
  add s2, s2, a6
  add s2, s2, t6
  add s2, s2, tp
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
  .align 6
links:
  .fill WAKE_WORDS * CHAIN, 8, 0
