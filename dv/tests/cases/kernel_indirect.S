#include "ooe_test.h"

// Indirect sum a[idx[i]] over 2,048 elements (16 KiB of data, 8 KiB of
// 32-bit indices), four passes, with a[i] = 3i + 1 and idx[i] = (i * i + 5)
// mod 2,048. The loop is gcc -O2 output for
//   long gather(const long *a, const int *idx, long n)
//   { long s = 0; for (long i = 0; i < n; i++) s += a[idx[i]]; return s; }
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
  la a1, index
  li a2, ELEMENTS
  li a3, 0
1:
  slli a4, a3, 1
  add a4, a4, a3
  addi a4, a4, 1
  sd a4, 0(a0)
  mul a5, a3, a3
  addi a5, a5, 5
  andi a5, a5, ELEMENTS - 1
  sw a5, 0(a1)
  addi a0, a0, 8
  addi a1, a1, 4
  addi a3, a3, 1
  bne a3, a2, 1b

  li TESTNUM, 2
  li s0, PASSES
  li s1, 0
2:
  la a0, array
  la a1, index
  li a2, ELEMENTS
  call gather
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 2b
  OOE_CHECK(s1, 23760896)

  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

gather:
  mv a4, a0
  ble a2, zero, 2f
  sh2add a2, a2, a1
  li a0, 0
1:
  lw a5, 0(a1)
  addi a1, a1, 4
  sh3add a5, a5, a4
  ld a5, 0(a5)
  add a0, a0, a5
  bne a2, a1, 1b
  ret
2:
  li a0, 0
  ret

  .bss
  .align 12
array:
  .fill ELEMENTS, 8, 0
index:
  .fill ELEMENTS, 4, 0
