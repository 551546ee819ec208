#include "ooe_test.h"

// Needs address prediction and the governor's row reserve. A strided ring of
// cold nodes is chased, and each node's value feeds twenty ALU ops. With the
// chase loads predicted, their dependents issue on predicted data and hold the
// tags until the chase catches up, so the integer queues fill with issued rows.
// A multiply, a divide and a load, none of them on the chase, wait at dispatch
// behind them.
#define NODES 512
#define STRIDE 576
#define STEPS 1024
#define SIDE_WORDS 64

// expected sums
#define SUM_CHASE 0x78c800
#define SUM_DIV 0x6aec6b8f0c99f405
#define SUM_SIDE 0x27e00

  .text
  .globl ooe_main
ooe_main:
  // ring of nodes, next pointer then value 3i + 1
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
  slli t5, t0, 1
  add t5, t5, t0
  addi t5, t5, 1
  sd t5, 8(t2)
  mv t2, t3
  addi t0, t0, 1
  bne t0, t1, 1b

  // side array, 5j + 2
  la s7, side
  li t0, 0
  li t1, SIDE_WORDS
3:
  slli t2, t0, 2
  add t2, t2, t0
  addi t2, t2, 2
  slli t3, t0, 3
  add t3, t3, s7
  sd t2, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 3b
  fence

  // chase with a fan of dependents, and independent ops of every queue
  li TESTNUM, 2
  mv a0, s0
  li s1, 0
  li s2, STEPS
  li s3, 3
  li s4, 1
  li s5, 7
  li s6, 0
  li s8, 0
  li s9, 0
4:
  ld a0, 0(a0)
  ld t0, 8(a0)
  addi t1, t0, 1
  addi t2, t0, 2
  addi t3, t0, 3
  addi t4, t0, 4
  addi t5, t0, 5
  addi t6, t0, 6
  addi a1, t0, 7
  addi a2, t0, 8
  addi a3, t0, 9
  addi a4, t0, 10
  add t1, t1, t2
  add t3, t3, t4
  add t5, t5, t6
  add a1, a1, a2
  add a3, a3, a4
  add t1, t1, t3
  add t5, t5, a1
  add t1, t1, a3
  add t1, t1, t5
  add s1, s1, t1
  mul s4, s4, s3
  divu a5, s4, s5
  add s6, s6, a5
  add a6, s7, s8
  ld a7, 0(a6)
  add s9, s9, a7
  addi s8, s8, 8
  andi s8, s8, SIDE_WORDS * 8 - 1
  addi s2, s2, -1
  bnez s2, 4b

  li TESTNUM, 3
  OOE_CHECK(s1, SUM_CHASE)
  li TESTNUM, 4
  OOE_CHECK(s6, SUM_DIV)
  li TESTNUM, 5
  OOE_CHECK(s9, SUM_SIDE)
  ret

  .bss
  .align 12
nodes:
  .fill NODES * STRIDE / 8, 8, 0
side:
  .fill SIDE_WORDS, 8, 0
