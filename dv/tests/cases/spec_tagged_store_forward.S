#include "ooe_test.h"

// A store of a hit-speculated load's value holds a pending tag in the store
// queue, and a younger load of the same bytes must not take its data until
// the store's vector is empty.
//
// Each step reads an index (A) on a base that a multiply chain delays, a
// line through that index (P, predicted on a stride of one line that jumps
// 37 lines ahead on every eighth entry), and a table entry through the
// pointer that the line holds (H, on a scattered address, so it is
// hit-speculated). H passes its check while P's tag is pending, so its own
// tag stays pending too, and the store of its value to one of four slots
// holds both tags. The slot is read back as a whole and as its upper half on
// a base from a second multiply chain, whose length changes from step to
// step, so the loads search the store queue at different points of the
// store's wait. The read-back loads hold no tag of the chain, so a wrong
// prediction of P reissues the store but not them.
#define ENTRIES 256
#define TABLE   1024
#define PASSES  2
#define A_DELAY 4

#define INDEX(i, j, tmp) \
  andi tmp, i, 7; \
  addi tmp, tmp, -7; \
  seqz tmp, tmp; \
  li j, 37; \
  mul tmp, tmp, j; \
  add j, i, tmp; \
  andi j, j, ENTRIES - 1

// table entry that line j points at
#define SCATTER(j, k, tmp) \
  mul k, j, j; \
  li tmp, 5; \
  mul k, k, tmp; \
  slli tmp, j, 1; \
  add k, k, tmp; \
  add k, k, j; \
  addi k, k, 7; \
  andi k, k, TABLE - 1

// table entry k holds k << 32 | (3k + 1)
#define ENTRY(k, v, tmp) \
  li tmp, 3; \
  mul v, k, tmp; \
  addi v, v, 1; \
  slli tmp, k, 32; \
  or v, v, tmp

// one step: s5 walks the index array, s9 holds 1, s10 the slot base
.macro STEP delay
  mv t2, s5
  .rept A_DELAY
  mul t2, t2, s9
  .endr
  ld t0, 0(t2)
  add t0, t0, s2
  ld t1, 0(t0)
  ld a0, 0(t1)
  andi t3, s5, 24
  add t3, t3, s10
  sd a0, 0(t3)
  .rept \delay
  mul t3, t3, s9
  .endr
  ld a1, 0(t3)
  lw a2, 4(t3)
  add s3, s3, a1
  add s4, s4, a2
  addi s5, s5, 8
.endm

  .text
  .globl ooe_main
ooe_main:
  // index, lines and table
  li TESTNUM, 1
  la s1, sf_index
  la s2, sf_lines
  la s6, sf_table
  li t0, 0
1:
  INDEX(t0, t1, t2)
  slli t3, t1, 6
  slli t4, t0, 3
  add t4, t4, s1
  sd t3, 0(t4)
  SCATTER(t0, t5, t2)
  slli t5, t5, 3
  add t5, t5, s6
  slli t3, t0, 6
  add t3, t3, s2
  sd t5, 0(t3)
  addi t0, t0, 1
  li t5, ENTRIES
  bne t0, t5, 1b
  li t0, 0
2:
  ENTRY(t0, t1, t2)
  slli t3, t0, 3
  add t3, t3, s6
  sd t1, 0(t3)
  addi t0, t0, 1
  li t5, TABLE
  bne t0, t5, 2b

  // steps, four read-back delays in turn
  li TESTNUM, 2
  la s10, sf_slots
  li s9, 1
  li s3, 0
  li s4, 0
  li s7, PASSES
3:
  mv s5, s1
  li s8, ENTRIES / 4
4:
  STEP 2
  STEP 3
  STEP 4
  STEP 6
  addi s8, s8, -1
  bnez s8, 4b
  addi s7, s7, -1
  bnez s7, 3b

  // expected sums from the formulas
  li TESTNUM, 3
  li t0, 0
  li s5, 0
  li s6, 0
5:
  INDEX(t0, t1, t2)
  SCATTER(t1, t3, t2)
  ENTRY(t3, t4, t2)
  add s5, s5, t4
  add s6, s6, t3
  addi t0, t0, 1
  li t5, ENTRIES
  bne t0, t5, 5b
  li t0, PASSES
  mul s5, s5, t0
  mul s6, s6, t0
  OOE_CHECK_REG(s3, s5)
  li TESTNUM, 4
  OOE_CHECK_REG(s4, s6)
  ret

  .bss
  .align 6
sf_slots:
  .fill 8, 8, 0
sf_index:
  .fill ENTRIES, 8, 0
sf_lines:
  .fill ENTRIES * 8, 8, 0
sf_table:
  .fill TABLE, 8, 0
