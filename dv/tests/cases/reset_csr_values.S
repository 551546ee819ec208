#include "ooe_test.h"

// Reads the writable CSRs before any write, then gives each a value other
// than its reset value and runs store misses with writebacks. The testbench
// resets the engine in that traffic (+reset_at), and the second run must read
// every reset value of the CSR table again.
#define LINES 768
#define PASSES 2
#define MSTATUS_FIELDS 0x221888

  .text
  .globl ooe_main
ooe_main:
  // RESET VALUES
  TEST_CASE(1, a0, 0, csrr a0, mstatus; li a1, MSTATUS_FIELDS; and a0, a0, a1)
  TEST_CASE(2, a0, 0, csrr a0, mie)
  TEST_CASE(3, a0, 0, csrr a0, mcounteren)
  TEST_CASE(4, a0, 0, csrr a0, mcountinhibit)
  TEST_CASE(5, a0, 0, csrr a0, mscratch)
  TEST_CASE(6, a0, 0, csrr a0, mepc)
  TEST_CASE(7, a0, 0, csrr a0, mcause)
  TEST_CASE(8, a0, 0, csrr a0, mtval)
  TEST_CASE(9, a0, 0x20, csrr a0, CSR_MSPECCTL)
  TEST_CASE(10, a0, 0, csrr a0, CSR_MOOESTATUS)

  // OTHER VALUES
  li t0, MSTATUS_MPP | MSTATUS_MPIE | 0x220000
  csrs mstatus, t0
  li t0, MIP_MSIP | MIP_MTIP | MIP_MEIP
  csrw mie, t0
  csrwi mcounteren, 7
  li t0, 0xff8
  csrw mcountinhibit, t0
  li t0, 0x5a5a5a5a
  csrw mscratch, t0
  la t0, ooe_main
  csrw mepc, t0
  csrwi mcause, 5
  csrw mtval, t0
  li t0, 0x53
  csrw CSR_MSPECCTL, t0

  // STORE MISSES AND WRITEBACKS
  // Two regions 128 KiB apart map to the same sets, so every pass evicts the
  // dirty lines of the one before.
  li TESTNUM, 20
  li s0, 0x80200000
  li s1, 0
  li s2, PASSES
1:
  andi t0, s1, 1
  slli t0, t0, 17
  add t0, t0, s0
  li t1, LINES
2:
  sd t1, 0(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 2b
  addi s1, s1, 1
  bne s1, s2, 1b

  // the last pass is read back
  li s1, 0
  li t0, 0x80220000
  li t1, LINES
3:
  ld t2, 0(t0)
  add s1, s1, t2
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 3b
  OOE_CHECK(s1, LINES * (LINES + 1) / 2)

  // reset values for the rest of the run
  li t0, MSTATUS_MPP | MSTATUS_MPIE | 0x220000
  csrc mstatus, t0
  csrw mie, zero
  csrw mcountinhibit, zero
  li t0, 0x20
  csrw CSR_MSPECCTL, t0
  ret
