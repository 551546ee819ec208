#include "ooe_test.h"

// Event records of four longs taken in order from a pool of 768 (24 KiB) and
// linked through their next fields, so the pointer chase steps 32 bytes at a
// time. The list is walked four times. The loops are gcc -O2 output for
//   struct event { struct event *next; long stamp, value, flags; };
//   void pool_init(struct event *e, long n)
//   { for (long i = 0; i < n; i++) { e[i].next = i + 1 < n ? &e[i + 1] : 0;
//                                    e[i].stamp = 16 * i; e[i].value = (13 * i) & 255;
//                                    e[i].flags = i & 3; } }
//   long pool_walk(struct event *p)
//   { long s = 0; for (; p; p = p->next) s += p->value ^ p->flags; return s; }
#define EVENTS 768
#define WALKS 4

// expected sum
#define SUM_WALKS 387072

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  li TESTNUM, 1
  la a0, events
  li a1, EVENTS
  call pool_init

  li TESTNUM, 2
  li s0, WALKS
  li s1, 0
1:
  la a0, events
  call pool_walk
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  OOE_CHECK(s1, SUM_WALKS)

  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

pool_init:
  ble a1, zero, 3f
  li a4, 1
  beq a1, a4, 4f
  addi a5, a0, 32
  li a2, 13
  li a3, 0
  li a6, 0
  li a7, 0
2:
  sd a7, -16(a5)
  sd a6, -8(a5)
  sd a3, -24(a5)
  sd a5, -32(a5)
  andi a6, a4, 3
  addi a4, a4, 1
  andi a7, a2, 255
  addi a5, a5, 32
  addi a3, a3, 16
  addi a2, a2, 13
  bne a4, a1, 2b
  addi a1, a1, -1
  slli a5, a1, 5
  add a0, a0, a5
  slli a1, a1, 4
  sd zero, 0(a0)
  sd a7, 16(a0)
  sd a6, 24(a0)
  sd a1, 8(a0)
3:
  ret
4:
  addi a1, a1, -1
  slli a5, a1, 5
  add a0, a0, a5
  li a6, 0
  li a7, 0
  slli a1, a1, 4
  sd zero, 0(a0)
  sd a7, 16(a0)
  sd a6, 24(a0)
  sd a1, 8(a0)
  ret

pool_walk:
  mv a5, a0
  li a0, 0
  beq a5, zero, 6f
5:
  ld a4, 16(a5)
  ld a3, 24(a5)
  ld a5, 0(a5)
  xor a4, a4, a3
  add a0, a0, a4
  bne a5, zero, 5b
  ret
6:
  ret

  .bss
  .align 12
events:
  .fill EVENTS * 4, 8, 0
