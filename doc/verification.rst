Verification
============

The engine is checked at its top level in a module-based SystemVerilog
testbench that runs in Verilator. Bus-functional models stand in for the front
end, the L2 and the interrupt controller, and an in-order ISA model checks
every slot of the retire trace. Spike runs each program on its own, and its
commit log must match the engine's trace for every program that the test list
marks. The hardest units also have a testbench of their own with a
transaction-level model. The testbenches and models are written from the
interface specification, the speculation units note, the replay protocol note
and the RISC-V specifications, without reference to the RTL.

Proofs are described in Formal verification, line and branch coverage in
Coverage, and the flop-hold measurement in Physical build.

Testbench
---------

``ooe_tb_top`` instantiates ``ooe_core`` with its five parameters, which a
build overrides with ``-G``. It drives a 100 MHz clock and an active-low reset
and binds the port checkers and the RTL's own checkers into the core. Every
run starts from a random initial state (``--x-initial unique`` with
``+verilator+rand+reset+2`` and a seed derived from the test name), with
assertions on.

==============================  ====================================================
file (``dv/tb``)                contents
==============================  ====================================================
``ooe_tb_top.sv``               clock, reset, trace monitor, watchdog, counters
``ooe_tb_frontend.sv``          fetch, decode, branch prediction, dispatch, redirect
``ooe_tb_axi_l2.sv``            AXI4 slave with the memory image and protocol checks
``ooe_tb_irq.sv``               interrupt lines, ``mtime`` and the mailbox
``ooe_tb_isa_model.sv``         in-order RV64IMA reference model
``ooe_tb_checkers.sv``          concurrent assertions on the core's ports
``ooe_tb_dispatch_monitor.sv``  queue-row and held-row shadows, reserve-cap checker, dispatch-bound monitor
``ooe_tb_perf_account.sv``      cycle accounting of the measured kernel calls
``ooe_tb_pkg.sv``               shared types, memory map and the memory image
``ooe_tb_model_top.sv``         the model alone, writing a Spike-format commit log
``ooe_tb_gate_reset.sv``        reset of the engine netlist from X, in Icarus
``ooe_tb_gate_icg.v``           clock-gate cell model for the netlist runs
``ooe_tb_gate_macros.v``        fakeram models for the netlist runs
==============================  ====================================================

A test ends when a store to ``tohost`` retires. It passes when the stored
value is 1 and no check has failed. It fails on a wrong value, a model
mismatch, an assertion, 20,000 cycles without a trace slot (the watchdog), or
3,000,000 cycles.

Front-end model
~~~~~~~~~~~~~~~

The front end fetches from the memory array that the L2 model serves, so a
line written back by the data cache is what the next fetch sees, and code
written before a FENCE.I is fetched after its redirect. It decodes every
instruction of the subset, keeps a queue of 16 ops and presents up to four of
them each cycle as a prefix. A redirect drops the queue.

Its predictor has a 256-entry table of 2-bit counters and a 64-entry JALR
target buffer, trained from the branch port. In noisy mode (``+fe_noisy``) a
set share of control ops gets a wrong next pc, so the engine sees many wrong
paths, and the programs place illegal, faulting and privileged ops on paths
that only a misprediction reaches. A fetch outside memory sends one op with
``fetch_fault`` set and stops until the next redirect. A stall mode
(``+fe_stall``) presents fewer ops, or none, on a set share of cycles. The
front end never stalls in the first cycle after a reset, and a test fails if
it presented nothing there.

AXI L2 model
~~~~~~~~~~~~

The model holds a 16 MiB image at 0x8000_0000. Every ready is random with a
set probability (``+l2_ready``) and each burst gets a random latency
(``+l2_lat_min``, ``+l2_lat_max``). Read bursts return in any order across
IDs with beats of different IDs interleaved, and write data is accepted
before, with or after its address. An access outside the image gets DECERR.
``+l2_error_line`` gives a line SLVERR on reads and writes,
``+l2_write_error_line`` gives a line SLVERR on every writeback and on no
read, and a rate of random errors can be set. A writeback that gets an error
leaves the image unchanged, so a program must not read that line back.

The model checks the master side:

- burst length, size and type, WRAP start and write line alignment;
- full write strobes and ``wlast`` on the fourth beat;
- read IDs below ``NUM_MSHRS`` and unique among outstanding reads, and write
  IDs below 4;
- no second read of an outstanding line, no read of a line between its write
  address and its write response, and no write of a line with a read
  outstanding.

Interrupt source
~~~~~~~~~~~~~~~~

The engine has no uncached access, so programs reach the interrupt source
through 8-byte stores that the testbench sees retire in the trace.

===============  ==========  ===================================================
address          symbol      effect of a store of value V
===============  ==========  ===================================================
0x8000_1080      mailbox     after V[31:16] cycles, MSIP = V[0], MTIP = V[1],
                             MEIP = V[2]. Also clears random interrupts.
0x8000_1088      mtimecmp    the timer line is high while ``mtime`` >= V
===============  ==========  ===================================================

``mtime`` counts every fourth clock (``+mtime_div``) and ``mtimecmp`` resets
to all ones. With ``+irq_random=N`` the source raises one of the three lines
with probability 1/N each cycle, and the line stays high until the next
mailbox store. The start-up code's handler counts the interrupt, clears the
source and ``mooestatus`` and waits for ``mip`` to drop before it returns, so
any program that enables interrupts can run with random ones. In the
standalone model the mailbox delay and ``mtime`` count retired ops.

ISA reference model
~~~~~~~~~~~~~~~~~~~

The model keeps its own memory image and executes in program order. For each
trace slot it executes one op, or takes the interrupt the slot reports, and
compares pc, instruction word, privilege, destination and value, memory
address, size, store data, and trap cause and value. A trap slot must not
report a register or memory write.

Values that depend on timing are taken from the trace: reads of ``cycle``,
``mcycle``, ``time``, ``mip``, ``mooestatus`` and ``mhpmcounter3`` to
``mhpmcounter11``. An event counter whose ``mcountinhibit`` bit is set is
predicted exactly once the model knows its value. An interrupt is accepted
only when its line is high in the source, it is enabled, the privilege and
``mstatus.MIE`` allow it, and no higher-priority line has been pending for
more than 8 cycles. Interrupt 16 and a load access fault inside the image are
accepted only after the L2 model returned an error for that line.

Where the interface specification and the ISA leave a choice, the model makes
these:

- The LR reservation is cleared on every trap, MRET, FENCE.I, WFI and CSR
  write, since each flushes the engine at commit.
- A store outside the image but below 2^40 retires, and its fill fails later
  and sets ``FILL_ERROR``.
- An AMO, LR or SC outside the image faults at once, with the load cause for
  LR and the store cause for SC and the AMOs.
- A failed SC may report no memory access or a read, never a write.
- ``mspecctl`` keeps bits 0, 1 and 7:4, ``mcause`` keeps bits 63 and 4:0, and
  writes of ``misa`` and ``mip`` are ignored without a trap.
- MRET to user mode clears ``MPRV``.

Spike comparison
~~~~~~~~~~~~~~~~

Spike runs with ``--isa=rv64ima_zicsr_zicntr_zifencei_zba_zbb --priv=MU
--pmpregions=0 -m0x80000000:0x1000000 --log-commits``. Zicntr is needed for
the counter CSRs. Spike's HTIF stops only when the ELF defines both
``tohost`` and ``fromhost``, which the linker script places at 0x8000_1000
and 0x8000_1040.

``ooe_compare_spike.py`` drops the boot-ROM lines and compares every commit
line up to the store to ``tohost``. The testbench writes its log in Spike's
format with traps left out, as Spike leaves them out. CSR writes in Spike's
lines, and reads of the counters, ``mip`` and ``marchid``, are not compared.
A missing Spike, a line that does not parse or a non-zero Spike exit fails the
test.

Spike differs from the engine in a few places, and the programs compared with
it avoid them. It lets software clear ``misa`` bits, allows WFI in user mode
when ``mstatus.TW`` is clear, reports a timer interrupt pending from reset,
keeps the LR reservation across a CSR write and FENCE.I, does not know
``mspecctl`` and ``mooestatus``, and gives a store outside memory a precise
access fault.

Checkers and monitors
~~~~~~~~~~~~~~~~~~~~~

``ooe_tb_checkers`` is bound into ``ooe_core``. Dispatch valid and ready must
be prefixes, trace valid a prefix with a trap as its last valid slot, and AXI
valids on both sides must hold with stable payload until ready. While
``rst_n`` is low every ready and valid output must be low from the first
cycle, and ``sleep`` from the second. The independence of dispatch ready from
dispatch valid is not visible at the ports and is not checked.

