#include "ooe_test.h"

// Needs address prediction. One load takes its address from a table, so its
// base is not ready at rename. The table walks a stride of one line, which
// trains the predictor, and every sixteenth entry breaks the stride to a cold
// line elsewhere. Eight loads to cold lines just before it keep every MSHR
// busy, so the mispredicted load also misses with no MSHR free.
#define STEPS 512
#define FAR_STRIDE 4160

// expected sum
#define SUM_VALUES 0x27de0

  .text
  .globl ooe_main
ooe_main:
  // table of addresses and the values behind them
  li TESTNUM, 1
  la s0, near
  la s1, far
  la s2, table
  li t0, 0
  li t1, STEPS
  li t6, FAR_STRIDE
1:
  andi t2, t0, 15
  li t3, 15
  beq t2, t3, 2f
  slli t4, t0, 6
  add t4, t4, s0
  addi t5, t0, 1
  j 3f
2:
  srli t4, t0, 4
  mul t4, t4, t6
  add t4, t4, s1
  addi t5, t0, 1000
3:
  sd t5, 0(t4)
  slli t2, t0, 3
  add t2, t2, s2
  sd t4, 0(t2)
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  // the busy lines are cold and read as zero
  li TESTNUM, 2
  la s3, busy
  li s4, 0
  li s5, STEPS
  li s6, 0
4:
  ld t1, 0(s3)
  ld t2, 64(s3)
  ld t3, 128(s3)
  ld t4, 192(s3)
  ld t5, 256(s3)
  ld t6, 320(s3)
  ld a1, 384(s3)
  ld a2, 448(s3)
  addi s3, s3, 512
  ld a0, 0(s2)
  ld t0, 0(a0)
  add s6, s6, t0
  or a3, t1, t2
  or a3, a3, t3
  or a3, a3, t4
  or a3, a3, t5
  or a3, a3, t6
  or a3, a3, a1
  or a3, a3, a2
  add s6, s6, a3
  addi s2, s2, 8
  addi s4, s4, 1
  bne s4, s5, 4b

  li TESTNUM, 3
  OOE_CHECK(s6, SUM_VALUES)
  ret

  .bss
  .align 12
table:
  .fill STEPS, 8, 0
near:
  .fill STEPS * 8, 8, 0
far:
  .fill STEPS / 16 * FAR_STRIDE / 8 + 8, 8, 0
busy:
  .fill STEPS * 64, 8, 0
