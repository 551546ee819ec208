Verification
============

The engine is checked at its top level in a module-based SystemVerilog
testbench that runs in Verilator. Bus-functional models stand in for the front
end, the L2 and the interrupt controller, an in-order ISA model checks every
slot of the retire trace, and Spike runs each listed program on its own for a
commit-log comparison. The hardest units also have a testbench of their own
with a transaction-level model. Testbenches and models are written from the
interface specification, the speculation units note, the replay protocol note
and the RISC-V specifications, without reference to the RTL. Proofs are in
Formal verification, coverage in Coverage, and the flop-hold count in Physical
build.

Testbench
---------

``ooe_tb_top`` instantiates ``ooe_core`` with its five parameters (overridden
with ``-G``), drives a 100 MHz clock and an active-low reset, and binds the
port checkers and the RTL's own checkers into the core. Every run starts from
a random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``
and a seed derived from the test name, or fixed by the entry's own ``+seed``)
with assertions on.

==============================  ====================================================
file (``dv/tb``)                contents
==============================  ====================================================
``ooe_tb_top.sv``               clock, reset, trace monitor, watchdog, counters
``ooe_tb_frontend.sv``          fetch, decode, branch prediction, dispatch, redirect
``ooe_tb_axi_l2.sv``            AXI4 slave with the memory image and protocol checks
``ooe_tb_irq.sv``               interrupt lines, ``mtime`` and the mailbox
``ooe_tb_isa_model.sv``         in-order RV64IMA reference model
``ooe_tb_checkers.sv``          concurrent assertions on the core's ports
``ooe_tb_dispatch_monitor.sv``  queue-row and held-row shadows, reserve-cap checker,
                                dispatch-bound and tag-exhaustion monitors
``ooe_tb_branch_monitor.sv``    ``m_branch_mispredict`` against the front end's
                                npcs, the redirects and the model
``ooe_tb_perf_account.sv``      cycle accounting of the measured kernel calls
``ooe_tb_model_top.sv``         the model alone, writing a Spike-format commit log
``ooe_tb_gate_*``               reset from X in Icarus, clock-gate and fakeram models
==============================  ====================================================

A test ends when a store to ``tohost`` retires, and passes when the stored
value is 1 and no check has failed. It fails on a wrong value, a model
mismatch, an assertion, 20,000 cycles without a trace slot (the watchdog) or
3,000,000 cycles.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

The front end fetches from the memory that the L2 model serves, decodes
into a queue of 16 ops and presents up to four a cycle as a prefix. Its
predictor (256 two-bit counters, a 64-entry JALR target buffer) trains from
the branch port. ``+fe_noisy`` gives a share of control ops a wrong next pc,
and the programs place illegal, faulting and privileged ops on paths that
only a misprediction reaches. ``+fe_stall`` presents fewer ops, or none, on a
share of cycles, and ``+fe_jalr_miss`` predicts a share of JALRs to fall
through, which mispredicts every call and return whose target is elsewhere. Ops are always presented in the first cycle after a reset,
and a test fails if none were.

The L2 model holds a 16 MiB image at 0x8000_0000 and gives every ready a
random probability (``+l2_ready``) and every burst a random latency
(``+l2_lat_min``, ``+l2_lat_max``). Write responses take the same range
unless ``+l2_write_lat_min`` and ``+l2_write_lat_max`` give them their own.
Reads return out of order across IDs with
beats interleaved, and write data may come before, with or after its address.
An access outside the image gets DECERR, and ``+l2_error_line``,
``+l2_write_error_line`` and a random rate give SLVERR. The model checks:

- burst length, size and type, WRAP start, write line alignment, full
  strobes and ``wlast`` on the fourth beat;
- read IDs below ``NUM_MSHRS`` and unique among outstanding reads, write IDs
  below 4 and unique among outstanding writes (a response frees its ID for an
  address accepted at the same edge);
- no second read of an outstanding line, no read of a line between its write
  address and its write response, and no write of a line with a read
  outstanding.

The engine has no uncached access, so programs reach the interrupt source by
8-byte stores that the testbench sees retire. A store to the mailbox
(0x8000_1080) sets MSIP, MTIP and MEIP from bits 0 to 2 after V[31:16]
cycles, and the timer line is high while ``mtime`` is at or above
``mtimecmp`` (0x8000_1088). ``+irq_random=N`` raises a line with probability
1/N each cycle, and the start-up handler clears the source and
``mooestatus``. ``+irq_on_sleep`` raises the lines it names (mailbox bit
order) a random 2 to 12 cycles after each rise of ``sleep``, and
``+irq_on_sleep_min`` and ``+irq_on_sleep_max`` change that range.

ISA reference model
~~~~~~~~~~~~~~~~~~~

The model keeps its own memory image and executes in program order. For each
trace slot it executes one op, or takes the interrupt the slot reports, and
compares pc, instruction word, privilege, destination and value, memory
address, size, store data, and trap cause and value. Reads of ``cycle``,
``mcycle``, ``time``, ``mip``, ``mooestatus`` and ``mhpmcounter3`` to
``mhpmcounter11`` are taken from the trace. An interrupt is accepted only when
its line is high and enabled, privilege and ``mstatus.MIE`` allow it, and no
higher-priority line has been pending for more than 8 cycles. Interrupt 16
and a load access fault inside the image are accepted only after the L2
model returned an error for that line.

Where the interface specification and the ISA leave a choice, the model
takes these:

- The LR reservation is cleared on every trap, MRET, FENCE.I, WFI and CSR
  write, since each flushes the engine at commit.
- A store outside the image but below 2^40 retires and sets ``FILL_ERROR``
  later. An AMO, LR or SC outside the image faults at once.
- ``mspecctl`` keeps bits 0, 1 and 7:4, ``mcause`` bits 63 and 4:0, and writes
  of ``misa`` and ``mip`` are ignored. MRET to user mode clears ``MPRV``.

Spike comparison
~~~~~~~~~~~~~~~~

