#include "ooe_test.h"

// Needs address prediction to reach its corner through the graph. The first
// load takes its address from a table with one entry per cold line, so it is
// predicted, its base arrives only after a miss, and its check fails late when
// the stride of the table's addresses breaks, every eighth entry. The second
// load has a ready base from a multiply and walks two cache sizes, so it is
// hit-speculated and fails early when it misses. The add of the two and the
// ops after it hold both tags and can be reissued by each failure in turn.
#define STEPS 1024
#define FAR_STRIDE 4160
#define SECOND_LINES 1024

// expected sum
#define SUM_VALUES 0x6c7200

  .text
  .globl ooe_main
ooe_main:
  // first load: table of addresses, 3i + 1 near and 7i + 5 far
  li TESTNUM, 1
  la s0, near
  la s1, far
  la s2, table
  li t0, 0
  li t1, STEPS
  li t6, FAR_STRIDE
1:
  andi t2, t0, 7
  li t3, 7
  beq t2, t3, 2f
  slli t4, t0, 6
  add t4, t4, s0
  slli t5, t0, 1
  add t5, t5, t0
  addi t5, t5, 1
  j 3f
2:
  srli t4, t0, 3
  mul t4, t4, t6
  add t4, t4, s1
  slli t5, t0, 3
  sub t5, t5, t0
  addi t5, t5, 5
3:
  sd t5, 0(t4)
  slli t2, t0, 6
  add t2, t2, s2
  sd t4, 0(t2)
  addi t0, t0, 1
  bne t0, t1, 1b

  // second load: one word per line, j + 11
  la s1, second
  li t0, 0
  li t1, SECOND_LINES
4:
  slli t2, t0, 6
  add t2, t2, s1
  addi t3, t0, 11
  sd t3, 0(t2)
  addi t0, t0, 1
  bne t0, t1, 4b
  fence

  li TESTNUM, 2
  li s4, 0
  li s5, STEPS
  li s6, 0
  li s7, 5
5:
  ld a0, 0(s2)
  ld t0, 0(a0)
  mul t2, s4, s7
  andi t2, t2, SECOND_LINES - 1
  slli t2, t2, 6
  add t2, t2, s1
  ld t1, 0(t2)
  add t3, t0, t1
  xor t4, t3, s4
  slli t5, t4, 1
  add t5, t5, t4
  add s6, s6, t5
  addi s2, s2, 64
  addi s4, s4, 1
  bne s4, s5, 5b

  li TESTNUM, 3
  OOE_CHECK(s6, SUM_VALUES)
  ret

  .bss
  .align 12
table:
  .fill STEPS * 8, 8, 0
near:
  .fill STEPS * 8, 8, 0
far:
  .fill STEPS / 8 * FAR_STRIDE / 8 + 8, 8, 0
second:
  .fill SECOND_LINES * 8, 8, 0
