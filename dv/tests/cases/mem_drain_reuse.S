#include "ooe_test.h"

// A halfword load partly overlaps an older byte store, so it must wait until
// that store leaves the store queue. The load first waits for the address of
// a second store, which comes from an add chain of a different length in every
// step. In one step the load searches the store queue in the cycle before the
// byte store leaves it, and the store queue is full, so the entry is given to
// a younger store in the next cycle.
#define FILL_STORES 40

  // one step: divide, byte store, add chain, second store, load, filler
  .macro drain_step delay
  fence
  divu t0, s5, s6
  add t2, a0, t0
  sb s7, 0(t2)
  mv t3, t0
  .rept \delay
  addi t3, t3, 8
  .endr
  add t4, a1, t3
  sd s7, 0(t4)
  lhu a5, 0(a0)
  .set offset, 0
  .rept FILL_STORES
  sd zero, offset(s2)
  .set offset, offset + 8
  .endr
  OOE_CHECK(a5, 0x5a)
  .endm

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la a0, byte_line
  la a1, chain_lines
  la s2, fill_lines
  li s5, 3
  li s6, 1000000007
  li s7, 0x3c5a
  li s8, 2

  // two passes, the first one warms the lines
sweep:
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  drain_step \delay
  .endr
  addi s8, s8, -1
  bnez s8, sweep

  // the byte store landed and its neighbour is untouched
  li TESTNUM, 2
  ld t0, 0(a0)
  OOE_CHECK(t0, 0x5a)
  ret

  .bss
  .align 6
byte_line:
  .skip 64
chain_lines:
  .skip 320
  .align 6
fill_lines:
  .skip FILL_STORES * 8
