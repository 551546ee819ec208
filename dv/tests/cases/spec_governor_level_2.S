#include "ooe_perf.h"

// Throttle level 2 from hit speculation that fails after it has paid.
//
// Nine groups of 12 load pcs are trained to hit counter 3 on warm lines at
// level 0. A fired group reads 12 cold lines, so each load misses once and
// its two ALU consumers and its multiply, selected on the hit wakeup, are
// reissued. The consumers of a missed load hold their queue rows until the
// line arrives, so a group is kept small and a pad of ALU ops follows it.
// Two groups fired at level 0 close a window above HIGH_WATER. The groups
// not yet fired are still at counter 3, so level 1 speculates them, and the
// next window closes above HIGH_WATER as well.
//
// No counter shows the level itself. Four sentinel loads always hit, and a
// probe flushes, runs them and reads mhpmcounter6 (hit-speculated loads),
// mhpmcounter10 (throttled cycles) and mcycle around them. At level 1 a load
// at counter 3 is hit-speculated, at level 2 none is. A probe that is
// throttled in every cycle therefore shows level 2 when no load was
// hit-speculated. No group runs after that probe, so the sentinels are the
// only loads, and a later probe that is throttled in every cycle and
// speculates them shows that they were still at counter 3. The level 2 probe
// counts once such a probe follows it with no unthrottled cycle in between,
// because a counter cannot return to 3 while the engine is throttled.
#define CSR_MHPM_THROTTLED 0xb0a

#define GROUPS 9
#define GROUP_SITES 12
#define GROUP_BYTES ((4 * GROUP_SITES + 1) * 4)
#define LEVEL_0_GROUPS 4
#define COLD_STEP (64 * GROUP_SITES)
#define ROUNDS 3
#define TRAIN_PASSES 4
#define QUIET_STEPS 48
#define POLL_STEPS 10
#define WATCH_STEPS 48
#define PAD_LOOPS 10

// cycles by which the throttled count may trail mcycle across one probe
#define PROBE_SLACK 6

// a level 2 probe needs two closed windows behind it
#define WINDOW_ISSUES 1024
#define HIGH_WATER 48

// PERF WORDS
#define WORD_LEVEL2_PROBES 1
#define WORD_LEVEL2_CYCLES 2
#define WORD_THROTTLED 3
#define WORD_ISSUES 4             // from the last level 0 probe to the first level 2 probe
#define WORD_REISSUES 5
#define WORD_ROUNDS 6

// fire group a4 on the next cold lines
#define FIRE \
  mv a7, s0; \
  addi s0, s0, COLD_STEP; \
  call group; \
  addi a4, a4, 1; \
  call pad

#define SITE(line) \
  ld t0, (64 * (line))(a7); \
  add t1, t0, s3; \
  xor t2, t0, s4; \
  mul t3, t0, s3

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -16
  sd ra, 8(sp)

  // WARM LINES AND SENTINELS
  // Stores bring the lines in, so no load trains the governor before round 1.
  la s1, warm
  la s2, sentinel
  la s0, cold
  li s3, 0x5851f42d4c957f2d
  li s4, 0x14057b7ef767814f
  li t0, 1
  li t1, GROUP_SITES
  mv t2, s1
1:
  addi t2, t2, 64
  mul t3, t0, s3
  sd t3, 0(t2)
  addi t0, t0, 1
  bleu t0, t1, 1b
  li t0, 11
  sd t0, 0(s2)
  li t0, 22
  sd t0, 8(s2)
  li t0, 33
  sd t0, 16(s2)
  li t0, 44
  sd t0, 24(s2)
  fence

  li s5, 0                          // rounds run
  li s6, 0                          // level 2 probes
  li s7, 0                          // their cycles
  li s8, 0                          // level 2 confirmed

round:
  li t0, ROUNDS
  bgeu s5, t0, rounds_done
  addi s5, s5, 1

  // LEVEL 0 BEFORE TRAINING
  li TESTNUM, 2
  li s9, QUIET_STEPS
quiet:
  beqz s9, fail
  addi s9, s9, -1
  call probe
  beqz a1, train_start
  call pad
  j quiet

  // TRAINING
  // Three hits bring a counter from 0 to 2 and a fourth, speculated at
  // level 0, to 3. A throttled probe means that a window closed high, and
  // the round waits for level 0 again.
train_start:
  li s9, TRAIN_PASSES
train:
  call probe
  bnez a1, round
  mv a5, t2
  mv a6, t3
  mv a7, s1
  li a4, 0
1:
  call group
  addi a4, a4, 1
  li t0, GROUPS
  bltu a4, t0, 1b
  addi s9, s9, -1
  bnez s9, train

  // TWO GROUPS AT LEVEL 0, THEN WAIT FOR THE WINDOW TO CLOSE
  // Two groups split by a window close can leave both windows at or below
  // HIGH_WATER, and then two more are fired.
  li TESTNUM, 3
  li a4, 0
fire_level_0:
  li t0, LEVEL_0_GROUPS - 1
  bgeu a4, t0, fail
  FIRE
  FIRE
  li s9, POLL_STEPS
