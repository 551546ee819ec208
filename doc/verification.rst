Verification
============

The engine is verified at its top level in a module-based SystemVerilog
testbench that runs in Verilator. Bus-functional models stand in for the front
end, the L2 and the interrupt controller, and an in-order ISA model checks
every slot of the retire trace. Spike runs each program on its own, and its
commit log must match the engine's trace for every program that takes no
interrupt. The testbench and the model are written from the interface
specification and the RISC-V specifications, without reference to the RTL.

Testbench
---------

``ooe_tb_top`` instantiates ``ooe_core`` with its five parameters, which a
build overrides with ``-G``. It drives a 100 MHz clock and an active-low reset,
and binds the port checkers into the core. Every run starts from a random
initial state (``--x-initial unique`` with ``+verilator+rand+reset+2`` and a
seed derived from the test name).

=========================  ==========================================================
file                       contents
=========================  ==========================================================
``ooe_tb_top.sv``          clock, reset, trace monitor, watchdog, run control
``ooe_tb_frontend.sv``     fetch, decode, branch prediction, dispatch, redirect
``ooe_tb_axi_l2.sv``       AXI4 slave with the memory image and protocol checks
``ooe_tb_irq.sv``          interrupt lines, ``mtime`` and the mailbox
``ooe_tb_isa_model.sv``    in-order RV64IMA reference model
``ooe_tb_checkers.sv``     concurrent assertions on the core's ports
``ooe_tb_pkg.sv``          shared types, memory map and the shared memory image
``ooe_tb_model_top.sv``    the model alone, writing a Spike-format commit log
=========================  ==========================================================

A test ends when a store to ``tohost`` retires. It passes when the stored value
is 1 and no check has failed. It fails on a wrong value, on any model mismatch
or assertion, when no trace slot appears for 20,000 cycles (the watchdog), or
after 3,000,000 cycles.

Front end
~~~~~~~~~

The front end fetches from the same memory array that the L2 model serves, so
a line written back by the data cache is what the next fetch sees. After the
``FENCE_I`` redirect it therefore fetches the new code. It decodes every
instruction of the subset into the decoded-op format, keeps a queue of 16 ops,
and presents up to four of them each cycle as a prefix. On a redirect it drops
the queue and fetches from the new pc.

Its predictor has a 256-entry table of 2-bit counters for conditional branches
and a 64-entry target buffer for JALR, trained from the branch port. JAL is
predicted from its offset. In noisy mode a chosen share of control ops is
given a wrong next pc, so the engine sees many wrong paths. The test programs
place illegal, faulting and privileged ops on paths that only a misprediction
reaches. A fetch outside the memory sends one op with ``fetch_fault`` set and
stops fetching until the next redirect. A stall mode presents fewer ops, or
none, on a chosen share of cycles.

L2 model
~~~~~~~~

The L2 model holds a 16 MiB image at 0x8000_0000. Every ready is random with a
set probability, and each burst gets a random latency. The model returns read
bursts in any order across IDs and picks a burst at random for every beat, so
beats of different IDs interleave. Write data is accepted before, with or after
its address. An access outside the image gets DECERR, a scripted line gets
SLVERR on reads and writes (``+l2_error_line``), a second scripted line gets
SLVERR on writebacks only (``+l2_write_error_line``), and a rate of random
errors can be set. A writeback that gets an error response leaves the image
unchanged, so a program must not read that line back.

It checks the master side of the protocol: burst length, size and type, the
WRAP start alignment and the line alignment of writes, full write strobes,
``wlast`` on the fourth beat, read IDs below ``NUM_MSHRS`` and unique among
outstanding reads, write IDs below 4, no second read of an outstanding line, no
read of a line between its write address and its write response, and no write
of a line with a read outstanding.

Interrupt source and mailbox
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine has no uncached access, so programs reach the interrupt source
through stores that the testbench sees in the trace. The source acts on an
8-byte store when it retires.

===============  ==========  ===================================================
address          symbol      effect of an 8-byte store of value V
===============  ==========  ===================================================
0x8000_1080      mailbox     after V[31:16] cycles, MSIP = V[0], MTIP = V[1],
                             MEIP = V[2]; also clears random interrupts
0x8000_1088      mtimecmp    the timer line is high while ``mtime`` >= V
===============  ==========  ===================================================

``mtime`` counts every fourth clock (``+mtime_div``). ``mtimecmp`` resets to
all ones. With ``+irq_random=N`` the source also raises one of the three lines
with probability 1/N each cycle, and the line stays high until the next
mailbox store. The start-up code's interrupt handler counts the interrupt,
stores 0 to the mailbox and all ones to ``mtimecmp``, clears ``mooestatus`` and
waits for ``mip`` to drop before it returns, so any program can run with random
interrupts.

In the standalone model the mailbox acts after V[31:16] retired ops and
``mtime`` counts retired ops.

Reference model
~~~~~~~~~~~~~~~

The model keeps its own copy of the memory image and executes in program
order. For each trace slot it executes one op, or takes the interrupt that the
slot reports, and compares pc, instruction word, privilege, destination and
value, memory address, size, store data and trap cause and value. A trap slot
must not report a register or memory write.

The model clears the LR reservation on every trap, MRET, FENCE.I, WFI and
CSR write, since each of them flushes the engine at commit. Spike keeps the
reservation across a CSR write and FENCE.I, so the programs compared with
Spike never place one between LR and SC.

Some values depend on timing and are taken from the trace: reads of
``cycle``, ``mcycle``, ``time``, ``mip``, ``mooestatus`` and the event counters
``mhpmcounter3`` to ``mhpmcounter11``. An event counter whose ``mcountinhibit``
bit is set holds still, so once the model knows its value (from a CSRRW, or from
a read into a register other than x0) it predicts every read exactly until
the bit is cleared. An interrupt in
the trace is accepted only when its line is high in the interrupt source, it
is enabled in ``mie``, the privilege and ``mstatus.MIE`` allow it, and no
higher-priority line has been pending for more than 8 cycles. Interrupt 16 is
accepted once the L2 model has returned an error response. A load access fault
on a line inside the image is accepted only when the L2 model returned an error
for that line.

Where the interface specification and the base ISA leave a choice, the model
makes these:

- A store outside the image but below 2^40 retires normally and its fill fails
  later, which sets ``FILL_ERROR``.
- An AMO, LR or SC outside the image faults at once, with the load cause for
  LR and the store cause for SC and the AMOs.
- A failed SC may report no memory access or a read, never a write.
- ``mspecctl`` keeps bits 0, 1 and 7:4, ``mcause`` keeps bits 63 and 4:0,
  and writes of ``misa`` and ``mip`` are ignored without a trap.
- MRET to user mode clears ``MPRV``, as the privileged specification requires.

Port checkers
~~~~~~~~~~~~~

``ooe_tb_checkers`` is bound into ``ooe_core`` and carries concurrent
assertions: dispatch valid and ready are prefixes, trace valid is a prefix and
a trap is its last valid slot, and AXI valids on both sides hold with stable
payload until ready. While ``rst_n`` is low every ready and valid output of
the engine must be low, from the first cycle of reset on, and ``sleep`` must
be low from the second cycle on. The independence of dispatch ready from
dispatch valid cannot be seen from the ports and is not checked.

The trace monitor in ``ooe_tb_top`` also checks the branch port. Every
``m_branch`` report is kept in a queue for its pc. When a jump or branch
retires without a trap, the model computes its kind, direction and target from
the state before it executes, and one queued report for that pc must carry
exactly these values. The target of a conditional branch is pc + imm whether or
not it is taken. Reports that no retired op claims came from wrong paths and
are dropped after 200,000 cycles. ``m_branch_mispredict`` is not checked.

VIQ monitors
~~~~~~~~~~~~

The removal-latency and selective-recovery monitors of the VIQ unit testbench
(``dv/unit/viq/ooe_viq_monitors.sv``) are bound into every ``ooe_viq`` slice of
the engine in every top-level test. They see only the slice's ports. The
removal monitor fails a test when a row is removed more than two cycles after
the later of its select and the clear of its last tag, or is removed while not
ready. The recovery monitor fails a test when the rows reissued by a
misspeculate differ from the issued, surviving rows whose vector holds the
tag. At the end of every test the testbench prints the worst removal latency,
the number of misspeculate events, the issues and replayed issues counted from
the queues' select rows and the slices' reissue rows, and these counters for
the directed cases:

- rows reissued twice, and rows reissued by two different tags;
- cycles with a branch kill and a misspeculate together;
- tag requests that found no free tag;
- interrupts taken while a reissued row waits to be selected again.

The plusarg ``+no_hit_spec`` sets ``mspecctl`` bit NO_HIT_SPEC after every
reset, so a program runs with hit speculation off without a CSR write.

The measurement programs ``perf_*`` call one kernel program as a function and
read the event counters, ``mcycle`` and ``minstret`` around it.

- ``perf_replay_*`` runs the kernel once with ``mspecctl`` at reset and
  fails when ``mhpmcounter4`` rose by more than 6% of the rise of
  ``mhpmcounter3``.
- ``perf_speedup_*`` writes ``mspecctl`` with both disable bits set, runs the
  kernel once to warm the cache and once measured, then clears the bits and
  does the same. It fails when the ops per cycle of the second measured run
  are less than 1.06 times those of the first.

Each program stores its figures to seven words after ``fromhost``
(``ooe_perf``), the testbench prints every store there as ``tb: perf word``,
and ``ooe_perf_report.py`` tabulates them after ``make test-perf``. The
program writes its figures before it checks the limit, so a failing run still
reports them.

After every reset the testbench records whether ops were on the dispatch port
in the first cycle with ``rst_n`` high, and whether the engine took any. The
front end never stalls in that cycle, and a test fails if it presented
nothing.

Dispatch-bound monitor
~~~~~~~~~~~~~~~~~~~~~~

The oldest op waiting at dispatch must enter a queue within 16 cycles, even
when every other row holds an issued, unverified op. We check this from ports
in every top-level test. ``ooe_tb_queue_rows`` (``dv/tb/ooe_tb_dispatch_monitor.sv``)
is bound into each ``ooe_issue_queue`` and keeps a shadow of its rows:

- A row is valid from the cycle after an insert (``insert_accept`` of a slot
  and its ``insert_row_select`` row) until the cycle after ``remove_rows`` or
  ``row_kill`` names it. An insert wins over a kill of the same row in one
  cycle.
- A valid row is issued from the cycle after ``select_rows`` names it until
  the cycle after ``reissue_rows`` or its removal. An insert clears it.

A queue is *blocked* in a cycle when, at the start of that cycle, every row
is valid and every valid row is issued.

``ooe_tb_dispatch_bound_monitor`` reads the ports of ``ooe_dispatch``. An op
waits at dispatch while ``slot_valid`` bit 0 is high and ``take`` bit 0 is
low, and the queue it needs follows from its op class:

