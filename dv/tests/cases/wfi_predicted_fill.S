#include "ooe_test.h"

// WFI at the top of a loop whose loads walk new lines. MSIE is set and
// mstatus.MIE is clear, so each wake goes on without a trap. The testbench
// raises MSI a few cycles after sleep rises (+irq_on_sleep), and each pass
// clears it at the source. Once the load-address predictor has the stride,
// the loads renamed behind a waiting WFI are predicted and their accesses can
// reach the data cache as the WFI is taken.
#define PASSES 160
#define LINES (PASSES * 4)

// Dword i of the buffer holds 2^32 i + i + 7, so a pass that loads dwords i
// and i + 1 leaves their sum in x9.
#define PAIR_SUM(i) (0x100000000 * (2 * (i) + 1) + 2 * (i) + 15)
#define LAST_192 ((PASSES - 1) * 24)
#define LAST_64 (PASSES * 24 + (PASSES - 1) * 8)

  .text
  .globl ooe_main
ooe_main:
  li t0, MIP_MSIP
  csrw mie, t0
  csrci mstatus, MSTATUS_MIE
  la x28, ooe_mailbox
  li x29, 0

  // STRIDE 192
  li TESTNUM, 1
  la x22, buffer
  li x24, PASSES
1:
  wfi
  ld x7, 0(x22)
  ld x8, 8(x22)
  add x9, x7, x8
  addi x22, x22, 192
  sd x29, 0(x28)
  addi x24, x24, -1
  bne x24, x0, 1b

  li TESTNUM, 2
  li t0, PAIR_SUM(LAST_192)
  OOE_CHECK_REG(x9, t0)
  la t0, buffer + PASSES * 192
  OOE_CHECK_REG(x22, t0)

  // STRIDE 64
  li TESTNUM, 3
  li x24, PASSES
2:
  wfi
  ld x7, 0(x22)
  ld x8, 8(x22)
  add x9, x7, x8
  addi x22, x22, 64
  sd x29, 0(x28)
  addi x24, x24, -1
  bne x24, x0, 2b

  li TESTNUM, 4
  li t0, PAIR_SUM(LAST_64)
  OOE_CHECK_REG(x9, t0)
  la t0, buffer + LINES * 64
  OOE_CHECK_REG(x22, t0)

  // no trap was taken
  li TESTNUM, 5
  la t0, ooe_irq_count
  ld t1, 0(t0)
  OOE_CHECK(t1, 0)
  ret

  .data
  .align 6
buffer:
  .set i, 0
  .rept LINES * 8
  .dword 0x100000000 * i + i + 7
  .set i, i + 1
  .endr
