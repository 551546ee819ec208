#include "ooe_test.h"

// Needs address prediction. Each step loads a pointer from a line that is not
// in the cache, then the word it points to, which is predicted from its
// stride and hits, so every op on the word holds the word's tag until the
// pointer returns from the L2. Multiplies on the pointer wait unissued in IQ0,
// so the ALU ops on the word are steered to IQ1, together with divides on the
// word that write x0 and so never enter the divider.
//
// The cap gate counts held rows a cycle late and leaves room for two cycles
// of selects, so IQ1 reaches its cap of 22 only when it selects three held
// rows in each of the two cycles after it holds 16. Its divide port selects
// in two cycles running only while the divides' completion queue is empty.
// So 16 ALU ops wait for a first gate value from a chain of multiplies and
// then issue two a cycle, which leaves 16 rows held and no divide in flight.
// Four ALU ops and two divides wait for a second gate value, later in the
// chain, and issue three a cycle, two ALU ops and a divide, up to the cap.
// Divides that need no tag but wait for a third gate value then come to
// dispatch with IQ1 at its cap.
#define STEPS 12
#define WAITING_MULS 12
#define FIRST_GATE_MULS 8
#define SECOND_GATE_MULS 6
#define LATE_GATE_MULS 4
#define FIRST_ALU_OPS 16
#define SECOND_GROUPS 2
#define LATE_DIVIDES 4

// expected sum, 2 (3i + 1) + 6 over the steps
#define SUM_WORDS 492

  .text
  .globl ooe_main
ooe_main:
  // value table, 3i + 1, left in the cache
  li TESTNUM, 1
  la s0, values
  li t0, 0
  li t1, STEPS
1:
  slli t2, t0, 1
  add t2, t2, t0
  addi t2, t2, 1
  sd t2, 0(s0)
  addi s0, s0, 8
  addi t0, t0, 1
  bne t0, t1, 1b
  fence

  li TESTNUM, 2
  la s0, pointers
  li s1, 0
  li s2, 0
  li s3, 3
  li s8, 1

  // step number in s1
2:
  // The CSR write flushes the engine once the step before has retired, so
  // every step starts with empty queues.
  csrw mscratch, s1
  ld a0, 0(s0)
  ld a1, 0(a0)

  // gate values, all 3
  mul s7, s3, s8
  .rept FIRST_GATE_MULS - 1
  mul s7, s7, s8
  .endr
  mul s9, s7, s8
  .rept SECOND_GATE_MULS - 1
  mul s9, s9, s8
  .endr
  mul s10, s9, s8
  .rept LATE_GATE_MULS - 1
  mul s10, s10, s8
  .endr

  // multiplies on the pointer, unissued until it returns
  .rept WAITING_MULS / 4
  mul t0, a0, zero
  mul t1, a0, zero
  mul t2, a0, zero
  mul t3, a0, zero
  .endr

  // ALU ops on the word and the first gate value
  .rept FIRST_ALU_OPS / 2
  add a4, a1, s7
  add a5, a1, s7
  .endr

  // ALU ops and divides on the word and the second gate value
  .rept SECOND_GROUPS
  add a4, a1, s9
  add a5, a1, s9
  divu zero, a1, s9
  .endr

  // divides that need no tag and find IQ1 at its cap
  .rept LATE_DIVIDES
  divu t4, s10, s8
  .endr

  // sums
  add t0, t0, t1
  add t2, t2, t3
  add t0, t0, t2
  add a4, a4, a5
  add s2, s2, t0
  add s2, s2, a4
  addi s0, s0, 64
  addi s1, s1, 1
  li t0, STEPS
  bne s1, t0, 2b

  li TESTNUM, 3
  OOE_CHECK(s2, SUM_WORDS)
  ret

  // one pointer per line, never touched before the loop
  .data
  .align 6
pointers:
  .set step, 0
  .rept STEPS
  .dword values + 8 * step
  .fill 7, 8, 0
  .set step, step + 1
  .endr

  .bss
  .align 6
values:
  .fill STEPS, 8, 0