==========================================  ================================
op class of slot 0                          queue needed
==========================================  ================================
ALU                                         IQ0 or IQ1
BRANCH, JAL, JALR, CSR, MUL                 IQ0
DIV                                         IQ1
LOAD, STORE, AMO (LR, SC and AMOs)          MQ
FENCE, FENCE.I, SYSTEM, illegal, or an op   none, never counted
with a fetch fault
==========================================  ================================

An episode is a run of consecutive cycles in which slot 0 waits and its queue
is blocked. An ALU op counts only while IQ0 and IQ1 are both blocked, because
it can be steered to either. The episode ends in the first cycle in which
slot 0 is taken or empty or its queue is no longer blocked, and in any cycle
with ``kill_valid`` or ``flush_valid`` at dispatch, which is not counted. Reset
ends it too. Cycles with ``sleep`` high are neither counted nor end an
episode, because the queues' clock is stopped. An episode that reaches 17
cycles is reported in that cycle and fails the test.

At the end of every test the testbench prints, for each of IQ0, IQ1, MQ and
the ALU case, the number of episodes and the longest with the cycle in which
it ended. For each queue it also prints the most valid and the most issued
rows seen, the blocked cycles, and the cycles in which ``free_count`` differs
from the number of free rows in the shadow. That last figure checks the
shadow itself and does not fail a test.

The governor drives ``reserve_cap`` of every queue from ``mspecctl.RESERVE``.
Rows keep a tag for long only behind a predicted load whose check waits, and
only the dispatch-bound programs below have blocked a queue. To check the episode logic itself we
built the testbench once with the blocked condition weakened to a full queue.
``spec_row_reserve`` then gave IQ0 episodes of up to 27 cycles, behind rows
that had not issued, and failed as it should. The shadow's row count matched
``free_count`` in every cycle of every ``make test-top`` program.

The same block of ``ooe_tb_top`` counts, for the directed programs below:

- predicted loads issued (MQ port P5 issuing an op with ``OOE_MOP_PREDICTED``);
- kill cycles at dispatch in which ``tag_clear`` carries a tag without
  ``tag_misspeculate``, at the MQ slice;
- commit-time flushes with redirect reason ``ORDER``;
- cycles in which the AXI read channel has at least ``NUM_MSHRS`` line reads
  outstanding, so every MSHR is busy, and those of them with a
  misspeculate.

Spike comparison
----------------

Spike runs with ``--isa=rv64ima_zicsr_zicntr_zifencei_zba_zbb --priv=MU
--pmpregions=0 -m0x80000000:0x1000000 --log-commits``. The counter CSRs need
Zicntr in Spike's ISA string. Spike's HTIF stops only when the ELF defines both
``tohost`` and ``fromhost``; the linker script places them in their own
section at 0x8000_1000 and 0x8000_1040.

``ooe_compare_spike.py`` drops the boot-ROM lines, then compares every commit
line up to and including the store to ``tohost``. The testbench and the model
write their logs in Spike's format, with traps left out as Spike leaves them
out. CSR writes in Spike's lines are ignored. The values read from ``cycle``,
``time``, ``instret``, ``mcycle``, ``minstret``, ``mip``, ``marchid`` and of
``mhpmcounter3`` to ``31`` and ``mhpmevent3`` to ``31`` (all zero in Spike)
differ by design and are not compared. A missing Spike, a log line that does not
parse, or a Spike exit code other than 0 fails the test.

Spike differs from the engine in a few places, so the programs compared with
it avoid them: Spike lets software clear ``misa`` bits, allows WFI in user mode
when ``mstatus.TW`` is clear and there is no supervisor mode, reports a timer
interrupt pending from reset, does not know ``mspecctl`` and ``mooestatus``,
and gives a store outside memory a precise access fault.

Test programs
-------------

Programs are assembly files in ``dv/tests/cases``, linked with
``ooe_crt0.S`` and ``ooe_link.ld`` from ``dv/tests/common`` and built with
gcc-riscv64-unknown-elf. Each returns from ``ooe_main`` to pass or jumps to
``ooe_fail`` with the failing case number in ``gp``, and the start-up code
writes ``case << 1 | 1`` to ``tohost``. The start-up code provides the
interrupt handler, a hook for expected exceptions and two standard hooks that
record the cause, ``mtval`` and ``mepc`` and resume after the op or at ``ra``.

``ooe_gen_random.py`` writes random self-checking programs for fixed seeds into
the build folder. It executes each instruction it emits on its own evaluator
and ends the program with checks of every register and data word. Its programs
mix ALU, Zba, Zbb, multiply and divide ops with loads and stores of every width
on a 1 KiB region, data-dependent forward branches, short loops and calls.
With ``--interrupts`` a program first enables MSI, MTI and MEI, and the
standard handler takes random interrupts without disturbing the checks
(``rand_irq_*``).

The list in ``dv/tests/ooe_tests.txt`` names each test, its program, whether
Spike is compared, its groups and its testbench options.

==========================  ================================================================  ==================
test                        what it checks                                                    status
==========================  ================================================================  ==================
isa_alu                     base integer ALU ops and W forms on corner operands               model and Spike
isa_bitmanip                every Zba and Zbb op on corner operands                           model and Spike
isa_muldiv                  every M op, divide by zero and signed overflow, W forms           model and Spike
mem_loadstore               loads and stores of every width and sign, forwarding whole,       model and Spike
                            partial and from committed stores, write-back of 512 lines
mem_misaligned              misaligned loads, stores, LR, SC and AMOs, mtval, no write        model and Spike
mem_drain_reuse             a load held by a partly overlapping store that leaves a full      model and Spike
                            store queue in the load's DC2 cycle, its entry reused at once
mem_access_fault            addresses at and above 2^40, unmapped loads, order of checks      model and Spike
amo_lrsc                    every AMO in both widths, LR/SC success and failure               model and Spike
fence_i                     self-modifying code rewritten between fence.i                     model and Spike
exc_causes                  illegal encodings and CSRs, ecall, ebreak, misaligned jump and    model and Spike
                            branch targets, instruction access faults, traps back to back
user_mode                   ecall, CSR access, mret, WFI, ebreak and faults in user mode      model and Spike
csr_serial                  every CSR form, CSR chains, WARL fields, CSR ops among loads      model and Spike
branch_mispredict           LFSR-driven branches with faulting ops on wrong paths             model and Spike
branch_chain                19 branches waiting on one divide (checkpoint exhaustion)         model and Spike
branch_checkpoints          14 branches on a divide between 14 that mispredict, a call and    model and Spike
                            return among them, the oldest one taken every other iteration
flush_under_misses          CSR write, ecall, illegal op and misaligned load flushing at      model and Spike
                            commit while fills, dirty writebacks and younger misses are out
rob_fill                    divide chains at the head with independent work behind            model and Spike
kernel_stride               strided sums over 64 KiB at three strides                         model and Spike
kernel_pointer_chase        3,000-step chase over 1,024 lines                                 model and Spike
kernel_hash                 open-addressing hash table, 2,000 lookups                         model and Spike
order_violation             stores whose address comes late from a divide or a missing load,  model and Spike
                            with younger loads of the same word that run ahead of them
order_one_cycle             store and younger load addresses computed up to four cycles       model and Spike
                            apart in both orders, whole words and a byte inside a word
spec_double_invalidate      one add on two tag-owning loads over arrays twice the cache       model and Spike
spec_irq_reissue            software interrupts during a chase over cold lines                model
spec_branch_misspeculate    data-dependent branches next to loads that fail their check       model and Spike
spec_tag_exhaustion         eight pointer chases at once, more loads in flight than tags      model and Spike
spec_inflight_kill          multiply chain and divides on hit-speculated loads over cold      model and Spike
                            lines, killed in flight when their load's check fails
nospec_kernel_*             the three kernels with ``+no_hit_spec``                           engine
kernel_array_sum            sum of a 16 KiB array, four passes                                model and Spike
kernel_aos                  array of 512 four-long structures, four update passes             model and Spike
kernel_two_array            y += 3x over two 8 KiB arrays, four passes                        model and Spike
kernel_indirect             sum of a[idx[i]] over 2,048 elements, four passes                 model and Spike
csr_counters                event numbers, counter writes, inhibit and counting               engine
perf_replay_*               replayed share of issues on the chase and hash kernels            engine
perf_speedup_*              ops per cycle, speculation off and on, on five strided kernels    engine
rand_1 to rand_8            random programs, 60 blocks each                                   model and Spike
rand_long_101 to 104        random programs, 20,000 blocks each (``test-long``)               model and Spike
irq_basic                   MSI, MTI, MEI, their priority, masking by mie, vectored mode      model
irq_mem_burst               interrupts during a copy loop                                     model
irq_in_handler              an interrupt inside an exception handler                          model
wfi_wake                    WFI wake with MIE clear and set, WFI with an interrupt pending    model
bus_error                   committed store to an unmapped line, FILL_ERROR, interrupt 16     model
csr_engine                  mspecctl, mooestatus, mie bit 16, mcause, minstret, LR/SC rules,  model
                            reservation cleared by a CSR write and FENCE.I
user_wfi                    WFI in user mode with TW clear                                    model
l2_read_error               SLVERR on a fill gives a precise load access fault                engine only
wfi_sleep_reset             one-cycle reset while the engine sleeps in WFI                    engine only
write_error                 SLVERR on a scripted writeback, WRITE_ERROR, mip bit 16 with the  engine only
                            interrupt masked, then local interrupt 16
irq_random_*                random interrupts on a strided kernel and on a random program     engine only
                            that enables them
noisy_*, *_l2_*             noisy prediction, dispatch stalls, slow and fast L2               engine
reset_only                  50 cycles of reset before the first dispatch                      engine
reset_mid_*                 reset with fills and writebacks in flight, L2 reset too           engine
==========================  ================================================================  ==================

Every run of the engine also presents ops in the first cycle after each reset
and checks that they are executed correctly, and every run checks the branch
port. ``flush_under_misses`` covers the flush case of the design review (R6).
``noisy_checkpoints`` and ``slow_l2_flush`` run the two new programs with
noisy prediction and with a slow L2.

Speculation corner programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second set of directed programs aims at the corners of address prediction,
memory-ordering speculation and the governor. Each is written against the
specification, checked by the ISA model on every retired op and by its own
sums, and compared with Spike except ``spec_mspecctl_traffic``, which writes
``mspecctl``. Most of them reach their corner only once the feature named in
the table is wired into the engine. Until then they run as ordinary programs
with hit speculation, and their counters show how far they get. The first line
of each program names the feature it needs.

==================================  ==========================================================  ==================================
program                             corner                                                      needs
==================================  ==========================================================  ==================================
``spec_row_reserve``                a strided chase of cold nodes with twenty ALU ops on each   address prediction and the
                                    node, so the integer queues fill with issued rows that      governor's row reserve
                                    hold tags, while a MUL, a DIV and a load wait at dispatch
