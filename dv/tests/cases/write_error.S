#include "ooe_test.h"

// The testbench answers every writeback of WRITE_ERROR_LINE with SLVERR.
// Fills of the line read normally, and FENCE.I forces the dirty line out.
// The line is never read back, because the L2 keeps its old contents.
#define WRITE_ERROR_LINE 0x80900000

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  li s0, WRITE_ERROR_LINE

  // WRITE_ERROR and mip bit 16, with the interrupt masked
  li TESTNUM, 1
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  li t0, 0x1111
  sd t0, 8(s0)
  fence.i

  // FENCE.I retired after the error response, so the bit is already set
  li TESTNUM, 2
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 1)
  li TESTNUM, 3
  csrr t1, mip
  li t2, MIP_BUS
  and t1, t1, t2
  OOE_CHECK(t1, MIP_BUS)

  // a software clear drops mip bit 16
  li TESTNUM, 4
  csrw CSR_MOOESTATUS, zero
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  csrr t1, mip
  li t2, MIP_BUS
  and t1, t1, t2
  OOE_CHECK(t1, 0)

  // a second write error raises local interrupt 16
  li TESTNUM, 5
  li t0, MIP_BUS
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li t0, 0x2222
  sd t0, 8(s0)
  fence.i
  li t2, 100000
3:
  ld t1, ooe_irq_count
  bnez t1, 4f
  addi t2, t2, -1
  bnez t2, 3b
  j ooe_fail
4:
  li TESTNUM, 6
  ld t1, ooe_irq_cause
  OOE_CHECK(t1, 0x8000000000000010)
  li TESTNUM, 7
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero
  mv ra, s11
  ret
