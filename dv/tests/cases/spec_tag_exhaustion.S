#include "ooe_test.h"

// Eight independent pointer chases advance together against 16 speculation
// tags. At the default build they never hold every tag at once, so the pool
// is run dry by spec_chase_no_free_tag instead.
// Each list is a ring of 256 nodes, one per line, with next = (i * 97 + 31)
// mod 256 inside its own block, and node i of list k holds i + 1000 k.
#define NODES 256
#define LISTS 8

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, nodes
  li s1, 0
1:
  li t0, 0
  li t1, NODES
  li t5, 97
  slli s2, s1, 14
  add s2, s2, s0
  li t6, 1000
  mul t6, t6, s1
2:
  mul t2, t0, t5
  addi t2, t2, 31
  andi t2, t2, NODES - 1
  slli t2, t2, 6
  add t2, t2, s2
  slli t3, t0, 6
  add t3, t3, s2
  sd t2, 0(t3)
  add t4, t0, t6
  sd t4, 8(t3)
  addi t0, t0, 1
  bne t0, t1, 2b
  addi s1, s1, 1
  li t0, LISTS
  bne s1, t0, 1b

  // heads at node 0 of each list
  li TESTNUM, 2
  li t0, 1 << 14
  mv a0, s0
  add a1, a0, t0
  add a2, a1, t0
  add a3, a2, t0
  add a4, a3, t0
  add a5, a4, t0
  add a6, a5, t0
  add a7, a6, t0
  li s3, 600
  li s4, 0
3:
  ld t0, 8(a0)
  ld a0, 0(a0)
  ld t1, 8(a1)
  ld a1, 0(a1)
  ld t2, 8(a2)
  ld a2, 0(a2)
  ld t3, 8(a3)
  ld a3, 0(a3)
  add s4, s4, t0
  add s4, s4, t1
  add s4, s4, t2
  add s4, s4, t3
  ld t0, 8(a4)
  ld a4, 0(a4)
  ld t1, 8(a5)
  ld a5, 0(a5)
  ld t2, 8(a6)
  ld a6, 0(a6)
  ld t3, 8(a7)
  ld a7, 0(a7)
  add s4, s4, t0
  add s4, s4, t1
  add s4, s4, t2
  add s4, s4, t3
  addi s3, s3, -1
  bnez s3, 3b
  OOE_CHECK(s4, 17415520)
  ret

  .bss
  .align 14
nodes:
  .fill NODES * LISTS * 8, 8, 0