``spec_addr_mispredict_mshr_full``  a load trained on a one-line stride from a table of         address prediction
                                    addresses breaks its stride every 16th step to a cold
                                    line, right after eight misses that take every MSHR
``spec_graph_double_invalidate``    an add on a predicted load (base from a cold table entry,   address prediction
                                    fails late on a stride break) and a hit-speculated load
                                    (fails early on a miss), reissued by each in turn
``spec_chase_tag_exhaustion``       a predicted chase, three lines per node, that holds every   address prediction (hit
                                    tag, with eight loads behind each four steps                speculation for the exhaustion
                                                                                                alone)
``spec_pred_misaligned``            a load trained on aligned addresses from a table meets a    address prediction
                                    misaligned address twice and an access fault once, and
                                    must trap with its destination unchanged
``spec_kill_restore``               a branch on a hit that mispredicts half the time, with a    hit speculation
                                    second load one to four ops behind, so the kill meets the
                                    verification of a tag
``spec_store_set_pair``             a store whose address waits on a divide and a younger load  memory-ordering speculation and
                                    of the same address, 400 times, and a word store inside a   the store-set predictor
                                    doubleword load
``spec_governor_throttle``          3,000 loads to random lines of 4 MiB with dependents, then  the governor
                                    6,000 loads that hit
``spec_mspecctl_traffic``           eight phases of ``mspecctl`` writes (both disable bits,     address prediction and the
                                    ``RESERVE`` from 0 to 15) among loads, each read back       governor
==================================  ==========================================================  ==================================

All nine pass ``make test-top`` with the dispatch-bound monitor on, with
address prediction, hit speculation, ordering speculation and the governor
all wired in. The counters below are from that run (97 passed, 0 failed).
No queue was blocked in any of the nine.

==================================  ==============================================================  ================
program                             evidence at the ports                                           corner reached
==================================  ==============================================================  ================
``spec_row_reserve``                1,934 predicted loads, at most 11 issued rows in IQ1, no        partly
                                    blocked queue
``spec_addr_mispredict_mshr_full``  83 predicted loads, 262 cycles with every MSHR busy, 4 of       partly
                                    them with a misspeculate of a kind the ports do not show
``spec_graph_double_invalidate``    1,756 predicted loads, no row invalidated twice                 no
``spec_chase_tag_exhaustion``       467 predicted loads, 18 tag requests found no free tag          yes
``spec_pred_misaligned``            154 predicted loads, 16 tag requests denied, every trap         partly
                                    precise at its load (ISA model)
``spec_kill_restore``               238 kill cycles with a tag verifying, 3 rows invalidated by     yes
                                    two different tags
``spec_store_set_pair``             2 ``ORDER`` flushes in 400 iterations                           yes
``spec_governor_throttle``          9 replayed of 98,491 issues; the throttle level is at no port   partly
                                    that the testbench reads
``spec_mspecctl_traffic``           1,218 predicted loads, every value read back                    yes
==================================  ==============================================================  ================

Rows invalidated by two different tags were seen in ``model_r2`` (8),
``model_r7`` (1), ``rand_spec_1`` (2), ``rand_spec_8`` (2) and
``spec_kill_restore`` (3).

Dispatch-bound programs
~~~~~~~~~~~~~~~~~~~~~~~

These programs try to fill one queue with issued, unverified rows while an
op that needs the queue waits at dispatch. Each step loads a pointer from a
line that is not in the cache, with the L2 latency fixed at 200 cycles
(``+l2_lat_min=200 +l2_lat_max=200``), and then loads the word it points to.
That load is predicted from its stride and its predicted access hits, so its
consumers issue within a few cycles and hold its tag until the pointer
returns and the load passes its address check. The next step's pointer load
waits at dispatch behind them, so the steps run one after another and every
step holds its queue for about the L2 latency.

A queue cannot be held full of issued rows for long, for two reasons:

- The cap gate leaves room for a select on every port of the queue, so the
  issued rows with pending tags stay at most the cap less the ports. With the
  reset ``RESERVE`` of 2 that is 20 rows in IQ0, 19 in IQ1 and 16 in the MQ.
- An issued row with an empty vector leaves one cycle after its select,
  unless it is a load that owns an unresolved tag. Such a load leaves five
  cycles after the select of its own check.

So IQ0 and IQ1 can be blocked only with a ``RESERVE`` of 0, and then only for
the cycle after a group of ops that need no tag has issued on every port at
once. The MQ can be blocked with the reset ``RESERVE``: the root of every
pending tag is a predicted load that waits, unissued, for its base, and once
the base arrives several roots issue one a cycle and every row is issued
until the first of them is removed. In every program the op at dispatch waits
about 200 cycles for a row, but in almost all of those cycles the queue
holds older rows that have not issued (rows held by the cap gate, or roots
waiting for their base), so the oldest unissued op is already in a queue and
the monitor does not count those cycles.

==============================  =========  ============================================================
program                         RESERVE    what waits at dispatch, and what holds the queue
==============================  =========  ============================================================
``bound_iq0_mul``               2          multiplies, behind 24 multiplies in four chains on the word
``bound_iq1_div``               2          a divide, behind 24 ALU ops in four chains on the word, with
                                           IQ0 full of multiplies so that the ALU ops go to IQ1
``bound_mq_store``              2          stores, behind 16 stores of the word and four predicted loads
                                           from the same pointer, whose checks issue one a cycle
``bound_iq0_mul_no_reserve``    0          22 multiplies on the word, then pairs of a multiply and a
                                           branch that need no tag
``bound_iq1_div_no_reserve``    0          21 ALU ops on the word in IQ1, then groups of a divide to x0
                                           and two ALU ops that need no tag
==============================  =========  ============================================================

The three programs with the reset ``RESERVE`` are compared with Spike. The two
that write ``mspecctl`` are checked by the ISA model and their own sums only.
Besides the figures described above, the monitor prints for each queue the
cycles it was full, its longest full run and the most issued rows in a full
cycle, and, for an op that met a blocked queue, its wait until dispatch took
it, counted through any later cycles in which the queue was not blocked.
``make test-top`` with these programs passed 95 runs with none failing
(1,082 s on two jobs) and gave:

==============================  ==============================  =======  ========  ==========  =======
program                         queue, most issued while full   blocked  episodes  worst wait  result
==============================  ==============================  =======  ========  ==========  =======
``bound_iq0_mul``               IQ0, 20 of 24                   0        0         none        pass
``bound_iq1_div``               IQ1, 21 of 24                   0        0         none        pass
``bound_mq_store``              MQ, 20 of 20                    120      60        2 cycles    pass
``bound_iq0_mul_no_reserve``    IQ0, 23 of 24                   0        0         none        pass
``bound_iq1_div_no_reserve``    IQ1, 24 of 24                   708      708       1 cycle     pass
==============================  ==============================  =======  ========  ==========  =======

Blocked is the number of cycles in which the queue was blocked, and in both
programs that blocked a queue every such cycle was counted in an episode. The
wait until dispatch took the op equalled the worst episode. Run by hand with
seeds 11 to 13, ``bound_mq_store`` and ``bound_iq1_div_no_reserve`` gave the
same figures. No other program of that run blocked a queue. The nearest were
MQs full with 18 of 20 rows issued (``rand_spec_6`` and
``spec_irq_reissue``).

IQ0 was never blocked. With 22 multiplies held on the tag and a stream of
multiply and branch pairs behind them it reached 23 issued rows, and a copy
run by hand with 20 multiplies reached 21, so the two ops of a pair were
never both issued at the start of one cycle. Copies run by hand with pairs of
a multiply and an ALU op, steered to IQ0 because IQ1 was full, also stopped at
23. Why they are not is not visible at the ports the
monitor reads. The ALU case, which needs both integer queues blocked at
once, was therefore not reached either.

Make targets
------------

=========================  ===========================================================
target                     runs
=========================  ===========================================================
``dv-programs``            builds every program and its hex image
``dv-model-selftest``      the standalone model on every program of group ``model``,
                           compared with Spike where the list says so
``test-top``               every program of group ``top`` on the default build
``test-top-params``        the group ``params`` on each of the ten parameter end
                           points, part of ``make test``
``test-top-params-full``   the groups ``params`` and ``params-full`` on the ten end
                           points, outside CI
``test-long``              long random runs, outside CI
``test-perf``              the group ``perf`` on the default build and a table of
                           its figures, part of ``make test``
``test-cgt``                the collapsed graph table testbench at 8, 16 and 32 tags
``test-lap``                the load-address predictor testbench on two seeds
=========================  ===========================================================

The group ``params`` holds six programs: ``flush_under_misses`` and
``branch_checkpoints`` (a flush under misses and checkpoint exhaustion),
``rob_fill``, ``mem_loadstore``, ``irq_mem_burst`` and ``kernel_pointer_chase``.

``ooe_run_tests.py`` runs the list with ``-j`` parallel jobs (``JOBS`` in the
Makefile). It prints one line per run with its time: ``PASS``, ``FAIL``, or
``XFAIL`` for a failure that ``dv/known_issues.txt`` lists. It then prints the
number of runs, the run time and the number of expected failures, and closes
with exactly ``N passed, N failed``. Expected failures are not counted in that
line, and they do not change the exit code. Any other failure makes the exit
code 1, and a listed test that passes is reported as such. A known issue
names one parameter build as ``test@rob64``, or every build by the bare test
name. Every line of the known-issues list must give a reason, or the runner
stops. A simulation that does not end within 600 s, a missing binary or
image, a crash and an exception in the runner itself are failures even for a
listed test. Listed tests start first, because they usually run to the cycle
limit. Logs go to ``build/dv/runs``.

Each engine is built once per build folder and runs every program of its
build. The engine builds run in a sub-make whose failure is ignored, so the
runner reports every test of a build that did not link as a failure and still
runs the other builds.

Speculation unit testbenches
----------------------------

The collapsed graph table and the load-address predictor each have a
transaction-level model and a unit testbench of their own. Both were written
from the speculation units note and the replay protocol note, without
reference to the RTL. The testbench drives the unit's ports, steps the model
once a cycle with the same inputs, and compares every output of every cycle.
Both are built with ``--assert`` and run from random initial state
(``--x-initial unique``), and a mid-traffic reset is part of every random run.

=======================================  ===================================================
file                                     contents
=======================================  ===================================================
``dv/unit/cgt/ooe_cgt_model.sv``         table, 12 checkpoint copies, group rename, clears
``dv/unit/cgt/ooe_cgt_tb.sv``            tag pool and checkpoint stand-ins, directed and
                                         random tests
``dv/unit/lap/ooe_lap_model.sv``         entries, context table, in-flight records, lookup
                                         register and training stages
``dv/unit/lap/ooe_lap_tb.sv``            address streams, a rename and completion stand-in,
                                         directed and random tests, accuracy figures
=======================================  ===================================================

Collapsed graph table
~~~~~~~~~~~~~~~~~~~~~

