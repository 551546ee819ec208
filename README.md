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
 front end --4 ops--> [decode buffer]-[predictors: LAP, governor, store sets]-[rename: RAT, free list, 12 checkpoints, CGT, tag pool]-[dispatch]--+--> [ROB 128 / retire / CSRs] --> m_trace
                                                                                                                                             |        |  m_redirect
                                   [VIQ slice]  [IQ0 24]    [VIQ slice]  [IQ1 24]    [VIQ slice]  [MQ 20] <---------------------------------------+    [scoreboard]
                                                 |    |                   |   |   |                 |     |
                                               ALU0  MUL                ALU1 ALU2 DIV             LOAD  STORE
                                               +BRU  \___________ register file 160 x 64 + bypass ___________/
                                                                                            [LSU: LQ 48, SQ 32] -- [L1D 32 KiB 8-way, MSHRs] == AXI4 128 ==> L2
```

## Status

Every unit that the specification lists is in the RTL and wired into the engine.
Loads are issued on a predicted address or on an assumed L1 hit under a
speculation tag, the collapsed graph table gives every op its tag vector in
rename, every op carries its vector down its pipeline, and one verification
issue queue slice per issue queue removes rows and reissues them selectively.
A load whose base register is not ready at rename and whose address the
load-address predictor knows sends a predicted access from its load-queue
entry, and its verifying issue skips the array read when the address matches.
Loads run ahead of older stores whose address is unknown, a store that finds a
younger load with stale data has it refetched at commit, and the store-set
predictor holds loads that did so before. The governor throttles hit
speculation and address prediction per pc and on the replay rate, and sets
the queues' row-reserve caps. `mspecctl` turns address prediction and hit
speculation off separately. Nine performance counters count the speculation
events. Targets that are not met, and tests that are known to fail, are listed
under Known issues below. The replay protocol is specified in
`doc/replay_protocol.rst` and model-checked by `make model`, and the wiring
of the speculation units is in `doc/speculation.rst`.

## Features

- 4-wide rename with in-group dependences, 160 physical registers, 12 branch
  checkpoints and a retirement RAT.
- Reorder buffer of `ROB_DEPTH` entries (64 to 192, default 128) whose PC and
  payload sit in four banks of one-read one-write RAMs read a cycle ahead,
  precise exceptions, interrupts (MEI, MSI, MTI, local 16), CSR serialization, WFI with
  the engine clock gated, FENCE.I with a data-cache clean.
- Two integer issue queues of `INT_IQ_DEPTH` rows (16 to 32, default 24) and a
  memory queue of `MEM_IQ_DEPTH` rows (16 to 32, default 20), each with a
  dependence matrix, an age matrix, age-ordered select per port, a no-request
  bit per row and a row-reserve cap. ALU ops go to the integer queue with
  more rows free or held by issued ops that wait only for their tags. The matrices and select sit in their own
  module, and the row payload in a multi-port store read in the select cycle.
- Scoreboard with latency counters for speculative wakeup and two-cycle-ahead
  data announcements.
- Register file of sixteen four-bit slices with 13 issue and 4 trace read ports
  and 5 write ports, operand bypass from every result bus, reads gated on valid
  issue.
- Three ALUs with Zba and Zbb, a branch unit that holds a resolution per
  checkpoint until the branch's row is removed, a three-stage multiplier and a
  radix-2 divider with early exit.
- Load queue of 48 and store queue of 32 entries, store-to-load forwarding
  (including from committed stores, and only from a store whose tag vector is
  empty, a rule that no assertion checks), merging of committed stores before they drain, AMO, LR and SC at the
  head.
- Data cache of 32 KiB, 8 ways, 64-byte lines, data and tags in one-port
  RAMs, tree PLRU, `NUM_MSHRS` MSHRs
  (4 to 16, default 8) with secondary misses, a writeback buffer, AXI4 WRAP
  fills and INCR writebacks, error handling as `doc/interface.rst` states.
- `NUM_TAGS` speculation tags (8 to 32, default 16), the collapsed graph table
  with checkpoint copies, and a verification issue queue slice per issue queue
  with removal, selective reissue, select inhibit and the memorization bit.
  Every op in flight carries its tag vector and is killed by a misspeculate of
  any tag in it.
- Load-address predictor (1,024 entries, stride and context components with
  confidence counters and a chooser), looked up from the decode buffer's
  registered state, with eight in-flight records that count every renamed
  instance of a load, per-checkpoint copies of the counts restored on a branch
  kill, predicted accesses from the load queue cancelled by the row's select,
  and a verifying issue that skips the array read on a match.
- Memory-ordering speculation with a store-address search of younger loads
  and a commit-time refetch, and a store-set predictor (1,024-entry SSIT,
  64-entry LFST, periodic clearing).
- Speculation governor: per-pc hit and address confidence, a replay-rate
  monitor with throttle levels, and the row-reserve caps (a `RESERVE` of 0
  keeps one row per queue).
- Machine and user mode CSRs, the speculation-control CSR `mspecctl`, the
  sticky bus-error CSR `mooestatus`, and performance counters `mhpmcounter3`
  to `mhpmcounter11`. Software sees them through `sw/include/ooe_csr.h`.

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
| `make lint` | Verilator `-Wall` and slang on the default build, slang on the bound checkers, and the unit lints at parameter values that the engine lint does not reach (VIQ and tag pool, collapsed graph table, store sets and governor) | yes |
| `make lint-units` | the issue-queue, scoreboard, register-file and bypass lints, which repeat the engine lint at the default parameters | no |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches, the top-level programs at the default build, and the programs of group `params` at the two parameter end builds, assertions on, random initial state | yes, with coverage |
| `make test-top-params` | the seven programs of group `params` on two builds, one with every parameter at its low end (`ROB_DEPTH` 64, `INT_IQ_DEPTH` 16, `MEM_IQ_DEPTH` 16, `NUM_TAGS` 8, `NUM_MSHRS` 4) and one with every parameter at its high end (192, 32, 32, 32, 16) (part of `make test`) | yes |
| `make test-perf` | the measurement programs `perf_*`: replayed share of issues on the pointer-chasing and hash-table kernels, and committed ops per cycle with speculation off and on by `mspecctl` on eight strided-array kernels, each a test line against its limit, then a table of the figures read from the performance counters and the cycle accounting of every measured call (`doc/performance.rst`) (part of `make test`) | yes |
| `make test-top-params-full` | the programs of groups `params` and `params-full` at each of the ten parameter end points alone, one build each. It must pass before a release | no |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` for the units in `dv/mutants/ci_units.txt`, each against the narrowest test that kills it (a make target and its variables, in the table), after that test has passed on an unmutated copy | yes |
| `make mutants-draw` | adds `MUTANT_COUNT` rows to the mutant table, drawn from the units in `MUTANT_UNITS`. The table is committed before the new rows are run | no |
| `make mutant-eqy-m03` | `yosys-abc` `dsec` of the mutated reorder buffer (M03) against the original at `ROB_DEPTH` 64 | no |
| `make mutant-eqy-m10` | the equivalence proof of M10 at the default data-cache geometry and at 4 sets: SymbiYosys k-induction (bitwuzla) on a miter of the tag block and its mutant, and a Yosys `equiv_induct` check that the job sequencer reads a dirty bit only with the valid bit of its way. It takes about 80 s, so it is left out of CI | no |
| `make model` | Murphi models of the replay protocol | no |
| `make formal` | SymbiYosys proofs at small sizes, each property also run as SVA in Verilator | yes |
| `make formal-long` | proofs over about three CPU-minutes (rename at one register with an 8-op shadow ROB) | no |
| `make test-coverage` | `make test` with every simulator built with line coverage, each run writing its own data file under `build/coverage/data` | yes, as the test step |
| `make coverage-report` | line and branch coverage of the RTL and the cover points, from the data of the last `make test-coverage`, against the 90% goal. It fails when a test target wrote no data or did not pass | yes, after the test step |
| `make coverage` | `make test-coverage` in its own build folder (`build/coverage/tree`), then the report | no |
| `make synth`, `make pnr` | ASAP7 synthesis and place and route, unit by unit, from `syn/ooe_config.mk` and `syn/ooe_constraints.sdc`; units too large for one run are split along module boundaries listed in `syn/units.txt` | no |
| `make test-long` | long random programs | 9 of 9 pass, 1,576,952 retired ops compared with Spike in seven of them, worst removal latency 1 cycle (run alone on 8a02570) | `make test-long` (outside CI) |
| `make test-top-bound-small` | the `bound_*` programs of group `bound-small` on a build with `INT_IQ_DEPTH` 16 and `NUM_TAGS` 8, every other parameter at its default; left out of CI because its own engine build took 4 to 4.5 CPU-minutes after a testbench change | no |
| `make test-flop-hold` | share of flop bits holding with their enable low in WFI and while stalled on a miss, from a simulation of the engine's word-level Yosys netlist | no |
| `make synth-core` | the engine's own netlist with every unit's ASAP7 netlist linked under it, timed in OpenSTA at 3,125 ps at the slow corner, paths between units included | no |
| `make test-gate` | the linked ASAP7 netlist: `irq_mem_burst` on it in Verilator against the ISA model, and Spike where the test list says so, each unit built as a Verilator library of its own (`gate-program`), and a reset from X in Icarus with the platform's cell models and every control output checked known (`gate-reset`) | no |

