#include "ooe_test.h"

// Needs memory-ordering speculation and the store-set predictor. The store's
// address comes from a divide and the younger load's base is ready, so the
// load can issue first and read the old value. The first violations flush,
// and the store-set predictor then learns to hold the load. A second pair
// writes a word and reads the doubleword around it.
#define ITERATIONS 400

// expected sums
#define SUM_FIRST 0x137b8
#define SUM_SECOND 0x1d3f8

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, slots
  sd zero, 8(s0)
  sd zero, 16(s0)
  fence
  li s4, 0
  li s5, 1
  li s6, 0
  li s7, 0
  li s8, ITERATIONS
1:
  // first pair: doubleword store and load of slot 1
  divu t1, s5, s5
  slli t1, t1, 3
  add t2, s0, t1
  sd s4, 0(t2)
  ld t3, 8(s0)
  add s6, s6, t3

  // second pair: word store into slot 2, doubleword load of it
  divu t4, s5, s5
  slli t4, t4, 4
  add t5, s0, t4
  addi t6, s4, 100
  sw t6, 4(t5)
  ld a1, 16(s0)
  srli a2, a1, 32
  add s7, s7, a2

  addi s4, s4, 1
  addi s5, s5, 1
  bne s4, s8, 1b

  li TESTNUM, 2
  OOE_CHECK(s6, SUM_FIRST)
  li TESTNUM, 3
  OOE_CHECK(s7, SUM_SECOND)
  ret

  .data
  .align 6
slots:
  .fill 8, 8, 0
