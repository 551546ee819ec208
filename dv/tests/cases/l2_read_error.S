#include "ooe_test.h"

// The testbench answers fills of the line at ERROR_LINE with SLVERR, so loads
// from it take a load access fault while the next line still reads.
#define ERROR_LINE 0x80800000

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  li s0, ERROR_LINE
  addi a1, s0, 8
  TEST_TRAP_CAUSE(1, CAUSE_LOAD_ACCESS, ld a0, 8(s0))
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a1)
  TEST_CASE(2, a0, 0, ld a0, 64(s0))
  TEST_TRAP_CAUSE(3, CAUSE_LOAD_ACCESS, lw a0, 0(s0))
  OOE_CLEAR_HOOK
  ret
