#include "ooe_test.h"

  .text
  .globl ooe_main
ooe_main:
  // mscratch through every form
  TEST_CASE(1, a0, 0x1234, li a1, 0x1234; csrw mscratch, a1; csrr a0, mscratch)
  TEST_CASE(2, a0, 0x1234, li a1, 0xf0000; csrrs a0, mscratch, a1)
  TEST_CASE(3, a0, 0xf1234, li a1, 0x0f00f; csrrc a0, mscratch, a1)
  TEST_CASE(4, a0, 0xf0230, csrrwi a0, mscratch, 0x1f)
  TEST_CASE(5, a0, 0x1f, csrrsi a0, mscratch, 0x0)
  TEST_CASE(6, a0, 0x1a, csrrsi a0, mscratch, 0x0; csrrci zero, mscratch, 0x5; csrr a0, mscratch)
  TEST_CASE(7, a0, 0x1a, csrr a0, mscratch)
  TEST_CASE(8, a0, 0x1a, csrrw a0, mscratch, zero)
  TEST_CASE(9, a0, 0, csrr a0, mscratch)

  // dependent CSR chain: each op reads the one before
  li TESTNUM, 10
  li a1, 1
  csrw mscratch, a1
  csrr a2, mscratch
  addi a2, a2, 1
  csrw mscratch, a2
  csrr a3, mscratch
  addi a3, a3, 1
  csrw mscratch, a3
  csrr a0, mscratch
  OOE_CHECK(a0, 3)

  // mtvec keeps bit 1 at 0
  csrr s1, mtvec
  TEST_CASE(20, a0, 0x80002001, li a1, 0x80002003; csrw mtvec, a1; csrr a0, mtvec)
  TEST_CASE(21, a0, 0x80002000, li a1, 0x80002000; csrw mtvec, a1; csrr a0, mtvec)
  csrw mtvec, s1

  // mepc drops bits 1:0, mcause and mtval hold what software writes
  TEST_CASE(22, a0, 0x80001230, li a1, 0x80001233; csrw mepc, a1; csrr a0, mepc)
  TEST_CASE(23, a0, 0x8000000000000007, li a1, 0x8000000000000007; csrw mcause, a1; csrr a0, mcause)
  TEST_CASE(24, a0, 2, li a1, 2; csrw mcause, a1; csrr a0, mcause)
  TEST_CASE(25, a0, -1, li a1, -1; csrw mtval, a1; csrr a0, mtval)

  // mie, mip and misa
  TEST_CASE(30, a0, 0x888, li a1, 0x888; csrw mie, a1; csrr a0, mie)
  TEST_CASE(31, a0, 0, csrw mie, zero; csrr a0, mie)
  TEST_CASE(32, a0, 0x8000000000101101, csrr a0, misa)
  csrw mip, zero

  // mstatus: MPP holds 0 or 3 only, MPRV and TW are writable, UXL reads 2
  TEST_CASE(40, a0, 0x200000000, csrr a0, mstatus)
  TEST_CASE(41, a0, 0x200001800, li a1, 0x1800; csrs mstatus, a1; csrr a0, mstatus)
  TEST_CASE(42, a0, 0x200000000, li a1, 0x800; csrw mstatus, a1; csrr a0, mstatus)
  TEST_CASE(43, a0, 0x200000000, li a1, 0x1000; csrw mstatus, a1; csrr a0, mstatus)
  TEST_CASE(44, a0, 0x200220080, li a1, 0x220080; csrw mstatus, a1; csrr a0, mstatus)
  TEST_CASE(45, a0, 0x200000000, csrw mstatus, zero; csrr a0, mstatus)

  // counter enables and identity registers
  TEST_CASE(50, a0, 7, li a1, 7; csrw mcounteren, a1; csrr a0, mcounteren)
  TEST_CASE(51, a0, 0, csrw mcounteren, zero; csrr a0, mcounteren)
  TEST_CASE(52, a0, 5, csrwi mcountinhibit, 5; csrr a0, mcountinhibit)
  TEST_CASE(53, a0, 0, csrwi mcountinhibit, 0; csrr a0, mcountinhibit)
  TEST_CASE(54, a0, 0, csrr a0, mvendorid)
  TEST_CASE(55, a0, 0, csrr a0, mimpid)
  TEST_CASE(56, a0, 0, csrr a0, mhartid)

  // counters run and time advances
  li TESTNUM, 60
  rdcycle a1
  rdinstret a2
  rdtime a3
  csrr a4, mcycle
  csrr a5, minstret

  // CSR writes between loads and stores in flight
  li TESTNUM, 70
  la s0, buffer
  li t0, 40
  li a0, 0
1:
  ld t1, 0(s0)
  csrw mscratch, t0
  add a0, a0, t1
  sd t0, 0(s0)
  csrr t2, mscratch
  add a0, a0, t2
  addi t0, t0, -1
  bnez t0, 1b
  OOE_CHECK(a0, 1640)
  ret

  .data
  .align 6
buffer:
  .dword 1
