#include "ooe_test.h"

// Needs address prediction to reach its corner through the graph. Two loads
// take their bases from one chain of multiplies, the first after 3 and the
// second after 12, so both are predicted and their accesses deliver from warm
// tables long before they verify. Both walk with a stride of one word and skip
// a word every 16 steps, so the predictions of both go wrong on the same
// steps. The add two ops below the loads holds their two tags and no other,
// because each predicted load writes only its own tag into the graph. The
// first check fails, the first load replays and the add issues again while
// the second load still waits for its base, and the second check then
// reissues it by the other tag. Hit speculation plays no part.
#define STEPS 512
#define WORDS (STEPS + STEPS / 16 + 16)

// expected sum
#define SUM_VALUES 0x176500

  .text
  .globl ooe_main
ooe_main:
  // tables, 3k + 1 near and 5k + 7 far
  li TESTNUM, 1
  la s0, near
  la s1, far
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 3
  add t3, t2, s0
  add t4, t2, s1
  slli t5, t0, 1
  add t5, t5, t0
  addi t5, t5, 1
  sd t5, 0(t3)
  slli t5, t0, 2
  add t5, t5, t0
  addi t5, t5, 7
  sd t5, 0(t4)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li TESTNUM, 2
  la s2, out
  li s4, 0
  li s5, STEPS
  li s7, 1
2:
  srli t0, s4, 4
  add t0, t0, s4
  slli t0, t0, 3

  // late bases
  mul t1, t0, s7
  mul t1, t1, s7
  mul t1, t1, s7
  add a0, t1, s0
  mul t2, t1, s7
  .rept 8
  mul t2, t2, s7
  .endr
  add a1, t2, s1

  ld t3, 0(a0)
  ld t4, 0(a1)
  slli t5, t3, 1
  xor t6, t4, s4
  add a2, t5, t6
  sd a2, 0(s2)
  addi s2, s2, 8
  addi s4, s4, 1
  bne s4, s5, 2b
  fence

  // sum over i of 2 near[j] + (far[j] ^ i), j = i + i / 16
  li TESTNUM, 3
  la s2, out
  li s4, 0
  li s6, 0
3:
  ld t0, 0(s2)
  add s6, s6, t0
  addi s2, s2, 8
  addi s4, s4, 1
  bne s4, s5, 3b
  OOE_CHECK(s6, SUM_VALUES)
  ret

  .bss
  .align 12
near:
  .fill WORDS, 8, 0
far:
  .fill WORDS, 8, 0
  .align 12
out:
  .fill STEPS, 8, 0
