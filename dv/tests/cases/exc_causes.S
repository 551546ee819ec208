#include "ooe_test.h"

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  OOE_SET_HOOK(ooe_skip_hook)
  la s0, buffer

  // illegal instructions, mtval is the instruction word
  TEST_TRAP(1, CAUSE_ILLEGAL, 0, .word 0)
  TEST_TRAP(2, CAUSE_ILLEGAL, 0xffffffff, .word 0xffffffff)
  TEST_TRAP(3, CAUSE_ILLEGAL, 0x5c002673, csrr a2, 0x5c0)
  TEST_TRAP(4, CAUSE_ILLEGAL, 0xf1159073, csrw mvendorid, a1)
  TEST_TRAP(5, CAUSE_ILLEGAL, 0xc0059073, csrw cycle, a1)
  TEST_TRAP(6, CAUSE_ILLEGAL, 0x10002673, csrr a2, 0x100)
  TEST_TRAP(7, CAUSE_ILLEGAL, 0x10200073, .word 0x10200073)
  TEST_TRAP(8, CAUSE_ILLEGAL, 0x0000200f, .word 0x0000200f)
  TEST_TRAP(9, CAUSE_ILLEGAL, 0x0000007f, .word 0x0000007f)
  TEST_TRAP(10, CAUSE_ILLEGAL, 0x0000301b, .word 0x0000301b)
  TEST_TRAP(11, CAUSE_ILLEGAL, 0x00007003, .word 0x00007003)
  TEST_TRAP(12, CAUSE_ILLEGAL, 0x0000002f, .word 0x0000002f)
  TEST_TRAP(13, CAUSE_ILLEGAL, 0x42000033, .word 0x42000033)
  TEST_TRAP(14, CAUSE_ILLEGAL, 0x00002063, .word 0x00002063)
  TEST_TRAP(15, CAUSE_ILLEGAL, 0x00001067, .word 0x00001067)
  TEST_TRAP(16, CAUSE_ILLEGAL, 0x00004023, .word 0x00004023)
  TEST_TRAP(17, CAUSE_ILLEGAL, 0x10500073 | (1 << 7), .word 0x10500073 | (1 << 7))
  // a CSR write of x0 through csrrs is a read, so mvendorid does not trap
  TEST_CASE(18, a2, 0, li a2, 5; csrrs a2, mvendorid, zero)

  // ecall and ebreak
  TEST_TRAP(20, CAUSE_ECALL_M, 0, ecall)
  la a0, 1f
  TEST_TRAP_CAUSE(21, CAUSE_BREAKPOINT, 1: ebreak)
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a0)

  // jumps and taken branches to a misaligned target trap at the jump
  li a5, 99
  la a0, 2f
  addi a0, a0, 2
  TEST_TRAP_CAUSE(30, CAUSE_INSN_MISALIGNED, 2: .word 0x002007ef)
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a0)
  OOE_CHECK(a5, 99)
  la a0, 3f
  addi a0, a0, 6
  TEST_TRAP_CAUSE(31, CAUSE_INSN_MISALIGNED, 3: .word 0x00000363)
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a0)
  TEST_CASE(32, a5, 99, .word 0x00100363)
  addi a0, s0, 2
  TEST_TRAP_CAUSE(33, CAUSE_INSN_MISALIGNED, jalr a5, 2(s0))
  ld t1, 16(t0)
  OOE_CHECK_REG(t1, a0)
  OOE_CHECK(a5, 99)

  // instruction access faults
  OOE_SET_HOOK(ooe_ret_hook)
  li a0, OOE_UNMAPPED
  TEST_TRAP(40, CAUSE_INSN_ACCESS, OOE_UNMAPPED, jalr ra, a0)
  li a0, OOE_FAULT_ADDR
  TEST_TRAP(41, CAUSE_INSN_ACCESS, OOE_FAULT_ADDR, jalr ra, a0)
  li a0, OOE_RAM_BASE + OOE_RAM_SIZE
  TEST_TRAP(42, CAUSE_INSN_ACCESS, OOE_RAM_BASE + OOE_RAM_SIZE, jalr ra, a0)
  ld t1, 24(t0)
  OOE_CHECK_REG(t1, a0)

  // exceptions back to back
  OOE_SET_HOOK(ooe_skip_hook)
  li TESTNUM, 50
  la t0, ooe_trap_record
  sd zero, 0(t0)
  ecall
  .word 0
  ebreak
  ld a2, 1(s0)
  ecall
  la t0, ooe_trap_record
  ld t1, 0(t0)
  OOE_CHECK(t1, 5)
  OOE_CLEAR_HOOK
  mv ra, s11
  ret

  .data
  .align 6
buffer:
  .fill 8, 8, 0
