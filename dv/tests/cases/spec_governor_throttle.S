#include "ooe_test.h"

// Needs the governor. The first phase loads from random lines of a 4 MiB
// region, so nearly every hit-speculated load misses and its dependents are
// replayed, and the replay rate should raise the throttle level. The second
// phase loads from a warm 2 KiB array, every load hits, and the level should
// fall back to 0 within two windows.
#define MISS_LOADS 3000
#define HIT_LOADS 6000
#define REGION_MASK 0x3fffc0
#define HIT_WORDS 256

// expected sums
#define SUM_MISS 0x872df7eac2c5c0c8
#define SUM_HIT 0x254e6f669af178e0

  .text
  .globl ooe_main
ooe_main:
  // the hit array, 3j + 2, read once to warm it
  li TESTNUM, 1
  la s1, hits
  li t0, 0
  li t1, HIT_WORDS
1:
  slli t2, t0, 1
  add t2, t2, t0
  addi t2, t2, 2
  slli t3, t0, 3
  add t3, t3, s1
  sd t2, 0(t3)
  ld t4, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  // miss phase, the region is never written and reads as zero
  li TESTNUM, 2
  la s0, region
  li s2, 0x5851f42d4c957f2d
  li s3, 0x14057b7ef767814f
  li s4, 7
  li s5, MISS_LOADS
  li s6, 0
  li t6, REGION_MASK
2:
  mul s4, s4, s2
  add s4, s4, s3
  srli t0, s4, 24
  and t0, t0, t6
  add t0, t0, s0
  ld t1, 0(t0)
  add t2, t1, s5
  xor t3, t2, s6
  slli t4, t3, 1
  add s6, s6, t4
  addi s5, s5, -1
  bnez s5, 2b

  // hit phase
  li TESTNUM, 3
  li s5, HIT_LOADS
  li s7, 0
  li s8, 0
3:
  add t0, s1, s8
  ld t1, 0(t0)
  add t2, t1, s5
  xor t3, t2, s7
  slli t4, t3, 1
  add s7, s7, t4
  addi s8, s8, 8
  andi s8, s8, HIT_WORDS * 8 - 1
  addi s5, s5, -1
  bnez s5, 3b

  li TESTNUM, 4
  OOE_CHECK(s6, SUM_MISS)
  li TESTNUM, 5
  OOE_CHECK(s7, SUM_HIT)
  ret

  .bss
  .align 12
hits:
  .fill HIT_WORDS, 8, 0
  .align 12
region:
  .fill REGION_MASK / 8 + 8, 8, 0