The trace monitor also checks the branch port. Every ``m_branch`` report is
queued for its pc, and when a jump or branch retires without a trap, one
queued report must carry the kind, direction and target that the model
computes. Reports that no retired op claims came from wrong paths and are
dropped after 200,000 cycles.

The removal-latency and selective-recovery monitors of the VIQ unit
testbench (``dv/unit/viq/ooe_viq_monitors.sv``) are bound into every
``ooe_viq`` slice in every top-level test and see only the slice's ports.

=================================  ==========================================================
monitor                            fails a test when
=================================  ==========================================================
``ooe_viq_removal_monitor``        a row is removed more than 2 cycles after the later of its
                                   select and the last ``tag_clear`` of a tag it held (its own
                                   tag included), or is removed while not ready
``ooe_viq_recovery_monitor``       ``reissue_rows`` differs from the issued, surviving rows
                                   whose vector holds a ``tag_misspeculate`` column
=================================  ==========================================================

The dispatch-bound monitor checks the specification's 16-cycle bound from the
ports. ``ooe_tb_queue_rows`` keeps a shadow of each issue queue's rows. A row
is valid from the cycle after its insert until the cycle after a remove or
kill names it, and issued from the cycle after its select until a reissue or
its removal. A queue is blocked in a cycle when every row is valid and issued
at its start. The op in dispatch slot 0 needs IQ0 (branch, jump, CSR, MUL),
IQ1 (DIV), the MQ (loads, stores, AMOs) or either integer queue (ALU, counted
only while both are blocked). Fences, system ops and faulting ops are not
counted. An episode is a run of cycles in which slot 0 waits and its queue is
blocked. It ends when slot 0 is taken or empty, the queue is no longer
blocked, or a kill, flush or reset comes. Cycles with ``sleep`` high neither
count nor end it. An episode that reaches 17 cycles fails the test.

The same monitor checks the bound at the row reserve, the state that the
specification's bound is written for. ``ooe_tb_held_rows`` is bound into each
VIQ slice and keeps its rows from the slice's ports (inserts with their
vector and own tag, selects, reissues, removals, kills and ``tag_clear``). A
row is held while it is issued and its vector or own tag is unresolved. The
shadow's rows with a non-empty vector are compared with ``pending_rows`` in
every cycle, and a difference fails the test. ``ooe_tb_reserve_caps`` is
bound into the governor and asserts that each cap is the queue's depth less
the rows that ``RESERVE`` keeps, one cycle after ``spec_ctl``.

=============  ====================  ==========================================
``RESERVE``    rows the cap keeps    caps of IQ0 and IQ1 (depth 24, 16), MQ
=============  ====================  ==========================================
0              1                     23, 15, 19
1 to 15        ``RESERVE``           24, 16 and 20 less ``RESERVE``
=============  ====================  ==========================================

The cap gate stops a row with pending tags from issuing once the held rows
and the queue's ports (2 in IQ0, 3 in IQ1, 2 in the MQ) could pass the cap,
so held rows stop between the cap less the ports and the cap. A queue is
capped in a cycle when its held rows have reached the cap less its ports, and
at the cap when they have reached the cap itself.

A capped episode opens when the op in slot 0 finds the queue it needs capped
(both integer queues for an ALU op) and closes when the op is taken, the
queue is no longer capped, or a kill, flush or reset comes. The op waits in
the cycles in which it is not taken and its queue is also blocked. With a
free row the op is held by the ROB, the free list or the load and store
queues, and an unissued row is an older op that can wait on a miss, so
neither counts. A wait that reaches 17 cycles fails the test. The monitor
prints the episodes per need, the longest wait and the cycles each queue was
capped and at the cap. ``+bound_expect_capped_iq0``, ``_iq1``, ``_mq`` and
``_alu`` fail a run with no capped episode of that need,
``+bound_expect_capped_wait_iq0``, ``_iq1``, ``_mq`` and ``_alu`` a run in
which no capped episode of that need waited, and ``+bound_expect_iq0``,
``_iq1``, ``_mq`` and ``_alu`` a run with no blocked episode.

Each of these checks has been seen to fail on a faulty copy:

- with the blocked condition weakened to a full queue, ``spec_row_reserve``
  failed on IQ0 episodes of up to 27 cycles;
- with a reserve-cap checker that did not take a ``RESERVE`` of 0 as 1,
  ``bound_capped_int_no_reserve`` stopped on ``mq_cap_follows_reserve``;
- with the held-row shadow not cleared by ``tag_clear``,
  ``bound_capped_int`` failed the ``pending_rows`` comparison in all three
  slices.

At the end of every test the testbench prints these counters:

- the worst removal latency, misspeculate events, issues and replayed issues;
- rows reissued twice, and rows reissued by two different tags;
- cycles with a branch kill and a misspeculate together;
- tag requests that found no free tag;
- interrupts taken while a reissued row waits to be selected again;
- predicted loads issued, kill cycles with a tag verifying at the MQ slice,
  and ``ORDER`` flushes;
- cycles with ``NUM_MSHRS`` line reads outstanding, and those of them with a
  misspeculate.

``+no_hit_spec`` sets ``mspecctl.NO_HIT_SPEC`` after every reset, and
``+spec_reserve=<n>`` sets ``mspecctl.RESERVE`` to *n* in the same way. A
program then runs at another ``RESERVE`` without a CSR write, which Spike
would not follow.

Netlist build and gate-level runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+define+OOE_NETLIST`` the testbench takes a flat netlist of
``ooe_core`` with no parameters, and every statement that reaches inside the
core is left out (the VIQ monitors and counters, the queue shadows and the
dispatch-bound monitor). ``+no_hit_spec`` and ``+spec_reserve`` fail such a
run. A netlist run still checks every retired op against the ISA model, the
branch port and the port checkers, and can be compared with Spike.
``make test-flop-hold`` uses this build on a word-level netlist (Physical
build, section Flop hold).

Verilator 5.052 reads a part-select with a negative start as if the start
were 0. Yosys's slang front end writes such selects for the byte-lane writes
of the MSHR store masks, so a word-level netlist read by slang fails programs
with stores (``mem_loadstore``, ``kernel_pointer_chase``) while Icarus runs it
correctly. The flop-hold flow reads the RTL with ``read_verilog`` for that
reason, and a netlist mapped to cells has no such selects.

``make test-gate`` runs outside CI on the engine netlist that ``make
synth-core`` links from the units' ASAP7 netlists:

- ``gate-reset`` runs the netlist in Icarus with the platform's cell models
  from all X, holds ``rst_n`` low for one rising edge and checks that
  ``s_dispatch_ready``, ``m_redirect_valid``, ``m_branch_valid``,
  ``m_trace_valid``, the five AXI valids and readies and ``sleep`` are 0 or 1
  in each of the first 16 cycles after reset. Unknown data outputs are logged
  and do not fail the run.
- ``gate-program`` runs ``irq_mem_burst`` with ``+fe_noisy=30`` on the
  netlist build in Verilator, against the ISA model, and against Spike
  where the test list compares the program with Spike.

Test plan
---------

Programs
~~~~~~~~

Programs are assembly files in ``dv/tests/cases``, linked with
``ooe_crt0.S`` and ``ooe_link.ld`` from ``dv/tests/common`` and built with
gcc-riscv64-unknown-elf. Each returns from ``ooe_main`` to pass or jumps to
``ooe_fail`` with the case number in ``gp``, and the start-up code writes
``case << 1 | 1`` to ``tohost``. The start-up code provides the interrupt
handler and hooks for expected exceptions. Most programs also check their
own results, and the ISA model checks every op they retire.
``dv/tests/ooe_tests.txt`` names each test, its program, whether Spike is
compared, its groups and its plusargs.

=============  ==================================================================  ===========================
group          runs                                                                make target
=============  ==================================================================  ===========================
model          97 programs on the standalone ISA model, compared with Spike        ``dv-model-selftest``
               where listed, outside CI
top            109 programs at the default build, 83 of them compared with Spike   ``test-top``
params         7 programs on the all-low and the all-high build                    ``test-top-params``
params-full    8 more programs, with the 7 above at each of the ten end points     ``test-top-params-full``
               alone, outside CI
perf           the 10 measurement programs                                         ``test-perf``
bound-small    12 dispatch-bound programs at ``INT_IQ_DEPTH`` 16 and ``NUM_TAGS``  ``test-top-bound-small``
               8, outside CI