`make ci` runs lint, elab, test, formal and mutants side by side under one
job limit (`JOBS`, the number of cores by default), then the coverage report,
and closes with one line that adds up their counts. Its test step is
`make test-coverage`, so every simulator is built once, with coverage and
assertions on, and the same runs give the test results and the coverage
figure. `make test` needs `-j` to build in parallel, for example
`make -j8 test`. Each simulator is built once and runs every program of its
build, and the runner runs `JOBS` programs at a time. A run may take 1,800 s of
CPU time (the runner's `--timeout`), so a loaded machine slows it down but
does not fail it, and the runner prints each run's wall-clock and CPU
seconds. Where Debian's `ccache` is installed (`.ci/run` installs it), the
Verilator runtime objects are compiled once per run and shared by every
simulator build. The engine testbench compiles the code that runs once at
start (`OPT_SLOW`) at `-O0`, and the unit testbenches, whose runs take
seconds, are compiled at `-O0` throughout.

The mutant table lists deliberate test bugs. Each is applied to a copy of the
tree, never to the product.

## Measured results

Unless a row names another commit, the figures come from one clean-clone
`.ci/run` (`make ci`) on 6844048, whose RTL and tests are those of this tree.

| result | figure | measured by |
|---|---|---|
| top-level programs, default build, all speculation on | 106 of the 109 programs of group `top` pass, each checked against the ISA model and, where marked, Spike; the 3 others are the listed dispatch-bound programs below | `make test-top` |
| removal latency (limit 2 cycles) | worst 1 cycle in every slice of 133 runs (the 109 programs of group `top`, 14 end-point runs and 10 measurement runs) | VIQ monitors in `make test-top`, `make test-top-params`, `make test-perf` |
| selective recovery | every one of 16,059 misspeculate events reissued exactly the issued rows holding the tag, 0 monitor errors, in the same 133 runs | VIQ monitors, same targets |
| rows invalidated by two different tags | 13 rows; 1 interrupt taken with reissued rows waiting, in the same runs | VIQ corner counters, same targets |
| 16-cycle dispatch bound | no wait past the bound in any run. `bound_capped_int` and its `_no_reserve` run reach 31 and 37 capped IQ0 episodes, 5 and 6 capped IQ1 episodes and 60 and 72 ALU ops that find both integer queues in the capped state, and none of them waits. `bound_capped_int_wait` and its `_no_reserve` run hold up to 22 rows of IQ0 and 21 of IQ1, fill the rows left with ops that issue in one cycle, and an ALU op, a multiply and a divide then wait (2 of 135, 12 of 54 and 2 of 6 capped episodes waited, worst wait 1 cycle each). `bound_mq_store` blocks the memory queue in 60 episodes, worst wait 2 cycles. At `INT_IQ_DEPTH` 16 with `NUM_TAGS` 8 (`make test-top-bound-small` on 8a02570, 9 pass and the 3 listed `no_reserve` programs fail as expected), the two `bound_capped_int` runs reach 28 and 42 capped IQ0, 5 and 5 IQ1 and 59 and 60 ALU episodes, none of which waits, and `bound_mq_store` blocks the memory queue in 60 episodes, worst wait 2 cycles. Before a `RESERVE` of 0 was taken as 1, `bound_iq0_pairs_no_reserve` waited 168 cycles | dispatch-bound monitor in `make test-top` and `make test-top-bound-small` |
| replayed share of issues, governor on (limit 6%) | `perf_replay_pointer_chase` 0.31%, `perf_replay_hash` 0.04% | `make test-perf` |
| committed ops per cycle, speculation on / off by `mspecctl` (limit +6%) | `packed_records` 0.889 / 0.740 (+20.19%) and `pool_list` 1.249 / 1.094 (+14.20%), met; `array_sum` 2.554 / 2.448 (+4.35%), `two_array` 2.093 / 2.093 (+0.01%), `stride` 1.237 / 1.237 (-0.00%), `indirect` 2.568 / 2.569 (-0.04%), `aos` 1.475 / 1.478 (-0.21%), `row_table` 1.720 / 1.771 (-2.91%), missed | `make test-perf` |
| flops holding with their enable low (limit 90%) | WFI 100.0%, stalled on a miss 98.7%, of 575,681 flop and memory bits, on aa26ea2, before the LAP, predict-stage, load-queue, timing and register-enable changes | `make test-flop-hold` (outside CI) |
| ISA model against Spike | 97 of 97 programs of group `model` pass, 77 compared line by line (run alone on 8a02570, whose programs and model are those of this tree) | `make dv-model-selftest` (outside CI) |
| long random programs | 9 of 9 pass on 6c3cf33, 1,576,952 retired ops compared with Spike in seven of them, worst removal latency 1 cycle | `make test-long` (outside CI) |
| unit tests | commit 23,317 checks over three ROB depths, data cache 6 random and 11 directed runs, integer cluster 27, front 26, LSU 43, LSU ordering 32, issue queue 9, all pass | `make test-commit`, `make test-dcache` and the other `test-*` targets |
| VIQ and tag pool against their reference model | 15 of 15 runs pass (five sizes from 16 to 32 rows and 8 to 32 tags) | `make test-viq` |
| collapsed graph table and load-address predictor against their models | 20 of 20 and 18 of 18 pass; the predictor's constant-stride accuracy is 98.8% and 99.2% with quiet lookups and 96.3% and 95.9% with saturated lookups (two seeds, `make test-lap` on 199717c) | `make test-cgt`, `make test-lap` |
| store-set predictor and governor against their models | 60 of 60 and 72 of 72 pass | `make test-store-set`, `make test-governor` |
| top-level programs at parameter end points | 14 of 14 pass, the seven programs of group `params` on the all-low and the all-high build | `make test-top-params` (in `.ci/run`) |
| top-level programs at each end point alone | 150 of 150 pass on 6c3cf33, the fifteen programs of groups `params` and `params-full` at each of the ten end points | `make test-top-params-full` (outside CI) |
| whole CI run in a clean clone, empty HOME, four cores (`taskset -c 2-5`, `OOE_JOBS=4`) | passes in 51 min 30 s (test with coverage 3,083 s, mutants 1,392 s, formal 946 s, lint 293 s, elab 197 s, coverage report 7 s, side by side); 23,853 checks and runs pass, none fail. Run while the two-core run below used cores 0 and 1 and a layout and a synthesis job used cores 6 and 7 | `.ci/run` (`make ci`) |
| whole CI run in a clean clone, empty HOME, two cores (`taskset -c 0,1`, `OOE_JOBS=2`) | passes in 100 min 51 s (test with coverage 6,044 s, mutants 2,581 s, formal 657 s, lint 130 s, elab 102 s, coverage report 7 s); 23,853 checks and runs pass, none fail. Run while every other core was busy with the four-core run, layouts, a gate-level simulation and runs outside CI | `.ci/run` (`make ci`) |
| RTL coverage (goal 90%) | 983 of 984 line points (99.9%) and 1,608 of 1,610 branch points (99.9%) over every test set of `make test`; Verilator's line points are blocks, so the line figure overstates statement coverage; the checkers and the register-file slices are built without counters by `dv/coverage/ooe_coverage.vlt`, and the other exclusion is in `dv/coverage/exclusions.txt`, each with its reason | `make coverage-report` in `make ci` |
| test-plan cover points | 88 of 89 hit, the other listed in `dv/coverage/cover_known.txt` | `make coverage-report` in `make ci` |
| mutants | 33 rows over every unit but the store-set predictor, the governor and the tag pool, which have none: 31 killed, each on the narrowest test that kills it after that test passed unmutated; M03 proved equivalent by dsec (`make mutant-eqy-m03`); M10 proved equivalent by k-induction and an equivalence check (`make mutant-eqy-m10`). M02 (reorder buffer), M11 (MSHR file), M24 (load pipe), M36 and M37 (tag pool) left the table because their lines are gone | `make mutants` |
| formal proofs | 22 of 22: issue queue (4 and 6 rows), MSHRs and a VIQ slice of 4 rows with 4 tags by abc pdr; the load-queue ordering check by k-induction at 3 and 4 loads with 4 stores; rename by k-induction at 4 architectural registers with 2 checkpoints and at 2 with 3, with covers of nested kills, and at the formal size every property for one cycle and the checkpoint bookkeeping for five | `make formal` |
| replay protocol | messages model 6,866 states, pipeline model 6,964 states, no error; each review fix removed gives an error trace; models unchanged since 4d9de79 | `make model`, `make model-faults` |
| engine timing at 3,125 ps (slow corner), every unit's ASAP7 netlist linked at its instance's parameters | passes: 1,372,022 cells, 105,070 flops, 68 macros; worst setup slack +106.0 ps, no failing endpoint, no port-width mismatch, from the integer cluster to the load queue through the top's glue; measured on 226c23e, whose RTL predates the register-enable and LAP-training changes of this tree | `make synth-core` |
| unit timing at 3,125 ps (slow corner) | every unit meets it, the LAP with +352.8 ps (47,958 cells) and the front end with +174.1 ps (48,268 cells) the closest; each figure is of the commit that `doc/physical.rst` gives for it, and none is of the register-enable and LAP-training changes of this tree | `make synth-<unit>`, `make synth` |
| unit sizes after ASAP7 synthesis (cells; the specification places a block whole up to 40,000) | over 40,000 at the default build: the load queue 102,784, the commit unit 48,291, the front end 48,268, the LAP 47,958 and the integer cluster 43,329, none of them placed. The load queue is to be placed at a depth of 16 (38,712). Commit at `ROB_DEPTH` 192 is 60,512. Table, with the commit of each figure, in `doc/physical.rst` | `make synth-<unit>` |
| place and route | every net routed, no router DRC violation, setup and hold met at WC and BC: the tag pool on the RTL before 228dc9e, which made its registers drive `tag_clear` and `tag_misspeculate` (3,448 cells, 46%, setup +1,218.4 / +1,651.8 ps, hold +26.8 / +32.9 ps), the scoreboard (4,095 cells, 50%, setup +2,042.0 / +2,279.9 ps, hold +21.2 / +33.9 ps) `sq_forward` (11,049 cells at its pin-limited 8% target, 11%, setup +69.3 / +915.9 ps, hold +244.8 / +145.0 ps) and `sq_drain_merge` (24,321 cells at its pin-limited 19% target, 21%, setup +121.4 / +965.6 ps, hold +251.2 / +147.6 ps), WC / BC; the scoreboard was placed before its register enables; no other unit placed; table in `doc/physical.rst` | `make pnr-<unit>`, `make pnr-summary` |
| gate-level reset from X | every control output known in the 16 cycles after reset, in Icarus with the platform's cell models, on the netlist of c265bab, linked before every black box took its instance's parameters | `make gate-reset` (in `make test-gate`) |
| gate-level program | `irq_mem_burst` passes on the linked netlist of 226c23e against the ISA model (69,160 cycles, 8 interrupts, 654 AXI reads, 2,237 s); the test list gives it no Spike comparison | `make gate-program` (in `make test-gate`) |

The removal-latency, selective-recovery and replay-energy targets are met on
every program that measures them. The speedup target is met on two of the
eight strided programs. The cycle accounting of every measured call and the
limit of each program are in `doc/performance.rst`.

## Known issues

- The speedup target is met on two of the eight strided programs of `make
  test-perf` (`packed_records` +20.2%, `pool_list` +14.2%) and missed on six,
  at -2.9% to +4.4% against the 6% limit. The cycle accounting of `make
  test-perf` and `doc/performance.rst` give the limit of each: ALU0, which
  every branch needs, in `array_sum` and `indirect`, the store queue and the
  address-stage slots left to the store drain in `aos` and `two_array`, line
  fills in `stride`, where a predicted access starts its fill only about six
  cycles early, and wrong predictions with their replays and extra line reads
  in `row_table`. A predicted load's select starts no wakeup counter, so a
  load whose predicted access has not delivered wakes its consumers later
  than hit speculation would, and the governor's training only limits this.
  Memory-ordering speculation is on in both runs, because `mspecctl` does not
  turn it off.
- The load-address predictor has eight in-flight records. With all eight busy
  a new load pc gets none and its instances are not counted. A killed
  instance that already trained leaves the trained address ahead, so the next
  predictions of that pc are that many strides too far until it trains again,
  and the pending count is exact only when a pc's instances train in program
  order. On `perf_speedup_pool_list` with speculation on, the LAP is wrong
  for 1,971 of 4,858 checked loads (52 of 9,140 with it off, `make
  test-perf`). A load that trains again after its reissue no longer lowers
  the count, because the load queue marks the repeat, which took the wrong
  checks down from 5,033 of 6,293. A caught-up training that runs ahead of
  older instances, or one on a wrong base, still drops them, so the record's
  pending count falls below the instances in flight, and every later
  prediction of that pc is short by that many strides until the kill at the
  loop exit. The remaining wrong checks have not been classified
  (`doc/performance.rst`).
- Predicted accesses are sent to the L2 for any physical address the LAP
  gives, with no check that the address is memory rather than a device. A
  fill error from a predicted access to another line stayed in the load-queue
  entry and was reported as the load's access fault after a replay
  (`perf_speedup_pool_list`); the entry now drops it when the load's own issue
  writes its address. A listed test that fails on an ISA-model mismatch now
  fails the run, because the listing had hidden this failure.
- Hit-speculation tags are taken at rename and held while a load waits behind
  a pointer chain, so no tag is free in about 20% of the measured cycles of
  `pool_list` (4,220 of 21,585 in `make test-perf`), and later loads run
  untagged.
- No program brings IQ1 to its reserve cap itself. Its held rows stop at the
  cap less one at best (21 of 22 in `bound_capped_int_wait`), which we
  attribute to its third port taking only divides, so no op has waited on IQ1
  at its cap itself. IQ0 reaches its cap itself only in `bound_iq0_pairs` and
  `bound_capped_int_wait`. Capped integer queues have waited only in
  `bound_capped_int_wait` and `bound_capped_int_wait_no_reserve`, which select
  an op without a tag on every port in one cycle once both queues are capped,
  and every such wait lasted 1 cycle in `make test-top`. At `INT_IQ_DEPTH`
  16 the `bound_capped_int` programs also waited, at most 1 cycle (`make
  test-top-bound-small` on 6c3cf33). The 16-cycle check has therefore seen
  capped integer-queue waits of 0 and 1 cycles only. The
  dispatch-bound monitor reads dispatch's slot valid, which is low for a held
  memory op in a cycle whose predictor lookups did not match, so it can close
  a wait one cycle early and under-count a wait by up to about two cycles.
  `bound_iq1_div_no_reserve`, `bound_int_alu_no_reserve` and
  `bound_int_mul_no_reserve` expect a queue full of issued rows that hold
  tags, which a `RESERVE` of 0 taken as 1 prevents, and are listed in
  `dv/known_issues.txt`. `make test-top-bound-small` is outside CI, and
  `bound_capped_int_wait` has no `INT_IQ_DEPTH` 16 form.
- The registered predictor lookups cost a cycle for a load, store or AMO
  after an issue-queue stall, because the lookup group assumes that rename
  takes the group up to its first control op. Its cost has no figure from a
  make target.
- `make pnr` has placed and routed four of the 31 units of `syn/units.txt`
  from the one configuration and SDC, each with every net routed, no router
  DRC violation, and setup and hold met at WC and BC: the tag pool, the
  scoreboard and the store queue's forwarding search (`sq_forward`, +69.3 ps
  setup at WC) and drain merge (`sq_drain_merge`, +121.4 ps). The tag pool
  was placed on its RTL before 228dc9e, which made its registers drive
  `tag_clear` and `tag_misspeculate`, and the scoreboard before its ready and
  written bits got register enables. Neither has been placed since. The
  other units have not been placed. `viq_mem` was stopped twice in the
  detailed router, the second time after an hour on two cores; its best
  figure is the global route's estimate of +910.5 ps setup with no overflow.
  Units with more pins than a die at 45% utilization can hold are placed at a
  utilization of their own (`PNR_UTILIZATION_<unit>` in `mk/syn.mk`); only
  `sq_forward` and `sq_drain_merge` have been run at theirs. A parent with
  black boxes is laid out as its own logic, with each child's instance turned
  into ports, and no parent has been laid out past its floorplan. A unit
  takes one to two and a half hours on two cores.
