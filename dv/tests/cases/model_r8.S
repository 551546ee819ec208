// Sequence R8 of the replay protocol: a predicted load wins the load port before its predicted access is sent, its check fails, and the predicted access must be cancelled without a write or wakeup. Needs address prediction with predicted accesses in the engine.
#include "ooe_test.h"

// The base of the load comes from an index load that hits, so it is not ready
// at rename but arrives a few cycles later, often before the predicted access
// has had the port. The indices climb by one line and jump 37 lines ahead on
// every eighth entry, where the prediction is wrong. Line j holds 5j + 3 and
// 7j + 1, and the other loads keep the port busy.
#define ENTRIES 512
#define PASSES 3

#define INDEX(i, j, tmp) \
  andi tmp, i, 7; \
  addi tmp, tmp, -7; \
  seqz tmp, tmp; \
  li j, 37; \
  mul tmp, tmp, j; \
  add j, i, tmp; \
  andi j, j, ENTRIES - 1

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s1, r8_index
  la s2, r8_lines
  li t0, 0
1:
  INDEX(t0, t1, t2)
  slli t3, t1, 6
  slli t4, t0, 3
  add t4, t4, s1
  sd t3, 0(t4)
  slli t3, t0, 6
  add t3, t3, s2
  li t5, 5
  mul t5, t5, t0
  addi t5, t5, 3
  sd t5, 0(t3)
  li t5, 7
  mul t5, t5, t0
  addi t5, t5, 1
  sd t5, 8(t3)
  addi t0, t0, 1
  li t5, ENTRIES
  bne t0, t5, 1b

  li TESTNUM, 2
  la s6, r8_busy
  li s3, 0
  li s4, 0
  li s7, PASSES
2:
  mv s5, s1
  li s8, ENTRIES
3:
  ld t0, 0(s5)
  add t0, t0, s2
  ld a0, 0(t0)
  ld t5, 0(s6)
  ld t6, 8(s6)
  add s3, s3, a0
  ld a1, 8(t0)
  add s4, s4, a1
  add s4, s4, t5
  add s4, s4, t6
  addi s5, s5, 8
  addi s8, s8, -1
  bnez s8, 3b
  addi s7, s7, -1
  bnez s7, 2b

  // expected sums from the index formula
  li TESTNUM, 3
  li t0, 0
  li t4, 0
  li t6, 0
4:
  INDEX(t0, t1, t2)
  li t3, 5
  mul t3, t3, t1
  addi t3, t3, 3
  add t4, t4, t3
  li t3, 7
  mul t3, t3, t1
  addi t3, t3, 1
  add t6, t6, t3
  addi t0, t0, 1
  li t3, ENTRIES
  bne t0, t3, 4b
  li t0, PASSES
  mul t4, t4, t0
  mul t6, t6, t0
  OOE_CHECK_REG(s3, t4)
  OOE_CHECK_REG(s4, t6)
  ret

  .data
  .align 6
r8_busy:
  .dword 0, 0

  .bss
  .align 6
r8_index:
  .fill ENTRIES, 8, 0
r8_lines:
  .fill ENTRIES * 8, 8, 0
