#include "ooe_test.h"

// The first atomic after power-on, with calls and returns behind it. The LR
// waits at the head of the reorder buffer for an older store to a cold line,
// while +fe_jalr_miss makes every call and return behind it mispredict and
// kill. The test list runs it from several random initial states and reset
// lengths, and the L2 latency moves the cycle in which the LR is taken.
#define PASSES 6

  .text
  .globl ooe_main
ooe_main:
  mv s1, ra
  la x26, word
  la x25, leaf
  la x27, cold
  li x24, PASSES
  sd x24, 0(x27)
  .rept 32
  nop
  .endr

  li TESTNUM, 1
1:
  lr.w x4, (x26)
  jalr x1, 0(x25)
  addi x24, x24, -1
  bne x24, x0, 1b

  li TESTNUM, 2
  OOE_CHECK(x4, 0x5a5a5a5a)
  mv ra, s1
  ret

leaf:
  ret

  .data
  .align 6
word:
  .word 0x5a5a5a5a
  .align 6
cold:
  .dword 0
