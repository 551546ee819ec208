#include "ooe_test.h"

// A list of 600 nodes 4,160 bytes apart in address order, so the chase has a
// constant stride of 65 lines and every node falls in the next cache set. Node
// i holds 7i + 3 and links to node i + 1, and the last node links back to the
// first. A hash-table loop over a 64 KiB table runs before the walk and evicts
// the list, so every node of the walk misses. The walk takes 400 steps.
#define NODES 600
#define NODE_STRIDE 4160
#define STEPS 400
#define SLOTS 4096
#define KEYS 2048
#define HASH_MULT 0x9e3779b97f4a7c15

// expected results
#define WALK_SUM 562600
#define WALK_XOR 1200
#define WALK_END (NODE_STRIDE * STEPS)
#define HASH_SUM 14687232
#define HASH_MISSES 2048

// A measurement program replaces the plain call of the walk.
#ifndef CHASE_MEASURE
#define CHASE_MEASURE(walk) call walk
#endif

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -16
  sd ra, 8(sp)

  // LIST
  li TESTNUM, 1
  la s0, nodes
  mv t2, s0
  li t0, 0
  li t1, NODES
  li t5, NODE_STRIDE
1:
  add t3, t2, t5
  sd t3, 0(t2)
  slli t4, t0, 3
  sub t4, t4, t0
  addi t4, t4, 3
  sd t4, 8(t2)
  mv t2, t3
  addi t0, t0, 1
  bne t0, t1, 1b
  sub t2, t2, t5
  sd s0, 0(t2)

  // HASH TABLE, keys 1 to 2,048 inserted, then 1 to 4,096 looked up
  li TESTNUM, 2
  la s1, table
  li s5, HASH_MULT
  li s6, SLOTS - 1
  li a0, 1
  li a1, KEYS + 1
2:
  mul t0, a0, s5
  srli t0, t0, 52
3:
  slli t1, t0, 4
  add t1, t1, s1
  ld t2, 0(t1)
  beqz t2, 4f
  addi t0, t0, 1
  and t0, t0, s6
  j 3b
4:
  sd a0, 0(t1)
  slli t3, a0, 3
  sub t3, t3, a0
  sd t3, 8(t1)
  addi a0, a0, 1
  bne a0, a1, 2b

  li a0, 1
  li a1, 2 * KEYS + 1
  li a2, 0
  li a3, 0
5:
  mul t0, a0, s5
  srli t0, t0, 52
6:
  slli t1, t0, 4
  add t1, t1, s1
  ld t2, 0(t1)
  beqz t2, 8f
  beq t2, a0, 7f
  addi t0, t0, 1
  and t0, t0, s6
  j 6b
7:
  ld t3, 8(t1)
  add a2, a2, t3
  j 9f
8:
  addi a3, a3, 1
9:
  addi a0, a0, 1
  bne a0, a1, 5b
  OOE_CHECK(a2, HASH_SUM)
  li TESTNUM, 3
  OOE_CHECK(a3, HASH_MISSES)

  // WALK
  CHASE_MEASURE(chase_walk)
  li TESTNUM, 4
  OOE_CHECK(s2, WALK_SUM)
  li TESTNUM, 5
  OOE_CHECK(s3, WALK_XOR)
  li TESTNUM, 6
  sub s4, s4, s0
  OOE_CHECK(s4, WALK_END)

  ld ra, 8(sp)
  addi sp, sp, 16
  ret

// The results leave in s2 to s4, because a measurement takes the temporaries.
chase_walk:
  mv x23, s0
  li x24, STEPS
  li x6, 0
  li x7, 0
1:
  ld x23, 0(x23)
  ld x5, 8(x23)
  add x6, x6, x5
  xor x7, x7, x5
  addi x24, x24, -1
  bne x24, x0, 1b
  mv s2, x6
  mv s3, x7
  mv s4, x23
  ret

  .bss
  .align 12
nodes:
  .fill NODES * NODE_STRIDE / 8, 8, 0
  .align 6
table:
  .fill SLOTS * 2, 8, 0