long           9 long random programs, outside CI                                  ``test-long``
=============  ==================================================================  ===========================

``make test`` runs ``test-top``, ``test-top-params``, ``test-perf`` and every
unit testbench, and ``make ci`` runs it with coverage. The all-low build has
``ROB_DEPTH`` 64, ``INT_IQ_DEPTH`` 16, ``MEM_IQ_DEPTH`` 16, ``NUM_TAGS`` 8 and
``NUM_MSHRS`` 4, and the all-high build 192, 32, 32, 32 and 16. The group
``params`` holds ``mem_loadstore``, ``mem_drain_reuse``,
``branch_checkpoints``, ``flush_under_misses``, ``rob_fill``,
``irq_mem_burst`` and ``kernel_pointer_chase``.

A test listed in ``dv/known_issues.txt`` is reported as XFAIL only when it
fails in one of the two forms that the list describes: a program that misses
its measured limit (a ``tohost`` case with no testbench error) or a
dispatch-bound episode that the program expects and never saw, with no other
error line. Any other error line in a listed test fails the run, and so do a
time-out, a crash, a missing file and a Spike mismatch. An assertion, a VIQ
or dispatch-bound monitor error or a wait past the bound is never taken as
the listed failure.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - programs
     - what they check
   * - ``isa_alu``, ``isa_bitmanip``, ``isa_muldiv``
     - every base, Zba, Zbb and M op on corner operands, W forms, divide by
       zero and signed overflow
   * - ``mem_*``
     - every width and sign, forwarding whole, partial and from committed
       stores, misaligned accesses and their traps, access faults at and
       above 2^40, a load held by a partly overlapping store whose entry is
       reused
   * - ``amo_lrsc``, ``fence_i``
     - every AMO in both widths, LR/SC success and failure, self-modifying
       code
   * - ``exc_causes``, ``user_mode``, ``csr_serial``, ``csr_engine``,
       ``csr_counters``
     - every trap cause, traps back to back, user mode, every CSR form and
       WARL field, ``mspecctl``, ``mooestatus``, counters and their inhibit
   * - ``branch_*``
     - mispredictions with faulting wrong paths, 19 branches on one divide,
       and checkpoint exhaustion with calls and returns
   * - ``flush_under_misses``
     - CSR, ecall, illegal and misaligned flushes at commit with fills,
       dirty writebacks and younger misses outstanding
   * - ``flush_with_kill``
     - a mispredicted JALR behind a CSR write, an ECALL and a FENCE.I, its
       target on a chain one ALU op longer in each step, so its kill moves
       one cycle a step toward the older op's commit-time flush and past it
   * - ``rob_fill``
     - divide chains at the head with independent work behind
   * - ``kernel_*``, ``nospec_kernel_*``
     - strided, pointer-chasing, hash, array, record and indirect kernels,
       with and without hit speculation
   * - ``order_*``
     - stores whose address comes late, and store and load addresses up to
       four cycles apart in both orders
   * - ``irq_*``, ``wfi_*``, ``user_wfi``, ``bus_error``, ``write_error``,
       ``write_error_csr``, ``l2_read_error``
     - interrupts, priority, masking, vectored mode, interrupts in a
       handler, WFI wake, reset in sleep, a committed store to an unmapped
       line, SLVERR on a fill and on a writeback, and SLVERR on evicted lines
       while ``mooestatus`` is written back to back
   * - ``noisy_*``, ``slow_l2_*``, ``fast_l2_*``
     - the programs above with wrong paths, dispatch stalls, a slow or a
       fast L2
   * - ``reset_*``
     - 50 cycles of reset, and resets with fills and writebacks in flight
   * - ``spec_*``, ``model_*``, ``bound_*``
     - data-speculation corners, replay-protocol sequences and the dispatch
       bound, below
   * - ``perf_*``
     - the replay and speedup measurements, below
   * - ``rand_*``
     - random programs, below

Random programs
~~~~~~~~~~~~~~~

``ooe_gen_random.py`` writes self-checking programs for fixed seeds into the
build folder. It runs every instruction it emits on its own interpreter,
written from the RISC-V specification, and ends the program with checks of
every register and stored word.

- ``rand_1`` to ``rand_8`` mix ALU, Zba, Zbb, multiply and divide ops with
  loads and stores of every width on 1 KiB, data-dependent branches, loops and
  calls. ``rand_irq_3`` and ``rand_long_irq_102`` enable interrupts for the
  random source. ``rand_long_101`` to ``104`` have 20,000 blocks.
- ``rand_spec_1`` to ``8`` (24 blocks, 64 KiB) and ``rand_spec_long_201`` and
  ``202`` (600 blocks, 128 KiB) are written with ``--speculation``. Their
  blocks are strided walks whose stride changes by phase, indirect accesses,
  linked lists, hash probes, store-load pairs on one line, store addresses
  that collide with fixed load addresses, misaligned accesses and
  ``mspecctl`` writes. Strides of 4 and 8 KiB put 12 lines into one set. Seeds
  1 to 4 and 201 write ``mspecctl`` and are checked by the ISA model only. The
  generator runs each program at two region bases and stops if a checked
  value differs, so list links hold offsets.

Units
~~~~~

Every unit of the specification runs in the top-level programs, and the
hardest have a testbench or a proof of their own.

.. list-table::
   :header-rows: 1
   :widths: 26 38 36

   * - unit
     - unit testbench or proof (make target)
     - top-level programs (``test-top``)
   * - rename: RAT, free list, 12 checkpoints
     - ``test-front`` at ROB depths 128 and 192, rename proofs in
       ``formal`` and ``formal-long``
     - ``branch_*``, ``noisy_checkpoints``, and every program
   * - dispatch: collapsed graph table over the tags, a load with no free
       tag goes untagged
     - ``test-cgt`` at 8, 16 and 32 tags, the predictor build of
       ``test-front`` (a group with no free tag is not held)
     - ``spec_tag_exhaustion``, ``spec_chase_tag_exhaustion``, ``model_r3``
   * - issue queues: dependence matrix, age select, speculative wakeup,
       no-request bit
     - ``test-issue`` at seven depth and port configurations, issue-queue
       proofs in ``formal``
     - every program, ``bound_*``
   * - verification issue queue and tag pool
     - ``test-viq`` at five sizes, ``viq.rows4_tags4_pdr`` in ``formal``
     - removal and recovery monitors on every slice, ``spec_*``, ``model_*``
   * - load-address predictor
     - ``test-lap``
     - ``kernel_*``, ``perf_speedup_*``, ``model_r8``, ``spec_pred_misaligned``
   * - register file and bypass
     - operand path of ``test-issue``, bypass checker
     - every program
   * - integer cluster
     - ``test-exec`` on three seeds
     - ``isa_*``, ``rob_fill``, ``spec_inflight_kill``
   * - load-store unit and store-set predictor
     - ``test-lsu``, ``test-lsu-order``, ordering-check proofs in
       ``formal``, ``test-store-set``
     - ``mem_*``, ``order_*``, ``amo_lrsc``, ``spec_store_set_pair``
   * - data cache
     - ``test-dcache`` at 4, 8 and 16 MSHRs, ``test-dcache-directed``, MSHR
       proof in ``formal``
     - every program through the L2 model, ``slow_l2_*``, ``fast_l2_chase``,
       ``l2_read_error``, ``write_error``, ``bus_error``
   * - reorder buffer and retire
     - ``test-commit`` at ROB depths 64, 128 and 192
     - ``exc_causes``, ``irq_*``, ``csr_*``, ``user_mode``, ``wfi_*``, and
       the trace of every program
   * - speculation governor and ``mspecctl``
     - ``test-governor``, the predictor build of ``test-front``
     - ``spec_governor_throttle``, ``spec_mspecctl_traffic``,
       ``perf_replay_*``, ``model_r7``

Dispatch bound
~~~~~~~~~~~~~~

The specification's 16-cycle bound is checked by the dispatch-bound monitor in
every run of ``test-top``, ``test-top-params`` and ``test-perf``, by the
reserve-cap checker, and by ``ok_reserve_cap`` and ``ok_progress`` of the
issue-queue proofs (``make formal``, 4 and 6 rows with 2 ports).

The ``bound_*`` programs try to fill one queue with issued, unverified rows
while an op that needs it waits at dispatch. Each step loads a pointer from a
cold line with the L2 latency fixed at 200 cycles, then a load predicted from
its stride whose consumers issue at once and hold its tag until the pointer
returns.

