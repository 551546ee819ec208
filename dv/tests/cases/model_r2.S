// Sequence R2 of the replay protocol: in a pointer chase the first load fails while the second is in flight, and the second must send no report or wakeup and reissue once. Reached with hit speculation. The in-flight form, where the second load's execution goes on with a wrong base, needs address prediction and the in-flight tag vectors.
#include "ooe_test.h"

// 1,024 lines of four 16-byte nodes. The chase visits the four nodes of a
// line in turn and then jumps to the next line of a scrambled order, so three
// hits come before every miss. Line k of the order is
// ((((k * 389 + 17) & 1023) ^ (... >> 3)) * 733) & 1023, a permutation.
#define LINES 1024

  .text
  .globl ooe_main
ooe_main:
  li TESTNUM, 1
  la s0, r2_nodes
  li s1, 0
  jal t6, r2_line
  mv s2, a0
  mv s5, a0
1:
  addi s1, s1, 1
  li t0, LINES
  beq s1, t0, 3f
  jal t6, r2_line
  mv s3, a0
  // nodes of line s2 point at each other, the last at line s3
  slli t0, s2, 6
  add t0, t0, s0
  slli t1, s3, 6
  add t1, t1, s0
  addi t2, t0, 16
  sd t2, 0(t0)
  addi t2, t0, 32
  sd t2, 16(t0)
  addi t2, t0, 48
  sd t2, 32(t0)
  sd t1, 48(t0)
  slli t3, s2, 2
  sd t3, 8(t0)
  addi t3, t3, 1
  sd t3, 24(t0)
  addi t3, t3, 1
  sd t3, 40(t0)
  addi t3, t3, 1
  sd t3, 56(t0)
  mv s2, s3
  j 1b
3:
  slli t0, s2, 6
  add t0, t0, s0
  addi t2, t0, 16
  sd t2, 0(t0)
  addi t2, t0, 32
  sd t2, 16(t0)
  addi t2, t0, 48
  sd t2, 32(t0)
  sd zero, 48(t0)
  slli t3, s2, 2
  sd t3, 8(t0)
  addi t3, t3, 1
  sd t3, 24(t0)
  addi t3, t3, 1
  sd t3, 40(t0)
  addi t3, t3, 1
  sd t3, 56(t0)

  // chase twice, the second time behind a divide
  li TESTNUM, 2
  slli a0, s5, 6
  add a0, a0, s0
  li s3, 0
  li s4, 0
4:
  ld t0, 8(a0)
  add s3, s3, t0
  ld a0, 0(a0)
  addi s4, s4, 1
  bnez a0, 4b
  OOE_CHECK(s4, LINES * 4)
  OOE_CHECK(s3, (LINES * 4) * (LINES * 4 - 1) / 2)

  li TESTNUM, 3
  slli a0, s5, 6
  add a0, a0, s0
  li s3, 0
  li t5, 3
5:
  ld t0, 8(a0)
  divu t1, t0, t5
  add s3, s3, t1
  ld a0, 0(a0)
  bnez a0, 5b
  li t0, 0
  li t1, LINES * 4
  li t4, 0
6:
  divu t2, t0, t5
  add t4, t4, t2
  addi t0, t0, 1
  bne t0, t1, 6b
  OOE_CHECK_REG(s3, t4)
  ret

  // line index of position s1 in the scrambled order
r2_line:
  li t0, 389
  mul a0, s1, t0
  addi a0, a0, 17
  andi a0, a0, LINES - 1
  srli t0, a0, 3
  xor a0, a0, t0
  li t0, 733
  mul a0, a0, t0
  andi a0, a0, LINES - 1
  jr t6

  .bss
  .align 6
r2_nodes:
  .fill LINES * 8, 8, 0
