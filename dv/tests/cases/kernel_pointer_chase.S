#include "ooe_test.h"

// A linked list of 1,024 nodes, one per line, in the order next = (i * 389 + 17)
// mod 1024, chased for 3,000 steps. Node i holds 3i + 1.
#define NODES 1024

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, nodes
  li t0, 0
  li t1, NODES
  li t5, 389
1:
  mul t2, t0, t5
  addi t2, t2, 17
  andi t2, t2, NODES - 1
  slli t2, t2, 6
  add t2, t2, s0
  slli t3, t0, 6
  add t3, t3, s0
  sd t2, 0(t3)
  slli t4, t0, 1
  add t4, t4, t0
  addi t4, t4, 1
  sd t4, 8(t3)
  addi t0, t0, 1
  bne t0, t1, 1b

  li TESTNUM, 2
  mv t2, s0
  li t0, 3000
  li a0, 0
2:
  ld t3, 8(t2)
  ld t2, 0(t2)
  add a0, a0, t3
  addi t0, t0, -1
  bnez t0, 2b
  OOE_CHECK(a0, 4604292)

  // a second chase with a dependent store on each node
  li TESTNUM, 3
  mv t2, s0
  li t0, 500
3:
  ld t3, 8(t2)
  addi t3, t3, 1
  sd t3, 8(t2)
  ld t2, 0(t2)
  addi t0, t0, -1
  bnez t0, 3b
  ld a0, 8(s0)
  OOE_CHECK(a0, 2)
  ret

  .bss
  .align 12
nodes:
  .fill NODES * 8, 8, 0
