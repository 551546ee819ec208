#include "ooe_test.h"

  .section .text.init
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la t0, ooe_trap_entry
  csrw mtvec, t0
  la sp, ooe_stack_top
  call ooe_main
  j ooe_pass

  .globl ooe_pass
ooe_pass:
  fence
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

  // TESTNUM holds the failing case
  .globl ooe_fail
ooe_fail:
  fence
  slli t0, TESTNUM, 1
  ori t0, t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

// TRAP ENTRY
  .align 6
  .globl ooe_trap_entry
ooe_trap_entry:
  csrw mscratch, t0
  la t0, ooe_trap_save
  sd t1, 0(t0)
  sd t2, 8(t0)
  csrr t1, mcause
  bltz t1, ooe_irq

  // exception: hand over to the test's hook, or fail
  ld t2, ooe_trap_hook
  beqz t2, ooe_trap_unexpected
  jr t2

ooe_trap_unexpected:
  li TESTNUM, 0x7ff
  j ooe_fail

  // Interrupts are counted and cleared at the source. The handler waits for
  // mip to drop before returning because the testbench lowers a line a few
  // cycles after it sees the mailbox store.
ooe_irq:
  la t0, ooe_irq_count
  ld t2, 0(t0)
  addi t2, t2, 1
  sd t2, 0(t0)
  sd t1, 8(t0)
  la t0, ooe_mailbox
  sd zero, 0(t0)
  li t2, -1
  sd t2, 8(t0)
  csrw CSR_MOOESTATUS, zero
  li t2, (MIP_MSIP | MIP_MTIP | MIP_MEIP | MIP_BUS)
1:
  csrr t1, mip
  and t1, t1, t2
  bnez t1, 1b
  .globl ooe_trap_return
ooe_trap_return:
  la t0, ooe_trap_save
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrr t0, mscratch
  mret

// EXCEPTION HOOKS
// Both record the trap. The skip hook resumes after the trapping op, and the
// return hook resumes at ra, for jumps to a target that cannot be fetched.
  .globl ooe_skip_hook
ooe_skip_hook:
  jal t2, ooe_record_trap
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
  j ooe_trap_return

  .globl ooe_ret_hook
ooe_ret_hook:
  jal t2, ooe_record_trap
  csrw mepc, ra
  j ooe_trap_return

ooe_record_trap:
  la t0, ooe_trap_record
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)
  csrr t1, mcause
  sd t1, 8(t0)
  csrr t1, mtval
  sd t1, 16(t0)
  csrr t1, mepc
  sd t1, 24(t0)
  csrr t1, mstatus
  sd t1, 32(t0)
  jr t2

  .data
  .align 6
  .globl ooe_trap_record
ooe_trap_record:
  .dword 0, 0, 0, 0, 0
  .align 6
  .globl ooe_trap_hook
ooe_trap_hook:
  .dword 0
ooe_trap_save:
  .dword 0, 0
  .globl ooe_irq_count
  .globl ooe_irq_cause
  .align 4
ooe_irq_count:
  .dword 0
ooe_irq_cause:
  .dword 0