Spike runs with ``--isa=rv64ima_zicsr_zicntr_zifencei_zba_zbb --priv=MU
--pmpregions=0 -m0x80000000:0x1000000 --log-commits``. The linker script
places ``tohost`` and ``fromhost`` at 0x8000_1000 and 0x8000_1040 so that
HTIF stops. ``ooe_compare_spike.py`` compares every commit line up to the
store to ``tohost`` with the testbench's log, written in Spike's format
without traps. CSR writes and reads of the counters, ``mip`` and ``marchid``
are not compared. A missing Spike, a line that does not parse or a non-zero
Spike exit fails the test. The compared programs avoid ``misa`` writes, WFI
in user mode, a timer interrupt pending from reset, the LR reservation across
a CSR write and FENCE.I, ``mspecctl``, ``mooestatus`` and stores outside
memory, where Spike differs from the engine.

Checkers and monitors
~~~~~~~~~~~~~~~~~~~~~

- ``ooe_tb_checkers`` (bound into ``ooe_core``): dispatch valid and ready are
  prefixes, trace valid is a prefix with a trap only as its last valid slot,
  and AXI valids hold with stable payload until ready. Read and write IDs are
  unique among outstanding transactions. While ``sleep`` is high no AXI valid
  is high and no transaction is outstanding, a write counting from its
  address or its last data beat, whichever is first. While ``rst_n`` is low
  every ready and valid output is low from the first cycle, and ``sleep``
  from the second.
- The trace monitor matches every retired jump and branch with an
  ``m_branch`` report of the kind, direction and target that the model
  computes.
- ``ooe_viq_removal_monitor`` and ``ooe_viq_recovery_monitor``
  (``dv/unit/viq/ooe_viq_monitors.sv``) are bound into every ``ooe_viq``
  slice. The first fails a row removed more than 2 cycles after the later of
  its select and the last ``tag_clear`` of a tag it held, or removed while
  not ready. The second fails a cycle in which ``reissue_rows`` differs from
  the issued, surviving rows whose vector holds a ``tag_misspeculate``
  column.
- The dispatch-bound monitor checks the 16-cycle bound from the ports.
  ``ooe_tb_queue_rows`` shadows each queue's rows, and a queue is blocked
  when every row is valid and issued at the start of a cycle.
  ``ooe_tb_dispatch_wait`` follows each op from the dispatch port to its
  queue insert and drops it on a kill, flush or redirect. The oldest op not
  yet in its queue needs IQ0 (branch, jump, CSR, MUL), IQ1 (DIV), the MQ
  (memory ops) or either integer queue (ALU). A wait on a blocked queue that
  reaches 17 cycles fails the test, also when the queue was capped as it
  began. The reserve cap bounds the issued rows whose vector is not empty,
  and a tag-owning load that waits only on its own tag is not counted
  (Speculation units, section Row reserve). ``ooe_tb_queue_rows`` fails a
  cycle in which these rows pass ``reserve_cap``. ``ooe_tb_held_rows``
  compares its shadow of each slice's pending rows with ``pending_rows``,
  and ``ooe_tb_reserve_caps`` asserts each cap against ``RESERVE`` (a
  ``RESERVE`` of 0 keeps one row). ``+bound_expect_*`` fails a run that
  never saw its episode, and ``+bound_expect_at_cap_<queue>`` one that never
  had an op waiting with that queue's rows with pending tags at its cap.
- The tag-exhaustion monitor checks that a load refused a tag is dispatched
  unpredicted and untagged, and that a plain load at the head of the decode
  buffer is renamed within two cycles once its other resources are free.
  ``+tag_exhaustion_expect`` fails a run that never refuses a load a tag.
- The branch port monitor keeps every accepted op with the npc that the
  front end gave it. A report with ``m_branch_mispredict`` set must agree
  with the npcs in flight and be paired with a BRANCH redirect, and at
  retirement the bit must be set exactly when the npc differs from the
  model's next pc.

At the end of every test the testbench prints the worst removal latency,
misspeculate events, issues and replayed issues, rows reissued by two
different tags, redirects in a misspeculate cycle, denied tag requests,
interrupts taken with a reissued row waiting and cycles with every MSHR busy.
The line ``issued rows with pending tags`` gives the most such rows of each
queue against its cap, and the line ``held rows`` adds the loads that wait
on their own tag alone.
``+no_hit_spec`` and ``+spec_reserve=<n>`` set ``mspecctl`` after every
reset.

With ``+define+OOE_NETLIST`` the testbench takes a flat netlist of
``ooe_core`` and leaves out what reaches inside the core (the VIQ monitors,
the counters, the dispatch-bound and tag-exhaustion monitors). A run that
asks for ``+bound_expect_*`` or ``+tag_exhaustion_expect`` fails in that
build. The ISA model, the branch port monitor and the port checkers stay on.
``make test-flop-hold`` uses this build on a word-level netlist and ``make
test-gate`` on the ASAP7 netlist that ``make synth-core`` links.
``gate-reset`` runs that netlist in Icarus from all X and checks that every
control output is 0 or 1 in each of the 16 cycles after a one-cycle reset.
``gate-program`` runs ``irq_mem_burst`` with ``+fe_noisy=30`` against the ISA
model.

Test plan
---------

Programs are assembly files in ``dv/tests/cases``, linked with ``ooe_crt0.S``
and ``ooe_link.ld`` from ``dv/tests/cases/common``. Each returns from ``ooe_main``
to pass or jumps to ``ooe_fail`` with the case number in ``gp``.
``dv/tests/ooe_tests.txt`` gives each test's program, Spike comparison,
groups and plusargs. A test listed in ``dv/known_issues.txt`` counts as XFAIL
only when it fails in the way the list gives (a missed measured limit, or an
expected dispatch-bound episode or corner case that never came) with no other
error. A static rule listed there counts as XFAIL when it fails. An
assertion, a monitor error, a wait past the bound, a time-out, a crash or a
Spike mismatch always fails.

