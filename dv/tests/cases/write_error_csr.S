#include "ooe_test.h"

// The testbench answers every writeback of WRITE_ERROR_LINE with SLVERR. Each
// round dirties that line once, evicts it with stores to fresh lines of the
// same set, and then swaps zero into mooestatus back to back, so the error
// response lands on some round in the cycle of a CSR write. A swap returns
// the bits set before its write, and a set in the cycle of the write must
// survive it, so every error shows up in exactly one swap. FENCE.I closes each
// round, so no two errors fall between the same pair of swaps. No line of the
// region is read back, because the L2 keeps its old contents after an error.
#define WRITE_ERROR_LINE 0x80a00000
#define SET_STRIDE       4096
#define CONFLICT_LINES   64
#define ROUNDS           48
#define EVICTIONS        12
#define CSR_SWAPS        16

// count the WRITE_ERROR bits seen and gather every bit
#define SWAP \
  csrrw t1, CSR_MOOESTATUS, zero; \
  or s5, s5, t1; \
  andi t1, t1, 1; \
  add s4, s4, t1

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  li s0, WRITE_ERROR_LINE
  li s2, SET_STRIDE
  add s3, s0, s2
  li s6, CONFLICT_LINES + 1
  mul s6, s6, s2
  add s6, s6, s0
  li s4, 0
  li s5, 0

  li TESTNUM, 1
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)

  li s1, ROUNDS
round:
  sd s1, 8(s0)

  // fresh lines of the set, so each store misses and the error line goes
  li t0, EVICTIONS
evict:
  sd s1, 0(s3)
  add s3, s3, s2
  blt s3, s6, 1f
  add s3, s0, s2
1:
  addi t0, t0, -1
  bnez t0, evict

  .rept CSR_SWAPS
  SWAP
  .endr

  // the round's writeback has been answered once FENCE.I retires
  fence.i
  SWAP
  addi s1, s1, -1
  bnez s1, round

  // one error per round, and no fill error
  li TESTNUM, 2
  fence.i
  SWAP
  SWAP
  OOE_CHECK(s4, ROUNDS)
  li TESTNUM, 3
  OOE_CHECK(s5, 1)

  li TESTNUM, 4
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  csrr t1, mip
  li t2, MIP_BUS
  and t1, t1, t2
  OOE_CHECK(t1, 0)

  mv ra, s11
  ret