poll:
  beqz s9, fire_level_0
  addi s9, s9, -1
  call probe
  bnez a1, watch_start
  mv a5, t2
  mv a6, t3
  call pad
  j poll

  // WATCH THE LEVEL UNTIL IT IS BACK AT 0
  // The rest of the groups are fired at level 1, one a step, until the
  // first level 2 probe. s10 and s11 hold mhpmcounter10 and mcycle at the
  // start of that probe, and are zero while none was seen.
watch_start:
  li s9, WATCH_STEPS
  li s10, 0
  li s11, 0
  j watch_next
watch:
  beqz s9, round
  addi s9, s9, -1
  call probe
  beqz a1, watch_done
  addi t0, a1, PROBE_SLACK
  bltu t0, a2, watch_next
  beqz a0, watch_level_2

  // level 1, the sentinels at counter 3
  beqz s10, watch_next
  csrr t0, CSR_MHPM_THROTTLED
  csrr t1, mcycle
  sub t0, t0, s10
  sub t1, t1, s11
  addi t0, t0, PROBE_SLACK
  bltu t0, t1, watch_broken
  li s8, 1
  j watch_next
watch_broken:
  li s10, 0
  li s11, 0
  j watch_next

watch_level_2:
  addi s6, s6, 1
  add s7, s7, a2
  bnez s10, watch_next
  mv s10, t5
  mv s11, t6

  // The last level 0 probe (issues in a5, reissues in a6) ended before the
  // first high window closed, so the second high window lies wholly after it.
  li TESTNUM, 4
  csrr t0, CSR_MHPM_ISSUES
  csrr t1, CSR_MHPM_REISSUES
  sub t0, t0, a5
  sub t1, t1, a6
  la t3, ooe_perf
  sd t0, (8 * WORD_ISSUES)(t3)
  sd t1, (8 * WORD_REISSUES)(t3)
  li t2, WINDOW_ISSUES
  bltu t0, t2, fail
  li t2, HIGH_WATER
  bleu t1, t2, fail

watch_next:
  bnez s10, watch_pad
  li t0, GROUPS
  bgeu a4, t0, watch_pad
  FIRE
  j watch
watch_pad:
  call pad
  j watch
watch_done:
  beqz s8, round

rounds_done:
  la t3, ooe_perf
  sd s6, (8 * WORD_LEVEL2_PROBES)(t3)
  sd s7, (8 * WORD_LEVEL2_CYCLES)(t3)
  csrr t0, CSR_MHPM_THROTTLED
  sd t0, (8 * WORD_THROTTLED)(t3)
  sd s5, (8 * WORD_ROUNDS)(t3)

  li TESTNUM, 5
  beqz s8, fail
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

fail:
  j ooe_fail

// ALU AND MULTIPLY OPS, NO LOAD
// A group and its pad of 130 ops overfill the reorder buffer, so the ops
// behind the pad are renamed only after the group's misses have returned and
// its consumers have left the integer queues.
pad:
  li t0, PAD_LOOPS
1:
  add t1, s3, s4
  xor t2, s3, s4
  sub t3, s3, s4
  mul t4, s3, s4
  or t1, s3, s4
  and t2, s3, s4
  add t3, s4, s3
  mul t4, s4, s3
  xor t1, s4, s3
  sub t2, s4, s3
  or t3, s4, s3
  addi t0, t0, -1
  bnez t0, 1b
  ret

// PROBE
// Returns the hit-speculated loads in a0, the throttled cycles in a1 and the
// cycles in a2 across the sentinels, and mhpmcounter3, mhpmcounter4,
// mhpmcounter10 and mcycle at its start in t2, t3, t5 and t6. The write of
// mscratch flushes, so every sentinel is renamed after the first reads. The
// probe and the groups hold every load of the rounds within 2 KiB, so no two
// loads share a governor counter.
probe:
  csrr t2, CSR_MHPM_ISSUES
  csrr t3, CSR_MHPM_REISSUES
  csrr t4, CSR_MHPM_HIT_SPEC
  csrr t5, CSR_MHPM_THROTTLED
  csrr t6, mcycle
  csrw mscratch, zero
  ld a3, 0(s2)
  ld a3, 8(s2)
  ld a3, 16(s2)
  ld a3, 24(s2)
  csrr a0, CSR_MHPM_HIT_SPEC
  csrr a1, CSR_MHPM_THROTTLED
  csrr a2, mcycle
  sub a0, a0, t4
  sub a1, a1, t5
  sub a2, a2, t6
  ret

// LOAD GROUPS
// group runs group a4 on the lines of a7.
group:
  li t0, GROUP_BYTES
  mul t0, t0, a4
  la t1, groups
  add t0, t0, t1
  jr t0

groups:
  .rept GROUPS
  SITE(1); SITE(2); SITE(3); SITE(4); SITE(5); SITE(6)
  SITE(7); SITE(8); SITE(9); SITE(10); SITE(11); SITE(12)
  ret
  .endr

// The sentinel line is alone in set 0 apart from the tohost line and the cold
// lines, which are spread over every set.
  .data
  .align 12
sentinel:
  .fill 8, 8, 0

  .bss
  .align 12
warm:
  .fill 4096 / 8, 8, 0
cold:
  .fill ROUNDS * GROUPS * COLD_STEP / 8 + 8, 8, 0
