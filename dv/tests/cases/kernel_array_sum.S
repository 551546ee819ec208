#include "ooe_test.h"

// Sum of a 2,048-element array (16 KiB), four passes. The loops are gcc -O2
// output for
//   void array_fill(long *a, long n) { for (long i = 0; i < n; i++) a[i] = 3 * i + 1; }
//   long array_sum(const long *a, long n)
//   { long s = 0; for (long i = 0; i < n; i++) s += a[i]; return s; }
#define ELEMENTS 2048
#define PASSES 4

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  li TESTNUM, 1
  la a0, array
  li a1, ELEMENTS
  call array_fill

  li TESTNUM, 2
  li s0, PASSES
  li s1, 0
1:
  la a0, array
  li a1, ELEMENTS
  call array_sum
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  OOE_CHECK(s1, 25161728)

  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

array_fill:
  ble a1, zero, 2f
  sh3add a1, a1, a0
  li a5, 1
1:
  sd a5, 0(a0)
  addi a0, a0, 8
  addi a5, a5, 3
  bne a0, a1, 1b
2:
  li a0, 0
  ret

array_sum:
  ble a1, zero, 2f
  mv a5, a0
  sh3add a1, a1, a0
  li a0, 0
1:
  ld a4, 0(a5)
  addi a5, a5, 8
  add a0, a0, a4
  bne a5, a1, 1b
  ret
2:
  li a0, 0
  ret

  .bss
  .align 12
array:
  .fill ELEMENTS, 8, 0
