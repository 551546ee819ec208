#include "ooe_test.h"

// Stores that overlap on the same bytes, then FENCE.I. At each FENCE.I the
// testbench compares every line that a store or a writeback touched with the
// ISA model, so the younger store's bytes must be in memory.
#define LINES 1024

  .text
  .globl ooe_main
ooe_main:
  li s0, 0x80200000

  // two stores to one byte, the younger narrower, in every line of 64 KiB
  li TESTNUM, 1
  mv t0, s0
  li t1, LINES
1:
  sd t1, 0(t0)
  sb t1, 0(t0)
  sh t1, 6(t0)
  sw t1, 4(t0)
  sb zero, 5(t0)
  sd t1, 56(t0)
  sh zero, 60(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 1b
  fence.i

  // the same bytes from a region 32 KiB further, which evicts the dirty lines
  // of the first half, then the younger wide store over older narrow ones
  li TESTNUM, 2
  li t2, 0x8000
  add t0, s0, t2
  li t1, LINES
2:
  sb t1, 3(t0)
  sh t1, 2(t0)
  sw t1, 0(t0)
  sd t1, 0(t0)
  sb t1, 7(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 2b
  fence.i

  // a store and a load to one byte in the same group, then the image again
  li TESTNUM, 3
  mv t0, s0
  li t1, 256
3:
  sb t1, 9(t0)
  lbu t2, 9(t0)
  andi t3, t1, 0xff
  bne t2, t3, 4f
  sb t2, 10(t0)
  addi t0, t0, 128
  addi t1, t1, -1
  bnez t1, 3b
  fence.i
  ret
4:
  j ooe_fail