============================  ==============================================================  =====
make target                   what it runs and checks                                         CI
============================  ==============================================================  =====
``lint``                      Verilator ``-Wall`` and slang on the default build, the         yes
                              Verible format of the RTL, and the static rules
``elab``                      Yosys reads the whole design and finds no latch, loop,          yes
                              undriven or multiply driven net, then the rule queries
``elab-commit``               Yosys reads ``ooe_commit``, then ``ooe_sleep_ctrl`` alone, and  no
                              makes the latch, loop, net and initial-value checks of
                              ``elab`` without the rule queries
``elab-dcache``               the same checks on ``ooe_dcache``                               no
``elab-exec``                 the same checks on ``ooe_int_cluster``, after an ``opt_clean``  no
                              that drops the branch unit's unused loop-index drivers
``elab-front``                the same checks on ``ooe_front`` with the predictors and the    no
                              collapsed graph table, read by slang with the clock gate as a
                              black box
``test-top``                  group ``top`` at the default build, with the ISA model, the     yes
                              checkers and monitors above, and Spike where listed
``test-top-params``           group ``params`` on the all-low build (``ROB_DEPTH`` 64,        yes
                              ``INT_IQ_DEPTH`` 16, ``MEM_IQ_DEPTH`` 16, ``NUM_TAGS`` 8,
                              ``NUM_MSHRS`` 4) and the all-high build (192, 32, 32, 32, 16)
``test-perf``                 the ``perf_*`` programs, each against its limit, then the       yes
                              figures and cycle accounting (Performance)
``test-perf-params``          group ``perf-params``, the replay programs, on the all-low and  no
                              the all-high build, each against its limit
``test-top-params-full``      groups ``params`` and ``params-full`` at each of the ten end    no
                              points alone. It must pass before a release
``test-top-bound-small``      group ``bound-small`` at ``INT_IQ_DEPTH`` 16, ``NUM_TAGS`` 8    no
``test-long``                 long random programs on the engine                              no
``dv-model-selftest``         group ``model`` on the ISA model alone, against Spike           no
``test-front``                decode buffer, rename and dispatch against a model at ROB       yes
                              depths 128 and 192, and a build with the real predictors
``test-commit``               reorder buffer, CSRs and retire at ROB depths 64, 128, 192,     yes
                              with a random stream of branch kills next to retirement
``test-issue``                issue queue at seven depth and port configurations, and the     yes
                              operand path (scoreboard, register file, bypass)
``test-load-wakeup``          the scoreboard's counter start for predicted loads: cancelled,  yes
                              reissued and same-cycle announcements
``test-exec``                 integer cluster, with kills in every stage of every unit        yes
``test-lsu``                  load-store unit with a data-cache stand-in, predicted accesses  yes
                              with and without a line fill, drops by LAP entry
``test-lsu-order``            its ordering cases at every address-stage distance              yes
``test-dcache``               data cache at 4, 8 and 16 MSHRs against a byte-level memory     yes
``test-dcache-directed``      store merging, victim order, loads during a refill, stores      yes
                              around a fill's tag write, no-fill loads, lead fills, and
                              requests in DC1 or the lead register that hold off ``idle``
``test-viq``                  VIQ slice and tag pool against ``ooe_viq_model`` at five        yes
                              sizes (16 to 32 rows, 8 to 32 tags), every output every cycle
``test-cgt``, ``test-lap``    collapsed graph table at 8, 16 and 32 tags, and the LAP with    yes
                              nested checkpoint kills, against their models
``test-store-set``            store-set predictor against its model, resets in traffic        yes
``test-governor``             governor against its model, fill allowance, resets in traffic   yes
``formal``                    SymbiYosys proofs at small sizes, each property also as SVA in  yes
                              Verilator (Formal verification)
``formal-long``               the rename proof over about three CPU-minutes                   no
``mutants``                   the one-line RTL faults, each on a copy against its own test    yes
``mutant-eqy-m03``            equivalence proof of M03                                        no
``mutant-eqy-m10``            equivalence proof of M10                                        no
``coverage-report``           line, branch and cover-point coverage (Coverage)                yes
``ci``                        lint, elab, ``test`` with coverage, formal and mutants side by
                              side, then ``coverage-report``
``model``, ``model-faults``   the replay protocol's Murphi models, and one copy per review    no
                              fix with the fix removed, which must end in an error trace
``test-flop-hold``            flop bits held by a low enable in WFI and in a miss stall, and  no
                              a probe that fails on a register without an enable that
                              ``dv/scripts/ooe_flop_hold_plain.txt`` does not list
``test-gate``                 ``gate-reset`` and ``gate-program`` on the ASAP7 netlist        no
``synth``, ``pnr``            synthesis, engine timing and place and route unit by unit       no
                              (Physical build)
============================  ==============================================================  =====

``make test`` runs ``test-top``, ``test-top-params``, ``test-perf`` and every
unit target, and ``make ci`` runs it with coverage. Every unit testbench runs
with assertions on and closes with ``N passed, N failed``. A failed build or
a run without that line counts as a failure.

The programs reach these cases:

- every base, Zba, Zbb and M op on corner operands, every access width,
  forwarding, misaligned and faulting accesses, AMOs, LR/SC, a WFI between
  LR and SC, and FENCE.I (``isa_*``, ``mem_*``, ``amo_lrsc``, ``lrsc_wfi``,
  ``fence_i``);
- every trap cause, user mode, every CSR and WARL field, interrupts (also in
  a speculated strided loop) and WFI, also with predicted loads behind it
  (``exc_causes``, ``user_mode``, ``csr_*``, ``irq_*``, ``wfi_*``);
- the first LR after power-on with mispredicted calls and returns behind it,
  from ten random initial states and reset lengths of 2 to 20 cycles
  (``lr_first_after_reset_*``);
- faulting wrong paths, checkpoint exhaustion, flushes with fills and
  writebacks outstanding, and SLVERR (``branch_*``, ``flush_*``,
  ``bus_error``, ``write_error*``, ``l2_read_error``);
