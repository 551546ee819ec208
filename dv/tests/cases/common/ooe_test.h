#ifndef OOE_TEST_H
#define OOE_TEST_H

#define TESTNUM gp

// MEMORY MAP SHARED WITH THE TESTBENCH
#define OOE_RAM_BASE        0x80000000
#define OOE_RAM_SIZE        0x01000000
#define OOE_UNMAPPED        0x90000000
#define OOE_FAULT_ADDR      0x10000000000

// MAILBOX
#define OOE_MBOX_MSIP       0x1
#define OOE_MBOX_MTIP       0x2
#define OOE_MBOX_MEIP       0x4
#define OOE_MBOX_DELAY(n)   ((n) << 16)

// CSRS
#define CSR_MSPECCTL        0x7c0
#define CSR_MOOESTATUS      0x7c1
#define MSTATUS_MIE         0x8
#define MSTATUS_MPIE        0x80
#define MSTATUS_MPP         0x1800
#define MIP_MSIP            0x8
#define MIP_MTIP            0x80
#define MIP_MEIP            0x800
#define MIP_BUS             0x10000

#define OOE_CHECK(reg, expect) \
  li t6, expect; \
  beq reg, t6, 1f; \
  j ooe_fail; \
1:

#define OOE_CHECK_REG(reg, expect_reg) \
  beq reg, expect_reg, 1f; \
  j ooe_fail; \
1:

#define TEST_CASE(n, reg, expect, code...) \
  li TESTNUM, n; \
  code; \
  OOE_CHECK(reg, expect)

#define TEST_RR_OP(n, inst, expect, v1, v2) \
  TEST_CASE(n, a3, expect, li a1, v1; li a2, v2; inst a3, a1, a2)

#define TEST_IMM_OP(n, inst, expect, v1, imm) \
  TEST_CASE(n, a3, expect, li a1, v1; inst a3, a1, imm)

#define TEST_R_OP(n, inst, expect, v1) \
  TEST_CASE(n, a3, expect, li a1, v1; inst a3, a1)

// rd equal to a source
#define TEST_RR_SRC1_EQ_DEST(n, inst, expect, v1, v2) \
  TEST_CASE(n, a1, expect, li a1, v1; li a2, v2; inst a1, a1, a2)

#define TEST_RR_ZERO_DEST(n, inst, v1, v2) \
  TEST_CASE(n, zero, 0, li a1, v1; li a2, v2; inst zero, a1, a2)

// Install an exception hook; the hook runs with the original t0 in mscratch
// and t1, t2 saved, and leaves through ooe_trap_return.
#define OOE_SET_HOOK(label) \
  la t0, label; \
  la t1, ooe_trap_hook; \
  sd t0, 0(t1)

#define OOE_CLEAR_HOOK \
  la t1, ooe_trap_hook; \
  sd zero, 0(t1)

// Runs code, which must trap exactly once, and checks cause and tval.
// The skip or return hook must be installed.
#define TEST_TRAP_CAUSE(n, cause, code...) \
  li TESTNUM, n; \
  la t0, ooe_trap_record; \
  sd zero, 0(t0); \
  code; \
  la t0, ooe_trap_record; \
  ld t1, 0(t0); \
  OOE_CHECK(t1, 1); \
  ld t1, 8(t0); \
  OOE_CHECK(t1, cause)

#define TEST_TRAP(n, cause, tval, code...) \
  TEST_TRAP_CAUSE(n, cause, code); \
  ld t1, 16(t0); \
  OOE_CHECK(t1, tval)

#define CAUSE_INSN_MISALIGNED   0
#define CAUSE_INSN_ACCESS       1
#define CAUSE_ILLEGAL           2
#define CAUSE_BREAKPOINT        3
#define CAUSE_LOAD_MISALIGNED   4
#define CAUSE_LOAD_ACCESS       5
#define CAUSE_STORE_MISALIGNED  6
#define CAUSE_STORE_ACCESS      7
#define CAUSE_ECALL_U           8
#define CAUSE_ECALL_M           11

#define OOE_PASS j ooe_pass
#define OOE_FAIL j ooe_fail

#endif