The model applies a group slot by slot, so each slot sees the writes of the
earlier accepted slots, and the cycle's clear is applied to every source vector,
entry, copy, capture and restore. ``source_vector`` is compared for every
accepted slot in every cycle.

The stimulus keeps the pool's rules, so the unit never sees a tag that no
rule could give it. A tag is granted only while free and no earlier than the
cycle after its clear. Each tag carries the mask of the live checkpoints older
than its load, a kill frees the tags and checkpoints younger than the killed
one, and a kill cycle never clears a killed tag. Groups hold up to four ops
with holes, sources drawn mostly from x1 to x7 so that in-group dependences
are common, x0 as source and destination, loads of both kinds, and control
ops that end the group and take a free checkpoint. Random tag clears come in
rename, capture, kill and flush cycles, with phases of long-lived tags, fast
turnover and tag exhaustion. Kill and flush cycles also carry rename and
capture inputs, which the table must ignore. After every kill, and now and
then at random, four cycles of reads cover all 32 registers, so a wrong entry
or copy shows at once.

==========================  =============================================================
directed test               case
==========================  =============================================================
``kill_restore_clear``      a kill restores, in the cycle tag A verifies, a copy that holds
                            A and lost tag D to a clear after its capture, and A is then
                            granted again. The restored entries hold neither A nor D.
``capture_clear``           a capture in the cycle a tag verifies, then a kill to it
``chain_four``              a predicted load, an ALU op on it, a hit-speculated load on
                            that and an ALU op on both in one group, then three writes
                            of one register in one group with a clear in the cycle
==========================  =============================================================

The directed tests also compare the model with vectors worked out by hand.
``make test-cgt`` builds the testbench at ``NUM_TAGS`` 8, 16 and 32 and runs
50,000 random cycles per seed.

==========  ====  ==========  ===========  =====  ======================  ===========  =======
NUM_TAGS    seed  cycles      checks       kills  captures with a clear   forwards     result
==========  ====  ==========  ===========  =====  ======================  ===========  =======
8           11    52,074      105,973      1,830  2,325                   6,618        4 pass
16          12    52,019      105,688      1,898  3,412                   6,719        4 pass
16          14    52,113      105,883      1,949  3,099                   6,397        4 pass
32          13    52,029      105,522      1,861  3,219                   6,503        4 pass
==========  ====  ==========  ===========  =====  ======================  ===========  =======

Load-address predictor
~~~~~~~~~~~~~~~~~~~~~~

The model follows the predictor operation section cycle by cycle. It holds the
entries, the context table and the eight in-flight records, and keeps the
lookup register and two training stages. A training is applied whole in its
T2 cycle, ahead of the lookups of that cycle, which gives the stated
visibility (a training whose T0 is cycle *t* is seen by lookups from *t*\+2).
``predict_valid`` is compared for every slot in every cycle, and
``predict_addr`` wherever the model predicts.

The testbench runs loops of loads over these streams:

==================  =====================================================================
stream              addresses
==================  =====================================================================
constant            base plus n times a stride of 4 to 4,104 bytes, or -16
multi-stride        runs of 4 to 32 at one stride, each run moved by a jump of 4 KiB to
                    512 KiB
irregular           a repeating list of 3 to 14 random addresses, which only the context
                    component can learn
wrapping            a table of 3 to 12 elements walked again and again, where both
                    components are confident and the chooser decides at the wrap
aliased             two pcs with the same bank and index and different tags
random              no pattern, which must give no prediction
==================  =====================================================================

The rename stand-in accepts a prefix of each lookup group, never two instances
of one load, and looks up the rest again in the next cycle. Each accepted
instance trains after a random latency, in program order for each load and at
most one training a cycle. Flushes drop every instance not yet trained, and
the front end then restarts each load at its oldest dropped instance. Lookup
groups are also driven in flush cycles, and the accepts of the previous group
are raised in them too, so that both are shown to be ignored.

The random run has eight phases. Light phases present about one load every
three cycles with at most 12 loads in flight, as a program would with one load
port. Saturated phases fill every group with loads from one or two banks, or
train in every cycle with lookups of the trained bank in the same cycle, or
run 14 loads with up to 40 cycles of latency, which is more loads than there
are records.

==========================  =============================================================
directed test               case
==========================  =============================================================
``stride_learn``            a lookup and a training in the first cycle after reset, then
                            no prediction at stride confidence 1 and last plus stride at 2
``context_learn``           a 7-address list trained six times round is predicted by the
                            context component
``chooser``                 a 6-element table walked eight times is predicted at the wrap
                            by the context component and inside the run by the stride
``in_flight``               four instances accepted in consecutive cycles get four
                            addresses, the last is never trained and leaves its record a
                            stride ahead, and a flush returns the lookup to the entry
``train_bank_every_cycle``  60 trainings in consecutive cycles to the bank looked up in
                            the same cycles; no lookup of that bank predicts, and the
                            next lookup predicts from all 60 trainings
==========================  =============================================================

``make test-lap`` runs seeds 21 and 22 for 80,000 random cycles each. Both
passed every test, with 320,863 checks a run, about 68,000 trainings
of which about 22,000 met a lookup of their bank, and about 500 flushes. The
record rules met each other in every way the note orders them. Over the two
runs an allocation replaced a record updated in the same cycle 1,074 times and
a record that a training would have freed 363 times, a broken stride freed a
record updated in the same cycle 1,063 times, and an update kept a caught-up
record 1,229 times.

The two targets took 3 minutes 53 seconds together on this machine, nearly all
of it in the four Verilator builds.

Accuracy is the share of predictions whose address was that of the instance,
and coverage the share of accepted instances that were predicted. Both are
measured at the predictor's ports and summed over seeds 21 and 22.

==================  ==============  ==============  ==============  ==============
stream              light coverage  light accuracy  saturated cov.  saturated acc.
==================  ==============  ==============  ==============  ==============
constant            75.0%           97.8%           32.3%           25.4%
multi-stride        48.9%           89.3%           23.5%           23.2%
irregular           54.0%           91.9%           29.4%           18.5%
wrapping            61.1%           91.1%           30.1%           19.3%
aliased             0.0%            no prediction   0.8%            37.3%
random              0.0%            no prediction   0.0%            no prediction
==================  ==============  ==============  ==============  ==============

In light traffic the context component made every prediction of the irregular
streams and most of the wrapping ones. The aliased pair replaces its shared
entry at every training, so it is never predicted. The saturated figures are
low for a reason in the specified design, not a mismatch. An accepted instance
whose lookup got no bank read, or missed, and that has no record is not
counted anywhere, and a record allocated later starts from the entry's last
trained address while older instances are still in flight. Both put later
predictions one or more strides behind. In the saturated phases 32,000 to 36,000
accepted instances a run were not counted and about 11,500 records were
allocated behind older instances, against about 2,900 and 100 in the light
phases. The uncounted figure includes lookups that missed because the load
was not yet trained.

Where the notes are silent, the model takes these choices:

- After reset the table and every checkpoint copy read as empty, as after a
  flush.
- ``source_vector`` of a slot without ``rename_valid`` is not compared.
- A training that breaks the stride frees its record even when an accept
  updates that record in the same cycle, because only the second free
  condition has the exception for an update.
- A stride fits in 16 signed bits when the 40-bit difference, read as signed,
  lies between -32,768 and 32,767.
- Predictions in a flush cycle come from the lookup of the cycle before, as
  usual, since the flush clears only the lookup made in its own cycle.

Not covered by these testbenches:

- The bound checkers of both units are not compiled into the unit builds.
- Rename never accepts two instances of one load in a cycle, so the rule
  that only the lowest one updates its record is not exercised.
- A lookup made in a flush cycle is never accepted in the next cycle.
- The figures come from synthetic streams at the predictor's ports, not from
  programs on the engine, and say nothing yet of the speedup target.

Runs so far
-----------

The table gives the latest run of each target on the current testbench. The
``test-top`` and ``test-top-params`` runs used engines built from the current
RTL.


One engine build costs about 35 s of CPU time in Verilator and about 120 s in
the C++ compiler at ``-O1``. Verilator folds each register-file read tree into
the always block that consumes it, so a few generated functions run to 14,000
to 46,000 lines. The largest file (7.8 MB) takes 22 s to compile, which bounds
the build time however many jobs are given. ``-O0`` roughly halves the compile
time of that file, but it made the front-end unit testbench run 15 times
slower, so the engine build keeps ``-O1``. The ten end-point builds cannot
share object files, because the parameters reach every generated file, but
the Verilator runtime objects are shared through ccache. In a clean clone,
``make -j2 test-top test-top-params`` (eleven builds and 108 runs) took
2,053 s with ``JOBS=2`` on a shared machine and 2,559 s of CPU time.

=======================  ==================  ======================  =========================================
target                   build               result                  notes
=======================  ==================  ======================  =========================================
``dv-model-selftest``    standalone model    43 passed, 0 failed     35 compared with Spike
``test-top``             default             58 passed, 0 failed     hit and ordering speculation on, 456 s on two jobs
``test-long``            default             7 passed, 0 failed      260 s on two jobs, before hit
                                                                     speculation
``test-top-params``      ten end points      70 passed, 0 failed     seven programs each, hit speculation on, in ``make ci``
=======================  ==================  ======================  =========================================

The latest clean-clone ``.ci/run`` (empty HOME, ``JOBS=8``) passed in 28
minutes of wall time, part of it beside a second run on the same machine.
``make test`` took 1,679 s, ``make mutants`` 1,344 s for 37 rows (34 killed,
three listed survivors), ``make lint`` 918 s, ``make formal`` 411 s and
``make elab`` 273 s, all side by side. ``make test`` alone is therefore well
over the specification's ten-minute aim for lint, elab and test.

The ``isa_muldiv`` failure that was listed before (a remainder that never
completed) no longer occurs. The new branch-port check matched every retired
jump and branch to a report in every run, and every reset, including the
mid-traffic ones, had ops accepted in the first cycle after it.
``irq_random_rand`` was moved to ``rand_irq_3`` after the run above and
passes on the same build with three interrupts taken.

``rand_long_102`` hung on a load held by a partly overlapping store, because
the store left a full store queue in the load's DC2 cycle and its entry went to
a younger store (Microarchitecture, section Load-store unit). ``mem_drain_reuse``
reaches the same state about 60 cycles after reset and hung there before the
fix. ``long_irq_102`` failed on a fault of the random interrupt source, which
was fixed earlier, and it now passes. Neither is a known issue any longer.

Every other program of group ``top`` was also run at each of the ten end
points (``ooe_run_tests.py --group top --params``), and all 34 pass at each.
``NUM_TAGS`` sizes nothing yet, so ``tags8`` and ``tags32`` behave as the
default build. ``branch_checkpoints`` and ``flush_under_misses`` were listed
as not finishing within 3,000,000 cycles at ROB_DEPTH 64 and 192 and
NUM_MSHRS 4. On the current RTL both retire at a steady rate at those end
points, as at the default build, and end after 8,358 and 54,000 to 61,000
cycles. They also pass there with noisy prediction and with a slow L2 on five
more seeds each.


