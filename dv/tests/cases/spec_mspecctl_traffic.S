#include "ooe_test.h"

// Needs address prediction and the governor for the disable bits and the
// reserve to act. Each phase writes mspecctl, reads it back, and then runs
// loads from a strided array that misses and a small one that hits, with a
// second write in the middle of the loads. The phases cover both disable
// bits, RESERVE from 0 to 15 and the reset value.
#define PHASES 8
#define LOADS 200
#define STRIDED_WORDS 8192
#define SMALL_WORDS 128

// expected sum
#define SUM_VALUES 0xaafac0

  .text
  .globl ooe_main
ooe_main:
  // both arrays hold 2j + 1
  li TESTNUM, 1
  la s0, strided
  li t0, 0
  li t1, STRIDED_WORDS
1:
  slli t2, t0, 1
  addi t2, t2, 1
  slli t3, t0, 3
  add t3, t3, s0
  sd t2, 0(t3)
  addi t0, t0, 8
  blt t0, t1, 1b
  la s1, small
  li t0, 0
  li t1, SMALL_WORDS
2:
  slli t2, t0, 1
  addi t2, t2, 1
  slli t3, t0, 3
  add t3, t3, s1
  sd t2, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 2b
  fence

  la s2, settings
  li s3, 0
  li s4, PHASES
  li s6, 0
  li s8, 0
3:
  // first write of the phase, read back
  addi TESTNUM, s3, 2
  ld a0, 0(s2)
  csrw CSR_MSPECCTL, a0
  csrr a1, CSR_MSPECCTL
  OOE_CHECK_REG(a1, a0)

  li s5, LOADS
4:
  add t0, s0, s8
  ld t1, 0(t0)
  ld a2, 8(s2)
  andi t2, s5, SMALL_WORDS - 1
  slli t2, t2, 3
  add t2, t2, s1
  ld t3, 0(t2)
  li t4, LOADS / 2
  bne s5, t4, 5f
  // second write among the loads in flight
  csrw CSR_MSPECCTL, a2
5:
  add t5, t1, t3
  add s6, s6, t5
  addi s8, s8, 64
  li t4, STRIDED_WORDS * 8 - 1
  and s8, s8, t4
  addi s5, s5, -1
  bnez s5, 4b

  csrr a1, CSR_MSPECCTL
  OOE_CHECK_REG(a1, a2)
  addi s2, s2, 16
  addi s3, s3, 1
  bne s3, s4, 3b

  li TESTNUM, 20
  li t0, 0x20
  csrw CSR_MSPECCTL, t0
  OOE_CHECK(s6, SUM_VALUES)
  ret

  .data
  .align 6
// the two values of each phase
settings:
  .dword 0x21, 0x22
  .dword 0x23, 0x20
  .dword 0x00, 0xf0
  .dword 0xf3, 0x10
  .dword 0x50, 0x51
  .dword 0x82, 0x03
  .dword 0xf1, 0xf2
  .dword 0x20, 0x20

  .bss
  .align 12
strided:
  .fill STRIDED_WORDS, 8, 0
small:
  .fill SMALL_WORDS, 8, 0
