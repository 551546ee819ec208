#include "ooe_test.h"

// A store and a younger load of the same word whose addresses are computed
// about one cycle apart, in both orders. Both take their base from one divide,
// and add chains of different lengths set which of the two reaches its
// address stage first. A load in DC1 or DC2 when the store's check runs is
// found by the check, and a load one cycle behind the store sees the store in
// its own store-queue search.

  // store base after store_delay adds, load base after load_delay adds
  .macro pair_step store_delay, load_delay
  addi s7, s7, 1
  divu t0, s5, s6
  mv t3, t0
  .rept \store_delay
  addi t3, t3, 0
  .endr
  mv t4, t0
  .rept \load_delay
  addi t4, t4, 0
  .endr
  add t2, a0, t3
  add t5, a0, t4
  sd s7, 0(t2)
  ld a5, 0(t5)
  OOE_CHECK_REG(a5, s7)
  .endm

  // the same with a byte store inside the loaded word
  .macro byte_step store_delay, load_delay
  addi s7, s7, 1
  divu t0, s5, s6
  mv t3, t0
  .rept \store_delay
  addi t3, t3, 0
  .endr
  mv t4, t0
  .rept \load_delay
  addi t4, t4, 0
  .endr
  add t2, a0, t3
  add t5, a0, t4
  sb s7, 13(t2)
  lwu a5, 12(t5)
  srli a5, a5, 8
  andi a5, a5, 0xff
  andi t6, s7, 0xff
  OOE_CHECK_REG(a5, t6)
  .endm

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la a0, pair_line
  li s5, 3
  li s6, 1000000007
  li s7, 0x200
  li s8, 3

  // three passes, the first one warms the line
sweep:
  pair_step 0, 0
  pair_step 1, 0
  pair_step 0, 1
  pair_step 2, 0
  pair_step 0, 2
  pair_step 3, 0
  pair_step 0, 3
  pair_step 2, 1
  pair_step 1, 2
  pair_step 4, 3
  pair_step 3, 4
  mv s9, s7
  li TESTNUM, 2
  byte_step 0, 0
  byte_step 1, 0
  byte_step 0, 1
  byte_step 2, 0
  byte_step 0, 2
  byte_step 3, 1
  byte_step 1, 3
  li TESTNUM, 1
  addi s8, s8, -1
  bnez s8, sweep

  li TESTNUM, 3
  fence
  ld t0, 0(a0)
  OOE_CHECK_REG(t0, s9)
  ret

  .bss
  .align 6
pair_line:
  .skip 64