- kernels with and without hit speculation, memory ordering, speculation
  corners and the replay protocol's counterexamples (``kernel_*``,
  ``order_*``, ``spec_*``, ``model_*``);
- wrong paths, dispatch stalls, slow and fast L2 and resets in traffic
  (``noisy_*``, ``slow_l2_*``, ``fast_l2_*``, ``reset_*``);
- self-checking random programs that ``ooe_gen_random.py`` writes for fixed
  seeds and checks on its own interpreter (``rand_*``).

The ``bound_*`` programs fill one queue with issued, unverified rows while an
op that needs it waits at dispatch. Each step loads a pointer from a cold line
with the L2 latency fixed at 200 cycles, then a load predicted from its stride
whose consumers issue at once and hold its tag. ``bound_capped_int`` brings
both integer queues to their caps together, and ``bound_capped_int_wait``
then selects an untagged op on every port in one cycle so that an ALU op, a
multiply and a divide wait. ``bound_iq1_at_cap`` fills IQ1 with held rows up
to its cap of 22 and keeps a divide waiting there. The ``_no_reserve`` forms
run with ``+spec_reserve=0``.

``spec_governor_level_2`` takes the governor to throttle level 2 with loads
whose hit speculation fails after it has paid. Groups of 12 load pcs are
trained to hit counter 3 on warm lines and then read cold lines once, which
reissues about three consumers of each load. Two groups fired at level 0
close one window above ``HIGH_WATER``, and the groups still at counter 3
close the next one above it at level 1. No counter shows the level, so the
program runs four sentinel loads at counter 3, which level 1 hit-speculates
and level 2 does not, and reads ``mhpmcounter6``, ``mhpmcounter10`` and
``mcycle`` around them. It fails unless a probe throttled in every cycle
without a hit-speculated load is followed by one that speculates the
sentinels with no unthrottled cycle in between, and unless ``mhpmcounter3``
and ``mhpmcounter4`` show a whole window and more than ``HIGH_WATER``
reissues after its last level 0 probe. Its control flow depends on the
counters, so Spike cannot follow it and the ISA model alone checks its ops. It
is not in group ``params``, as no ``spec_*`` program is, and it passed once
on the all-low and the all-high build on 3e3341e.

Among the unit cases:

- ``store_meets_fill_tag_write_set37`` and ``_set6`` (``test-dcache``)
  accept a store at every offset from 4 cycles before to 2 cycles after a
  fill's tag write in its own set, to the line installed, the line replaced,
  a line in another way and an absent line (28 cases a test), and check every
  word, the set's tags and, after a clean, the L2 model.
- The kill stream of ``test-commit`` (16 x ``ROB_DEPTH`` + 37 ops) places
  branch kills next to retirement, half of them on the oldest branch so that
  the tail lands in the head window. The model decides what retires and
  checks every field, the tail each cycle, the free count and one BRANCH
  redirect per kill.
- ``fill_only_at_full_confidence`` (``test-governor``), ``fill_confidence``
  (the predictor build of ``test-front``),
  ``predicted_access_miss_without_fill``,
  ``predicted_access_hit_without_fill``,
  ``predicted_access_fill_at_full_confidence``,
  ``wrong_check_drops_own_pc_only`` and
  ``predicted_access_shared_pcs_random`` (``test-lsu``) check the fill rule
  and the drop by LAP entry. Each fails on a copy without the change.
- ``full_confidence_needs_a_paid_speculation`` (``test-governor``) checks
  that only a speculation that paid takes a governor counter to 3 and that
  the hit of a predicted load is not taken. It fails on a copy without the
  rule.
- ``predicted_own_read_waits_for_vector`` (``test-lsu``) and the LSU
  assertion ``predicted_data_after_base`` check that a predicted load
  announces its own read only with an empty vector (design review S2).

Requirements
~~~~~~~~~~~~

=========================================  ======================================================  ==========================
requirement                                checked by                                              make target
=========================================  ======================================================  ==========================
every retired op checked by a model        ``ooe_tb_isa_model`` on every trace slot                ``test-top``
Spike commit log matches the trace         ``ooe_compare_spike.py`` on every program marked yes    ``test-top``, ``test-long``
removal within 2 cycles                    removal monitor on every slice, ``ok_remove_progress``  ``test-top``, ``test-viq``,
                                                                                                   ``formal``
selective recovery, exact on every event   recovery monitor on every slice, ``ok_reissue_exact``   same
replayed issues at most 6%                 ``mhpmcounter4`` against ``mhpmcounter3`` around the    ``test-perf``,
                                           kernels of ``perf_replay_*``                            ``test-perf-params``
speedup of at least 6%                     ``perf_speedup_*`` with both ``mspecctl`` disable bits  ``test-perf``
                                           set, then clear
90% of flops hold in WFI and a miss stall  enables on the word-level netlist                       ``test-flop-hold``
16-cycle dispatch bound                    dispatch-bound monitor, ``ok_reserve_cap``,             ``test-top``, ``formal``
                                           ``ok_progress``
VIQ rows evaluate only with pending tags   ``a_vector_enable_held``, ``a_control_enable_valid``,   ``test-viq``, ``test-top``
                                           ``a_control_enable_waiting``
reads and bypass gated on valid issue      ``a_read1_issue``, ``a_read2_issue``,                   ``test-issue``,
                                           ``a_ex_bypass1_idle``, ``a_ex_bypass2_idle``,           ``test-top``
                                           ``a_read_idle``
clock enabled down in WFI                  ``wfi clock stopped``, sleep-control checker,           ``test-commit``,
                                           ``wfi_wake``, ``wfi_sleep_reset``                       ``test-top``
kill before reissue in one cycle           recovery monitor, ``ok_reissue_exact`` with a kill in   ``test-top``, ``formal``
                                           any cycle, ``spec_kill_restore``,
                                           ``spec_branch_misspeculate``
