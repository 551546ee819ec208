// Sequence R7 of the replay protocol: the memory queue holds rows with pending tags up to its cap, and the load and store ports both have a ready row with pending tags in one cycle, so the cap gate must count both ports. Needs the governor's row reserve wired into the cap gates of the issue queues.
#include "ooe_test.h"

// RESERVE is set to 15, 8 and 1 in turn, which lowers the memory queue's cap
// to 5, 12 and 19 rows. Each step loads a value that often misses and feeds
// its offset to two loads and two stores, so both ports see ready rows whose
// vectors hold the first load's tag, and a divide on it must still enter a
// queue behind them. Element i holds 3i + 1.
#define WORDS 8192
#define STEPS 1024

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r7_data
  li t0, 0
  li t1, WORDS
1:
  slli t2, t0, 1
  add t2, t2, t0
  addi t2, t2, 1
  slli t3, t0, 3
  add t3, t3, s0
  sd t2, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b

  la s2, r7_scratch
  li a5, 7
  li s3, 0
  li s9, 0
  li s10, 3

  // one sweep per reserve value
2:
  li TESTNUM, 2
  li t0, 0xf0
  li t1, 0x80
  li t2, 0x10
  li t3, 3
  beq s10, t3, 3f
  mv t0, t1
  li t3, 2
  beq s10, t3, 3f
  mv t0, t2
3:
  csrw CSR_MSPECCTL, t0
  csrr t1, CSR_MSPECCTL
  OOE_CHECK_REG(t1, t0)
  mv s1, s0
  li s4, STEPS
4:
  ld a0, 0(s1)
  andi t0, a0, 0x38
  add t0, t0, s2
  ld a1, 0(t0)
  sd a0, 64(t0)
  ld a2, 128(t0)
  sd a1, 192(t0)
  divu a3, a0, a5
  add s3, s3, a3
  add s9, s9, a2
  addi s1, s1, 64
  addi s4, s4, -1
  bnez s4, 4b
  addi s10, s10, -1
  bnez s10, 2b

  // RESERVE back to its reset value
  li t0, 0x20
  csrw CSR_MSPECCTL, t0

  // expected sum of the divides, element 8k of each sweep
  li TESTNUM, 3
  li t0, 0
  li t4, 0
  li t1, STEPS
5:
  slli t2, t0, 3
  slli t3, t2, 1
  add t2, t2, t3
  addi t2, t2, 1
  divu t2, t2, a5
  add t4, t4, t2
  addi t0, t0, 1
  bne t0, t1, 5b
  li t0, 3
  mul t4, t4, t0
  OOE_CHECK_REG(s3, t4)
  OOE_CHECK(s9, 0)
  ret

  .bss
  .align 6
r7_data:
  .fill WORDS, 8, 0
r7_scratch:
  .fill 32, 8, 0
