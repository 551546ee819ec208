#include "ooe_test.h"

// Needs address prediction and hit speculation. A ring of nodes three lines
// apart, written and then evicted by the rest of the ring, is chased four
// steps per iteration. Each step is predicted and the value load on it is
// hit-speculated, and both keep their tags until the miss before them
// returns, so the chase takes every tag and the eight loads from a warm array
// that follow each four steps find none. They must be renamed untagged
// without waiting, which the tag-exhaustion monitor checks.
#define NODES 512
#define STRIDE 192
#define ITERATIONS 64
#define EXTRA_WORDS 256

// expected sums
#define SUM_CHASE 0x8080
#define SUM_EXTRA 0x20000

  .text
  .globl ooe_main
ooe_main:
  // ring of nodes, next pointer then value i ^ 0x55
  li TESTNUM, 1
  la s0, nodes
  li t0, 0
  li t1, NODES
  mv t2, s0
1:
  addi t3, t2, STRIDE
  addi t4, t0, 1
  bne t4, t1, 2f
  mv t3, s0
2:
  sd t3, 0(t2)
  xori t5, t0, 0x55
  sd t5, 8(t2)
  mv t2, t3
  addi t0, t0, 1
  bne t0, t1, 1b

  // extra array, 2j + 1
  la s3, extra
  li t0, 0
  li t1, EXTRA_WORDS
3:
  slli t2, t0, 1
  addi t2, t2, 1
  slli t3, t0, 3
  add t3, t3, s3
  sd t2, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 3b
  fence

  li TESTNUM, 2
  mv a0, s0
  li s1, 0
  li s2, ITERATIONS
  li s4, 0
  li s5, 0
4:
  ld a0, 0(a0)
  ld t0, 8(a0)
  add s1, s1, t0
  ld a0, 0(a0)
  ld t0, 8(a0)
  add s1, s1, t0
  ld a0, 0(a0)
  ld t0, 8(a0)
  add s1, s1, t0
  ld a0, 0(a0)
  ld t0, 8(a0)
  add s1, s1, t0
  add a1, s3, s4
  ld t1, 0(a1)
  ld t2, 8(a1)
  ld t3, 16(a1)
  ld t4, 24(a1)
  ld t5, 32(a1)
  ld t6, 40(a1)
  ld a2, 48(a1)
  ld a3, 56(a1)
  add t1, t1, t2
  add t3, t3, t4
  add t5, t5, t6
  add a2, a2, a3
  add t1, t1, t3
  add t5, t5, a2
  add s5, s5, t1
  add s5, s5, t5
  addi s4, s4, 64
  andi s4, s4, EXTRA_WORDS * 8 - 1
  addi s2, s2, -1
  bnez s2, 4b

  li TESTNUM, 3
  OOE_CHECK(s1, SUM_CHASE)
  li TESTNUM, 4
  OOE_CHECK(s5, SUM_EXTRA)
  ret

  .bss
  .align 12
nodes:
  .fill NODES * STRIDE / 8, 8, 0
extra:
  .fill EXTRA_WORDS, 8, 0