removed once or reissued, never both       ``ok_remove_once``, ``a_remove_reissue_exclusive``      ``formal``, ``test-top``
no retire on an invalidated operand        ``ok_no_poison``, the ISA model,                        ``formal``, ``test-top``
                                           ``a_read_squashed_dies``, ``a_ex_squashed_dies``
no register or tag lost or duplicated      ``ok_partition``, ``ok_rat_injective``,                 ``formal``, ``test-top``
                                           ``ok_map_owned``, ``ok_owners``
tag freed only once its holders resolve    ``ok_free_not_held``, ``a_no_freed_tag_held``           ``formal``, ``test-top``
load without a tag never stalls dispatch   tag-exhaustion monitor, ``spec_chase_no_free_tag``,     ``test-top``, ``test-front``
                                           ``spec_chase_tag_exhaustion``, the rename model
parameters at both ends and the default    all-low and all-high builds, each end alone, unit       ``test-top-params``,
                                           sizes of ``test-commit``, ``test-issue``,               ``test-top-params-full``
                                           ``test-viq``, ``test-cgt``, ``test-dcache``
reset alone, in traffic and in sleep       ``reset_only``, ``reset_mid_traffic``,                  ``test-top``, unit targets
                                           ``reset_mid_chase``, ``wfi_sleep_reset``, unit resets
no transfer in reset, access just after    port checkers, ops presented in the first cycle after   ``test-top``
                                           every reset (``reset_dispatch_first_cycle``)
control outputs known from X               ``gate-reset``                                          ``test-gate``
netlist passes a top-level test            ``irq_mem_burst`` on the linked ASAP7 netlist           ``test-gate``
replay protocol model-checked              Murphi models, and one fault copy per review fix        ``model``, ``model-faults``
90% of lines and branches, cover points    merged line, branch and cover-point counts              ``coverage-report``
one-line RTL faults caught                 ``dv/mutants/mutants.tsv``, each row on a copy          ``mutants``
lint and elaboration clean                 Verilator, slang and Yosys on the whole design          ``lint``, ``elab``
static rules of the RTL and the tree       ``ooe_rules_lint.py``: Verible rules (file and module   ``lint-rules`` in ``lint``
                                           names, ports and parameters by name, no defparam),
                                           Icarus ``-g2005``, slang ``--Mall`` against the file
                                           lists, waiver and SDC exception reasons, tracked files
synchronous reset, one clock, no divide    Yosys queries on the elaborated design                  ``elab``
                                           (``ooe_rules_elab.tcl``): no asynchronous reset,
                                           every clock from ``clk`` or ``ooe_clock_gate``, no
                                           ``$div`` or ``$mod`` cell, ``_reg`` flop names, and
                                           ``s_`` and ``m_`` port prefixes
handshakes held until ready                AXI channel stability, dispatch and trace prefixes,     ``test-top``
                                           a trap alone in slot 0 (``ooe_tb_checkers``)
one redirect per flush, WFI and mip        ``ooe_tb_flush_checker``: one redirect of its reason    ``test-top``
                                           per trap, MRET, FENCE.I and CSR write, sleep only
                                           after a WFI, mip, time and mcycle reads
outputs from flops                         ``+output_probe``: inputs forced between clock edges    ``test-top``
                                           while every output must hold (``output_probe_irq``)
memory image after FENCE.I                 the L2 image against the ISA model on every line a      ``test-top``
                                           store or writeback touched (``mem_fence_i_image``)
place and route unit by unit               one config and SDC, WC and BC sign-off                  ``pnr-<unit>``
=========================================  ======================================================  ==========================

The VIQ proof runs on one slice of 4 rows with a pool of 4 tags, and Formal
verification gives the depth of every bounded proof.

Directed corner cases
~~~~~~~~~~~~~~~~~~~~~

The ports do not show whether a program reaches its corner, so each case of
the specification has a cover point, and a ``+corner_expect_*`` plusarg fails
a run that never reached its corner (``make test-top-corners`` runs the
two double-invalidate programs at two more seeds). A point bound into a unit also counts
that unit's testbench runs. ``test-viq`` adds ``viq_double_invalidate`` and
``viq_tag_exhaustion``.

=========================================  ==================================  ============================================
corner case                                programs                            cover point
=========================================  ==================================  ============================================
load mispredicted and missing, MSHRs busy  ``spec_addr_mispredict_mshr_full``  ``corner_address_mispredict_miss_mshrs_busy``
an op invalidated by two different loads   ``spec_double_invalidate``,         ``corner_row_invalidated_by_two_loads``
                                           ``spec_graph_double_invalidate``,
                                           ``spec_chase_tag_exhaustion``
tag exhaustion under a pointer chase       ``spec_chase_tag_exhaustion``,      ``corner_tag_exhaustion_pointer_chase``
                                           ``spec_chase_no_free_tag``
predicted-aligned load found misaligned    ``spec_pred_misaligned``            ``corner_predicted_load_misaligned``
interrupt taken with reissues pending      ``spec_irq_reissue``                ``corner_interrupt_with_reissue_pending``
=========================================  ==================================  ============================================


Cover points
~~~~~~~~~~~~

Each case of the test plan that a signal can show has an SVA cover point in a
checker of ``dv/coverage/cover.f``, bound into the unit named in its file
name or, for ``ooe_cover_core``, into ``ooe_core``. A point counts every cycle
in which it holds, summed over instances and runs. A point that no test
reaches is listed with its reason in ``dv/coverage/cover_known.txt``.

==============================  =======================================================================
cover points                    what they show
==============================  =======================================================================
``corner_*``                    the five corner cases above, a failed address check with every MSHR
                                busy, and a predicted load at or above 2^40
``review_*``                    the failing cases of the design review that one signal can show
``order_*``, ``recovery_*``     a store meeting a predicted access, ordering flushes, and a branch
                                kill in a misspeculate or a commit-time flush cycle
``error_*``, ``interrupt_*``    non-OKAY responses, ``WRITE_ERROR``, a ``mooestatus`` set and write
                                together, every exception cause, MEI, MSI, MTI and interrupt 16
