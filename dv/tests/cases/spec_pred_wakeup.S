#include "ooe_test.h"

// Needs address prediction. In the first loop each load takes its base from
// the shift and add just before it, so it is predicted, and its row is
// selected close to the cycle in which its predicted access delivers, before
// it, in it or after it. Its consumers are woken by the access or by the
// counter of its select.
//
// In the second loop load A takes its base from a table walked over cold
// lines, so it is predicted and verified only after a miss. Its prediction
// follows an 8-byte stride that breaks every eighth step, and at a break the
// predicted data is a pointer on the stride of load P, which is predicted on
// A. Such a P can pass its check on the wrong base and wake its consumers.
// When A then fails, P must fail on its real address, so that its consumers
// reissue. Each loop runs between two mcycle reads, so the testbench's cycle
// accounting covers it.
#define STEPS 512
#define CHASE_STEPS 256
#define FAR_OFFSET 0x1000

  .text
  .globl ooe_main
ooe_main:
  // second loop offsets, written first so that the first loop's data evicts them
  li TESTNUM, 1
  la s3, offsets
  li t0, 0
  li t1, CHASE_STEPS
  li t6, FAR_OFFSET
1:
  slli t2, t0, 6
  add t3, t2, s3
  andi t4, t0, 7
  addi t4, t4, -7
  seqz t4, t4
  mul t4, t4, t6
  sd t4, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b

  // first loop data: one word per line, 5i + 3, the size of the cache
  la s1, near_data
  li t0, 0
  li t1, STEPS
2:
  slli t2, t0, 6
  add t2, t2, s1
  slli t3, t0, 2
  add t3, t3, t0
  addi t3, t3, 3
  sd t3, 0(t2)
  addi t0, t0, 1
  bne t0, t1, 2b
  fence

  // first loop: base from the ops before the load
  li TESTNUM, 2
  li s4, 0
  li s5, STEPS
  li s6, 0
  csrr t5, mcycle
3:
  slli t0, s4, 6
  add t0, t0, s1
  ld t1, 0(t0)
  add t2, t1, s4
  xor t3, t2, t1
  add s6, s6, t3
  addi s4, s4, 1
  bne s4, s5, 3b
  csrr t5, mcycle

  // reference: the sum of ((5i + 3 + i) ^ (5i + 3)) by arithmetic alone
  li s4, 0
  li s8, 0
4:
  slli t1, s4, 2
  add t1, t1, s4
  addi t1, t1, 3
  add t2, t1, s4
  xor t3, t2, t1
  add s8, s8, t3
  addi s4, s4, 1
  bne s4, s5, 4b
  OOE_CHECK_REG(s6, s8)

  // second loop pointers and the two data regions
  la s2, pointers
  la a4, data
  la a5, far_data
  li t0, 0
  li t1, CHASE_STEPS
  li t6, FAR_OFFSET
1:
  slli t2, t0, 3
  add t3, t2, s2
  add t5, t2, a4
  sd t5, 0(t3)
  add t3, t3, t6
  add t5, t2, a5
  sd t5, 0(t3)
  add t3, t2, a4
  slli t5, t0, 1
  add t5, t5, t0
  addi t5, t5, 1
  sd t5, 0(t3)
  add t3, t2, a5
  slli t5, t0, 3
  sub t5, t5, t0
  addi t5, t5, 5
  sd t5, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  // second loop: A on a cold table, P on A
  li TESTNUM, 3
  la s3, offsets
  li s4, 0
  li s5, CHASE_STEPS
  li s6, 0
  csrr t5, mcycle
5:
  ld a1, 0(s3)
  add a2, s2, a1
  ld a0, 0(a2)
  ld t1, 0(a0)
  add t2, t1, s4
  xor t3, t2, t1
  add s6, s6, t3
  addi s2, s2, 8
  addi s3, s3, 64
  addi s4, s4, 1
  bne s4, s5, 5b
  csrr t5, mcycle

  // reference: 7i + 5 on every eighth step, 3i + 1 otherwise
  li s4, 0
  li s8, 0
6:
  andi t0, s4, 7
  addi t0, t0, -7
  beqz t0, 7f
  slli t1, s4, 1
  add t1, t1, s4
  addi t1, t1, 1
  j 8f
7:
  slli t1, s4, 3
  sub t1, t1, s4
  addi t1, t1, 5
8:
  add t2, t1, s4
  xor t3, t2, t1
  add s8, s8, t3
  addi s4, s4, 1
  bne s4, s5, 6b
  OOE_CHECK_REG(s6, s8)
  ret

  .bss
  .align 12
near_data:
  .fill STEPS * 8, 8, 0
offsets:
  .fill CHASE_STEPS * 8, 8, 0
pointers:
  .fill CHASE_STEPS + FAR_OFFSET / 8, 8, 0
data:
  .fill CHASE_STEPS, 8, 0
far_data:
  .fill CHASE_STEPS, 8, 0