- The register enables and the LAP's trained bit came after the last
  synthesis runs. No unit has been synthesized with them and `make
  synth-core` has not been run on them. The RAT's new enable carries the
  late rename `take`, and the trained bit is bypassed from the load pipe's
  training valid, which depends on the DC1 kill terms, so both add paths
  that no timing run has seen.
- Five units are over the specification's 40,000 cells for a block placed
  whole at the default build: the load queue (102,784 cells with its
  ordering check placed apart), the commit unit (48,291), the front end
  (48,268), the LAP (47,958) and the integer cluster (43,329). Each must be
  placed at a reduced size or cut further, and none of them has been placed.
  The load queue is to be placed at a depth of 16 entries (38,712 cells).
  The commit unit is 60,512 cells at `ROB_DEPTH` 192.
- `gate-reset` has passed only on the netlist linked before every black box
  took its instance's parameters, and `gate-program` only on the current
  one, so `make test-gate` has not run as a whole on one netlist. Both
  netlists predate the register-enable and LAP-training changes. No divide
  has issued on gates.
- In the flop-hold netlist, 2,111 of the 576,392 flop and memory bits load on
  the engine clock without an enable. The largest groups are the read
  registers of the LAP banks and context table (524 bits, read every cycle),
  the issue queues' free-row picks (272), the load queue's `store_reg` (240)
  and `forward_reg` (48), and the branch masks of the execution and memory
  pipeline stages (fifteen registers of 12 bits), which are written with a
  computed value every cycle. Measured by the probe step of
  `make test-flop-hold`, without its runs.
