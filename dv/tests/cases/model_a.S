// Case (a) of the replay protocol: a predicted load returns wrong data, a store of that data holds its tag, and a younger plain load that overlaps the store must wait until the store's vector is empty. Needs address prediction and the store-queue forwarding rule on tag vectors.
#include "ooe_test.h"

// The predicted load reads line j, which holds j << 32 | (5j + 3), through an
// index that climbs by one line and jumps 37 lines ahead on every eighth
// entry. Its value is stored to one of four slots and read back at once as a
// whole and as its upper half, so the plain loads meet the tagged store.
#define ENTRIES 512
#define PASSES 3

#define INDEX(i, j, tmp) \
  andi tmp, i, 7; \
  addi tmp, tmp, -7; \
  seqz tmp, tmp; \
  li j, 37; \
  mul tmp, tmp, j; \
  add j, i, tmp; \
  andi j, j, ENTRIES - 1

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s1, ra_index
  la s2, ra_lines
  li t0, 0
1:
  INDEX(t0, t1, t2)
  slli t3, t1, 6
  slli t4, t0, 3
  add t4, t4, s1
  sd t3, 0(t4)
  slli t3, t0, 6
  add t3, t3, s2
  li t5, 5
  mul t5, t5, t0
  addi t5, t5, 3
  slli t6, t0, 32
  or t5, t5, t6
  sd t5, 0(t3)
  addi t0, t0, 1
  li t5, ENTRIES
  bne t0, t5, 1b

  li TESTNUM, 2
  la s6, ra_slots
  li s3, 0
  li s4, 0
  li s7, PASSES
2:
  mv s5, s1
  li s8, ENTRIES
3:
  ld t0, 0(s5)
  add t0, t0, s2
  ld a0, 0(t0)
  andi t1, s8, 3
  slli t1, t1, 3
  add t1, t1, s6
  sd a0, 0(t1)
  lw a1, 4(t1)
  ld a2, 0(t1)
  add s3, s3, a1
  add s4, s4, a2
  addi s5, s5, 8
  addi s8, s8, -1
  bnez s8, 3b
  addi s7, s7, -1
  bnez s7, 2b

  // expected sums from the index formula
  li TESTNUM, 3
  li t0, 0
  li t4, 0
  li t6, 0
4:
  INDEX(t0, t1, t2)
  add t4, t4, t1
  li t3, 5
  mul t3, t3, t1
  addi t3, t3, 3
  slli t5, t1, 32
  or t3, t3, t5
  add t6, t6, t3
  addi t0, t0, 1
  li t3, ENTRIES
  bne t0, t3, 4b
  li t0, PASSES
  mul t4, t4, t0
  mul t6, t6, t0
  OOE_CHECK_REG(s3, t4)
  OOE_CHECK_REG(s4, t6)
  ret

  .bss
  .align 6
ra_slots:
  .fill 8, 8, 0
ra_index:
  .fill ENTRIES, 8, 0
ra_lines:
  .fill ENTRIES * 8, 8, 0