==============================  =========  ==================================================
program                         RESERVE    waits at dispatch, behind
==============================  =========  ==================================================
``bound_iq0_mul``               2          multiplies, 24 multiplies on the word
``bound_iq1_div``               2          a divide, 24 ALU ops in IQ1 with IQ0 full
``bound_mq_store``              2          stores, 16 stores and four predicted loads
``bound_iq0_mul_no_reserve``    0          pairs of a multiply and a branch, 22 multiplies
``bound_iq1_div_no_reserve``    0          a divide to x0 and two ALU ops, 21 ALU ops
``bound_int_alu``               2          ALU ops, both integer queues, rows per queue swept
``bound_int_alu_no_reserve``    0          ALU ops, both integer queues, rows per queue swept
``bound_int_mul_no_reserve``    0          multiplies, both integer queues
``bound_iq0_pairs``             2          pairs of a multiply and an ALU op, IQ0 filled a pair
                                           a cycle
``bound_iq0_pairs_no_reserve``  0          the same
==============================  =========  ==================================================

The ``bound_capped_int`` programs bring both integer queues to the capped
state together. Each step puts ``CAP`` - 2 multiplies on the predicted word
and a wake word into IQ0 and ``CAP`` - 3 ALU ops on the word into IQ1, then
fills the rows left in both queues with ops that need no tag and issue after
the last multiply. Eight ALU ops, four multiplies and four divides follow, so
that an op of each kind reaches slot 0 while the queues are capped. ``CAP``
must equal the cap of the build and ``RESERVE``, and the programs differ only
in it. The ``no_reserve`` ones run with ``+spec_reserve=0``, so all four are
compared with Spike.

====================================  =========  ======================  ===========================
program                               RESERVE    ``INT_IQ_DEPTH``, cap   make target
====================================  =========  ======================  ===========================
``bound_capped_int``                  2          24, 22                  ``test-top``
``bound_capped_int_no_reserve``       0          24, 23                  ``test-top``
``bound_capped_int_iq16``             2          16, 14                  ``test-top-bound-small``
``bound_capped_int_iq16_no_reserve``  0          16, 15                  ``test-top-bound-small``
``bound_capped_int_wait``             2          24, 22                  ``test-top``
``bound_capped_int_wait_no_reserve``  0          24, 23                  ``test-top``
====================================  =========  ======================  ===========================

``bound_capped_int_wait`` makes the capped integer queues wait. Each step
fills both queues before any of their rows issues. IQ0 takes eleven
multiplies and eleven ALU ops on the predicted word and a wake word, and IQ1
twenty such ALU ops and a divide on the word and a link of a chain of loads
from the wake word. A multiply and a branch in IQ0 and a divide and two ALU
ops in IQ1 take the last rows. They read the end of the chain, so they need
no tag. Once the wake word arrives, IQ0 issues a pair a cycle up to its cap
and IQ1 two a cycle, with the divide as a third select when its link
arrives. The five ops on the chain end are then selected in one cycle, one
on every port, and both queues are full of issued rows in the next cycle.
The link that the divide reads and the first op behind the queues (an ALU
op, a multiply or a divide) are swept over the steps.
``bound_capped_int_wait_no_reserve`` runs the same program with
``+spec_reserve=0``. Both are compared with Spike, and both require a capped
wait of IQ0, of IQ1 and of an ALU op.

``make test-top-bound-small`` runs the ``iq16`` programs and every other
``bound_*`` program on a build with ``INT_IQ_DEPTH`` 16 and ``NUM_TAGS`` 8 and
every other parameter at its default. It is left out of ``make test`` because
its own engine build takes 4 to 4.5 CPU-minutes.

A queue cannot stay full of issued rows for long. The cap gate leaves room for
a select on every port, so issued rows with pending tags mostly stop at the
cap less the ports (20 in IQ0, 19 in IQ1 and 16 in the MQ at the reset
``RESERVE`` of 2), and an issued row with an empty vector leaves one cycle
after its select. Only when every port of IQ0 selects such a row in the same
cycle does IQ0 reach the cap itself, which ``bound_iq0_pairs`` and
``bound_capped_int_wait`` are written to do. No program brings IQ1 to its
cap itself, which we attribute to its third port taking only divides. IQ1
reaches the cap less one when a divide with pending tags is selected in one
of the last two cycles that the gate allows. An integer queue is therefore
blocked only while its held rows are at that top and a row with an empty
vector has just been selected on every port, and such a row leaves one
cycle later. With a ``RESERVE`` of 0 taken as 1 a row of each integer queue
stays free of held rows, so the three listed ``no_reserve`` programs, which
expect a queue blocked by held rows alone, fail on their ``+bound_expect``
plusarg. The MQ can be blocked at the reset value, because several roots of
pending tags issue one a cycle once their base arrives.

Power
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - requirement
     - checked by
     - make target
   * - every sequential structure has a register enable
     - share of flop bits that hold with their enable low in WFI and in a
       miss stall, on a word-level netlist running top-level programs
     - ``test-flop-hold``, outside CI
   * - VIQ rows evaluate only while valid with pending tags
     - the VIQ checker asserts that a row's vector loads only on an insert
       or while the row is valid and holds a tag (``a_vector_enable_held``),
       that an invalid row's control bits load only on an insert
       (``a_control_enable_valid``), and that a valid row with no held tag,
       own tag or memorization bit loads them only on its own select, kill
       or remove (``a_control_enable_waiting``). Cover points
       ``viq_clear_past_invalid_row`` and ``viq_broadcast_past_idle_row``
     - ``test-viq``, ``test-top``
   * - register-file reads and bypass muxes gated on valid issue
     - the bypass checker asserts that a register-file read port is enabled
       only with a valid issue on its port and a source that is read
       (``a_read1_issue``, ``a_read2_issue``), that the execute-stage bypass
       passes the operand register while the stage holds no issue
       (``a_ex_bypass1_idle``, ``a_ex_bypass2_idle``), and that the operand
       registers and the execute packet, whose source fields drive the
       execute-stage bypass selects, load only on a valid issue. The
       register-file checker asserts that a disabled read port returns word
       0 (``a_read_idle``). Cover points ``bypass_read_held_with_source`` and
       ``bypass_result_past_idle_port``
     - ``test-issue``, ``test-top``
   * - engine clock-enabled down while retiring a WFI
     - ``wfi sleeping`` and ``wfi clock stopped`` in ``test-commit``, the
       sleep-control checker, ``wfi_wake``, ``wfi_sleep_reset``,
       ``user_wfi``
     - ``test-commit``, ``test-top``

Recovery order
~~~~~~~~~~~~~~

A branch redirect in the cycle of a misspeculate must kill younger rows, tags
and checkpoints before reissue acts on the survivors. The recovery monitor on
every slice requires ``reissue_rows`` to hold only issued, surviving rows, in
every top-level program, and ``ok_reissue_exact`` of
``viq.rows4_tags4_pdr`` proves the same rule with a kill in any cycle.
``spec_kill_restore`` and ``spec_branch_misspeculate`` aim at the meeting,
the testbench counts the cycles with both, and the cover point
``recovery_redirect_with_misspeculate`` shows it. A branch kill in the cycle
of a commit-time flush is not reached (Not covered).

Build parameters
~~~~~~~~~~~~~~~~

``ROB_DEPTH``, ``INT_IQ_DEPTH``, ``MEM_IQ_DEPTH``, ``NUM_TAGS`` and
``NUM_MSHRS`` are each tested at the default build by ``test-top``, at both
ends together by ``test-top-params`` in CI, and at each end alone by
``test-top-params-full`` outside CI. The unit testbenches add their own sizes:
``test-commit`` at ROB depths 64, 128 and 192, ``test-issue`` at seven queue
configurations, ``test-viq`` from 16 to 32 rows and 8 to 32 tags,
``test-cgt`` at 8, 16 and 32 tags and ``test-dcache`` at 4, 8 and 16 MSHRs.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - target (specification)
     - limit
     - how it is measured
   * - removal latency
     - 2 cycles after the later of issue and the last tag's verification
     - removal monitor on every slice in every top-level test, ``test-viq``,
       and ``ok_remove_progress`` in ``make formal``
   * - selective recovery
     - no reissue without the tag, exact on every event
     - recovery monitor on every slice in every top-level test, ``test-viq``,
       and ``ok_reissue_exact`` in ``make formal``
   * - replay energy
     - replayed issues at most 6% of issues, governor on
     - ``perf_replay_pointer_chase`` and ``perf_replay_hash`` in
       ``test-perf``: ``mhpmcounter4`` against ``mhpmcounter3`` around the
       kernel
   * - flop hold
     - at least 90% of flop bits hold with enable low in WFI and in a miss
       stall
     - ``make test-flop-hold`` on a word-level netlist
   * - speedup
     - ops per cycle at least 6% higher with speculation on than off by
       ``mspecctl``
     - ``perf_speedup_*`` in ``test-perf``: the kernel warmed and measured
       with both ``mspecctl`` disable bits set, then with both clear
   * - dispatch bound
     - 16 cycles
     - dispatch-bound monitor in every top-level test

