#include "ooe_test.h"

// Two-array update y += 3 * x over 1,024 elements each (16 KiB), four passes,
// then the sum of y. The update loop is gcc -O2 output for
//   void axpy(long *y, const long *x, long k, long n)
//   { for (long i = 0; i < n; i++) y[i] += k * x[i]; }
#define ELEMENTS 1024
#define PASSES 4

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)

  // x[i] = 3i + 1, y[i] = i
  li TESTNUM, 1
  la a0, array_x
  la a1, array_y
  li a2, ELEMENTS
  li a3, 0
1:
  slli a4, a3, 1
  add a4, a4, a3
  addi a4, a4, 1
  sd a4, 0(a0)
  sd a3, 0(a1)
  addi a0, a0, 8
  addi a1, a1, 8
  addi a3, a3, 1
  bne a3, a2, 1b

  li TESTNUM, 2
  li s0, PASSES
2:
  la a0, array_y
  la a1, array_x
  li a2, 3
  li a3, ELEMENTS
  call axpy
  addi s0, s0, -1
  bnez s0, 2b

  la a0, array_y
  li a1, ELEMENTS
  li a2, 0
3:
  ld a3, 0(a0)
  add a2, a2, a3
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 3b
  OOE_CHECK(a2, 19392000)

  ld ra, 24(sp)
  ld s0, 16(sp)
  addi sp, sp, 32
  ret

axpy:
  ble a3, zero, 2f
  sh3add a3, a3, a0
1:
  ld a4, 0(a1)
  ld a5, 0(a0)
  addi a0, a0, 8
  mul a4, a2, a4
  addi a1, a1, 8
  add a5, a5, a4
  sd a5, -8(a0)
  bne a0, a3, 1b
2:
  ret

  .bss
  .align 12
array_x:
  .fill ELEMENTS, 8, 0
array_y:
  .fill ELEMENTS, 8, 0
