#include "ooe_test.h"

// Needs address prediction. One load takes its address from a table of
// aligned addresses eight bytes apart, so it is trained to predict. Entries 20
// and 60 add a misaligned offset, and entry 40 names an address with no
// memory behind it. Each of them must trap at the load and leave the load's
// destination with the value it held before, never the predicted data.
#define ENTRIES 64
#define PASSES 2

// expected sum
#define SUM_VALUES 0x2715e

  .text
  .globl ooe_main
ooe_main:
  OOE_SET_HOOK(ooe_skip_hook)

  // data i * i + 3, and the table of its addresses
  li TESTNUM, 1
  la s0, data
  la s2, table
  li t0, 0
  li t1, ENTRIES
1:
  mul t2, t0, t0
  addi t2, t2, 3
  slli t3, t0, 3
  add t4, t3, s0
  sd t2, 0(t4)
  add t5, t3, s2
  sd t4, 0(t5)
  addi t0, t0, 1
  bne t0, t1, 1b
  addi t4, s0, 20 * 8 + 3
  sd t4, 20 * 8(s2)
  li t4, OOE_FAULT_ADDR
  sd t4, 40 * 8(s2)
  addi t4, s0, 60 * 8 + 4
  sd t4, 60 * 8(s2)
  fence

  // a trapped load leaves the index in t0
  li TESTNUM, 2
  la t0, ooe_trap_record
  sd zero, 0(t0)
  li s6, 0
  li s7, PASSES
2:
  mv s3, s2
  li s4, 0
  li s5, ENTRIES
3:
  ld a0, 0(s3)
  mv t0, s4
  ld t0, 0(a0)
  add s6, s6, t0
  addi s3, s3, 8
  addi s4, s4, 1
  bne s4, s5, 3b
  addi s7, s7, -1
  bnez s7, 2b

  li TESTNUM, 3
  OOE_CHECK(s6, SUM_VALUES)
  li TESTNUM, 4
  la t0, ooe_trap_record
  ld t1, 0(t0)
  OOE_CHECK(t1, 3 * PASSES)
  li TESTNUM, 5
  ld t1, 8(t0)
  OOE_CHECK(t1, CAUSE_LOAD_MISALIGNED)
  li TESTNUM, 6
  ld t1, 16(t0)
  addi t2, s0, 60 * 8 + 4
  OOE_CHECK_REG(t1, t2)

  // one access fault on its own
  li TESTNUM, 7
  li s1, OOE_FAULT_ADDR
  TEST_TRAP(8, CAUSE_LOAD_ACCESS, OOE_FAULT_ADDR, ld a2, 0(s1))
  OOE_CLEAR_HOOK
  ret

  .bss
  .align 12
table:
  .fill ENTRIES, 8, 0
data:
  .fill ENTRIES, 8, 0