The measurement programs store their figures to seven words after
``fromhost`` before they check the limit, so a failing run still reports
them, and ``ooe_perf_report.py`` tabulates them after ``make test-perf``. The
cycle accounting of each measured call is in the performance note.

Testbench and reference models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front-end model injects wrong-path ops in every ``noisy_*`` test, the L2
model gives random latency and backpressure in every run, and the interrupt
source runs in the ``irq_*``, ``wfi_*`` and ``spec_irq_reissue`` programs. The ISA model checks every
retired op of every top-level run, and Spike is compared on the 83 programs
of group ``top`` that the test list marks. ``make dv-model-selftest`` runs the
ISA model alone on the 97 programs of group ``model`` and compares it with
Spike where listed, outside CI. Its last result, 96 of 96, is from 6c3cf33,
before ``bound_capped_int_wait`` joined the group.

Invariants
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - invariant
     - proof (``make formal``) and simulation check
     - top-level
   * - every issued op is removed once or reissued, never both
     - ``ok_remove_once`` of ``viq.rows4_tags4_pdr``, VIQ checker
       ``a_remove_reissue_exclusive``
     - VIQ checker in every program
   * - no op retires having read an invalidated operand
     - ``ok_no_poison``, integer-cluster and load-store unit checkers on
       killed ops
     - ISA model in every program
   * - no physical register or tag is lost or duplicated
     - ``ok_partition``, ``ok_rat_injective`` and ``ok_map_owned`` of the
       rename proofs, ``ok_owners`` of the VIQ proof
     - checkers in every program
   * - a tag is freed only after every holder is verified or squashed
     - ``ok_free_not_held``, VIQ checker ``a_no_freed_tag_held``
     - checkers in every program
   * - progress within a stated depth
     - ``ok_remove_progress`` and ``ok_resolve_progress`` (one cycle),
       ``ok_progress`` of the issue queue (``DEPTH`` cycles)
     - removal monitor, watchdog

The VIQ proof runs on one slice of 4 rows with a pool of 4 tags, as the
specification asks. Each property is also a concurrent assertion in the
Verilator run of the same wrapper, and the sizes and limits of each proof are
in Formal verification.

Directed corner cases
~~~~~~~~~~~~~~~~~~~~~

The specification names five directed corner cases. The ports do not show
whether a program reaches its corner, so each has a cover point, and the
testbench counters show some of them. A cover point bound into ``ooe_core``
is reached only by top-level programs. A point bound into a unit also counts
the runs of that unit's testbench, and the coverage report sums every run, so
it does not show which program reached it.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - corner case
     - programs
     - reached
   * - an address misprediction on a load that also misses with every MSHR
       busy
     - ``spec_addr_mispredict_mshr_full``
     - ``corner_address_mispredict_miss_mshrs_busy`` (load pipe) is hit,
       summed over ``test-lsu``, ``test-lsu-order`` and the top-level runs
   * - an op invalidated twice by two different loads
     - ``spec_double_invalidate``, ``spec_graph_double_invalidate``,
       ``viq_double_invalidate`` (``test-viq``)
     - ``corner_row_invalidated_by_two_loads`` (VIQ slice) is hit, and the
       testbench counts rows reissued by two different tags in the top-level
       runs. Which programs reach it is not recorded
   * - tag exhaustion under a pointer chase
     - ``spec_chase_tag_exhaustion``, ``spec_tag_exhaustion``,
       ``viq_tag_exhaustion`` (``test-viq``)
     - ``corner_tag_exhaustion_pointer_chase`` (core) is hit by the
       top-level runs
   * - a predicted-aligned load whose real address faults as misaligned
     - ``spec_pred_misaligned``
     - ``corner_predicted_load_misaligned`` (load pipe) is hit, summed over
       the load-store unit testbenches and the top-level runs
   * - an interrupt taken while reissues are pending
     - ``spec_irq_reissue``
     - ``corner_interrupt_with_reissue_pending`` (core) is hit by the
       top-level runs, and the testbench counts such interrupts

Further directed programs aim at the other corners of data speculation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - program
     - corner
   * - ``spec_row_reserve``
     - a strided chase of cold nodes with twenty ALU ops on each, so the
       integer queues fill with issued rows holding tags while a MUL, a DIV
       and a load wait at dispatch
   * - ``spec_kill_restore``
     - a branch on a hit that mispredicts half the time, so the kill meets
       the verification of a tag
   * - ``spec_store_set_pair``
     - a store whose address waits on a divide and a younger load of the
       same address, 400 times
   * - ``spec_governor_throttle``
     - 3,000 loads to random lines of 4 MiB, then 6,000 hits
   * - ``spec_mspecctl_traffic``
     - eight phases of ``mspecctl`` writes among loads
   * - ``spec_branch_misspeculate``, ``spec_inflight_kill``
     - branches next to loads that fail their check, and multiply and
       divide chains killed in flight

Replay-protocol sequences
~~~~~~~~~~~~~~~~~~~~~~~~~

The replay protocol's counterexamples (Replay protocol, sections
Counterexamples and Review cases) each have a program ``model_<id>.S``. Each
also checks its own sums, computed from its index formula with ALU ops alone.
``model_r7`` writes ``mspecctl`` and is not compared with Spike.

=========  ====================================================================
program    sequence
=========  ====================================================================
model_r1   a hit-speculated load misses, and its consumers one and two levels
           deep and a store are invalidated
model_r2   a chase in which every fourth load misses while the next is in flight
model_r3   the use of a load comes 0 to 7 ops behind it, so its tag verifies in
           every rename cycle of the use and of a branch on it
model_r5   untagged branches removed before they resolve, with a sentinel store
           on a wrong path
model_r7   ``RESERVE`` 15, 8 and 1 with loads and stores on a missing load
model_r8   a predicted load whose base comes from a hit, with a stride jump on
           every eighth index
model_a    a predicted load's value stored and read back whole and as its half
model_b    a predicted load whose value is the base of a second predicted load
model_c    eight untagged branches in ten ops, and branches on old loads
=========  ====================================================================

``model_r3`` cannot place a verification in a given rename cycle and relies
on the spread of gaps. Whether the others reach their sequence is not visible
at the ports.

Resets
~~~~~~

The engine has one clock domain and one synchronous reset, ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - case
     - checked by
     - make target
   * - reset alone
     - ``reset_only`` (50 cycles of reset), cover point ``reset_one_cycle``
     - ``test-top``
   * - reset in mid-traffic
     - ``reset_mid_traffic``, ``reset_mid_chase``, and resets in traffic in
       ``test-front``, ``test-commit``, ``test-exec``, ``test-dcache``,
       ``test-store-set`` and ``test-governor``. Cover points
       ``reset_in_traffic`` and the data cache's reset with an MSHR or
       writeback entry busy
     - ``test-top`` and the unit targets
   * - reset in WFI sleep
     - ``wfi_sleep_reset``
     - ``test-top``
   * - no transfer while in reset
     - port checkers (every ready and valid low while ``rst_n`` is low)
     - every top-level run
   * - an access in the first cycle after reset
     - the front end presents ops in the first cycle after every reset of
       every run, and the run fails if it presented none. The engine may
       wait (interface specification), so acceptance is counted by
       ``reset_dispatch_first_cycle`` but not required
     - every top-level run
   * - reset from X
     - every control output of the ASAP7 netlist known in the 16 cycles
       after reset
     - ``gate-reset``, outside CI

Coverage, proofs, mutants and gate level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - requirement
     - run
     - make target
   * - 90% of lines and branches, every exclusion with a reason, every
       cover point of this plan
     - line and branch coverage of every test set of ``make test`` and the
       89 cover points below (Coverage)
     - ``coverage-report`` in ``make ci``
   * - SymbiYosys proofs at small sizes, each property also as SVA in
       Verilator
     - issue queue, MSHRs, rename, VIQ and tag pool, load-queue ordering
       check (Formal verification)
     - ``formal``, ``formal-long``
   * - 30 one-line RTL faults, each caught or proved equivalent
     - the mutant table, below
     - ``mutants``, ``mutant-eqy-m03``, ``mutant-eqy-m10``
   * - the synthesized netlist passes one top-level test and leaves reset
       with every control output known
     - ``gate-program`` and ``gate-reset``
     - ``test-gate``, outside CI
   * - replay protocol model-checked
     - two Murphi models, and one copy per review fix with the fix removed
       (Replay protocol)
     - ``model``, ``model-faults``, outside CI

