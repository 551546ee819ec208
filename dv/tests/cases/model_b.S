// Case (b) of the replay protocol: a predicted load A on a late base returns wrong data, a predicted load P on A fails its check, and P's real data must not wake P's consumer while P still holds A's tag. Needs address prediction with predicted accesses in the engine.
#include "ooe_test.h"

// A reads line j of the first table through an index that climbs by one line
// and jumps 37 lines ahead on every eighth entry. Line j holds the offset of
// line j of the second table, whose line k holds 11k + 5, so P climbs and
// jumps with A and both predictions fail together.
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
  la s1, rb_index
  la s2, rb_first
  la s6, rb_second
  li t0, 0
1:
  INDEX(t0, t1, t2)
  slli t3, t1, 6
  slli t4, t0, 3
  add t4, t4, s1
  sd t3, 0(t4)
  slli t3, t0, 6
  add t4, t3, s2
  sd t3, 0(t4)
  add t4, t3, s6
  li t5, 11
  mul t5, t5, t0
  addi t5, t5, 5
  sd t5, 0(t4)
  addi t0, t0, 1
  li t5, ENTRIES
  bne t0, t5, 1b

  li TESTNUM, 2
  li s3, 0
  li s7, PASSES
2:
  mv s5, s1
  li s8, ENTRIES
3:
  ld t0, 0(s5)
  add t0, t0, s2
  ld a0, 0(t0)
  add t1, a0, s6
  ld a1, 0(t1)
  addi a2, a1, 7
  add s3, s3, a2
  addi s5, s5, 8
  addi s8, s8, -1
  bnez s8, 3b
  addi s7, s7, -1
  bnez s7, 2b

  // expected sum from the index formula
  li TESTNUM, 3
  li t0, 0
  li t4, 0
4:
  INDEX(t0, t1, t2)
  li t3, 11
  mul t3, t3, t1
  addi t3, t3, 12
  add t4, t4, t3
  addi t0, t0, 1
  li t3, ENTRIES
  bne t0, t3, 4b
  li t0, PASSES
  mul t4, t4, t0
  OOE_CHECK_REG(s3, t4)
  ret

  .bss
  .align 6
rb_index:
  .fill ENTRIES, 8, 0
rb_first:
  .fill ENTRIES * 8, 8, 0
rb_second:
  .fill ENTRIES * 8, 8, 0
