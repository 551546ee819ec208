# Suncheon-OOE

Suncheon-OOE is the out-of-order execution engine of an RV64IMA application
core (Zicsr, Zifencei, Zba, Zbb, machine and user mode, bare addressing). A
front end outside the block delivers up to four decoded ops a cycle. The engine
renames them, tracks them in a reorder buffer, issues them from three
dependence-matrix issue queues to seven ports, executes them on three ALUs, a
pipelined multiplier, an iterative divider and a load-store unit with a
non-blocking 32 KiB L1 data cache, and retires up to four a cycle with precise
exceptions and a commit trace. The L2 is reached over a 128-bit AXI4 port.

```
 front end --4 ops--> [decode buffer]-[rename: RAT, free list, 12 checkpoints]-[dispatch]--+--> [ROB 128 / retire / CSRs] --> m_trace
                                                                                          |        |  m_redirect
                                              [IQ0 24]      [IQ1 24]         [MQ 20]  <---+    [scoreboard]
                                               |    |       |    |    |      |     |
                                             ALU0  MUL    ALU1 ALU2  DIV    LOAD  STORE
                                             +BRU  \_____ register file 160 x 64 + bypass _____/
                                                                             [LSU: LQ 48, SQ 32] -- [L1D 32 KiB 8-way, MSHRs] == AXI4 128 ==> L2
```

## Status

This build runs the main path end to end without data speculation.
Load-address prediction, hit speculation, the collapsed graph table, the
speculation governor, the store-set predictor and memory-ordering speculation
are not built yet. The verification issue queue and the speculation tag pool
are built, linted and proved as units but are not yet instantiated in the
engine.
Their protocol is specified in `doc/replay_protocol.rst` and model-checked by
`make model`. In this build every issued op leaves its issue queue two cycles
after its select, and a load waits for every older store address, so the
acceptance targets that depend on speculation cannot be measured yet (see the
known issues).

## Features

- 4-wide rename with in-group dependences, 160 physical registers, 12 branch
  checkpoints and a retirement RAT.
- Reorder buffer of `ROB_DEPTH` entries (64 to 192, default 128), precise
  exceptions, interrupts (MEI, MSI, MTI, local 16), CSR serialization, WFI with
  the engine clock gated, FENCE.I with a data-cache clean.
- Two integer issue queues of `INT_IQ_DEPTH` rows (16 to 32, default 24) and a
  memory queue of `MEM_IQ_DEPTH` rows (16 to 32, default 20), each with a
  dependence matrix, an age matrix, age-ordered select per port, a no-request
  bit per row and a row-reserve cap.
- Scoreboard with latency counters for speculative wakeup and two-cycle-ahead
  data announcements.
- Register file of eight byte-wide slices with 13 issue and 4 trace read ports
  and 5 write ports, operand bypass from every result bus, reads gated on valid
  issue.
- Three ALUs with Zba and Zbb, a branch unit with per-checkpoint resolved and
  verified bits, a three-stage multiplier and a radix-2 divider with early exit.
- Load queue of 48 and store queue of 32 entries, store-to-load forwarding
  (including from committed stores), merging of committed stores before they
  drain, AMO, LR and SC at the head.
- Data cache of 32 KiB, 8 ways, 64-byte lines, tree PLRU, `NUM_MSHRS` MSHRs
  (4 to 16, default 8) with secondary misses, a writeback buffer, AXI4 WRAP
  fills and INCR writebacks, error handling as `doc/interface.rst` states.
- Machine and user mode CSRs, the speculation-control CSR `mspecctl` (it reads
  back but has no effect in this build) and the sticky bus-error CSR
  `mooestatus`. Software sees them through `sw/include/ooe_csr.h`.
- `NUM_TAGS` (8 to 32, default 16) is accepted and sizes nothing in this build.

