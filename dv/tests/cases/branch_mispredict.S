#include "ooe_test.h"

// Data-dependent branches from an LFSR. The not-taken side of the always-taken
// branches holds faulting and illegal ops that only a wrong path can reach.
  .text
  .globl ooe_main
ooe_main:
  mv s5, ra
  li TESTNUM, 1
  li s0, 0xace1
  li s1, 0
  li s2, 0
  li s3, 2000
  li s4, OOE_FAULT_ADDR
1:
  // 16-bit Galois LFSR
  andi t0, s0, 1
  srli s0, s0, 1
  beqz t0, 2f
  li t1, 0xb400
  xor s0, s0, t1
2:
  andi t2, s0, 3
  beqz t2, 3f
  addi s1, s1, 1
  andi t3, s0, 4
  bnez t3, 3f
  addi s2, s2, 3
  j 4f
3:
  addi s2, s2, 1
4:
  // always taken, wrong path faults
  bnez s3, 5f
  .word 0
  ld t4, 0(s4)
  ecall
  mret
5:
  jal ra, 6f
  j 7f
6:
  andi t5, s0, 8
  beqz t5, 8f
  addi s2, s2, 5
8:
  ret
  ebreak
  .word 0xffffffff
7:
  addi s3, s3, -1
  bnez s3, 1b

  // expected values from a reference run of the same LFSR
  la t0, result
  sd s1, 0(t0)
  sd s2, 8(t0)
  mv a0, s1
  mv a1, s2
  li t1, 0xace1
  li t2, 0
  li t3, 0
  li t4, 2000
9:
  andi t0, t1, 1
  srli t1, t1, 1
  beqz t0, 10f
  li t5, 0xb400
  xor t1, t1, t5
10:
  andi t5, t1, 3
  snez t5, t5
  add t2, t2, t5
  andi t6, t1, 4
  seqz t6, t6
  and t6, t6, t5
  snez t6, t6
  slli a2, t6, 1
  addi a2, a2, 1
  add t3, t3, a2
  andi t6, t1, 8
  snez t6, t6
  li a2, 5
  mul a2, a2, t6
  add t3, t3, a2
  addi t4, t4, -1
  bnez t4, 9b
  li TESTNUM, 2
  OOE_CHECK_REG(a0, t2)
  li TESTNUM, 3
  OOE_CHECK_REG(a1, t3)
  mv ra, s5
  ret

  .data
  .align 6
result:
  .dword 0, 0
