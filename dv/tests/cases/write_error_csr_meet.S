#include "ooe_test.h"

// The testbench answers every writeback of WRITE_ERROR_LINE with SLVERR. Each
// round dirties that line, evicts it with stores to fresh lines of the same
// set, and then writes mooestatus back to back, so the error response lands
// on some round in the cycle of a CSR write. Reads of mooestatus are taken
// from the trace, so which write wins in that cycle is checked by
// write_error_csr, which counts the errors its swaps return. No
// line of the region is read back, because the L2 keeps its old contents
// after an error.
#define WRITE_ERROR_LINE 0x80a00000
#define SET_STRIDE       4096
#define CONFLICT_LINES   64
#define ROUNDS           48
#define EVICTIONS        12
#define CSR_WRITES       16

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

  .rept CSR_WRITES
  csrw CSR_MOOESTATUS, zero
  .endr
  addi s1, s1, -1
  bnez s1, round

  // FENCE.I cleans the dirty error line and retires after its response
  li TESTNUM, 2
  sd s1, 8(s0)
  fence.i
  csrr t1, CSR_MOOESTATUS
  andi t1, t1, 1
  OOE_CHECK(t1, 1)

  li TESTNUM, 3
  csrw CSR_MOOESTATUS, zero
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  csrr t1, mip
  li t2, MIP_BUS
  and t1, t1, t2
  OOE_CHECK(t1, 0)

  mv ra, s11
  ret
