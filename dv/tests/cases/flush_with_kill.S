#include "ooe_test.h"

// A JALR at a pc of its own is predicted to fall through, so it kills when it
// resolves. Its target waits on a chain one ALU op longer in every step, which
// moves the kill one cycle a step toward the commit-time flush of an older op.
#define SWEEP 16

// The flushing op is fetched behind the kill of a JALR that waits on the last
// chain, so every older op is done and the flush comes a fixed time after that
// kill. Without it the flush waits on the last chain and moves with the sweep.
.macro BARRIER
  la t0, 2f
  and t2, t1, zero
  add t0, t0, t2
  jr t0
  j ooe_fail
2:
.endm

// target address through a chain of n dependent ALU ops, then the jump
.macro JUMP_AFTER n
  la t1, 1f
  .rept \n
  addi t1, t1, 0
  .endr
  jr t1
  j ooe_fail
1:
  addi s3, s3, 1
.endm

// A CSR op at the head flushes sooner than a JALR behind it can resolve, so
// the flushing ops below wait for one or three multiplies.
.macro MULTIPLIES count
  mv t2, s4
  .rept \count
  mul t2, t2, s4
  .endr
.endm

// CSR write, a SERIAL flush once it retires
.macro SERIAL_STEP n
  BARRIER
  MULTIPLIES 1
  csrw mscratch, t2
  JUMP_AFTER \n
.endm

// ECALL, a trap flush at the head
.macro ECALL_STEP n
  BARRIER
  MULTIPLIES 3
  ecall
  JUMP_AFTER \n
.endm

// FENCE.I with a dirty line to clean, a FENCE_I flush once the write
// response is back
.macro FENCE_I_STEP n
  BARRIER
  sd s3, 0(s5)
  fence.i
  JUMP_AFTER \n
.endm

.macro SWEEP_OF step
  .set count, 0
  .rept SWEEP
  \step count
  .set count, count + 1
  .endr
.endm

  .text
  .globl ooe_main
ooe_main:
  mv s11, ra
  li s3, 0
  la t1, ooe_main
  li s4, 3
  la s5, flush_line

  li TESTNUM, 1
  SWEEP_OF SERIAL_STEP
  OOE_CHECK(s3, SWEEP)
  csrr t0, mscratch
  OOE_CHECK(t0, 9)

  // every ECALL traps once and resumes after itself
  li TESTNUM, 2
  OOE_SET_HOOK(ooe_skip_hook)
  la t0, ooe_trap_record
  sd zero, 0(t0)
  SWEEP_OF ECALL_STEP
  OOE_CHECK(s3, 2 * SWEEP)
  la t0, ooe_trap_record
  ld t1, 0(t0)
  OOE_CHECK(t1, SWEEP)
  ld t1, 8(t0)
  OOE_CHECK(t1, CAUSE_ECALL_M)
  OOE_CLEAR_HOOK

  li TESTNUM, 3
  SWEEP_OF FENCE_I_STEP
  OOE_CHECK(s3, 3 * SWEEP)
  ld t0, 0(s5)
  OOE_CHECK(t0, 3 * SWEEP - 1)

  mv ra, s11
  ret

  .data
  .align 6
flush_line:
  .dword 0
