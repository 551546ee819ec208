#include "ooe_test.h"

// The testbench holds the external interrupt line high through reset
// (+irq_at_reset=4), so it is pending from the first cycle after reset. It
// must show in mip, and it is taken once it is enabled.
  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  li t2, MIP_MEIP
  csrr t1, mip
  and t1, t1, t2
  OOE_CHECK_REG(t1, t2)

  li TESTNUM, 2
  la s1, ooe_irq_count
  ld t1, 0(s1)
  OOE_CHECK(t1, 0)
  csrw mie, t2
  csrsi mstatus, MSTATUS_MIE
  li t3, 100000
3:
  ld t1, 0(s1)
  bnez t1, 4f
  addi t3, t3, -1
  bnez t3, 3b
  j ooe_fail
4:
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero
  OOE_CHECK(t1, 1)
  ld t1, 8(s1)
  OOE_CHECK(t1, 0x800000000000000b)
  ret
