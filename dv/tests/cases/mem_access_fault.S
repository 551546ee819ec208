#include "ooe_test.h"

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)
  li s0, OOE_FAULT_ADDR
  li s1, OOE_UNMAPPED
  li a1, 0x77

  TEST_TRAP(1, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR, ld a2, 0(s0))
  TEST_TRAP(2, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR + 1, lb a2, 1(s0))
  TEST_TRAP(3, CAUSE_STORE_ACCESS, OOE_FAULT_ADDR + 8, sd a1, 8(s0))
  TEST_TRAP(4, CAUSE_STORE_ACCESS, OOE_FAULT_ADDR, sb a1, 0(s0))
  TEST_TRAP(5, CAUSE_LOAD_ACCESS, -8, li a3, -8; ld a2, 0(a3))
  TEST_TRAP(6, CAUSE_STORE_ACCESS, 0x8000000080000000, li a3, 0x8000000080000000; sw a1, 0(a3))
  TEST_TRAP(7, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR, lr.d a2, (s0))
  TEST_TRAP(8, CAUSE_STORE_ACCESS, OOE_FAULT_ADDR, sc.d a2, a1, (s0))
  TEST_TRAP(9, CAUSE_STORE_ACCESS, OOE_FAULT_ADDR, amoadd.d a2, a1, (s0))
  TEST_TRAP(10, CAUSE_STORE_ACCESS, OOE_FAULT_ADDR, amoor.w a2, a1, (s0))

  // misalignment is checked before the access fault
  TEST_TRAP(11, CAUSE_LOAD_MISALIGNED, OOE_FAULT_ADDR + 1, lh a2, 1(s0))
  TEST_TRAP(12, CAUSE_STORE_MISALIGNED, OOE_FAULT_ADDR + 4, sd a1, 4(s0))

  // a load outside the memory gets an error response from the L2
  TEST_TRAP(13, CAUSE_LOAD_ACCESS, OOE_UNMAPPED, ld a2, 0(s1))
  TEST_TRAP(14, CAUSE_LOAD_ACCESS, OOE_UNMAPPED + 0x48, lw a2, 0x48(s1))

  // faults behind a miss and after older stores
  la s2, buffer
  TEST_TRAP(15, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR, sd a1, 0(s2); ld a2, 0x400(s2); ld a3, 0(s0))
  TEST_CASE(16, a2, 0x77, ld a2, 0(s2))
  OOE_CLEAR_HOOK
  ret

  .data
  .align 12
buffer:
  .fill 512, 8, 0