## Repository

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one folder per unit, file lists `rtl/ooe_core.f` and `rtl/*/*.f`, bound SystemVerilog checkers (`rtl/*/checkers.f`) |
| `dv/` | top-level testbench, ISA reference model, unit testbenches (`dv/unit`), test programs (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | interface specification, microarchitecture, replay protocol, design review, verification, physical build |
| `model/` | Murphi models of the replay protocol |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, synthesis and place-and-route configuration and constraints |
| `sw/` | C register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
OpenROAD-flow-scripts, gcc-riscv64-unknown-elf and Spike. Spike comes from the
PyPI package `spike` (0.0.5.dev20), the nearest served package to a Spike
build, and needs Debian's `device-tree-compiler`. `.ci/run` installs the
packages that the tests use and runs the test command:

```
make ci
```

| target | what it does | in `make ci` |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build, and the bound checkers compiled | yes |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches and top-level programs at the default build, assertions on, random initial state | yes |
| `make test-top-params` | the top-level programs at the ten parameter end points | no |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` for the units in `dv/mutants/ci_units.txt`, each against the test named for it | yes |
| `make mutants-draw` | adds `MUTANT_COUNT` rows to the mutant table, drawn from the units in `MUTANT_UNITS`. The table is committed before the new rows are run | no |
| `make mutant-eqy-m10` | eqy equivalence check of mutant M10 against the original data cache | no |
| `make model` | Murphi models of the replay protocol | no |
| `make formal` | SymbiYosys proofs at small sizes, each property also run as SVA in Verilator | yes |
| `make coverage` | line and branch coverage of the RTL over the unit and top-level tests | no |
| `make synth`, `make pnr` | ASAP7 synthesis and place and route, unit by unit, from `syn/ooe_config.mk` and `syn/ooe_constraints.sdc` | no |
| `make test-long` | long random programs | no |

The mutant table lists deliberate test bugs. Each is applied to a copy of the
tree, never to the product.

## Measured results

| result | figure | measured by |
|---|---|---|
| top-level programs, default build | 48 of 48 pass, each checked against the ISA model and, where marked, Spike | `make test-top` |
| ISA model against Spike | 38 programs, 31 compared line by line | `make dv-model-selftest` |
| unit tests | front 16, commit 2,085 checks, issue queue 9, integer cluster 27, LSU 22, data cache 15 (6 random, 9 directed), all pass | `make test-front` and the other `test-*` targets |
| top-level programs at parameter end points | 14 of 14 pass at each of the ten end points (140 runs); the other 34 programs of `make test-top` also pass at each end point | `make test-top-params`, and `ooe_run_tests.py --group top --params` |
| RTL coverage | 638 of 639 line points and 1,099 of 1,100 branch points over the top-level and five unit sets (issue-queue set not run) | `make coverage` |
| mutants, all eleven units (38 rows) | 35 of 38 killed, M02 and M31 by new tests, M06 and M29 by tests of other targets. M03, M10 and M12 survive with reasons. The eqy check of M10 did not finish | `make mutants`, `make mutant-eqy-m10` |
| formal proofs | issue queue (4 and 6 rows), MSHRs, and a VIQ slice of 4 rows with a pool of 4 tags proved with abc pdr, rename bounded at depth 4, 11 runs pass | `make formal` |
| replay protocol | messages model 6,866 states, pipeline model 6,964 states, no error; each review fix removed gives an error trace | `make model`, `make model-faults` |
| pre-placement timing at 3,125 ps (slow corner) | all synthesized units meet it, worst slack +237 ps (front) | `make synth` |
| unit sizes after ASAP7 synthesis | register-file slice 51,479 cells, front 50,209, integer cluster 57,621, issue queue 82,985, store queue 78,137, commit 134,146, VIQ slice 16,053, tag pool 3,575 | `make synth` |
| data cache after ASAP7 synthesis | no figure: the tags no longer form a memory, and synthesis then stalls in `opt_mem_priority` on the MSHR fill buffer | `make synth-dcache` |

The acceptance targets on removal latency, selective recovery, replay energy
and speedup depend on speculation, which is not built, and have not been
measured. The flop-hold figure in WFI and on a miss has not been measured.

## Known issues

- Not built: speculation tags and the collapsed graph table, the verification
  issue queue, the load-address predictor, hit speculation, the speculation
  governor, the store-set predictor, memory-ordering speculation and the
  performance counters `mhpmcounter3` to `mhpmcounter7`. `mspecctl` has no
  effect.
- Not measured, because speculation is not built: the removal-latency,
  selective-recovery, replay-energy and speedup targets, and the 16-cycle
  dispatch bound with every other row issued and unverified.
- Not measured: the 90% flop-hold figure in WFI and on a miss.
- A dependent of a hitting load is selected four cycles after the load, not
  three, because the three-cycle load-to-use needs hit speculation.
- `make pnr` has not passed. A reduced one-bit register-file slice placed and
  routed to global route with positive slack, and detailed routing did not
  converge. No full-size unit has been placed.
- Four units are over the 50,000-cell place-and-route budget after synthesis:
  issue queue, store queue, commit and (narrowly) the integer cluster. The
  register-file slice is 51,479 cells against an estimate of about 30,000.
- The data cache has not been synthesized. Its tags are now registers with
  one enable per line, but Yosys stalls in `opt_mem_priority` on the MSHR
  fill buffer, which has 256 byte-wide write ports (see the physical build
  note, section Results after synthesis).
- The full engine has not been synthesized (`make synth-core`), and the
  gate-level run from X in Icarus has not been done.
- The data cache and its AXI interface run on the gated engine clock and stop
  with the engine in WFI. The cache is idle before the clock stops, so no
  transfer is lost, but the interface is not on the free-running clock.
- The data cache serializes fills, store writes, evictions and clean steps in
  one sequencer, and a busy divider takes about 70 cycles for a full 64-bit
  divide.
- The program of `irq_random_stride` masks interrupts, so it takes none, and no
  test takes an interrupt while reissues are pending, because there are no
  reissues in this build.
- The rename proof is bounded at depth 4, which is too shallow for a kill of
  nested checkpoints. That case is caught only in simulation.
- `make coverage` fails: the test plan has no cover points yet, and the
  issue-queue unit set takes too long to run with coverage. Its line and
  branch figures count Verilator's block points and overstate the testing,
  so it is not in `make ci`.
- `make test-top-params`, the ten parameter end points, passes but takes
  ten builds and about 27 minutes of runs on two jobs, so it is outside
  `make test`. `NUM_TAGS` sizes nothing yet, so its two end points run the
  default design.
- `rand_long_102` in `make test-long` hangs on a load (see
  `dv/known_issues.txt`).
- Mutants M03 (reorder buffer), M10 (data cache) and M12 (branch unit)
  survive. Each needs a new test or an equivalence proof, and the reason for
  each is in `dv/mutants/known_survivors.tsv`. The eqy check of M10
  (`make mutant-eqy-m10`) splits the data cache into about 78,000
  partitions and has not finished, and M03 has no equivalence check.
- `make mutants` now runs the mutants of all eleven units and has not been
  timed as a whole. From single runs on a loaded machine it takes about 50
  minutes there and an estimated 20 in CI, which with the other targets is
  over the specification's half-hour aim. M02 and M06 have been run only at
  ROB depth 64.
- Tests that fail and are kept are listed in `dv/known_issues.txt`, surviving
  mutants in `dv/mutants/known_survivors.tsv`.