Verification issue queue unit testbench
---------------------------------------

``ooe_viq_tb`` (``dv/unit/viq``) holds one ``ooe_viq`` slice and the
``ooe_tag_pool``, wired as the speculation units note places them. The
slice's ``verify_request`` and ``misspeculate_request``, ORed with the
requests of a stand-in for the other slices, drive the pool, and the pool's
``tag_clear`` and ``tag_misspeculate`` drive the slice. The testbench, its
model and its monitors were written from the speculation units note and the
replay protocol note without reference to the RTL.

The reference model is a class, ``ooe_viq_model``, that holds the pool and
one slice at the level of their ports. A cycle is evaluated in three steps:
the broadcast (the registered requests less the tags of owners killed or
flushed in the cycle), the grants (the *k*-th requesting slot gets the *k*-th
lowest free tag, and none in a kill or flush cycle) and the slice outputs.
The state is then updated as at the clock edge. Every output of both units is
compared with the model in every cycle in which ``rst_n`` is high, and a
grant must carry the model's tag.

==========================  ==================================================================
stand-in                    behaviour
==========================  ==================================================================
rename and dispatch         0 to 4 ops a cycle: ALU ops, loads and branches of this slice,
                            loads and branches of other slices. Loads request a tag, and a
                            load with no grant is inserted untagged in the same cycle.
issue queue                 inserts into rows free at the start of the cycle, selects any
                            valid, unissued row that is not inhibited or killed (40% a row
                            a cycle), frees rows on ``remove_rows``
load-store unit             reports pass (75%) or fail 2 to 6 cycles after the select of a
                            tag-owning execution, one report a cycle. It drops the report
                            when a ``tag_misspeculate`` column meets the execution's vector
                            or on a flush, and delivers half of the reports due in the
                            cycle their row is killed.
other slices                request each of their tags once, 3 to 40 cycles after its grant,
                            verify (80%) or misspeculate
branch unit                 12 checkpoints. A checkpoint is resolved or killed at random,
                            and one whose branch is in this slice only after the branch
                            row was removed. A flush comes about every 3,000 cycles.
==========================  ==================================================================

The stimulus keeps the rules of the ports. Rename accepts nothing in a kill
or flush cycle and ends a group at its branch. Every op takes the mask of the
live checkpoints less those resolving in the same cycle, and its vector holds
only tags owned by older loads or granted to earlier slots of its group,
never its own. ``row_kill`` holds exactly the rows whose mask meets
``kill_mask``, or every valid row on a flush. The model also checks the rules
it can see (a select of an inhibited or issued row, an insert into a valid
row, a request for a tag that is not owned or is being cleared) and fails the
test on any of them.

The monitors take only VIQ ports and can be bound at the top level.

===============================  ===================================================================
monitor                          checks
===============================  ===================================================================
``ooe_viq_removal_monitor``      every removal comes at most 2 cycles after the later of the
                                 row's select and the last ``tag_clear`` of a column it held or
                                 of its own tag, and no row with nothing pending waits longer.
                                 It keeps the worst latency and a histogram.
``ooe_viq_recovery_monitor``     in every cycle, ``reissue_rows`` is exactly the set of issued
                                 rows, not killed, whose vector holds a ``tag_misspeculate``
                                 column. It counts the events and the issued rows kept.
===============================  ===================================================================

A tag-owning load is timed from the clear of its own tag as well, because its
removal waits for the load-store unit's report, which can come any number of
cycles after its vector empties.

Directed tests run before the random tests in every run:

=============================  ===================================================================
test                           case
=============================  ===================================================================
viq_double_invalidate          a consumer of two loads is invalidated by each failure in turn,
                               reissued twice and removed once, and neither load reissues
viq_kill_report                the report of a load on a failing base is dropped in the
                               misspeculate cycle, a report in its kill cycle is ignored, and
                               a report for a freed tag is dropped
viq_reissue_without_tag        a load fails, then its base fails, and it runs untagged, sends
                               no request and is removed the cycle after its select
viq_clear_same_cycle           an op is inserted on a tag in its ``tag_clear`` cycle with the
                               pool empty, the tag is not granted in that cycle, is granted in
                               the next, and the new owner verifies at once
viq_branch_early_remove        an untagged branch is removed the cycle after its select, raises
                               ``branch_verified`` once, and its later kill empties the younger row
viq_branch_remove_latency      untagged and tagged branches are removed one cycle after their
                               select or the verification of their tag
viq_kill_with_misspeculate     a kill in the cycle of a misspeculate reissues the surviving
                               consumer and drops the killed owner's tag from both broadcasts
viq_tag_exhaustion             four loads a cycle until no tag is free: no grant then, every
                               load inserted in its cycle, and the pool refills
viq_flush_mid_traffic          flush with rows and tags in flight, then traffic again
viq_reset_mid_traffic          reset with rows and tags in flight, then grants and inserts in
                               the first cycle after reset
=============================  ===================================================================

``make test-viq`` builds the testbench at five configurations and runs each
with seeds 1, 2 and 3. Each run is the ten directed tests and two random tests
of 20,000 cycles, and it passes when all twelve pass. The second random test
is dense: it selects 80% of the ready rows, passes half of the checks, and
kills and flushes about three times as often, so that chains are invalidated
while their rows are issued. A configuration that does not build fails all
its runs. The target closes with ``N passed, N failed`` over the runs.

Results of the latest run, with the RTL's bound checkers compiled in. The
monitor figures are summed over the three runs of each configuration, directed
and random tests together, and the recovery monitor found no error in any run.

===================  ======  =========  ==============  ============  ===========  ===========
configuration        runs    removals   worst removal   misspeculate  rows         issued rows
                     passed             (cycles)        cycles        reissued     kept
===================  ======  =========  ==============  ============  ===========  ===========
DEPTH 24, 8 tags     3 of 3  135,657    1               14,319        27,432       137,279
DEPTH 24, 16 tags    3 of 3  121,877    1               20,457        37,698       248,603
DEPTH 24, 32 tags    3 of 3  120,694    1               21,198        38,498       265,212
DEPTH 16, 16 tags    3 of 3  102,253    1               18,200        27,330       168,013
DEPTH 32, 16 tags    3 of 3  131,462    1               20,804        42,505       285,614
===================  ======  =========  ==============  ============  ===========  ===========

Every removal came one cycle after the later of the row's select and its last
tag clear, so the two-cycle target held with one cycle to spare, as the replay
protocol note expects. Over the 30 random tests (600,000 cycles) the model
counted these cases:

==========================================================  ==========
case                                                        count
==========================================================  ==========
check passed with tags pending (memorization bit set)       57,609
verify request from a memorization bit                      29,414
report dropped by the slice (row killed or invalidated)     2,958
kill in a cycle with a misspeculate                         2,880
broadcast tag dropped by a kill or flush                    3,795
insert on a tag that ``tag_clear`` carries in that cycle    57,614
waiting row inhibited by a misspeculate                     30,750
load inserted untagged for want of a free tag               29,146
branch row removed (``branch_verified``)                    81,080
branch row reissued (``branch_reissued``)                   22,564
==========================================================  ==========

With 32 tags the random traffic never ran out of tags, so exhaustion at that
size is covered by ``viq_tag_exhaustion`` alone. The whole target took seven
minutes, nearly all of it in the five builds. Seeds 4 to 11 were also run by
hand at DEPTH 24 with 8 tags and at DEPTH 32 with 16 tags, and all passed.

To check that the comparison is sharp, three copies of the model were each
given one wrong rule (memorization tested on the vector at the start of the
cycle, kills not dropping tags from ``tag_clear``, ``pending_rows`` gated by
``row_kill``). Each failed against the RTL at DEPTH 24 with 16 tags.

Points the testbench decides:

- Removal latency is measured with the own tag counted as one of the row's
  tags. By the rules, a load whose check was memorized raises its verify
  request in the cycle its last vector tag clears, so it leaves two cycles
  after that clear, within the target.
- Outputs are not compared while ``rst_n`` is low, because the speculation
  units note does not state them during reset.
- Rename removes the checkpoints that resolve in a cycle from every mask it
  writes in that cycle, including ``alloc_br_mask``, because the note does not
  say whether ``resolve_mask`` also clears an owner mask written in its cycle.
- A row is never selected in its insert cycle, and an op is never inserted
  into a row that is removed or killed in the same cycle.

Not covered by this testbench:

- The monitors are not yet bound at the top level, because ``ooe_core`` does
  not instantiate the VIQ. The acceptance targets are so far measured only
  on this unit stimulus, not on programs.
- Only one slice is real. The other slices are a stand-in that requests its
  own tags, so the OR of several real slices' requests is not exercised.
- The queue stand-in selects rows in any order, with no wakeup or latency, and
  the load-store unit's delay is limited to 2 to 6 cycles.
- Line and branch coverage of the two units is not collected.

Data-cache directed tests
-------------------------

``ooe_dcache_directed_tb`` drives the data cache alone with the unit's L2
model, one request at a time or in short bursts, and runs as part of
``make test-dcache`` (``make test-dcache-directed`` runs it alone). Expected
data comes from a byte-level reference memory, and the expected victim way
from a tree-PLRU model written in the testbench from the definition in the
microarchitecture note.

======================================  ==============================================================
test                                    what it checks
======================================  ==============================================================
store_merge_into_pending_fill           four stores to a line whose fill takes 200 cycles are all
                                        accepted before the first fill beat, the line is read once,
                                        every word then hits with the merged bytes, and the clean
                                        writes the merged line back once
victim_order_tree_plru                  after every way of a full set is used in a random order, a
                                        new line goes to the way that the model names (24 rounds)
victim_order_under_fills                the same while bursts of hits on the set meet fills of another
                                        set in the same cycle, 40 rounds, and at least one such meeting
clean_after_reset_writes_nothing        a clean right after reset sends no writeback
read_lines_evict_clean                  24 lines read into one set and evicted send no writeback
dirty_lines_lost_at_reset               after a reset that drops eight dirty lines, reads into the same
                                        set and a clean send no writeback
======================================  ==============================================================

The victim check reads the way of each install from the tag array's write
port, because the way is not visible at the unit's ports. Only the model
decides which way is expected.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, each
with the old and new text of its line and the make target that must catch
it. ``dv/mutants/ooe_draw_mutants.py`` draws the lines with ``shuf`` from a
fixed random source, half from control logic and half from datapath logic,
and gives each line the first operator of a fixed list that applies to it.
The first draw placed 30 mutants (M01 to M30) over the eight units that
existed then. A second draw added eight (M31 to M38) over the verification
issue queue and tag pool (``viq``), the collapsed graph table (``cgt``) and the
load-address predictor (``predict``), four of them in control logic::

   make mutants-draw MUTANT_UNITS=viq,cgt,predict MUTANT_COUNT=8