Features without a top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These features have no top-level test that checks them, or none that runs in
CI:

- The rule that a load which finds no free tag goes untagged without holding
  dispatch is checked only by the predictor build of ``test-front``. The
  top-level programs reach tag exhaustion but do not check that dispatch was
  not held.
- Gating of VIQ row evaluation, register-file reads and the execute-stage
  bypass is asserted on register enables in every top-level run. The
  combinational terms that feed no register are not asserted (section Not
  covered).
- The register enables are measured only by ``test-flop-hold``, outside CI.
- The forwarding rule on tag vectors (a store forwards only while its vector
  is empty) has no assertion and no directed RTL test. Only the pipeline
  model's fault run shows it, and its cover point is hit by some top-level
  run.
- A three-port queue with every port selecting a row with pending tags at
  the cap is driven directly only in ``test-issue``.
- Each parameter end alone is run only by ``test-top-params-full``, and the
  dispatch bound at ``INT_IQ_DEPTH`` 16 only by ``test-top-bound-small``, both
  outside CI.
- Store merging into a pending fill and the tree-PLRU victim order are driven
  directly only in ``test-dcache-directed``.
- The netlist runs one program only, in ``gate-program``, and no divide has
  issued on gates.

Unit testbenches
~~~~~~~~~~~~~~~~

Every unit testbench runs with assertions on and closes with ``N passed, N
failed``, and all but those of the CGT and the LAP compile the unit's bound
checkers. A build that fails, or a run that stops without its closing line,
counts as a failure.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - target
     - what it checks
   * - ``test-front``
     - decode buffer, rename and dispatch against a model at ROB depths 128
       and 192: dependences, random mixes, narrow resources, checkpoint
       exhaustion, heavy recovery, register pressure, reset in traffic. A
       third build drives the real predictors and checks hit speculation,
       address prediction, ``mspecctl``, tag exhaustion, store-set waits
       and a reset in a rename cycle.
   * - ``test-commit``
     - reorder buffer, CSRs and retire at ROB depths 64, 128 and 192: reset
       values, WARL masks, every trap, interrupts, WFI sleep, four retires
       a cycle, branch kills, ``ORDER`` flushes, a random stream through
       the wrap, reset in operation
   * - ``test-issue``
     - issue queue against a model at seven depth and port configurations,
       cap blocks with every port selecting. The operand path (scoreboard,
       register file, bypass, misspeculate drop in register read) on two
       seeds
   * - ``test-exec``
     - integer cluster against a model on three seeds: kills in every stage
       of every unit, a divide killed mid-division, branch reports, reset
       in traffic
   * - ``test-lsu``, ``test-lsu-order``
     - load-store unit with a data-cache stand-in: widths, traps,
       forwarding, ordering cases at every address-stage distance,
       store-set waits, merging, full queues, atomics, kills and flushes in
       flight, predicted accesses (hit, miss, mismatch, cancel in flight
       and by select), misspeculate kills in DC1 and DC2, and the repeat
       flag of a load's second training after a kill in DC2
   * - ``test-dcache``
     - data cache with its own L2 model at 4, 8 and 16 MSHRs, two seeds
       each, against a byte-level reference memory: secondary misses,
       evictions, cleans, read and write errors, resets in traffic.
       ``test-dcache-directed`` adds store merging into a pending fill,
       tree-PLRU victim order and loads to a clean victim while its way is
       refilled.
   * - ``test-viq``
     - one VIQ slice and the tag pool against ``ooe_viq_model`` at five
       sizes (16 to 32 rows, 8 to 32 tags), three seeds, ten directed tests
       and two random tests each, with both monitors bound
   * - ``test-cgt``
     - collapsed graph table against its model at 8, 16 and 32 tags: kill
       and restore in a clear cycle, capture in a clear cycle, chains in
       one group, flushes
   * - ``test-lap``
     - load-address predictor against its model on two seeds: stride,
       context and chooser learning, in-flight records, training of the
       bank looked up in every cycle, kills of nested checkpoints, saturated
       traffic with one load repeated in a group, and repeated trainings of
       one instance after a wrong base (a directed test and a random test
       whose instances are left out of the accuracy figures)
   * - ``test-store-set``, ``test-governor``
     - store-set predictor and governor against their models, with resets
       in traffic and cover points counted by the models (a point not
       reached fails the run)

In the VIQ testbench a cycle of the model is the broadcast, then the grants
(the *k*-th requesting slot gets the *k*-th lowest free tag, none in a kill or
flush cycle), then the slice outputs, and every output of both units is
compared in every cycle with ``rst_n`` high. The stand-in for the other slices
requests its own tags, so the OR of several real slices' requests is tested
only at the top level. Three copies of the model, each with one wrong rule,
failed against the RTL.

The LAP testbench measures accuracy and coverage at the predictor's ports.
Its front end takes a checkpoint on about a third of the accepted groups and
kills a random live checkpoint, nested or not. A kill returns every load to
its next instance at the checkpoint and drops the younger instances, also
those that have trained already, as wrong-path loads do in the engine. Two
copies of the RTL, one that ignores the kill and one that ignores the stale
bits, failed the nested-kill test. A copy of the RTL that lowers pending on a
repeated training failed both repeated-training tests.

Faults found and the tests that now cover them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - fault
     - covered by
   * - A load held by a partly overlapping store hung, because the store
       left a full store queue in the load's DC2 cycle and its entry went to
       a younger store.
     - ``mem_drain_reuse``
   * - A verifying issue that skipped the array read did not search the
       store queue, and retired stale data behind an older overlapping
       store.
     - ``spec_governor_throttle``
   * - Branches removed before they resolved let wrong paths retire.
     - ``user_mode``, the ``irq_*`` programs, ``model_r5``
   * - ``branch_checkpoints`` and ``flush_under_misses`` did not finish at
       ``ROB_DEPTH`` 64 and 192 and at ``NUM_MSHRS`` 4.
     - group ``params`` at the end points
   * - The store-set predictor raised ``train_accept`` in a reset cycle,
       which the speculation units note now forbids.
     - reset cases of ``test-store-set``
   * - A fill error from a predicted access to another line stayed in the
       load-queue entry and was reported as the load's access fault.
     - ``perf_speedup_pool_list``

Mutants
~~~~~~~

``dv/mutants/mutants.tsv`` holds the one-line RTL faults, each with its old
and new text and the make target that must catch it. ``ooe_draw_mutants.py``
draws lines with ``shuf`` from a fixed random source, half in control logic,
and gives each line the first operator of a fixed list that applies. A draw
is committed before any of its rows is run and only adds rows. A row leaves
only if it does not build or its line is gone, and its target changes only
when another target is found to catch it.

``make mutants`` applies each mutant of the units in
``dv/mutants/ci_units.txt`` to its own copy of the tree and runs its test
there. The test column holds a make target and the variables that narrow it
to one configuration (for example ``test-commit COMMIT_DEPTHS=64``), so a row
is reproduced by that make command in a mutated copy. Every run adds
``MUTANT_MAKE_ARGS`` (one simulation job, simulators at ``-O0``). Each
distinct test first runs once on an unmutated copy, and its mutants start
only after it has passed there.

A mutant is killed at the first ``FAIL`` line that is not a known failure, or
by a failed count in the closing line. A build error (also one that a target
counts as a failed test), a wall-clock time-out or a run without a closing
line is no kill. A survivor fails the target unless
``dv/mutants/known_survivors.tsv`` gives its reason. Mutants proved
equivalent are listed in ``dv/mutants/equivalent.tsv`` with the make target
of the proof, and are not run. ``dv/mutants/waivers.tsv`` is empty.

Tests were added or moved for these mutants, and each passes on the
unmutated RTL:

======  ==========================  ===================================================
mutant  target                      killed by
======  ==========================  ===================================================
M06     ``test-commit``             ``wfi sleeping`` and ``wfi clock stopped``
M08     ``test-dcache-directed``    ``store_merge_into_pending_fill``
M09     ``test-dcache-directed``    ``victim_order_under_fills``
M12     ``test-exec``               held-branch flush: two branches execute before their
                                    rows are verified, and a flush comes with or after
                                    the verify, after which nothing may be broadcast
