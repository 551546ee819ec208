#include "ooe_test.h"

// A committed store to a line outside the memory fails its fill, sets
// FILL_ERROR and raises local interrupt 16.
  .text
  .globl ooe_main
ooe_main:
  li t0, MIP_BUS
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li TESTNUM, 1
  li s0, OOE_UNMAPPED
  li t0, 0x1234
  sd t0, 0x40(s0)
  li t2, 100000
1:
  ld t1, ooe_irq_count
  bnez t1, 2f
  addi t2, t2, -1
  bnez t2, 1b
  j ooe_fail
2:
  ld t1, ooe_irq_cause
  OOE_CHECK(t1, 0x8000000000000010)
  li TESTNUM, 2
  csrr t1, CSR_MOOESTATUS
  OOE_CHECK(t1, 0)
  csrci mstatus, MSTATUS_MIE
  ret
