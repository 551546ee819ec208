#include "ooe_test.h"

// Sleeps in WFI with nothing enabled. The testbench resets the engine during
// the sleep, and the second run finds the boot count written back.
  .text
  .globl ooe_main
ooe_main:
  la s0, boot_count
  ld t0, 0(s0)
  bnez t0, 1f
  li t0, 1
  sd t0, 0(s0)
  // fence.i writes every dirty line back before the sleep
  fence.i
  csrw mie, zero
  wfi
  j ooe_fail
1:
  ret

  .data
  .align 6
boot_count:
  .dword 0