- A word-level netlist read by Yosys's slang front end fails programs with
  stores when Verilator runs it, because Verilator 5.052 reads a part-select
  with a negative start as if the start were 0. The netlist is right (Icarus
  runs it correctly, and a netlist mapped to gates has no such select). The
  flop-hold flow reads the RTL with `read_verilog` for that reason.
- An `ORDER` flush is a commit-time flush and clears an LR reservation, so an
  ordering flush between an LR and its SC makes the SC fail where an in-order
  machine would succeed.
- The data cache and its AXI interface run on the gated engine clock and stop
  with the engine in WFI. The cache is idle before the clock stops, so no
  transfer is lost, but the interface is not on the free-running clock.
- The data cache serializes fills, store writes, evictions and clean steps in
  one sequencer, and a busy divider takes about 70 cycles for a full 64-bit
  divide.
- The program of `irq_random_stride` masks interrupts, so it takes none.
- The rename proofs are unbounded only at reduced sizes (4 architectural
  registers with 2 checkpoints, and 2 with 3). In CI the free list never runs
  empty in them, which only `make formal-long` proves, at one register. At
  the formal size (8 registers, 3 checkpoints) every property is proved for
  one cycle of operation only, and k-induction there gave no result in 19
  minutes.
- The load queue sets `sq_full` from the store-queue count after the whole
  rename group, so a load followed in its group by the store that fills the
  queue gets the flag with 29 to 31 older stores. The flag is read only at 0
  or 32 older stores, so this was found by reading and has no effect.