Each draw was committed before any of its rows was run. A draw only adds
rows and never draws a line again. A row leaves the table only if it does not
build or its line is gone. Its test column changes only when another target
is found to catch it (M06, M08, M09 and M29). M11 left the table when the
MSHR fill buffer it mutated was rewritten as per-byte registers, because its
line is gone. It was killed by ``test-dcache`` before that. M24 left the
table when the load pipe's array-read enable gained the term that skips the
read for a verifying issue whose predicted data was delivered, because its
line is gone. It was killed by ``test-lsu`` before that. M02 left the table
when the reorder buffer's entry writes moved into banked RAMs and its
condition became the enable of one shared write decode, because its line is
gone. It was killed by ``test-commit`` before that.

``make mutants`` applies every mutant of the units in
``dv/mutants/ci_units.txt`` to its own copy of the tree and runs the row's
target there, four mutants at a time with one simulation job each. A mutant
is killed at the first line of its target that starts with ``FAIL`` and is
not a known failure, and that run is stopped there. A build error, a time-out or a run without a closing
line is no kill. A survivor fails the target unless it is listed in
``dv/mutants/known_survivors.tsv`` with its reason. No mutant is waived, and
``dv/mutants/waivers.tsv`` is empty.

=======  ============  ============================================  ======================================
unit     mutants       make target                                   result
=======  ============  ============================================  ======================================
front    M16 to M19    ``test-front``                                4 killed
exec     M12 to M15    ``test-exec``                                 3 killed, M12 survives
dcache   M08 to M10    ``test-dcache-directed``, ``test-dcache``     2 killed, M10 survives
lsu      M25 to M27    ``test-lsu``                                  3 killed
commit   M01 to M04    ``test-commit``                               3 killed, M03 survives
issue    M20 to M23    ``test-issue``                                4 killed
regfile  M28 to M30    ``test-top``, ``test-issue`` (M29)            3 killed
common   M05 to M07    ``test-top``, ``test-commit`` (M06)           3 killed
viq      M36 to M38    ``test-viq``                                  3 killed
cgt      M31, M32      ``test-cgt``                                  2 killed
predict  M33 to M35    ``test-lap``                                  3 killed
=======  ============  ============================================  ======================================

Tests added for survivors
~~~~~~~~~~~~~~~~~~~~~~~~~

======  ==========================  ===================================================
mutant  make target                 killed by
======  ==========================  ===================================================
M08     ``test-dcache-directed``    ``store_merge_into_pending_fill``, the last store
                                    is taken only after the fill beats
M09     ``test-dcache-directed``    ``victim_order_under_fills``
M25     ``test-lsu``                ``sc_after_reset_fails``, an SC after a reset that
                                    followed an LR to its address
M02     ``test-commit``             ``younger write``, a misaligned load completes
                                    behind an unfinished head, then a younger op is
                                    written, and the trap must still be taken at the
                                    load
M31     ``test-cgt``                ``flush_empties_checkpoints``, a kill to a
                                    checkpoint taken before a flush, and to one never
                                    taken since reset, restores an empty table
M29     ``test-issue``              the trace reads of register 0 in the operand-path
                                    test, which was already in the target
M06     ``test-commit``             ``wfi sleeping`` and ``wfi clock stopped``, which
                                    were already in the target
======  ==========================  ===================================================

Each new test also passes on the unmutated RTL. M02 lets a dispatch write
land in every entry of the reorder buffer, and the commit testbench had held
at most one unfinished op at a time. M31 keeps a flush from masking the
checkpoint copies of the collapsed graph table, and the random test kills
only checkpoints taken after the last flush. M29 sets physical register 0 to
all ones in each register-file slice, which no top-level program reads
through the slice. M06 wakes the sleep controller whenever any interrupt is
enabled, and WFI may complete at once in the ISA, so the programs of
``test-top`` cannot tell.

Survivors
~~~~~~~~~

M10 sets every dirty bit at reset instead of clearing it. The dirty bit of a
line is read only together with its valid bit, and every write of a valid bit
writes the dirty bit too, so the change should be invisible. The three reset
tests of the data cache do not kill it. ``make mutant-eqy-m10`` compares the
mutated unit with the original in eqy. It reads the MSHRs, the writeback
buffer and the data array as black boxes on both sides, starts the valid and
dirty bits at their reset values and leaves them unmatched, and proves each
partition with PDR. The first partitions were proved, but the unit splits into
about 78,000 partitions, one sby run each, and the run was stopped long before
the end. Merging all partitions into one made the eqy partitioner crash, so no
equivalence is claimed.

M12 keeps the branch unit's resolved and verified bits from clearing at
reset and on a flush. Those bits are not read while every branch is verified
at resolution, so the change cannot be seen until the verification issue
queue drives them.

M03 sets the reset value of the reorder buffer's exception-tracking index to
all ones. The index is loaded in every cycle after reset, so the reset value
is held only in the first cycle, while the tracking valid bit is clear. It
survives ``test-commit``, and no equivalence check has been run.

M02 and M06 were checked on a mutated copy at ROB depth 64 only
(``make test-commit COMMIT_DEPTHS=64``). ``make mutants`` runs them on all
three depths, and that has not been done yet. M29 (604 s) and M31 were run
by the mutant runner on their whole targets.

Run time
~~~~~~~~

The runs were made on the shared eight-core machine with a load average of
20 to 29, so the times are upper figures. ``make mutants`` with the final unit
list has not been timed as a whole. Each mutant took:

==========================================  ===================================
mutants                                     time each
==========================================  ===================================
``viq``, ``cgt``, ``predict``, killed       54 to 126 s, one testbench build
``test-issue``, killed in the first size    79 to 103 s
``test-issue``, killed in the operand path  604 to 720 s, after all seven sizes
``test-top``, killed                        245 to 280 s, engine build on one core
``test-top``, survivors (M06, M29)          495 and 561 s, 48 programs on one job
``test-cgt``, survivor (M31)                238 s
``test-commit``                             about 1,460 s, four at a time
==========================================  ===================================

``test-commit`` builds its three ROB depths before it runs any of them, so a
commit mutant costs three builds even when the first depth kills it. The five
rows on ``test-commit`` (M01 to M04 and M06) sit near the top of the table and
set the length of the run. Spread over four jobs, the rows of the seven units
that joined CI now come to about 50 minutes on this machine, and the front,
integer-cluster, data-cache and LSU rows were not timed again. The engine
build of the parameter end points took 2 minutes on a quiet machine against
up to 14 on a loaded one, so ``make mutants`` should take about 20 minutes in
CI, but that has not been measured. It is inside the two-hour limit of a CI
run, and together with the other targets it is over the specification's
half-hour aim.


Store-set predictor and governor testbenches
--------------------------------------------

``ooe_store_set`` and ``ooe_governor`` each have a unit testbench with a
transaction-level model, written from the speculation units note (sections
Store-set predictor and Speculation governor) without reference to the RTL.
Each model is a class that answers at the unit's ports cycle by cycle. The
testbench drives its inputs after the rising edge, compares every output with
the model at the falling edge and then advances the model. A mismatch prints
the case, the cycle, the port and both values. Each case prints ``PASS`` or
``FAIL``, and each run closes with ``N passed, N failed``.

=======================================  ==================================================
file                                     contents
=======================================  ==================================================
``store_set/ooe_store_set_model.sv``     SSIT, LFST, training pipeline and clear counter
``store_set/ooe_store_set_tb.sv``        directed cases, random traffic, reset in traffic
``governor/ooe_governor_model.sv``       counter tables, replay-rate window, caps
``governor/ooe_governor_tb.sv``          directed cases, random traffic, reset in traffic
=======================================  ==================================================

The store-set cases are:

- a trained load-store pair, with the store executing in the load's rename
  cycle;
- two trained pairs merged into the smaller set, checked on all four pcs;
- a store and a younger load of one set in one group, and two stores of the
  set ahead of the load in one group;
- an LFST store that executes or is killed in the load's rename cycle, and a
  new store of the set renamed in the cycle its predecessor executes;
- lookups made in T2 and T3 of a training, and lookups that lose their bank
  read to an earlier slot or to a training;
- flushes with a training in flight and in a rename cycle;
- periodic clears, with a training write landing in the clearing cycle;
- eight resets in random traffic, each with a training and a lookup in
  flight and lookups and a training in the first cycle after reset;
- random traffic on 24 pcs with kills, flushes and store execution.

The stimulus keeps a model of the store queue, so that renamed stores take
free entries in order, only live stores execute, and kills take the youngest
entries. Rename takes nothing in a kill cycle, as the note requires.

The governor cases are:

- hit-counter training and lookup, with a training and a lookup of one pc in
  one cycle and an aliasing pc;
- a pc whose address prediction fails until its confidence is 0 and then
  regains it;
- replay windows at, above and below both marks from every level, a window
  closed by a cycle that overshoots its end, and a saturated reissue counter;
- random ``mspecctl`` values under lookups, training and issue traffic;
- every ``RESERVE`` value from 0 to 15, and a reset back to the reset caps;
- eight resets in random traffic, with lookups in the reset cycle and in the
  first cycle after it;
- random traffic whose replay rate changes every few hundred cycles.

Each model counts its cover points, and a last case fails if any of them was
not reached. The store-set points are an in-group wait, an LFST wait, a lost
bank read, a merge, a new set, a clear, a training write in a clearing cycle
and an LFST write over an execute or kill clear. The governor points are a
raise, a lowering and a hold of the level, level 2, an overshooting window and
a saturated reissue counter.

``make test-store-set`` builds the predictor with ``CLEAR_INTERVAL`` of
262,144 and of 64. ``make test-governor`` builds three configurations: the
default (queue depths 24 and 20, a window of 1,024 issues, marks 48 and 16),
both queue depths at 16 with a window of 64 and marks 4 and 1, and both at
32. Every build reads both units and their checker list, and runs seeds 1,
7 and 23 with 20,000 random cycles. A build failure, or a run that stops
without its closing line, counts as a failure.

=====================  ======  ======================  ==========================================
target                 builds  result                  notes
=====================  ======  ======================  ==========================================
``test-store-set``     2       60 passed, 0 failed     10 cases on each build and seed
``test-governor``      3       72 passed, 0 failed     8 cases on each build and seed
=====================  ======  ======================  ==========================================

Both targets together took 7 minutes 10 seconds with ``make -j2`` on a
loaded machine, almost all of it in Verilator builds. A run takes under 5
seconds, and the longest is the default store-set build, which runs through
one full clear interval. No checker assertion fired.

With seed 1 the default store-set run made 7,979 in-group waits, 10,640 LFST
waits, 44 merges and one clear, and the short-interval build made 315 clears,
137 of them with a training write in the clearing cycle. The default governor
run closed 79 windows, raising the level 39 times and lowering it 21 times.