M25     ``test-lsu``                ``sc_after_reset_fails``
M29     ``test-issue``              trace reads of register 0 in the operand path
M31     ``test-cgt``                ``flush_empties_checkpoints``
======  ==========================  ===================================================

M03 (reorder buffer) is proved equivalent by ``make mutant-eqy-m03``
(outside CI, about 54 CPU seconds), ``yosys-abc`` ``dsec`` on AIGER files of
the reorder buffer at ``ROB_DEPTH`` 64 with the payload RAMs cut out. M10
(data cache) is proved equivalent by ``make mutant-eqy-m10`` (outside CI,
83 s). The dirty bits are read only together with their line's valid bit,
and every write of a valid bit writes the dirty bit too, so their reset value
is never seen. The target proves this in two parts, each at the default
geometry and at 4 sets: SymbiYosys k-induction (bitwuzla) on a miter of the
tag block and its mutant, with the invariant that the two dirty vectors
differ only on invalid lines, and a Yosys ``equiv_induct`` check that the
job sequencer gives the same result when each dirty bit is masked with its
line's valid bit. No mutant is waived.

The store-set predictor, the governor and the tag pool have no row in the
table.

Test plan cover points
----------------------

Each case of the test plan that a signal can show has one SVA cover point in a
checker bound into the RTL. The checkers live in ``dv/coverage`` and are listed
in ``dv/coverage/cover.f``. Bound into ``ooe_core``, ``ooe_cover_core`` reads
the core's wires and, by hierarchical reference in its bind statement, the
free-list count, the checkpoint valid bits, the MSHR and writeback-buffer busy
bits, the retire trap and the ``mooestatus`` write. The other checkers bind
into the unit named in their file name, so the unit testbenches add to their
counts. A point counts every cycle in which its expression holds, summed over
instances and runs. ``make coverage-report`` prints the counts.

========================================================  =================================================================
cover point                                               what it shows
========================================================  =================================================================
``corner_address_mispredict_miss_mshrs_busy``             a predicted load whose address check fails misses in the cache at
                                                          its verifying issue while no MSHR is free
``corner_address_mispredict_mshrs_busy``                  a failed address check while no MSHR is free, whether or not the
                                                          load itself misses
``corner_row_invalidated_by_two_loads``                   a row reissued by a tag other than the one that first reissued it
``corner_tag_exhaustion_pointer_chase``                   a tag request denied with every tag owned while a memory-queue row
                                                          waits on a tag
``corner_predicted_load_misaligned``                      the verifying issue of a predicted load computes a misaligned
                                                          address
``corner_predicted_load_access_fault``                    the same with an address at or above 2^40
``corner_interrupt_with_reissue_pending``                 an interrupt taken while a reissued row has not been selected again
``review_r1_failing_load_destination_unavailable``        a misspeculate from the memory slice with a register marked
                                                          unavailable in the same cycle
``review_r2_alu_result_killed``                           an ALU result register holds the tag that misspeculates
``review_r2_queued_result_killed``                        a divide-queue entry holds the tag that misspeculates
``review_r4_store_search_finds_load_in_dc2``              a store's ordering search marks the load that is in DC2
``order_store_meets_predicted_access``                    a store's address meets a delivered predicted access
``review_r3_clear_with_checkpoint_take``                  a tag clears while rename takes a checkpoint
``review_r3_clear_with_restore``                          a tag clears in a branch-kill cycle
``review_r5_mispredict_held_until_verified``              a resolved mispredicted branch waits for its verified bit
``review_s6_verified_before_resolved``                    a branch verified before it resolves
``review_r6_flush_with_fill_and_writeback``               a commit-time flush with an MSHR and a writeback entry busy
``review_r7_cap_holds_pending_row``                       the row-reserve cap holds an unissued row with pending tags
``review_r7_cap_with_every_port_selecting``               the same while every port of the queue selects
``review_r8_predicted_access_cancelled``                  a predicted access cancelled by its row's select
``review_r10_lookup_and_training_same_bank``              a predictor lookup and a training in one bank and cycle
``review_r11_verify_skips_array``                         a verifying issue that skips the array read
``review_r11_skip_finds_older_store``                     a skipping issue that finds an older overlapping store
``review_s1_forward_blocked_by_tagged_store``             a load blocked by a store whose vector is not empty
``review_s2_predicted_real_data_waits``                   a predicted load whose real data passes its check with tags pending
``review_s3_fence_i_redirect``                            a redirect with reason ``FENCE_I``
``review_s4_fill_error_on_store``                         a fill error on a line with committed store bytes
``review_s5_reset_in_sleep``                              reset while the engine sleeps in WFI
``error_read_response``, ``error_write_response``         a non-OKAY read beat or write response on the AXI port
``error_write_error_bit``                                 ``WRITE_ERROR`` set in ``mooestatus``
``error_mooestatus_set_and_write``                        a hardware set of ``mooestatus`` in the cycle of a CSR write
``error_trap_*``                                          one point per exception cause of the execution rules (0 to 8, 11)
``interrupt_*``                                           MEI, MSI, MTI and local interrupt 16 taken
``reset_in_traffic``                                      reset asserted with an MSHR or writeback entry busy
``reset_one_cycle``                                       a reset of exactly one cycle
``reset_dispatch_first_cycle``                            ops accepted in the first cycle after reset
``mspecctl_*``                                            ops retiring under each of the four settings of ``NO_ADDR_PRED``
                                                          and ``NO_HIT_SPEC``, and with ``RESERVE`` at 0 and at 15
``full_*``                                                the reorder buffer, IQ0, IQ1, the memory queue, the load queue,
                                                          the store queue, the free list, the checkpoints, the tags and the
                                                          MSHRs full, and a tag request denied
``recovery_redirect_with_misspeculate``                   a branch kill in the cycle of a misspeculate
``recovery_redirect_with_flush``                          a branch kill in the cycle of a commit-time flush
``recovery_order_flush``, ``recovery_order_redirect``     an ordering flush, and its redirect with reason ``ORDER``
``speculation_*``                                         a predicted load allocated, a load told to wait by the store sets,
                                                          throttle levels 1 and 2, and the engine entering WFI sleep
``viq_*``                                                 a memorization bit set, a memorized row invalidated, a select
                                                          inhibit, a clearing tag still held by an invalid row's old
                                                          vector, a tag clear or check report while a valid row with
                                                          nothing pending has no queue event
``bypass_*``                                              a port without a valid issue whose packet names a source, and a
                                                          result bus carrying source 1 of an execute packet with no issue
``load_forwarded_from_store``                             a load that takes its data from the store queue
``dcache_*``                                              in the data cache: a fill error on committed store bytes, read
                                                          and write errors, every MSHR busy, the writeback buffer full,
                                                          and reset with an MSHR or writeback entry busy
========================================================  =================================================================

R9, R12 and T1 to T7 of the design review have no cover point. R9 and R12 are
sizes, and the others are checked by the tests that the design review names
rather than by one signal. The points that no test reaches are listed with
their reasons in ``dv/coverage/cover_known.txt``.

Results
-------

Unless the tree column says otherwise, every figure comes from one
clean-clone ``.ci/run`` (``make ci``) on commit 6844048, whose RTL and tests
are those of this tree. Later commits changed the documents, the
gate-level flow (``mk/gate.mk`` and ``dv/scripts/ooe_gate_split.py``, which
``make ci`` does not use) and the synthesis scripts of the engine timing.