- One cover point is never hit and is listed with its reason in
  `dv/coverage/cover_known.txt`: a branch redirect in the cycle of a commit
  flush. The engine's kill is gated by the flush, which already kills every
  younger op, so the point as written cannot be hit, and a point on the kill
  before that gate has not been written. `write_error_csr` makes a write
  error meet a `mooestatus` write, but the ISA model takes `mooestatus` reads
  from the trace, so the rule that the hardware's set wins is not checked.
- Forwarding only from a store whose tag vector is empty has no assertion
  and no directed RTL test, and only a fault run of the pipeline model shows
  it.
- `make ci` misses the specification's ten-minute aim for lint, elab and
  test and its half-hour aim for the whole run: on four cores, sharing the
  machine with the two-core run and a layout, its test step, which is
  `make test` with coverage, took 3,083 s and the whole run 51 min 30 s. On
  two cores, with every other core busy, the whole run took 100 min 51 s,
  of which the test step was 6,044 s, close to the 120-minute limit of a
  two-core CI machine. The three coverage builds of the engine testbench
  take 450 to 550 s each there. On six cores with the machine less loaded
  (4d9de79) the whole run took 23 min 12 s.
- The power gates of VIQ rows, register-file reads and bypass muxes are
  asserted on register enables and on the execute-stage bypass. The
  register-read bypass compares of an idle port still match the result
  buses against the packet of its last issue, and an invalid VIQ row keeps
  the vector it was killed with, so its invalidate and clear terms follow
  the tag broadcasts. No flop loads from either, and neither is gated or
  asserted (Verification, section Not covered).
- This list is the one list of known issues. `dv/known_issues.txt` is the
  test runner's list of the tests above that are expected to fail, and
  `dv/mutants/known_survivors.tsv` lists surviving mutants.
