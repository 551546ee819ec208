#include "ooe_test.h"

// A commit-time flush (CSR write, ecall, illegal op or misaligned load) waits
// behind a divide. Older stores have fills and dirty-line writebacks in
// flight, and younger loads have issued and missed, when the flush takes
// effect.
#define GROUP_BYTES 512
#define GROUPS      128
#define LINES       1024

// Eight stores of val to new lines of region A
#define STORE_GROUP(val) \
  sd val, 0(a0); \
  sd val, 64(a0); \
  sd val, 128(a0); \
  sd val, 192(a0); \
  sd val, 256(a0); \
  sd val, 320(a0); \
  sd val, 384(a0); \
  sd val, 448(a0)

// Eight loads of lines of region B, summed into s9
#define LOAD_GROUP \
  ld a2, 0(a1); \
  ld a3, 64(a1); \
  ld a4, 128(a1); \
  ld a5, 192(a1); \
  ld a6, 256(a1); \
  ld a7, 320(a1); \
  ld t5, 384(a1); \
  ld t6, 448(a1); \
  add s9, s9, a2; \
  add s9, s9, a3; \
  add s9, s9, a4; \
  add s9, s9, a5; \
  add s9, s9, a6; \
  add s9, s9, a7; \
  add s9, s9, t5; \
  add s9, s9, t6

#define SLOW_ZERO \
  divu t3, s5, s6; \
  divu t3, t3, s6; \
  and t4, t3, zero

#define NEXT_GROUP \
  addi a0, a0, GROUP_BYTES; \
  addi a1, a1, GROUP_BYTES

#define BODY(flush...) \
  xor t3, a0, s8; \
  STORE_GROUP(t3); \
  SLOW_ZERO; \
  flush; \
  LOAD_GROUP; \
  NEXT_GROUP

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  OOE_SET_HOOK(ooe_skip_hook)
  la t0, ooe_trap_record
  sd zero, 0(t0)
  li s5, 1000000007
  li s6, 3
  li s8, 0x5a5a00c3

  // FILL B, all lines dirty
  li TESTNUM, 1
  la a1, region_b
  li t0, LINES
  li t1, 0x9e3779b1
  li t2, 7
  li s10, 0
1:
  sd t2, 0(a1)
  add s10, s10, t2
  add t2, t2, t1
  addi a1, a1, 64
  addi t0, t0, -1
  bnez t0, 1b

  // FLUSHES UNDER TRAFFIC
  la a0, region_a
  la a1, region_b
  li s9, 0
  li s7, GROUPS / 4
2:
  BODY(csrw mscratch, t4)
  BODY(ecall)
  BODY(.word 0)
  BODY(add t5, a1, t4; ld t6, 1(t5))
  addi s7, s7, -1
  bnez s7, 2b
  OOE_CHECK_REG(s9, s10)

  // every trapping kind trapped once per group
  li TESTNUM, 2
  la t0, ooe_trap_record
  ld t1, 0(t0)
  OOE_CHECK(t1, GROUPS / 4 * 3)

  // READ BACK A, through writebacks and refills
  li TESTNUM, 3
  la a0, region_a
  li s7, GROUPS
  li s9, 0
  li s10, 0
3:
  xor t3, a0, s8
  slli t3, t3, 3
  add s10, s10, t3
  mv a1, a0
  LOAD_GROUP
  addi a0, a0, GROUP_BYTES
  addi s7, s7, -1
  bnez s7, 3b
  OOE_CHECK_REG(s9, s10)

  OOE_CLEAR_HOOK
  mv ra, s11
  ret

  .bss
  .align 12
region_a:
  .skip LINES * 64
region_b:
  .skip LINES * 64
