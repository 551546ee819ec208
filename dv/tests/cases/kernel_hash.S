#include "ooe_test.h"

// Open-addressing hash table of 2,048 slots (key, value), filled with keys
// 1 to 1,000 and probed for keys 1 to 2,000.
#define SLOTS 2048
#define HASH_MULT 0x9e3779b97f4a7c15

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, table
  li s1, HASH_MULT
  li s2, SLOTS - 1

  li a0, 1
  li a1, 1001
1:
  mul t0, a0, s1
  srli t0, t0, 53
2:
  slli t1, t0, 4
  add t1, t1, s0
  ld t2, 0(t1)
  beqz t2, 3f
  addi t0, t0, 1
  and t0, t0, s2
  j 2b
3:
  sd a0, 0(t1)
  slli t3, a0, 3
  sub t3, t3, a0
  sd t3, 8(t1)
  addi a0, a0, 1
  bne a0, a1, 1b

  // lookups: hits add their value, misses count
  li TESTNUM, 2
  li a0, 1
  li a1, 2001
  li a2, 0
  li a3, 0
4:
  mul t0, a0, s1
  srli t0, t0, 53
5:
  slli t1, t0, 4
  add t1, t1, s0
  ld t2, 0(t1)
  beqz t2, 7f
  beq t2, a0, 6f
  addi t0, t0, 1
  and t0, t0, s2
  j 5b
6:
  ld t3, 8(t1)
  add a2, a2, t3
  j 8f
7:
  addi a3, a3, 1
8:
  addi a0, a0, 1
  bne a0, a1, 4b
  OOE_CHECK(a2, 3503500)
  li TESTNUM, 3
  OOE_CHECK(a3, 1000)
  ret

  .bss
  .align 12
table:
  .fill SLOTS * 2, 8, 0