The first run of the predictor found ``train_accept`` high in a reset cycle.
The note now holds ``set_valid``, ``wait_valid``, ``train_accept`` and
``clear_valid`` low while ``rst_n`` is low, and ``hit_predict`` and
``addr_allow`` likewise, and both units pass. ``set_id`` and
``wait_sq_index`` are not compared in reset cycles, since the note specifies
only the valid bits there.

Data-speculation programs
-------------------------

``ooe_gen_random.py --speculation`` writes random programs for the engine's
data speculation: hit speculation, address prediction, memory-ordering
speculation with store sets, the governor and the tag vectors in flight. The
programs also run on the current engine, since every op they retire is checked
by the ISA model whether or not a feature speculated on it. The older
``rand_*`` seeds are not affected by the mode and give the same programs as
before.

Each program works on a data region of 64 KiB (``--region``, in KiB), linked
into the image with random contents:

===========  ==========  ============================================================
offset       size        contents
===========  ==========  ============================================================
0x0000       2 KiB       scratch for store-load pairs and misaligned accesses
0x0800       2 KiB       phase tables of the strided walks, written by the program
0x1000       512 B       identity table of 256 node indices (16-bit)
0x1200       992 B       random permutations of 16, 32, 64, 128 and 256 node indices
0x1600       6.5 KiB     random bytes, read as indices and hash keys
0x3000       the rest    arrays, records, list nodes and hash tables
===========  ==========  ============================================================

The tables at 0x1000 to 0x2FFF are never stored to. Each block works either in
a window of 2 to 16 KiB, which stays in the 32 KiB data cache once it has been
touched, or across the whole data zone. Strides of 4 KiB and 8 KiB put up to
12 lines into one set, which its eight ways cannot hold.

============  =====  ===================================================================
block         share  traffic
============  =====  ===================================================================
walk          26%    a loop over one to three phases, each with its own start, stride
                     and count read from a phase table, so one load pc sees its stride
                     change. Arrays of 1- to 8-byte elements at strides of -4,160 to
                     8,192 bytes, or records of 24 to 96 bytes with two to four fields of
                     mixed sizes. About one phase in 12 starts off alignment and traps on
                     every wide access for at most three iterations.
indirect      14%    an index loaded from the random or the identity table, masked
                     into the window and scaled to 8- to 64-byte elements, then one or
                     two loads and a store at the element
list          12%    16 to 256 nodes of 16 to 256 bytes linked in sequential or random
                     order by a loop that multiplies the loaded node index, then chased
                     once or twice, with payload loads and stores
hash          10%    probes of an open table of 64 to 2,048 slots, keyed by a multiply
                     and shift or by a remainder by a prime. A hit loads the value and a
                     miss inserts the key, and the same keys are probed twice.
pair          10%    two to six stores and loads on one line of scratch, to the same
                     bytes or overlapping ones, every size, in both orders, zero to two
                     ops apart
collide       10%    a loop whose store address comes from a loaded byte, at times
                     through a divide by one, and whose load address is fixed among
                     the same 2 to 16 slots, the store before the load or after it
misaligned    6%     one or two wide loads or stores off their alignment
control       10%    a new ``mspecctl`` value (bits 0 and 1 set with probability 0.3
                     each, ``RESERVE`` 0 to 15, bits 3:2 random), at times read back,
                     then a walk, indirect, list or collide block, and in 70% of cases
                     a value with both bits clear and ``RESERVE`` 1 to 15
alu           2%     ALU ops on the value registers
============  =====  ===================================================================

Every loop body computes on its load results with multiplies, divides and
ALU ops and branches forward on them. With ``--spec-control`` a control block
also comes after every sixth block, and one walk body in 20 writes a loaded
value to ``mspecctl`` in every iteration. Without the option no block touches
the CSR.

The generator runs the program text on its own interpreter, written from the
RISC-V specification, and takes the expected values from it. It runs each
program twice, with the region at two base addresses, and stops if any
checked value differs, because the link address is not known when the
program is written. List links therefore hold offsets from the region base,
and the pointer registers are cleared at the end. A program ends with checks
of the 14 value registers, of every doubleword that a store wrote (or, past
2,000 of them, an XOR-rotate sum and a plain sum of the whole region) and of
the number of misaligned traps. Misaligned accesses are taken by the start-up
code's skip hook, which counts them in its trap record.

Spike does not know ``mspecctl``, so the seeds with ``--spec-control`` are
checked by the ISA model alone. ``mk/dv.mk`` holds the seeds:

======================  ======  =======  ======  =============  ======================
program                 blocks  region   group   ``mspecctl``   checked by
======================  ======  =======  ======  =============  ======================
rand_spec_1 to 4        24      64 KiB   top     written        ISA model
rand_spec_5 to 8        24      64 KiB   top     not written    ISA model and Spike
rand_spec_long_201      600     128 KiB  long    written        ISA model
rand_spec_long_202      600     128 KiB  long    not written    ISA model and Spike
======================  ======  =======  ======  =============  ======================

Replay model counterexamples
----------------------------

Each counterexample of the replay protocol's models (Replay protocol, sections
Counterexamples and Review cases) has a top-level program ``model_<id>.S`` that
drives the engine towards the same sequence. Before these programs, no
top-level program was aimed at any of them. R1 and R2 were met on the way by
every program with misses under hit speculation (``kernel_pointer_chase``,
``spec_tag_exhaustion``), R5 by the branch programs, and (c) by the removal
monitor in every run, but none was built around the sequence, so all nine have
a program. The first line of each program names its sequence and the feature
that must be in the engine before the sequence can be reached.

=========  ===============================================  ======================================
program    sequence                                         needed in the engine
=========  ===============================================  ======================================
model_r1   a hit-speculated load misses and its woken       hit speculation (built)
           consumers, one and two levels deep and a store,
           are invalidated; a stride of 16 bytes over
           64 KiB of evicted lines keeps each load pc
           hit-speculated when it misses
model_r2   a pointer chase in which each fourth load        hit speculation (built); the form with
           misses while the next one is in flight,          a wrong base in flight needs address
           chased plain and behind a divide                 prediction and in-flight tag vectors
model_r3   the use of a load that hits comes 0 to 7 ops     hit speculation and the collapsed
           behind it, so its tag verifies in every rename   graph table (built)
           cycle of the use and of a branch on it, half
           of the branches mispredicting
model_r5   untagged branches on random bits and on a        built
           divide, removed before they resolve, with a
           sentinel store on a path only a misprediction
           reaches
model_r7   ``RESERVE`` 15, 8 and 1, with two loads and two  the governor's row reserve in the cap
           stores per step on a missing load's value and    gates
           a divide behind them
model_r8   a predicted load whose base comes from a load    address prediction with predicted
           that hits, with extra loads on the port, and a   accesses
           stride that jumps on every eighth index
model_a    the predicted load's value stored to a slot and  address prediction and forwarding only
           read back at once whole and as its upper half    from stores with empty vectors
model_b    a predicted load whose value is the base of a    address prediction with predicted
           second predicted load, both jumping together     accesses
model_c    eight untagged branches in ten ops, and four     built
           branches on loads verified long before
=========  ===============================================  ======================================

Each program also computes its expected sums from its index formula with ALU
ops alone and checks them. ``model_r7`` writes ``mspecctl`` and is checked by
the ISA model alone. The others are also compared with Spike.

Runs
~~~~

The programs were run with ``ooe_run_tests.py --mode top --only rand_spec``
(groups ``top`` and ``long``) and ``--only model_`` on the default build of the
current RTL, which has hit speculation only (interface specification,
``mspecctl``). The figures are the testbench's closing counters.

=====================  =======  ========  ============  ========  =======  =======  ======
test                   cycles   ops       misspeculate  replayed  issues   tags     result
                                retired   events        issues             denied
=====================  =======  ========  ============  ========  =======  =======  ======
rand_spec_1            34,932   19,276    1,625         1,507     35,873   92       pass
rand_spec_2            31,240   19,073    1,599         1,357     30,940   192      pass
rand_spec_3            19,299   13,960    1,338         883       24,088   5        pass
rand_spec_4            32,229   16,694    1,522         1,208     24,655   30       pass
rand_spec_5            21,857   12,085    1,290         901       18,043   88       pass
rand_spec_6            34,830   25,676    2,253         1,808     37,152   58       pass
rand_spec_7            36,596   26,784    1,988         1,848     39,003   65       pass
rand_spec_8            25,086   15,986    1,167         828       22,777   159      pass
rand_spec_long_201     710,427  496,692   55,655        35,190    635,208  2,909    pass
rand_spec_long_202     502,932  379,184   48,315        26,643    477,299  1,780    pass
model_r1               109,878  151,621   8,182         1,887     153,626  0        pass
model_r2               225,369  94,272    3,684         4,364     98,917   1,662    pass
model_r3               13,987   18,614    9             7         24,765   0        pass
model_r5               116,230  24,087    1             1         68,365   0        pass
model_r7               104,477  113,776   3,089         2,970     117,236  0        pass
model_r8               28,528   41,549    2,284         603       42,249   684      pass
model_a                73,929   41,549    5,513         2,443     44,076   0        pass
model_b                44,144   33,865    3,504         3,430     37,391   225      pass
model_c                21,183   27,685    0             0         29,173   0        pass
=====================  =======  ========  ============  ========  =======  =======  ======

The two long seeds took 297 s on two jobs, and the eight others 13 to 27 s
each. ``make test-top JOBS=2`` with the new programs passed all 73 tests in
684 s, of which the eight ``rand_spec`` seeds took 10 to 17 s each and the
nine ``model_`` programs 6 to 84 s. The standalone model (``--mode model``) also passed
all 19 new entries, with Spike compared where the list says so. Every removal came within the two-cycle limit, the recovery
monitor found no error, and no row was invalidated twice in any of them.

Not reached yet:

- Address prediction, the store-set predictor, the row reserve and the tag
  vectors in flight are not in the engine that was run. ``model_r7``,
  ``model_r8``, ``model_a``, ``model_b`` and the in-flight form of
  ``model_r2`` therefore run as hit-speculation programs and pass, but their
  sequences are not reached. Likewise the collide and pair blocks meet no
  ordering speculation, because a load still waits for every older store
  address.
- Whether a program reached its sequence cannot be seen from the ports. The
  testbench counters show hit-speculation activity only, and the programs will
  need counters of predicted accesses, cancelled accesses, blocked forwards and
  ordering flushes once those features land.
- ``model_r3`` cannot place a verification in a given rename cycle. It relies
  on the spread of gaps, and a hang would show as a watchdog failure.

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
instances and runs. ``make coverage`` prints the counts, and the results are in
the coverage note.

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
``review_r2_misspeculate_kills_in_flight``                an op in execute holds the tag that misspeculates (cannot hold
                                                          as written, see the coverage note)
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
                                                          inhibit