``reset_*``                     reset in traffic, a one-cycle reset, dispatch in the first cycle
``mspecctl_*``                  ops retiring under each setting of the disable bits, ``RESERVE`` 0, 15
``full_*``                      every queue, the free list, the checkpoints, the tags and the MSHRs
                                full, and a tag request denied
``speculation_*``, ``viq_*``    predicted loads, store-set waits, throttle levels, WFI sleep, the
                                memorization bit, select inhibit, and idle rows past a broadcast
``bypass_*``                    a port without a valid issue, and a result bus past an idle port
``load_forwarded_from_store``   a load that takes its data from the store queue
``dcache_*``                    the data cache's errors, busy MSHRs and full writeback buffer
==============================  =======================================================================

R9, R12, T1 to T7 and U1 of the design review have no cover point.

Mutants
~~~~~~~

``dv/mutants/mutants.tsv`` holds the one-line RTL faults, each with its old
and new text and the make target, with variables, that must catch it.
``ooe_draw_mutants.py`` draws lines with ``shuf`` from a fixed random source,
half in control logic, and gives each line the first operator of a fixed list
that applies. A draw is committed before any of its rows is run and only adds
rows, and a row leaves only if it does not build or its line is gone.

``make mutants`` applies each mutant of the units in
``dv/mutants/ci_units.txt`` to its own copy of the tree and runs its test
there with ``MUTANT_MAKE_ARGS``, after that test has passed on an unmutated
copy. A mutant is killed at the first ``FAIL`` line that is not a known
failure, or by a failed count in the closing line. A build error, a
wall-clock time-out or a run without a closing line is no kill. A survivor
fails the target unless ``dv/mutants/known_survivors.tsv`` gives its reason,
and ``dv/mutants/waivers.tsv`` is empty.

M03 and M10 are proved equivalent, listed in ``dv/mutants/equivalent.tsv``
and not run. M03 (reorder buffer) is proved by ``yosys-abc`` ``dsec`` at
``ROB_DEPTH`` 64 with the payload RAMs cut out. M10 (data cache) changes the
reset value of dirty bits that are read only with their line's valid bit. It
is proved at the default geometry and at 4 sets by SymbiYosys k-induction on
a miter of the tag block, and by a Yosys ``equiv_induct`` check of the job
sequencer with each dirty bit masked by its valid bit.

Not covered
~~~~~~~~~~~

- No tool decides which registers are control state. We list the flops
  without a reset with a Yosys query for ``$dff`` and ``$dffe`` cells after
  ``proc`` and ``opt_dff`` on the elaborated design, which finds 241 register
  groups. Three of them (``rready_reg``, ``bready_reg`` and
  ``trap_valid_reg``) are reset flops whose reset Yosys folds into the data
  input. Register arrays that Yosys keeps as memories are read in the source
  instead, because the query does not see a reset written in a loop. Every
  read of each remaining register was judged, and each meets one of these
  rules:

  - It is payload of an entry, a pipeline stage or a held op, and it is read
    only while a reset valid, state or busy bit of that entry, stage or op is
    set. The write that sets the bit also loads the payload. The atomic
    sequencer's ``br_mask_reg`` belongs here, because it is read only outside
    ``ST_IDLE``.
  - It is a checkpoint copy, read only by the kill or restore of a checkpoint
    taken since reset, and taking the checkpoint writes it.
  - It is RAM contents or a read or bypass register of a RAM wrapper (register
    file, data-cache arrays, LAP and SSIT tables, ROB payload), and the data
    is used only under a valid bit held in reset flops.
  - It has no enable and is rewritten in every cycle, and it is read only
    under a reset valid bit (``fill_prev_mshr_reg``, ``dc2_forward_reg``) or
    together with ``rst_n`` itself (``after_reset_reg``).

- A one-cycle reset of the idle engine in Yosys ``sim`` at f37edf6, with the
  inputs at 0, left 20 of the 46 output ports unknown, all of them payload
  outputs (trace fields, ``m_redirect_pc`` and the branch fields), which the
  Interface specification leaves undefined while their valid is low. Neither
  this run nor the register query is a make target.

- The ISA model takes ``mooestatus`` reads from the trace. The rule that the
  hardware's set wins over a CSR write is checked only by ``write_error_csr``,
  which counts every error in exactly one of its swaps.
- Among the measured programs the S2 counter rule (Speculation units,
  section Wakeup of a predicted load) applies only in ``pool_list`` and
  ``packed_records``, and no run counts a base tag that fails after a select
  that the rule held back.
- The bypass cover point ``bypass_read_result_past_idle_port`` is hit in the
  first cycles after reset, on the payload registers of ports that never
  issued.
- ``spec_tag_exhaustion`` never runs out of tags at the default build.
  ``spec_chase_no_free_tag`` reaches exhaustion only with hit speculation on.
- ``irq_random_stride`` takes no interrupt. Interrupts in a speculated
  strided loop are taken by ``irq_spec_stride`` (14 of them).
- The random data-cache testbench ties ``load_no_fill`` low and
  ``test-lsu`` uses a behavioural cache, so the RTL's no-fill branch is
  reached only by the no-fill cases of ``test-dcache-directed`` and by
  engine runs.
- The replay protocol models do not carry the fill rule or the drop by LAP
  entry.
- No test counts the address-stage cycles that an access pick naming a
  dropped entry would lose (design review U1).
- A copy of the reorder buffer that holds a bank's read register across a
  write to its row fails 2,180 checks of ``test-commit`` at ``ROB_DEPTH``
  64, but it also fails the tests without kills, so the kill stream is not
  shown to find the T4 case by itself.
- At ``INT_IQ_DEPTH`` 16 ``bound_iq1_div_no_reserve`` never sees IQ1 full of
  issued rows. Its 24 multiplies a step overflow IQ0, so dispatch waits on a
  multiply until the pointer returns, and the ALU ops reach IQ1 only after
  their tag has verified. IQ1 does fill with valid rows, but few of them are
  issued. The program is sized for 24 rows, and its entry in
  ``dv/known_issues.txt`` gives the figures of its run.

