#include "ooe_perf.h"

// Performance counters: event numbers, writes, inhibit and counting. An
// inhibited counter holds still, so the ISA model predicts its reads exactly
// once its value is known. Reads of a counting counter are taken from the
// trace, and the program checks only that it has counted.
#define ALL_HPM_INHIBIT 0xff8
#define LOADS 64

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)

  // mhpmevent3 to 11 read their event numbers 1 to 9, writes are ignored
  TEST_CASE(1, a0, 1, csrr a0, 0x323)
  TEST_CASE(2, a0, 5, csrr a0, 0x327)
  TEST_CASE(3, a0, 9, csrr a0, 0x32b)
  TEST_CASE(4, a0, 0, csrr a0, 0x32c)
  TEST_CASE(5, a0, 1, li a1, 7; csrw 0x323, a1; csrr a0, 0x323)
  TEST_CASE(6, a0, 0, csrr a0, 0x33f)

  // counters past 11 read 0 and ignore writes
  TEST_CASE(7, a0, 0, li a1, 55; csrw 0xb0c, a1; csrr a0, 0xb0c)
  TEST_CASE(8, a0, 0, csrr a0, 0xb1f)

  // mcountinhibit holds CY, IR and one bit per built counter
  TEST_CASE(10, a0, 0xffd, li a1, -1; csrw mcountinhibit, a1; csrr a0, mcountinhibit)
  TEST_CASE(11, a0, ALL_HPM_INHIBIT, li a1, ALL_HPM_INHIBIT; csrw mcountinhibit, a1; csrr a0, mcountinhibit)

  // written while inhibited, a counter keeps its value through loads
  li TESTNUM, 12
  li a1, 1000
  csrw 0xb03, a1
  li a1, 2000
  csrw 0xb04, a1
  li a1, 3000
  csrw 0xb06, a1
  csrw 0xb0b, zero
  call run_loads
  TEST_CASE(13, a0, 1000, csrr a0, 0xb03)
  TEST_CASE(14, a0, 2000, csrr a0, 0xb04)
  TEST_CASE(15, a0, 3000, csrr a0, 0xb06)
  TEST_CASE(16, a0, 0, csrr a0, 0xb0b)
  TEST_CASE(17, a0, 0x3f8, li a1, 0xf0; csrs 0xb03, a1; csrr a0, 0xb03)
  TEST_CASE(18, a0, 0x7c0, li a1, 0x10; csrc 0xb04, a1; csrr a0, 0xb04)

  // counting: issues and hit-speculated loads rise, the inhibited IR holds
  li TESTNUM, 20
  csrw 0xb03, zero
  csrw 0xb06, zero
  li a1, ALL_HPM_INHIBIT & ~0x48
  csrw mcountinhibit, a1
  call run_loads
  csrr s2, 0xb03
  csrr s3, 0xb06
  li t1, 4 * LOADS
  bltu s2, t1, fail_counting
  beqz s3, fail_counting
  TEST_CASE(21, a0, 0x7c0, csrr a0, 0xb04)

  // inhibited again, the count read back stays
  li TESTNUM, 22
  li a1, ALL_HPM_INHIBIT
  csrw mcountinhibit, a1
  csrr s2, 0xb03
  call run_loads
  csrr a0, 0xb03
  OOE_CHECK_REG(a0, s2)

  // a load that misses stalls retirement, counted in mhpmcounter11
  li TESTNUM, 23
  csrw 0xb0b, zero
  li a1, ALL_HPM_INHIBIT & ~0x800
  csrw mcountinhibit, a1
  la t0, cold
  ld t1, 0(t0)
  add t1, t1, t1
  li a1, ALL_HPM_INHIBIT
  csrw mcountinhibit, a1
  csrr a0, 0xb0b
  beqz a0, fail_counting

  // the user-mode copies are not built
  TEST_TRAP(30, CAUSE_ILLEGAL, 0xc0302673, csrr a2, 0xc03)

  csrw mcountinhibit, zero
  OOE_CLEAR_HOOK
  j ooe_pass

fail_counting:
  j ooe_fail

// 64 loads of one line with an add on each
run_loads:
  la t0, data
  li t2, LOADS
  li a0, 0
1:
  ld t1, 0(t0)
  add a0, a0, t1
  addi t2, t2, -1
  bnez t2, 1b
  ret

  .data
  .align 6
data:
  .dword 3

  .bss
  .align 12
cold:
  .fill 512, 8, 0
