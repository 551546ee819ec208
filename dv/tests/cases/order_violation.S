#include "ooe_test.h"

// A store whose address comes late and a younger load of the same word that
// runs ahead of it. The load reads stale memory, the store's ordering check
// marks it, and the load is fetched again at commit. Every step stores a new
// value, so a stale load that retires fails the check. The late address comes
// from a divide followed by an add chain of a different length in every step,
// or from a load that misses.

  // divide, add chain, store, load of the same word
  .macro divide_step delay
  addi s7, s7, 1
  divu t0, s5, s6
  mv t3, t0
  .rept \delay
  addi t3, t3, 0
  .endr
  add t2, a0, t3
  sd s7, 0(t2)
  ld a5, 0(a0)
  OOE_CHECK_REG(a5, s7)
  .endm

  // word store into the upper half of the doubleword that the load reads
  .macro partial_step delay
  addi s7, s7, 1
  divu t0, s5, s6
  mv t3, t0
  .rept \delay
  addi t3, t3, 0
  .endr
  add t2, a0, t3
  sw s7, 12(t2)
  ld a5, 8(a0)
  srli a5, a5, 32
  slli t4, s7, 32
  srli t4, t4, 32
  OOE_CHECK_REG(a5, t4)
  .endm

  // the store's offset is read from a line that misses
  .macro miss_step
  addi s7, s7, 1
  ld t0, 0(s3)
  addi s3, s3, 64
  add t2, a0, t0
  sd s7, 16(t2)
  ld a5, 16(a0)
  OOE_CHECK_REG(a5, s7)
  .endm

  // an even younger store to the word forwards to the load, so no violation
  .macro younger_step delay
  addi s7, s7, 1
  divu t0, s5, s6
  mv t3, t0
  .rept \delay
  addi t3, t3, 0
  .endr
  add t2, a0, t3
  sd s7, 24(t2)
  addi t4, s7, 100
  sd t4, 24(a0)
  ld a5, 24(a0)
  OOE_CHECK_REG(a5, t4)
  .endm

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la a0, order_line
  la s3, cold_lines
  li s5, 3
  li s6, 1000000007
  li s7, 0x100
  li s8, 2

  // two passes, the first one warms the line
sweep:
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  divide_step \delay
  .endr
  mv s9, s7
  li TESTNUM, 2
  .irp delay, 0, 2, 4, 6, 8, 10, 12
  partial_step \delay
  .endr
  li TESTNUM, 3
  .rept 16
  miss_step
  .endr
  li TESTNUM, 4
  .irp delay, 0, 3, 6, 9, 12
  younger_step \delay
  .endr
  li TESTNUM, 1
  addi s8, s8, -1
  bnez s8, sweep

  // the last values are in memory
  li TESTNUM, 5
  fence
  ld t0, 0(a0)
  OOE_CHECK_REG(t0, s9)
  ld t0, 24(a0)
  addi t1, s7, 100
  OOE_CHECK_REG(t0, t1)
  ret

  .bss
  .align 6
order_line:
  .skip 64
  .align 6
cold_lines:
  .skip 32 * 64
