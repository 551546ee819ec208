// Sequence R3 of the replay protocol: a tag verifies in the cycle that an op on its register is renamed, or that a branch on it takes or restores a checkpoint, and a stale copy of the freed tag would hang a later load. Reached with hit speculation and the collapsed graph table.
#include "ooe_test.h"

// 256 xorshift values are loaded again and again from a table that stays in
// the data cache. The use of each load comes 0 to 7 ops behind it, so the
// verification of its tag falls on every rename cycle and checkpoint of the
// use, and half of the branches on the values mispredict. Every value is
// also made again in registers, which gives the expected sums.
#define ENTRIES 256
#define PASSES 6

#define STEP(offset, gap) \
  ld a0, offset(s1); \
  .rept gap; \
  addi t3, t3, 1; \
  .endr; \
  andi a1, a0, 16; \
  beqz a1, 1f; \
  addi s5, s5, 1; \
1:; \
  add s3, s3, a0

#define XORSHIFT(r, tmp) \
  slli tmp, r, 13; \
  xor r, r, tmp; \
  srli tmp, r, 7; \
  xor r, r, tmp; \
  slli tmp, r, 17; \
  xor r, r, tmp

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r3_table
  li a0, 0x2545f4914f6cdd1d
  li t0, ENTRIES
  mv s1, s0
1:
  XORSHIFT(a0, t1)
  sd a0, 0(s1)
  addi s1, s1, 8
  addi t0, t0, -1
  bnez t0, 1b

  li TESTNUM, 2
  li s3, 0
  li s5, 0
  li t3, 0
  li s6, PASSES
2:
  mv s1, s0
  li s2, ENTRIES / 8
3:
  STEP(0, 0)
  STEP(8, 1)
  STEP(16, 2)
  STEP(24, 3)
  STEP(32, 4)
  STEP(40, 5)
  STEP(48, 6)
  STEP(56, 7)
  addi s1, s1, 64
  addi s2, s2, -1
  bnez s2, 3b
  addi s6, s6, -1
  bnez s6, 2b

  // expected sums from the registers alone
  li TESTNUM, 3
  li a0, 0x2545f4914f6cdd1d
  li t0, ENTRIES
  li t4, 0
  li t5, 0
4:
  XORSHIFT(a0, t1)
  add t4, t4, a0
  srli t2, a0, 4
  andi t2, t2, 1
  add t5, t5, t2
  addi t0, t0, -1
  bnez t0, 4b
  li t0, PASSES
  mul t4, t4, t0
  mul t5, t5, t0
  OOE_CHECK_REG(s3, t4)
  OOE_CHECK_REG(s5, t5)
  OOE_CHECK(t3, PASSES * (ENTRIES / 8) * 28)
  ret

  .bss
  .align 6
r3_table:
  .fill ENTRIES, 8, 0