Results
-------

Each figure names the make target that measured it and the commit of the
tree it was measured on. Limits are the specification's. Timing and placement
figures are in Physical build.

Four commits after ccf8ac9 change the logic of the RTL: 4ab445f adds the
fill rule of predicted accesses and the drop by LAP entry, 0a77364 moves the
LAP's checkpoint copies into a child module, 595d3b4 leaves the entries that
a wrong check drops out of the access pick, and b90ac96 adds the lead fills.
7800b27 holds the first three and only reformats the RTL, and e03f9f1 and
005c32a hold them too. b8e8a74 and every later commit hold all four, and
the commits from b8e8a74 to 50b936f change only the form of array
declarations, register names and comments. 595d3b4 lacks the change of
0a77364, and 4ab445f lacks that of 0a77364 and 595d3b4. Every other commit
below holds the RTL of ccf8ac9 or an older one.

Two later commits change the logic again: ad63f3d registers the multiplier's
operands in EX and builds the whole array in M2, and e915912 feeds the load
pipe's result-stage write bit to the bypass. f44c1f0 holds both, together
with the bound checker of 03f67dd.

Four commits after f44c1f0 move logic off select paths without a change of
behaviour intended: aee4a5e keeps the branch kill off the VIQ's select
inhibit, 83559f4 drives the divider inhibit from registers only, a0e1def
counts issues from the issue registers, and 009bdcb gives the tag pool's
broadcast registers per-tag enables. 1fdf151 holds all four. 845cf69 then loads the ROB indices of
the divide-to-x0 queue under the queue's enable, which also changes no
register value.

