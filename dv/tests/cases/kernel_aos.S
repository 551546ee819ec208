#include "ooe_test.h"

// Array of 512 structures of four longs (16 KiB), stepped four times. The
// loops are gcc -O2 output for
//   struct particle { long x, y, vx, vy; };
//   void aos_init(struct particle *p, long n)
//   { for (long i = 0; i < n; i++) { p[i].x = i; p[i].y = 2 * i;
//                                    p[i].vx = i & 7; p[i].vy = 5 - (i & 3); } }
//   long aos_step(struct particle *p, long n)
//   { long s = 0;
//     for (long i = 0; i < n; i++) { p[i].x += p[i].vx; p[i].y += p[i].vy;
//                                    s += p[i].x ^ p[i].y; }
//     return s; }
#define PARTICLES 512
#define STEPS 4

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  li TESTNUM, 1
  la a0, particles
  li a1, PARTICLES
  call aos_init

  li TESTNUM, 2
  li s0, STEPS
  li s1, 0
1:
  la a0, particles
  li a1, PARTICLES
  call aos_step
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  OOE_CHECK(s1, 1059840)

  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

aos_init:
  ble a1, zero, 2f
  li a5, 0
  li a6, 5
1:
  andi a4, a5, 3
  slli a2, a5, 1
  andi a3, a5, 7
  sub a4, a6, a4
  sd a5, 0(a0)
  sd a4, 24(a0)
  sd a2, 8(a0)
  sd a3, 16(a0)
  addi a5, a5, 1
  addi a0, a0, 32
  bne a1, a5, 1b
2:
  ret

aos_step:
  ble a1, zero, 2f
  slli a1, a1, 5
  mv a5, a0
  add a6, a0, a1
  li a0, 0
1:
  ld a4, 0(a5)
  ld a3, 8(a5)
  ld a1, 16(a5)
  ld a2, 24(a5)
  addi a5, a5, 32
  add a4, a4, a1
  add a3, a3, a2
  sd a4, -32(a5)
  sd a3, -24(a5)
  xor a4, a4, a3
  add a0, a0, a4
  bne a6, a5, 1b
  ret
2:
  li a0, 0
  ret

  .bss
  .align 12
particles:
  .fill PARTICLES * 4, 8, 0