.. list-table::
   :header-rows: 1
   :widths: 20 48 17 15

   * - result
     - figure
     - make target
     - tree
   * - whole CI run
     - 23,853 checks and runs pass, none fail. 51 min 30 s on four cores
       (test step 3,083 s), 100 min 51 s on two cores (test step 6,044 s) with every other core busy, each in a clean clone with an
       empty HOME
     - ``ci``
     - 6844048
   * - top-level programs, default build
     - 106 of 109 pass. ``bound_iq1_div_no_reserve``,
       ``bound_int_alu_no_reserve`` and ``bound_int_mul_no_reserve`` fail
       on their ``+bound_expect`` plusarg and are listed (XFAIL)
     - ``test-top``
     - 6844048
   * - parameter end points together
     - 14 of 14 (the seven programs of group ``params`` on the all-low and
       the all-high build)
     - ``test-top-params``
     - 6844048
   * - removal latency (limit 2 cycles)
     - worst 1 cycle in every slice of 133 runs (109 of group ``top``, 14
       end-point runs, 10 measurement runs)
     - ``test-top``, ``test-top-params``, ``test-perf``
     - 6844048
   * - selective recovery
     - 16,059 misspeculate events, 0 monitor errors, in the same runs
     - same
     - 6844048
   * - corner counters
     - 13 rows reissued by two different tags, 1 interrupt taken with a
       reissued row waiting, in the same runs
     - same
     - 6844048
   * - dispatch bound (limit 16 cycles)
     - no wait past the bound in any of the 133 runs.
       ``bound_capped_int_wait`` and ``bound_capped_int_wait_no_reserve``
       each waited in 12 of 54 capped IQ0 episodes, 2 of 6 IQ1 episodes and
       2 of 135 ALU episodes, worst wait 1 cycle in each, with at most 22
       held rows in IQ0 and 21 in IQ1. ``bound_capped_int`` and
       ``bound_capped_int_no_reserve`` reached 31 and 37 capped IQ0, 5 and
       6 IQ1 and 60 and 72 ALU episodes, none of which waited.
       ``bound_mq_store`` blocked the memory queue in 60 episodes, worst
       wait 2 cycles
     - ``test-top``
     - 6844048
   * - replayed share of issues (limit 6%)
     - ``perf_replay_pointer_chase`` 0.31%, ``perf_replay_hash`` 0.04%
     - ``test-perf``
     - 6844048
   * - ops per cycle, speculation on against off (limit +6%)
     - met on ``packed_records`` (+20.19%) and ``pool_list`` (+14.20%).
       Missed on ``array_sum`` (+4.35%), ``two_array`` (+0.01%),
       ``stride`` (-0.00%), ``indirect`` (-0.04%), ``aos`` (-0.21%) and
       ``row_table`` (-2.91%), which are listed
     - ``test-perf``
     - 6844048
   * - unit testbenches
     - commit 23,317 checks, data cache 6 random and 11 directed runs,
       exec 27, front 26, LSU 43, LSU ordering 32, LAP 18, CGT 20,
       governor 72, issue 9, store sets 60, VIQ 15 runs, every one passing
     - ``test-commit``, ``test-dcache`` and the other unit targets
     - 6844048
   * - line and branch coverage (goal 90%)
     - 983 of 984 line points and 1,608 of 1,610 branch points
     - ``coverage-report``
     - 6844048
   * - cover points
     - 88 of 89 hit. ``recovery_redirect_with_flush`` is listed as
       unreachable as written
     - ``coverage-report``
     - 6844048
   * - mutants
     - 33 rows, 31 killed. M03 and M10 are proved equivalent and not run
     - ``mutants``
     - 6844048
   * - formal
     - 22 of 22 (14 proofs and 8 Verilator runs)
     - ``formal``
     - 6844048
   * - M03 equivalence
     - proved by ``dsec``
     - ``mutant-eqy-m03``
     - run alone on 8a02570
   * - M10 equivalence
     - proved, 4 of 4 runs (tag block by k-induction and job sequencer by
       ``equiv_induct``, each at 64 and 4 sets), 83 s
     - 4d9de79, whose tag block and sequencer are those of this tree
   * - replay protocol models
     - 6,866 and 6,964 states, no error, and each of the 13 fault copies
       ends in an error trace
     - ``model``, ``model-faults``
     - models as in 4d9de79
   * - flop hold (limit 90%)
     - WFI 100.0% over 564 cycles, miss stall 98.7% over 442,195 cycles, of
       575,681 flop and memory bits. The three runs pass every testbench
       check on the netlist
     - ``test-flop-hold``
     - run alone, before the LAP, predict-stage, load-queue and timing changes
   * - ISA model against Spike
     - 97 of 97 programs pass, 77 of them compared with Spike line by line
     - ``dv-model-selftest``
     - run alone on 8a02570
   * - long random programs
     - 9 of 9 pass (1,129 CPU seconds in all). The seven runs compared with
       Spike matched 1,576,952 retired ops, and the worst removal latency was
       1 cycle
     - ``test-long``
     - run alone on 8a02570
   * - dispatch bound at ``INT_IQ_DEPTH`` 16 and ``NUM_TAGS`` 8
     - 9 of 12 pass, and the three ``no_reserve`` programs that are listed
       fail only on their ``+bound_expect`` plusarg (XFAIL). The
       ``bound_capped_int`` programs reached 28 and 42 capped IQ0 episodes,
       5 and 5 of IQ1 and 59 and 60 ALU ops facing both capped queues, none
       of which waited. ``bound_mq_store`` blocked the memory queue in 60
       episodes with a worst wait of 2 cycles. No run waited past the bound
     - ``test-top-bound-small``
     - run alone on 8a02570
   * - each parameter end point alone
     - 150 of 150 pass (the fifteen programs of groups ``params`` and
       ``params-full`` at each of the ten end points), 140 of them compared
       with Spike. 3,381 s wall-clock in all
     - ``test-top-params-full``
     - run alone on 6c3cf33


The test step of ``make ci`` took 3,083 s of the four-core run, past the
specification's ten-minute aim for lint, elab and test, and the whole run
is past the half-hour aim on four and on two cores. The two-core run is
close to the 120 minutes that a two-core CI machine allows.

What was not run
----------------

- ``make test-flop-hold`` has not been run to its end on this tree. Its
  figures above are from aa26ea2, before the LAP, predict-stage, load-queue,
  timing and register-enable changes. Its netlist step alone ran on the
  register-enable changes (Physical build, Flop hold).
- ``gate-program`` passed on the netlist linked on 226c23e, whose RTL
  predates the register-enable and LAP-training changes (``irq_mem_burst``
  in 2,237 s, ISA model, no Spike comparison as in the test list).
  ``gate-reset`` passed only on the earlier netlist of c265bab, linked
  before every black box took its instance's parameters, and ``make
  test-gate`` has not run as a whole on one netlist. No divide has issued
  on gates.
- ``make test-top-params-full`` has not been run on this tree. It was
  started on 8a02570 and stopped while it built its ten engines, so its
  figure is from 6c3cf33. It must pass before a release.
- ``make model`` and ``make model-faults`` were not run again. The models
  have not changed since their figures were taken.
- ``make mutant-eqy-m10`` was not run again. The tag block and the job
  sequencer that it proves (``ooe_dcache_tags`` and ``ooe_dcache_ctrl``)
  have not changed since 4d9de79.

Not covered
-----------

- The power assertions check register enables and the execute-stage
  bypass. Two pieces of combinational logic still follow their inputs while
  nothing loads from them, and no assertion covers them. The register-read
  bypass compares of a port with no valid issue match the result buses
  against the packet it holds from its last issue, and an invalid VIQ row
  keeps the vector it had when it was killed, so its invalidate and clear
  terms follow the tag broadcasts.
- No program brings IQ1 to its cap itself, so no op has waited on IQ1 with
  its held rows at the cap. At the default build the capped integer queues
  have been blocked only by ``bound_capped_int_wait`` and
  ``bound_capped_int_wait_no_reserve``, with IQ0 at its cap and IQ1 one row
  below it, and only for one cycle at a time. No program fills an integer queue
  with held rows alone, because a ``RESERVE`` of 0 is taken as 1 and keeps a
  row free of them.
- The dispatch-bound monitor reads dispatch's slot valid, which is low for a
  held memory op in a cycle whose predictor lookups did not match, so it can
  close a wait one cycle early and under-count a wait by up to about two
  cycles.
- No program makes a branch kill fall in the cycle of a commit-time flush
  (``recovery_redirect_with_flush``). ``flush_with_kill`` moves the kill
  across the flush one cycle a step, and the kill never came in the flush
  cycle or the cycle before it (Coverage, section Results).
- ``write_error_csr`` makes a write error fall in the cycle of a
  ``mooestatus`` write, but the ISA model takes ``mooestatus`` reads from
  the trace, so the rule that the hardware set wins is not checked.
- ``irq_random_stride`` runs ``kernel_stride``, which masks interrupts, so it
  takes none.
- ``m_branch_mispredict`` is not checked, and a wrong-path branch report is
  checked against nothing.
- Whether more than 12 branches were in flight in ``branch_checkpoints`` is
  not seen at the ports.
- A WFI between LR and SC is not tested, because an interrupt would be needed
  between the two.
- In the unit testbenches of the CGT and the LAP the bound checkers are not
  compiled, rename never accepts two instances of one load in a cycle, and a
  lookup made in a flush cycle is never accepted in the next.
- Branch kills in the middle of predicted traffic are reached only by the
  top-level programs, not by the front-end predictor testbench.