.. list-table::
   :header-rows: 1
   :widths: 22 50 18 10

   * - result
     - figure
     - make target
     - commit
   * - whole CI run, clean clone
     - passes in 15 min 42 s and 118 CPU-minutes on eight cores, 53,374
       checks and runs pass, none fail
     - ``ci`` (``.ci/run``)
     - be6ae6d
   * - top-level programs
     - 120 of 122 pass, the 2 others listed XFAIL, with the branch port,
       tag-exhaustion, port, flush and reserve-cap checkers
     - ``test-top``
     - be6ae6d
   * - removal latency (limit 2 cycles)
     - worst 1 cycle in every one of 146 runs
     - ``test-top``, ``test-top-params``, ``test-perf``
     - be6ae6d
   * - selective recovery
     - 40,652 misspeculate events in 146 runs, no error
     - ``test-top``, ``test-top-params``, ``test-perf``
     - be6ae6d
   * - dispatch bound (limit 16 cycles)
     - no wait past the bound, worst 2 cycles (MQ) and 1 cycle (IQ0, IQ1)
     - ``test-top``
     - be6ae6d
   * - reserve cap on issued rows with pending tags
     - no cycle past the cap in 122 runs; most rows with pending tags IQ0 22
       (cap 23), IQ1 22 (cap 22), MQ 16 (cap 18)
     - ``test-top``
     - f3f3df1
   * - IQ1 at its cap
     - ``bound_iq1_at_cap`` held IQ1 at its cap of 22 for 715 cycles, with a
       divide at dispatch in 16 episodes
     - ``test-top``
     - eb185ee
   * - tag exhaustion
     - 8,294 loads renamed without a tag for want of one, 3,727 cycles with
       no free tag checked, no error
     - ``test-top``
     - eb185ee
   * - branch port
     - 470,221 reports, 30,821 with the mispredict bit, 30,819 BRANCH
       redirects paired, 398,761 retired branches and jumps checked, no error
     - ``test-top``
     - eb185ee
   * - parameter ends together
     - 16 of 16 pass, the eight programs of group ``params`` on the all-low
       and the all-high build, 12 of the runs also against Spike. Worst
       removal 1 cycle, 6,172 misspeculate events and no monitor error, no
       dispatch-bound episode. 216 s of runs on one job
     - ``test-top-params``
     - 1fdf151
   * - replayed issues (limit 6%), at the runner's seed and L2-model seeds
       101 and 202
     - ``hash`` 0.03% at all three. ``pointer_chase`` 0.30%, 0.29% and
       0.30%. ``chase_ordered`` 3.18%, 4.27% and 3.72%
     - ``test-perf`` with ``PERF_SEEDS="101 202"``
     - 1fdf151
   * - speedup (limit 6%), mean of three L2-model seeds
     - met at every seed by ``pool_list`` +20.95%, ``packed_records``
       +20.19% and ``two_array`` +9.19%. ``stride`` +6.25% on the mean
       (spread 1.76%) with +6.79% at the runner's seed and +6.86% at seed
       101, but +5.10% at seed 202, which is listed XFAIL. Missed by
       ``aos`` +5.21%, ``array_sum`` -0.01%, ``indirect`` 0.00% and
       ``row_table`` -0.01%. 20 of 33 runs pass and 13 are listed XFAIL,
       1,216 s of runs on one job
     - ``test-perf`` with ``PERF_SEEDS="101 202"``
     - 1fdf151
   * - measured programs at the runner's seed
     - 7 of 11 pass, the 4 others listed XFAIL. Speedup ``pool_list``
       +20.93%, ``packed_records`` +20.19%, ``two_array`` +9.19%,
       ``stride`` +6.79%, ``aos`` +5.20%, ``indirect`` +0.01%,
       ``array_sum`` -0.04%, ``row_table`` -0.05%. Replayed share
       ``hash`` 0.03%, ``pointer_chase`` 0.30%, and ``chase_ordered``
       3.18% (84 of 2,642 issues) of its second walk. Worst removal 1
       cycle, 7,284 misspeculate events and no monitor error, no
       dispatch-bound episode. 416 s of runs on one job
     - ``test-perf``
     - 1fdf151
   * - replay programs at the parameter ends (limit 6%)
     - 14 of 16 pass, the 2 others listed XFAIL. At the all-high build
       ``chase_ordered`` replays 2.56% at the runner's seed, and 6.37%,
       5.65%, 6.04%, 5.30% and 5.42% at seeds 4, 8, 32, 40 and 41, so
       seeds 4 and 32 miss the limit. At the all-low build it replays
       3.22% to 4.27% at the same six entries. ``pointer_chase`` 0.31% and
       0.33%, ``hash`` 0.03% and 0.01% at the high and the low end. 316 s
       of runs on two jobs, 512 CPU-seconds
     - ``test-perf-params``
     - 8970411
   * - flop hold (limit 90%)
     - WFI 100.0%, miss stall 99.8%. 748 of 577,310 bits load without an
       enable, each listed with its reason, and the three netlist runs pass
     - ``test-flop-hold``
     - 845cf69
   * - integer cluster
     - 27 pass, none fail
     - ``test-exec``
     - e03f9f1
   * - collapsed graph table
     - 20 pass, none fail
     - ``test-cgt``
     - e03f9f1
   * - issue queue and operand path
     - 9 pass, none fail
     - ``test-issue``
     - e03f9f1
   * - predicted-load wakeup
     - 5 cases pass, none fail
     - ``test-load-wakeup``
     - e03f9f1
   * - store-set predictor
     - 60 pass, none fail
     - ``test-store-set``
     - e03f9f1
   * - VIQ and tag pool
     - 15 pass, none fail
     - ``test-viq``
     - e03f9f1
   * - data cache
     - 6 random and 19 directed runs pass, six of them no-fill loads
     - ``test-dcache``
     - 005c32a
   * - load-store unit
     - 51 pass, none fail
     - ``test-lsu``
     - 595d3b4
   * - reorder buffer and retire
     - 52,739 checks pass
     - ``test-commit``
     - 6083679
   * - governor
     - 81 pass, none fail
     - ``test-governor``
     - 4ab445f
   * - front end
     - 29 pass, none fail
     - ``test-front``
     - 4ab445f
   * - LAP
     - 22 pass, none fail
     - ``test-lap``
     - 4ab445f
   * - load-store ordering
     - 32 pass, none fail
     - ``test-lsu-order``
     - 4ab445f
   * - LAP accuracy
     - constant stride 99.5% to 99.7%, and 85.3% to 88.9% in the phases with
       every in-flight record busy
     - ``test-lap``
     - 0ce0513
   * - line and branch coverage (goal 90%)
     - 1,027 of 1,028 line points, 1,687 of 1,688 branch points (Coverage)
     - ``coverage-report``
     - be6ae6d
   * - cover points
     - 90 of 90 hit, none listed as known
     - ``coverage-report``
     - be6ae6d
   * - mutants
     - 31 of 31 run rows killed, M03 and M10 equivalent
     - ``mutants``
     - be6ae6d
   * - formal proofs
     - 22 of 22
     - ``formal``
     - be6ae6d
   * - M03 equivalence
     - proved by ``dsec``
     - ``mutant-eqy-m03``
     - 8a02570
   * - M10 equivalence
     - proved, 4 of 4 runs, 83 s
     - ``mutant-eqy-m10``
     - 4d9de79
   * - replay protocol models
     - messages 6,866 states (1 s), pipeline 8,203 states and 524,032 rules
       (22 s), no error
     - ``model``
     - 6826260
   * - model fault copies
     - each of the 15 fault copies ends in an error trace
     - ``model-faults``
     - 6826260
   * - ISA model against Spike
     - 109 of 109 pass, 84 compared line by line, 112 s of runs on two
       jobs
     - ``dv-model-selftest``
     - 50b936f
   * - long random programs
     - 9 of 9 pass, 7 also against Spike, worst removal 1 cycle, 22,419
       misspeculate events and no monitor error, no dispatch-bound episode,
       769 s of runs on one job
     - ``test-long``
     - 1fdf151
   * - small-build dispatch bound
     - 9 of 12 pass, the 3 others listed XFAIL, no wait past the bound,
       worst wait 2 cycles (MQ), worst removal 1 cycle, 68 misspeculate
       events and no monitor error, 37 s of runs on one job
     - ``test-top-bound-small``
     - fabfa4c
   * - each end point alone
     - 160 of 160 pass, sixteen programs at each of ten end points, 140 of
       them also against Spike, 1,658 s of runs on two jobs
     - ``test-top-params-full``
     - f44c1f0
   * - removal latency and recovery outside CI
     - worst removal 1 cycle, 109,452 misspeculate events and no monitor
       error in the 181 engine runs of ``test-top-bound-small``,
       ``test-top-params-full`` and ``test-long``, the same event count as
       on 50b936f
     - as above
     - f44c1f0
   * - gate-level program
     - ``irq_mem_burst`` with its divides passes against the ISA model on
       the linked netlist of this commit (69,164 cycles, 113,129 ops, 8
       interrupts), run 1,119 s after a 1,000 s library build
     - ``gate-program``
     - b8e8a74
   * - gate-level reset
     - every control output known in the 16 cycles after reset, 177 s,
       13.3 GB
     - ``gate-reset``
     - b8e8a74

Not run
-------

These targets have not run on the current RTL:

- ``make mutant-eqy-m03`` (8a02570) and ``make mutant-eqy-m10`` (4d9de79).
- ``make formal-long``, whose one run is given in Formal verification without
  its commit.
- ``make test-gate`` as one run. ``gate-program`` and ``gate-reset`` ran
  one after the other on the netlist of b8e8a74.
- Place and route against the current constraints of every unit but those
  that Physical build lists as run against the table in the tree.
- A two-core ``.ci/run``.

``make model`` and ``make model-faults`` (6826260) read no RTL. Every unit
target, ``test-top`` and ``test-top-params`` passed in ``make ci`` on be6ae6d, but the counts above
for ``test-top`` (tag exhaustion, branch port, IQ1 at its cap),
``test-commit``, ``test-lsu``, ``test-governor``,
``test-front``, ``test-lap`` and ``test-lsu-order`` were taken on the older
commits named in the table.
