// Sequence R1 of the replay protocol: a hit-speculated load misses, its consumers were woken and are invalidated, and they must wait for the fill. Reached with hit speculation alone.
#include "ooe_test.h"

// Element i of a 64 KiB array holds i << 32 | i. Loads walk it at a stride of
// 16 bytes, so each line is one miss and three hits, and a pc whose hit
// counter follows that pattern is still hit-speculated when it misses.
#define WORDS 8192

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r1_data
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 32
  or t2, t2, t0
  slli t3, t0, 3
  add t3, t3, s0
  sd t2, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b

  // write the array out of the data cache with a second 64 KiB sweep
  la s1, r1_flush
  li t0, WORDS / 8
2:
  sd t0, 0(s1)
  addi s1, s1, 64
  addi t0, t0, -1
  bnez t0, 2b

  // consumers one and two levels behind the load, and a store of each
  li TESTNUM, 2
  mv s1, s0
  li s2, WORDS / 2
  li s3, 0
  li s4, 0
3:
  ld a0, 0(s1)
  addi a1, a0, 1
  xor a2, a1, a0
  sd a2, 8(s1)
  add s3, s3, a1
  add s4, s4, a2
  addi s1, s1, 16
  addi s2, s2, -1
  bnez s2, 3b

  // the same sums from the index alone
  li TESTNUM, 3
  li t0, 0
  li t1, WORDS
  li t4, 0
  li t5, 0
4:
  slli t2, t0, 32
  or t2, t2, t0
  addi t3, t2, 1
  add t4, t4, t3
  xor t3, t3, t2
  add t5, t5, t3
  addi t0, t0, 2
  bne t0, t1, 4b
  OOE_CHECK_REG(s3, t4)
  OOE_CHECK_REG(s4, t5)

  // the stores of the invalidated consumers
  li TESTNUM, 4
  mv s1, s0
  li s2, WORDS / 2
  li s5, 0
5:
  ld a0, 8(s1)
  add s5, s5, a0
  addi s1, s1, 16
  addi s2, s2, -1
  bnez s2, 5b
  OOE_CHECK_REG(s5, t5)
  ret

  .bss
  .align 6
r1_data:
  .fill WORDS, 8, 0
r1_flush:
  .fill WORDS, 8, 0