``load_forwarded_from_store``                             a load that takes its data from the store queue
``dcache_*``                                              in the data cache: a fill error on committed store bytes, read
                                                          and write errors, every MSHR busy, the writeback buffer full,
                                                          and reset with an MSHR or writeback entry busy
========================================================  =================================================================

R9, R12 and T1 to T7 have no cover point. R9 and R12 are sizes, and the
others are checked by the tests that the design review names rather than by
one signal. The points that no test reaches are listed with their reasons in
``dv/coverage/cover_known.txt``.

What is not covered yet
-----------------------

- ``spec_double_invalidate`` and ``spec_graph_double_invalidate`` do not
  reach their case. An op invalidated by two different loads is seen only in
  ``model_r2``, ``model_r7``, ``rand_spec_1``, ``rand_spec_8`` and
  ``spec_kill_restore``.
- The dispatch bound has been reached only in the memory queue, and in IQ1
  with a ``RESERVE`` of 0. IQ0 has never been blocked (see Dispatch-bound
  programs).
- ``irq_random_stride`` runs ``kernel_stride``, which never enables
  interrupts, so it checks only that random interrupt lines do not disturb a
  program that masks them.
- Coverage of the speculation units is not collected (``make coverage`` is
  outside CI and fails).
- ``m_branch_mispredict`` is not checked, and a wrong-path report is never
  checked against anything.
- Whether more than 12 branches were in flight in ``branch_checkpoints``, or
  a flush met outstanding misses in ``flush_under_misses``, is not seen from
  the ports. The programs are built so that these occur for any reasonable
  timing, and the AXI counts in the run log show the traffic.
- A WFI between LR and SC is not tested, because the program would need an
  interrupt to wake it between the two.
- The engine is not checked to accept dispatch in the first cycle after reset,
  since the interface specification allows it to wait. Every run so far has
  accepted ops in that cycle.

Front-end predictor tests
-------------------------

``dv/unit/front/ooe_front_predict_tb.sv`` is a third build of ``make
test-front``. It drives ``ooe_front`` with the real LAP, governor and
store-set predictor inside, and its expectations come from the speculation
units note (sections Load-address predictor, Speculation governor, Store-set
predictor and Engine wiring), not from the RTL. The LAP is trained through
its port with four addresses on one stride, so by that note the next renamed
instance is predicted one stride past the last training and every later
renamed instance one stride further. The tag pool is a model in the
testbench that grants the first ``free_tags`` requesting slots in slot order.
Each case checks the rename cycle (slots taken, ``tag_request`` and every
``lq_alloc_*`` field up to ``lq_alloc_count``) and the dispatch cycle
(``OOE_MOP_PREDICTED`` and ``insert_own_valid``).

=======================  ==============================================================
case                     what it covers
=======================  ==============================================================
``hit_default``          untrained loads are hit-speculated from the reset counters
``mspecctl``             reset caps, caps for ``RESERVE`` of 5, ``NO_HIT_SPEC``,
                         ``NO_ADDR_PRED`` and both
``base_ready``           predicted with the base column clear, hit-speculated with it set
``in_group_producer``    base written by an earlier slot of the group, and by none
``tag_exhaustion``       one free tag and no free tag, the group is never held
``packing``              a store, an LR and a load in one group fill fields in load order
``accept_on_rename``     a load held by a full load queue does not advance the LAP
``hit_training``         a missed load is no longer hit-speculated
``store_set``            waits within the group, through the LFST with a wrapping
                         store-queue index, and cleared by execution and by a kill
``flush_and_reset``      a flush restarts the LAP's instances from the entry, a reset in
                         a group's rename cycle clears the predictors and the caps, and a
                         group offered in the first cycle after the reset is renamed
=======================  ==============================================================

The cases are directed and short. Branch kills in the middle of predicted
traffic are not driven by this testbench. They are reached by the top-level
programs, where the load-store unit reads the ``lq_alloc_*`` fields and
predicted loads issue.

Netlist build of the top-level testbench
----------------------------------------

The top-level testbench can run a flat netlist of ``ooe_core`` in place of
the RTL. Such a build defines ``OOE_NETLIST`` (``+define+OOE_NETLIST``). The
netlist has no parameters and no inner hierarchy, so under that define the
engine is instantiated without a parameter list, and every statement that
reaches inside ``u_core`` is left out. Without the define the testbench is
unchanged.

======================  ======================================================
netlist build           parts of the testbench
======================  ======================================================
on                      port checkers bound to ``ooe_core``, ISA model, commit
                        trace, branch-report check, first-cycle check, L2
                        model and interrupt source
on, from the ports      count of ordering flushes, count of cycles with every
                        MSHR reading a line
left out                VIQ removal and recovery monitors, VIQ counters,
                        issue and replay counts
left out                queue-row shadows and the dispatch-bound monitor
left out                counts of predicted-load issues, kill cycles with a
                        verify or a misspeculate, ordering marks, denied tag
                        requests and interrupts taken with reissued rows
                        waiting
fails the run           ``+no_hit_spec``, because it sets a CSR flop inside the
                        engine
======================  ======================================================

A netlist run therefore checks every retired op against the ISA model, and
its commit log can be compared with Spike, but it does not check the removal
limit, selective recovery or the dispatch bound. Those are checked on the RTL.

Flop-hold measurement
~~~~~~~~~~~~~~~~~~~~~

``make test-flop-hold`` runs outside CI. Its method is given in Physical build,
section Flop hold. The testbench for its netlist is the
``OOE_NETLIST`` build above, compiled from the same files as the default
build. The counter block that the flow adds to the netlist's ``ooe_core``
picks the sampled cycles from the engine's own ports (``sleep`` for WFI, and
the AXI read channel, ``m_trace_valid`` and the dispatch handshake for a miss
stall), and it sizes each flop and memory from the probe table that the flow
writes. No figure of the count comes from the testbench.

We ran ``make -j2 test-flop-hold`` on the default parameters. All three runs
passed the testbench's checks.

==========  ========  ======  ==================  ============  ============  ======
state       cycles    hold    by a stopped clock  by an enable  enables       result
                                                                alone
==========  ========  ======  ==================  ============  ============  ======
WFI         564       100.0%  100.0%              0.0%          97.8%         pass
miss stall  443,280   99.0%   1.1%                97.9%         97.9%         pass
==========  ========  ======  ==================  ============  ============  ======

The netlist has 560,441 flop and memory bits on 13 gated clocks (the engine
gate and the twelve CGT checkpoint copy gates). Only ``sleep_reg`` runs on the
free clock. In a miss stall about 5,600 bits load in each cycle, which is 1.0%
of the total. They come mostly from the units below.

==================================  ==============  ====================================
unit                                bits a cycle    largest registers
==================================  ==============  ====================================
``u_front``                         2,463           ``u_store_set.ssit_valid_reg`` (1,024),
                                                    ``u_rename.rat_reg`` and
                                                    ``rrat_reg`` (248 each),
                                                    ``u_rename.ckpt_older_reg`` (144)
``u_lsu``                           1,151           ``u_load_queue.br_mask_reg`` (576),
                                                    ``u_load_queue.store_reg`` (240)
``u_iq0``, ``u_iq1``, ``u_mq``      473, 473, 395   ``br_mask_reg`` (288, 288, 240)
``u_commit``                        232
``u_int_cluster``                   219
``u_scoreboard``                    159             ``ready_reg`` (159)
==================================  ==============  ====================================

Gate-level runs
---------------

``make test-gate`` checks a generic gate-level netlist of the whole engine, as
the release requires. It runs outside CI. ``syn/ooe_gate_netlist.tcl`` reads
the RTL with the slang front end (``read_slang``), as the ASAP7 synthesis does,
maps each module to generic gates with ``synth -noabc`` and no liberty, and then
flattens the engine. Clock gates and RAM wrappers stay black boxes, because the ASAP7
flow places a library cell or a macro behind each of them, and both runs
compile their RTL models beside the netlist. ABC is left out to keep the run
time down, so the netlist contains Yosys's own generic gates.

The netlist is checked in two runs:

* ``gate-program`` builds the top-level testbench around the netlist in
  Verilator, with ``OOE_NETLIST`` defined so that every statement reaching
  inside ``u_core`` is left out. It runs ``mem_loadstore`` with
  ``+fe_noisy=30``, so loads, stores, forwarding and branch mispredictions
  with wrong-path ops all occur. The ISA model checks every retired op, and
  the commit trace is compared with Spike.
* ``gate-reset`` runs the netlist in Icarus from an all-X state, with no
  random initialization. It holds ``rst_n`` low for one rising edge, which
  the interface allows, and checks at the falling edge of each of the first
  16 cycles after reset that ``s_dispatch_ready``, ``m_redirect_valid``,
  ``m_branch_valid``, ``m_trace_valid``, ``m_axi_arvalid``,
  ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready`` and
  ``sleep`` are 0 or 1. Data outputs that are still unknown in the first
  cycle are listed in the log but do not fail the run.

A run that cannot build its netlist, its testbench or its simulator counts
as failed, and the target prints the pass and fail counts of both runs and
its run time.

Netlists written before gate mapping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word-level netlist of the slang reading, written right after ``proc`` and
``flatten``, fails programs with wrong load data in Verilator, while the same
netlist from ``read_verilog`` passes. The fault is in Verilator 5.052, not in
the netlist. The slang front end keeps ``store_mask_reg`` of
``ooe_dcache_mshr`` as a memory and expresses the byte-lane writes
(``store_mask_reg[i][alloc_word*8+:8] <= alloc_mask`` and the merge below it)
with ``$shiftx`` cells, which ``write_verilog`` prints as an indexed part-select
with a negative start, such as ``alloc_mask[$signed(offset)+:64]``. Verilator
returns that select as if the start were 0, so every lane but the first loses
its store bytes, and the fill beats later overwrite committed store data.
Icarus returns the right value, and a bounded equivalence check in Yosys finds
the written netlist equal to the RTL. ``read_verilog`` turns the array into
separate registers, so its netlist has no such select.

The gate-level flow maps every shift to gates before it writes the netlist,
so the Verilator run never sees the construct. A netlist that Verilator runs
must not be written before ``techmap``.

What was run
~~~~~~~~~~~~

``make test-gate`` has not completed. A first version of the netlist step
mapped the register arrays to flops and then ran ``synth`` on the flat engine,
and it was stopped after 40 minutes at 13 GB, still in the coarse passes. The
present version maps module by module and was stopped after 17 minutes at
4.5 GB, in the optimization that follows ``techmap``. Neither run of the
target therefore has a result, and both are listed as known issues.
The place of the fault above was found on the data-cache
unit testbench, with the slang netlist of ``ooe_dcache`` and then of
``ooe_dcache_mshr`` alone in place of their RTL, and by running that module's
RTL and netlist side by side in Verilator on random inputs. The netlist
written after ``techmap`` matched the RTL for 200,000 cycles there, and the one
written before it did not. The load-store unit's slang netlist passes the
load-store unit testbench as the RTL does.
