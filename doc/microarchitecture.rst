Microarchitecture
=================

The engine renames up to four ops a cycle, tracks them in a reorder buffer of
``ROB_DEPTH`` entries, issues them from three dependence-matrix issue queues to
seven ports, and retires up to four a cycle. This note describes the engine as
it is built now. Loads are issued on an assumed L1 hit under a speculation tag
from the tag pool, the collapsed graph table gives every op its vector in
rename, and one verification issue queue slice per issue queue decides removal
and reissue. The load-address predictor, the store-set predictor and the
speculation governor are looked up in the front end and decide how each load
is renamed, and the load-store unit trains them. A predicted load sends an
access on its predicted address from the load queue before its own issue.
Their rules are in the speculation units note.

Block diagram
-------------

::

   s_dispatch --> [decode buffer] --> [rename] --> [dispatch] --+--> [ROB / retire / CSR] --> m_trace
                                        ^   RAT, free list,     |        |  flush, m_redirect
                                        |   12 checkpoints      v        v
                                        |            [IQ0 24]  [IQ1 24]  [MQ 20]   [scoreboard]
                                        |             |   |    |  |  |    |   |
                                        |           ALU0 MUL ALU1 ALU2 DIV LOAD STORE
                                        |           +BRU  \___ register file + bypass ___/
                                        +-- branch kill      |                 |
                                                           [LSU: LQ 48, SQ 32] -- [L1D 32 KiB, MSHRs] == AXI4 ==>

Units
-----

==========================  ======================================================
module                      contents
==========================  ======================================================
``ooe_core``                top level, clock gate, wiring
``ooe_front``               decode buffer, rename, free list, checkpoints, dispatch
``ooe_predict_stage``       predictor lookups and the speculation decision, in ``ooe_front``
``ooe_issue_queue``         one module, three instances (IQ0, IQ1, MQ)
``ooe_issue_matrix``        dependence and age matrices and the select, in ``ooe_issue_queue``
``ooe_issue_release``       two-cycle release of issued rows, used only by the queue's unit testbench and proof. A flush cancels the rows selected in its cycle and in the cycle before
``ooe_tag_pool``            speculation tags, grants and the resolve broadcast
``ooe_viq``                 verification issue queue slice, one per issue queue
``ooe_scoreboard``          readiness and latency counters per physical register
``ooe_regfile``             160 x 64 in sixteen four-bit slices
``ooe_bypass``              register-read stage and operand bypass
``ooe_int_cluster``         three ALUs, branch unit, multiplier, divider
``ooe_lsu``                 load queue, store queue, load and store pipelines
``ooe_dcache``              tags, data macros, MSHRs, writeback buffer, AXI master
``ooe_commit``              reorder buffer, retire, CSRs, trace
``ooe_cgt``                 collapsed graph table and its checkpoint copies, in ``ooe_front``
``ooe_lap``                 load-address predictor, with ``ooe_lap_train`` and ``ooe_lap_checkpoints``, in ``ooe_predict_stage``
``ooe_governor``            speculation governor, in ``ooe_predict_stage``
``ooe_store_set``           store-set predictor, in ``ooe_predict_stage``
``ooe_sleep_ctrl``          WFI sleep and wake on the free-running clock
``ooe_clock_gate``          clock-gate wrapper
``ooe_ram_1r1w``            one-read one-write RAM wrapper (flops, or macros with a registered read)
``ooe_ram_1p``              one-port RAM wrapper (data-array and tag macros)
``ooe_ram_multiport``       multi-port RAM wrapper with registered reads (flops), the issue-queue payload store
==========================  ======================================================

Shared widths, op encodings and the two packed formats are in
``rtl/include/ooe_defs.vh``. The decoded op (``OOE_DOP_*``) is what the front
end sends. The micro-op (``OOE_MOP_*``) is what dispatch writes into an issue
queue row and what travels down the execution pipes. The reorder-buffer entry
(``OOE_ROBE_*``) is what dispatch writes into the reorder buffer.

Pipeline
--------

The table follows an ALU op that is selected in cycle *t*.

=========  ===========================================================  =====================
cycle      stage                                                        unit
=========  ===========================================================  =====================
t-3        decode buffer holds the front end's group                    ``ooe_front``
t-2        R: rename, resource check, index allocation                  ``ooe_front``
t-1        D: reorder-buffer write, queue insert                        ``ooe_front``
t          S: select, scoreboard update                                 issue queues
t+1        RR: issue packet, register-file read                         ``ooe_bypass``
t+2        EX: operand bypass, execute                                  execution units
t+3        WB: result bus, register-file write, completion              execution units
=========  ===========================================================  =====================

A load has address generation (AG) in its EX cycle, reads the tag and data
arrays in DC1 at *t+3*, selects the way, aligns and merges forwarded bytes in
DC2 at *t+4*, and drives the load bus at *t+5*. The multiplier has three
stages and drives the MUL/DIV bus at *t+5*. The divider is iterative.

Result buses are ALU0, ALU1, ALU2, MUL/DIV and LOAD, in that order. Each bus is
registered at its source and is also a register-file write port. Physical
register 0 is hard zero.

Wakeup and select
-----------------

A queue row holds one dependence bit per physical register for each source,
and it requests when it is valid, its no-request bit is clear, it is not
killed or flushed in the cycle, and every register it depends on is ready in
the scoreboard. Select is per port and takes
the oldest requesting row bound to that port, using an age matrix. Selection
sets the row's no-request bit, and a reissue clears it. A row is freed only by
a remove. Remove, reissue and the select inhibit come from the queue's VIQ
slice, and the slice's pending rows feed the queue's cap gate.

A row's destination, ROB index, head-only bit, branch mask, own tag and tag
vector are kept beside its no-request bit, because select, the kill and the
retire check read them. The memory queue's predicted-load bit is kept per row
in the engine top from dispatch, and the scoreboard reads it at the load
port's select. The rest of the
micro-op is written into a payload store (``ooe_ram_multiport``) with one write
port per dispatch slot. Each port reads the granted row in the select cycle
into its issue register, so the store is never read combinationally after
select. A granted row cannot be written or freed in its select cycle, so the
word read is the one that was selected.

The scoreboard keeps a ready bit and a latency counter per physical register.

- Allocation in rename clears the ready bit and cancels any running counter.
  An allocation wins over an expiry in the same cycle.
- Selection of a producer with latency *L* makes its destination ready for
  select in cycle *t+L*. ALU ports have latency 1, and the multiplier and a
  tag-owning load 3. A predicted load whose destination is ready at its
  select, or is announced in that cycle, starts no counter.
- A column in the VIQ's ``unavailable_pregs`` is not ready from the next cycle
  and its counter stops. It wins over an expiry or an announcement in the same
  cycle, and it becomes ready again by the producer's next select or
  announcement.
- An announcement of a register in cycle *a* makes it ready from *a+1*, and
  the producer's data must then be on its result bus in *a+2*. The divider and
  the load-store unit announce. A dependent selected at *a+1* catches the data
  in its register-read stage.
- A flush makes every register ready and stops every counter.

The bypass network covers the remaining window. Operand registers are loaded
in RR, only when the issue is valid, from the register file or from a result
bus that carries the register in that cycle. In EX the operand register is
replaced by a result bus that carries the register in that cycle.

A port compares the result buses only while its stage holds an issue. The
register-read compares are gated with the queue's registered issue valid
(``issue_issued``) and the execute compares with the execute valid register,
so the selects of an idle port stay low and its operands hold. Neither gate
carries the cycle's kill, flush or misspeculate, because the execute compare
of the load port lies on the path from the result buses to the load address.

The bypass matches every result bus on its forwarding valid
(``wb_forward``), which is the held result before the cycle's kill, flush
and misspeculate. The register-file write and the completion use the
qualified ``wb_valid``. A consumer that picks up a result squashed in the same
cycle is squashed itself, because it is younger than the producer and holds
every tag of the producer's vector. The MUL/DIV bus is steered by the held
multiply result in the same way, and the divider never holds its slot in a
cycle that a multiply owns. The ALUs and the multiplier load their data
registers on ``ex_issued``, the EX valid before the cycle's kill, and their
valid bits on the qualified ``ex_valid``. These rules keep the recovery
signals off the address of the load pipe and off the wide enables of the
multiplier.

The load bus forwards on the result stage's write bit. Its qualified valid
put the commit flush, the branch unit's kill and the bus compare in series
ahead of the load address, and in the linked engine one gate drove that valid
into about 120 loads. The one load whose consumers do not hold its vector is
a predicted load, because they carry only its own tag. Its real data is
written only when its vector is empty in DC1, and a replay of it is picked
only with an empty vector, so no tag can kill that write in the result stage.
A predicted access carries no vector. The bound checks are:

- the LSU checker asserts that the load bus's two valids differ only by the
  result stage's kill, and that a predicted load's forwarded data holds no tag;
- the engine checker (``ooe_core_checker``) asserts on every port and bus that
  an op that reads a squashed result in RR or EX is squashed in the same cycle.

A load that owns a tag starts its counter at select, so its dependents are
selected three cycles later, in the cycle of its DC1. A predicted load whose
access announced before its select, or in the select cycle, has woken its
dependents already and starts none. An untagged load, a load
replayed from the load queue and a load whose tag has resolved announce their
data in DC1 once the tag compare and the store-queue search show that the data
will be on the load bus two cycles later, so their dependents are selected
four cycles after the load.

The tag-owning load reports its check to the memory queue's slice in DC1. It
passes when DC1 hits or a forward completes, because the data then reaches the
load bus in the dependents' execute cycle, and fails otherwise (a miss, a full
set of MSHRs, a partial overlap, a store with a pending vector, a store-set
wait, a busy array or an exception). A failing load then completes like an
untagged load. The report is dropped with the load's execution by a kill or
flush, and a replay sends none.

The wakeup, select and scoreboard update form one single-cycle loop, which is
the tightest path in the engine.

A misspeculate reaches the engine in the cycle after the report, and the
scoreboard side is covered by ``unavailable_pregs``: the failing load's own
column and the columns of reissued rows.

Tag vectors in flight
---------------------

Every issued op carries its vector from select to the end of its execution,
so a misspeculate can find a holder in any stage. The vector is cleared by
``tag_clear`` in every cycle, like a branch mask by ``resolve_mask``, and an
op whose vector holds a ``tag_misspeculate`` column is killed in that cycle
as a branch kill would kill it. A killed op writes no register, raises no
wakeup or announcement and sends no completion.

==============================  ============================================================
stage                           vector
==============================  ============================================================
S, select                       the row's VIQ vector (``row_vector``), less the cycle's clear
RR, ``issue_vector``            issue register of the queue, one per port
EX, ``ex_vector``               register of ``ooe_bypass``, one per port, aligned with ``ex_valid``
WB of ALU0 to ALU2              one register per ALU
M2, M3 and result stage         one register per multiplier stage
divider                         one register for the whole divide
divide without a destination    one register per entry of its three-entry queue
AG, DC1, DC2 and result stage   one register per stage in ``ooe_load_pipe``
load queue                      one register per entry
store completion stage          one register in ``ooe_store_pipe``
store queue                     one register per entry
==============================  ============================================================

The table follows an op selected in cycle *t* and a misspeculate broadcast
in cycle *m*.

- *m* = *t+1*. The queue drops the issue packet (``issue_valid`` low), so
  the op reads no register. This replaces the drop of a reissued row that
  the queue made before.
- *m* = *t+2*. ``ooe_bypass`` drops the op from ``ex_valid``, so no unit
  takes it.
- *m* later. The unit that holds the op kills it. An ALU result is not
  written and not completed. A multiply dies in M2, M3 or its result stage.
  The divider abandons the divide in any state, including after its early
  announcement, and returns to idle. A divide to x0 leaves its queue
  without completing. A store's completion is dropped, and its store-queue
  entry loses its address valid bit.

In every case the kill acts in *m* itself, the cycle in which the VIQ raises
``reissue_rows`` for the op's row, so the op's second execution never meets
its first. With hit speculation alone, every check comes three cycles after
its load's select, so a holder of the failing tag can only be in register
read when the misspeculate arrives. The dependents of a predicted load can run
ahead of its check, so the later stages see kills as well. The op's scoreboard
column is already unavailable from the reissue, and every consumer that the killed op could have woken holds the
same tag and is killed or reissued with it.

The vector registers load only with a valid op or when one of their columns
clears. Each stage register loads when its op moves in, and the divider and
the store-queue entries reload when a held column is cleared.

Store queue. Each entry keeps the vector of the store that wrote it.
Allocation empties the vector, a write loads it, and ``tag_clear`` clears it.
A valid entry whose vector holds a ``tag_misspeculate`` column loses its
address valid bit at the end of the cycle, so younger loads see the store as
not executed until its reissue writes the entry again. Address and data are
written together, so one valid bit covers both. The store queue exports one
bit per entry, ``sq_vector_empty``, for the load pipe's forwarding, which may
take data only from an entry whose vector is empty at the start of the cycle.
An AMO or SC writes its entry with an empty vector, because it runs only at
the head.

Branch resolution. The branch unit fires only when the branch's row is
verified, and a verified row has an empty vector, so a resolution in the
broadcast register never holds a tag. A bound checker asserts that a firing
branch's vector is empty. The resolved bit of a branch that executed
without firing is cleared by ``branch_reissued``. The VIQ row's vector is the
execution's vector less the same clears, so that reissue comes in exactly
the cycle in which a misspeculate would drop the held resolution, and no
second copy of the vector is kept.

The bound checkers assert that no ALU, multiplier, divider, divide queue or
store completion writes, announces or completes an op holding a
misspeculating column, that no vector in the integer cluster holds a tag
that the tag pool does not own (``owned``), and that an abandoned divide
leaves nothing in flight. The ports added for the vectors are:

==============================  ==========  ======================  ==========================================
module                          port        width                   meaning
==============================  ==========  ======================  ==========================================
``ooe_viq``                     out         DEPTH x ``NUM_TAGS``    ``row_vector``, every row's vector
``ooe_issue_queue``             in          DEPTH x ``NUM_TAGS``    ``row_vector`` from its slice
``ooe_issue_queue``             in          ``NUM_TAGS``            ``tag_misspeculate``
``ooe_issue_queue``             out         ports x ``NUM_TAGS``    ``issue_vector``, cleared by the cycle
``ooe_bypass``                  in          7 x ``NUM_TAGS``        ``issue_vector``
``ooe_bypass``                  in          ``NUM_TAGS`` each       ``tag_clear``, ``tag_misspeculate``
``ooe_bypass``                  out         7 x ``NUM_TAGS``        ``ex_vector``, cleared by the cycle
``ooe_int_cluster``             in          5 x ``NUM_TAGS``        ``ex_vector`` of P0 to P4
``ooe_int_cluster``             in          ``NUM_TAGS`` each       ``tag_clear``, ``tag_misspeculate``
``ooe_int_cluster``             in          ``NUM_TAGS``            ``tag_owned``, read by its checker only
``ooe_lsu``                     in          2 x ``NUM_TAGS``        ``ex_vector`` of P5 and P6
``ooe_lsu``                     in          ``NUM_TAGS`` each       ``tag_clear``, ``tag_misspeculate``
``ooe_store_pipe``              in / out    ``NUM_TAGS``            ``ex_vector`` in, ``sq_write_vector`` out
``ooe_store_queue``             in          2 x ``NUM_TAGS``        ``write_vector``, one per write port
``ooe_store_queue``             out         32                      ``vector_empty`` (``sq_vector_empty``)
==============================  ==========  ======================  ==========================================

The multiplier and divider take ``ex_vector``, ``tag_clear`` and
``tag_misspeculate`` of their own port. The load pipeline takes the load half
of ``ex_vector``, and it reads ``sq_vector_empty`` in DC1 for forwarding, as
described under Load-store unit.

Rename and dispatch
-------------------

The decode buffer holds up to four ops. Its ready output to the front end is a
prefix as long as the number of slots that will be free at the end of the
cycle, so it depends only on the engine's own state.

Rename takes an in-order prefix of the decode buffer each cycle. The prefix is
limited by free physical registers, free reorder-buffer entries, free rows in
each issue queue (less the rows that dispatch inserts in the same cycle), free
load- and store-queue entries, and a free checkpoint for a control op. The
prefix ends after its first control op, so a checkpoint is always the RAT's
next state. x0 is physical register 0 and is never renamed.

The free list is a circular list of the 128 registers that are not mapped at
reset. It has a speculative head for allocation, a commit head that advances
with each committed op that has a destination, and a tail where committed ops
push the register they unmapped. A checkpoint holds the RAT and the speculative
head. The retirement RAT is updated at commit.

Each of the twelve checkpoints in ``ooe_rename_checkpoint`` is clocked through
its own ``ooe_clock_gate``, enabled only when rename takes that checkpoint, so
its 256 flops need no load multiplexer. The rename proof is single-clock and
takes no derived clock, so under ``FORMAL`` the copies are clocked by the main
clock with the gate's enable instead, and the gate itself is not proved.

Every op carries a 12-bit branch mask with one bit for each checkpoint that
was allocated and unresolved at its rename. Reorder-buffer, load-queue and
store-queue indices are allocated in rename. The load-store unit keeps its
queue tails and a copy of them for each checkpoint.

The load-address predictor, the governor and the store-set predictor sit in
``ooe_predict_stage``. They are looked up one cycle ahead of rename, so their
registered answers arrive in the rename cycle. The lookup group comes from the
decode-buffer register and the dispatch port, never from the cycle's take
count, so the queue steering of the resource check does not reach the bank
read addresses of the LAP and the SSIT. The decode buffer repeats the rest
of the resource check (reorder buffer, physical registers, load and store
queues, checkpoints) on the group up to its first control op, and assumes
that rename takes that prefix, or nothing again after a cycle in which it
took nothing of it. When an issue queue makes rename take another count,
the loads, stores and AMOs of the next cycle wait one cycle to be looked up
in their own slots. The rules are
in the speculation units note, under "Lookups and the speculation decision".

A group that rename holds back is looked up again every cycle. The LAP is told
(``lookup_accept``) only of the loads that rename takes, so a held load counts
as one instance.

In rename every plain load (not LR) gets one of three kinds:

=================  ===================================================================
kind               condition
=================  ===================================================================
predicted          LAP ``predict_valid``, governor ``addr_allow``, base pending, tag granted
hit-speculated     not predicted, governor ``hit_predict``, tag granted
untagged           otherwise
=================  ===================================================================

The base is pending when rs1 is read and either its ``preg_ready`` column is
clear in the rename cycle or an earlier slot of the group writes rs1. The
second term is needed because the free list can hand out a register whose
scoreboard column is still ready. A load asks for a tag when it would be
predicted or hit-speculated apart from the grant, so ``NO_ADDR_PRED`` and
``NO_HIT_SPEC`` act through the governor. A load that gets no grant goes on
untagged, and rename never waits for a tag. A predicted load sets
``OOE_MOP_PREDICTED`` in its micro-op and ``rename_predicted`` at the graph
table.

The load-queue allocation fields (``lq_alloc_*``) are packed in load order,
LR included, so field *k* belongs to entry ``lq_tail`` + *k*. An LR is never
predicted and never waits. The store-set predictor is looked up for plain
loads and stores, and a store's queue index at rename is ``sq_tail`` plus
the stores (SC and AMOs included) before it in the group. The wait answer of
a store is not used. The row-reserve caps of the three queues come from the
governor's registers, so after reset, with a ``RESERVE`` of 2, they are 22,
22 and 18 rows.

The collapsed graph table sits in
``ooe_front`` beside the RAT. It is read and written by the same accepted
slots, takes its checkpoint with the RAT's, is restored from the killed
checkpoint and emptied by a flush. The slot's vector and own tag travel in the
dispatch register to the queue row, the queue's VIQ row and, for the own tag,
a per-row copy in the queue that is cleared by ``tag_clear`` and sent with the
load's issue packet to the load pipe. The VIQ clears the dispatch cycle's
``tag_clear`` from the vector as it writes the row.

Steering binds each op to a port at dispatch.

=====================================  ==================
op                                     port
=====================================  ==================
ALU                                    P0, P2 or P3, by the load on the integer queues
BRANCH, JAL, JALR, CSR                 P0
MUL                                    P1
DIV                                    P4
LOAD, LR                               P5
STORE, SC, AMO                         P6
FENCE, FENCE.I, SYSTEM, illegal        none
=====================================  ==================

ALU ops are steered by the load on the two integer queues rather than by
their free rows, because ALU0 also takes every branch, jump and CSR op. The
load of a queue is the number of its ops that have not issued yet. Each
queue counts its valid rows that are not issued (``unissued_count``) from its
row registers, so the count lags the rows by a cycle, and dispatch adds the
ops that it inserts into the queue in this cycle and inserted in the cycle
before.

From the two loads dispatch registers one preference bit for each place *k*
(0 to 3) that an ALU op can have among the ALU ops of the next group. The ALU
op at place *k* prefers IQ1 when

    IQ1 load + 3 *k* <= 2 x IQ0 load + 5.

IQ1 has two ALU ports to IQ0's one, hence the factor of 2, and each op that
goes to IQ1 rather than to IQ0 moves the difference by 3. With both queues
empty the first two ALU ops of a group prefer IQ1 and the others IQ0, so a
group of three ALU ops puts one on each ALU. In a loop whose groups each end
at a branch, the waiting branches keep the IQ0 load up and the ALU ops go to
ALU1 and ALU2. Multiplies waiting in IQ0 and divides waiting in IQ1 count as
load too, which keeps rows free for the ops that only one queue takes.

An ALU op goes to its preferred queue while that queue still has a free row,
counting the ops of the group placed before it, and otherwise to the other
one. Within IQ1 the ALU ops alternate between ALU1 and ALU2. Held rows
(issued rows that wait only for their tags) are not load, because they need
no port unless they are reissued.

The preference is computed from registers alone and registered, so it leaves
the group in rename out and is one cycle older than the group that uses it.
This keeps it off the path from the queues' free counts through the free-row
checks, the rename prefix and the take count to ``s_dispatch_ready``. The
registers are:

======================================  ==========================================================
register                                contents
======================================  ==========================================================
``unissued_count`` (issue queue)        valid rows that were not issued a cycle ago
``prefer_iq1_reg``                      the preference bit of each place among the group's ALU ops
``iq0_insert_reg``, ``iq1_insert_reg``  the ops that dispatch inserted into each queue a cycle ago
======================================  ==========================================================

Ops that go to no queue are written into the reorder buffer as done. CSR ops,
LR, SC and AMOs are marked head-only: their row requests only when its
reorder-buffer index is the head and the retire logic allows head execution.
An AMO or SC goes to P6 as one op with the address in rs1 and the data in rs2,
and its result returns on the load bus.

Recovery
--------

Three events change the machine's state. All are registered at their source
and act in the cycle they are broadcast.

- Commit-time flush (``flush_valid``) from the retire logic. Everything in
  flight is emptied except committed stores and the data cache's own
  transactions. The RAT is copied from the retirement RAT, the free-list head
  is set to the commit head, and every checkpoint is freed.
- Branch kill (``kill_valid``, a one-hot ``kill_mask``, the checkpoint and the
  branch's reorder-buffer index). Every op whose branch mask holds the bit
  dies in that cycle, wherever it is. Rename restores the RAT and free-list
  head from the checkpoint and frees it and every younger checkpoint. The
  decode buffer, rename and dispatch stages are emptied, because every op in
  them is younger than the branch.
- Branch resolve (``resolve_mask``). Every holder of a branch mask clears these
  bits in the same cycle, and the checkpoint is freed in that cycle.

When a flush and a kill meet, the flush wins. A pipeline register that drives
another unit gives its valid already qualified by the cycle's kill and flush,
and its branch mask already cleared by the cycle's resolve mask. A killed op
writes no register, raises no wakeup or announcement and sends no completion.

IQ1 selects no divide while ``div_inhibit`` is high. The cluster raises it
from the cycle after the select of a divide with a destination through the
cycle in which the divider drives that result on the MUL/DIV bus, or until the
divide is abandoned. It is also high while the queue of divides to x0
described below holds an op. It is driven from registers only, because the EX
valid of P4 arrives too late to reach IQ1's select in the same cycle.

A divide that writes x0 has no destination, so it raises no select toward the
scoreboard and never enters the divider. It completes through a three-entry
queue that uses the MUL/DIV completion slot when neither unit needs it. Such a
divide raises ``div_inhibit`` only from the cycle after its EX, when it sits in
the queue, so divides selected in three consecutive cycles can all reach the
queue before the inhibit holds IQ1. The queue has three entries for that case.

The branch unit sits in ALU0 and resolves in EX. It compares the computed next
pc with the predicted one kept in its 12-entry table, which dispatch writes
for each checkpoint. A mismatch becomes a kill in the next cycle, together
with ``m_redirect``. A taken target that is not 4-byte aligned raises
instruction-address-misaligned and does not redirect. Each table entry keeps a
resolved bit and a verified bit. IQ0's VIQ slice sets the verified bit when it
removes the branch row (``branch_verified``), and clears the resolved bit when
it reissues the row (``branch_reissued``). A branch whose verified bit is set,
or is being set in that cycle, fires in EX. One that executes before its row
is removed is held in the table with its outcome until the VIQ removes the
row, and a reissue of the row drops the held outcome. Held branches fire
ahead of the one in EX, which is then held in turn, so at most one branch
fires a cycle and none waits for ever. A branch row whose vector holds no tag
is removed in the cycle after its select.

Commit
------

The reorder buffer retires up to four done ops a cycle from its head. It stops
at the first op that is not done, that traps, or that needs handling at the
head. An op also counts as not done while a valid queue row holds its
reorder-buffer index: every queue compares its rows' indices with the four
head slots, so an op retires only after it executed and its row was removed. Exceptions are precise and are taken at the head. Interrupts are taken at
the head before a head-only op starts executing. Once the retire logic has
allowed a head-only op to execute, it does not take an interrupt at that op.

The retire count passes a register before ``minstret`` adds it, because the
count waits on the queues' check of the head slots. A CSR op reaches EX at
least two cycles after it became the head, and nothing retires while it is
there, so a read or write of ``minstret`` always finds every older retirement
added. A bound checker asserts that no count is waiting when a CSR op
executes.

A load marked by an ordering check does not retire. When it reaches the head
and is done, the older ops have retired, and the engine flushes and redirects
to the load's own pc with the reason ``ORDER``, through the same path as the
FENCE.I and CSR flushes. Nothing is written to the trace for the load, and an
exception or interrupt at the same op is taken first. The mark is a bit per
reorder-buffer entry, set by ``order_flush_valid``, merged into the head
window like a completion and cleared when the entry is allocated.

CSR ops execute on ALU0 while at the head. The CSR is read and written in ALU0's
EX cycle, and the old value returns on the ALU0 bus. A CSR op that writes a CSR
retires and then flushes with a redirect to pc + 4. FENCE waits for the store
queue to drain. FENCE.I also asks the data cache to write back every dirty line
and waits for the last write response before it retires and redirects. WFI waits
for the store queue to drain and the data cache to go idle, retires, flushes,
and raises ``sleep_request``, which holds dispatch at the port and into the
decode buffer until the wake flush. The flush does not reach the data cache, so
a load in the address stage when the WFI retires and a lead fill sent up to the
flush cycle can still take an MSHR. ``ooe_sleep_ctrl`` stops the engine clock at
the end of a cycle in which ``sleep_request`` is high, ``flush_valid`` is low
and the data cache's ``idle`` is high. The flush cycle is excluded because the
lead fill register can still load in it. From the cycle after the flush no load,
lead fill or store reaches the cache, so the state left by the last engine edge
is idle too, and no AXI transfer is presented or outstanding while the engine
sleeps. The sleep controller runs on the free-running clock and restarts the
clock when an interrupt is pending in ``mip`` and ``mie``, or when ``rst_n`` is
low. On wake the engine redirects to pc + 4 with the reason ``WAKE``.

The trace is registered one cycle after retirement. The rd value is read from
the register file through four trace read ports that are enabled only for
valid slots. Memory fields come from the load-store unit, which shows its four
oldest uncommitted load-queue and store-queue entries.

Reorder-buffer storage
~~~~~~~~~~~~~~~~~~~~~~

An entry's status (written, done, exception, cause and ordering mark) is kept
in flops, because completions, issues and marks change it at any index. The
fields that dispatch writes and only the head reads are the pc, the
instruction, opcode and function, rd, the destination and stale registers, the
load and store bits and the serialize bit, 131 bits in all. They are kept in
four banks, and bank b holds the entries whose index is b modulo 4, so the four
dispatch writes and the four head reads of a cycle each meet every bank at
most once. A bank is an ``ooe_ram_1r1w`` with the registered read and the
write-to-read bypass, ``ROB_DEPTH``/4 rows deep.

A bank is read one cycle ahead, at the row that its entry of the next head
window will have. Within head+0..7 a bank holds two entries, so the retire
count only chooses between two precomputed rows, and after a flush the rows
follow the tail. A word written in the cycle that it is read is taken from the
bypass, so an op written done at dispatch can still retire in the next cycle.

The read register of a bank loads only when its row moves, which happens when
the bank's head entry retires, on a flush, and in reset and the cycle after
it. The cycle after reset is needed because a reset can last a single edge,
at which the row is still taken from the old head. The wrapper also loads the
register in the cycle after a write to the row it holds, so a new op written
behind a branch kill never leaves the killed op's word in the register.

The status flops load only on the events that change them. The exception and
cause bits load on a dispatch write or a completion, and the written, done and
mark bits also load on allocation, issue and a mark.

==============  ==============  ===========================================
``ROB_DEPTH``   rows per bank   macros per bank under ``OOE_ASAP7``
==============  ==============  ===========================================
64              16              three ``fakeregfile_32x46``, half used
128             32              three ``fakeregfile_32x46``
192             48              three ``fakeregfile_64x64``
==============  ==============  ===========================================

Load-store unit
---------------

Loads and stores take load-queue and store-queue entries in program order in
rename. A load computes its address in AG and searches the store queue in DC1
for the youngest older store that overlaps it and has its address, including
committed stores that have not drained. A store that covers the load forwards
its bytes, but only while its own tag vector is empty (``sq_vector_empty`` at
the start of the cycle). A load that finds the store's vector pending takes no
data and waits in the load queue until the vector empties or the store leaves
the queue. A partial overlap holds the load in the load queue until that store
has been written to the cache. Older stores whose address is still unknown are
ignored, so a load can run ahead of them. The ordering check below catches the
loads that should not have.

A load held by a partial overlap keeps the store's entry number and is woken
once the store-queue head has passed that entry, by the same age comparison as
the store-set wait. The entry's valid bit cannot be used, because a store can
leave the queue in the load's DC2 cycle, when the load-queue entry takes its
outcome and ignores wakeups, and a full queue gives the entry to a younger
store in the next cycle. Once woken, the load replays
and gets a retry from the cache until the store buffer has written the word.

The load pipeline takes, in priority order, a load selected by the memory
queue, a replay from the load queue, a predicted access and an atomic at the
head. A replay
reserves its slot by inhibiting the memory queue's load select for one cycle,
and the data cache asks for an array cycle the same way. Misaligned accesses
and addresses at or above 2^40 trap, misalignment first.

Committed stores drain in order, one 64-bit word at a time, and consecutive
committed stores to one word are merged before they drain. AMOs, LR and SC
execute at the head once the store queue has drained. An SC or AMO writes its
address into its store-queue entry from the store pipe, long before it
executes, with a flag that its data is still to come. A younger load that
overlaps it sees a partial overlap and waits until the atomic has left the
queue, and the address takes part in the ordering check like a store's.

Store-set wait
~~~~~~~~~~~~~~

The front end gives each allocated load the store-queue entry that the
store-set predictor names (``lq_alloc_wait_valid`` and ``lq_alloc_wait_sq``),
and the load-queue entry keeps it. The wait holds while the named entry is
among the load's older stores (by the same age comparison as above) and has no
address. It therefore ends when the store writes its address, when the store
leaves the queue, or when a kill empties the entry. A younger store that takes
the entry later is never older than the load and never holds it. A load whose
wait holds in DC1 goes to the wait state and replays once it ends. Atomics at
the head never wait.

Ordering check
~~~~~~~~~~~~~~

A store's address is written into its store-queue entry at the end of its
address stage (cycle T). In T+1 the store searches the load queue for younger
loads that overlap it by at least one byte and already have their data. A load
has its data when its entry is done, or when its DC2 outcome is written in
T+1. A load whose data was forwarded from a store between this store and the
load is skipped, because its data is current. The matching entries are
registered, and in T+2 the oldest of them is picked from the load-queue head
and its reorder-buffer index is sent on ``order_flush_valid`` and
``order_flush_rob``. Entries killed in T+1 or T+2 are dropped. The search
runs a cycle after the address stage rather than in it, because the address
add and the 48-entry compare do not fit in one cycle at the target clock.

The windows line up as follows, with the load's address stage in cycle A:

=============  ==========================================================
load           how the violation is found
=============  ==========================================================
A <= T-2       the entry is done in T+1 and found by the load-queue search
A = T-1        the load is in DC2 in T+1, found from its outcome
A = T          the load's DC1 search in T+1 sees the store's address
A >= T+1       the load's own search sees the store
=============  ==========================================================

The store's completion is held one cycle after its check (T+2), so no load
younger than the store can retire before its mark reaches the reorder buffer.
A load that misses is not done and will search the store queue again on its
replay, so only loads with data are marked. A DC2 load is marked even when its
outcome is an exception, which costs a needless refetch and nothing else.

The same pipeline drives the store-set training: ``order_train_valid`` with
the load's pc (kept in its load-queue entry from AG) and the store's pc (kept
with the check) in T+2, and ``store_exec_valid`` with the store's entry in
T+1. ``kill_sq_mask`` shows, one cycle after a branch kill or a commit-time
flush, the store-queue entries that it emptied.

Predicted loads
~~~~~~~~~~~~~~~

A predicted load arrives at the load queue with its predicted address, size,
destination register, store-queue position and own tag, which the front end
hands over at allocation. Its entry then sends one predicted access into the
load pipeline. The access takes the address stage only when no queue-issued
load or replay wants it, and an atomic with a reserved slot goes first. An
access is picked from a registered oldest-first search over pending entries,
so it can enter the address stage two cycles after allocation at the
earliest. The entry whose access takes the stage and the entries that a
wrong check drops in that cycle are left out of that cycle's search, so the
accesses of pending entries can take the stage in consecutive cycles.

The access searches the store queue and reads the arrays like any load. When
DC1 hits or a forward completes, it announces the destination in DC1, drives
the load bus two cycles later, and the entry records that its data was
delivered. A miss, a full set of MSHRs, a retry, a partial overlap, a blocked
forward or a store-set wait delivers nothing. An access whose entry lacks
the fill bit is sent with ``load_no_fill``, so a miss on a line that no MSHR
holds gets a retry and takes no MSHR. Like every load, the access
ignores older stores whose address is not yet known, so it can deliver stale
data. The verifying issue or the ordering check makes that good, as the next
paragraphs describe. The access
writes no load-queue state apart from the delivered bit, sends no completion
and starts no fill wait. It carries no tag vector, because its data does not
depend on the base.

The access carries the branch mask of its load. Every load of a rename group
has the group's mask, because a control op ends its group, so the load queue
writes that mask (``lq_alloc_br_mask``) into the entry at allocation and the
queue issue writes it again. The access takes the mask into the address stage,
and the load pipeline kills the access from its own stage registers in AG,
DC1, DC2 and the result stage as it kills a queue-issued load. The
source select drops an access whose mask meets the cycle's kill, as it does
for a replay, so a killed access makes no data-cache request. The load
queue's own kill check by position is never used by the pipeline.

Once the load's memory-queue row is selected, a predicted access that has not
announced is cancelled. The load pipeline sees the select one cycle later, in
the register-read stage, as ``issue_own_valid`` with the load's tag. In that
cycle the entry's pending bit clears, a pick of that entry is dropped, and an
access of that tag in DC1 neither announces nor records delivery. An access
that announced in the select cycle or earlier is complete and keeps its data.

The queue issue of a predicted load is its verifying issue. The address stage
computes the address and compares it with the predicted address from the
entry. A load whose access delivered was woken by the access, and its
select starts no latency counter. A load without delivered data runs as a
hit-speculated load from its select: the counter wakes its consumers, it
reads the arrays, and its check needs both the address match and a DC1 hit
or forward.

.. list-table:: Verifying issue selected in cycle *t*
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - events
   * - *t+1*
     - RR. A predicted access of the load that has not announced is cancelled.
   * - *t+2*
     - AG. Address compare. A match with delivered data makes no data-cache
       request.
   * - *t+3*
     - DC1. Store-queue search, also after a skipped read. Report, pass when
       the addresses match, the entry is not stale and, for a skipped read, no
       older overlapping store is found. Without delivered data it also needs
       a hit or a forward. A passing match with delivered data announces the
       destination again. Real data is announced only after a match.
   * - *t+5*
     - WB. Completion. The register is written only by real data.

A store whose address became known after the predicted access was not seen
by it. Its ordering check marks every younger entry whose delivered predicted
data overlaps it as stale, and the verifying issue of a stale entry fails its
check and reads again. A skipped read that finds an older overlapping store in
the store queue also fails its check and goes on as a real access without the
array read, forwarding from that store or waiting for it, which covers a
store whose check comes while the verifying issue is in flight. A store
whose address becomes known after the verifying issue finds the load done,
and the ordering check marks it for a refetch.

The repeated announcement after a skipped read makes the column ready again
after an invalidation of the load, and the register file already holds the
value. A mismatch reports fail, and the VIQ marks the destination unavailable
in that cycle, which would hide an announcement of the same cycle. The entry
therefore takes no data on a failing check and replays. The replay of a
predicted load waits until the entry's vector is empty, so consumers that
lack the base's tags are woken only with final data. Real data that passes
its check with tags still in the vector is used, and the memorization bit
holds the load's tag until the vector verifies.

Every load-queue entry keeps the vector of its queue issue and clears
``tag_clear`` from it every cycle. An entry whose vector meets
``tag_misspeculate`` returns to waiting for its queue issue, because the VIQ
reissues its row, and a replay carries the entry's vector. The load pipeline
carries the vector through AG, DC1, DC2 and the result stage and drops a load
that meets ``tag_misspeculate`` there, with no write, announcement, report,
completion or training.

Training is sent from DC1 of every queue-issued load that is not killed
(``lap_train_*``, ``addr_train_*``, and ``hit_train_*`` when the arrays were
read). The LAP training carries the load's entry (``lap_train_lq_index``),
which the predictor uses to find the trained instance. The load queue also
keeps each load's pc from its address stage for the ordering training.

The load-store unit is built from the modules below. The store queue keeps its
entries and pointers and passes every entry's fields as flat buses to three
modules that only read them, so each of those can be placed as a unit of its
own.

==========================  ======================================================
module                      contents
==========================  ======================================================
``ooe_lsu_load``            load queue and load pipeline, with the own-tag staging
``ooe_load_queue``          entries, wait states, store-set wait
``ooe_lq_order_check``      ordering check of a new store address and the oldest violating load
``ooe_lq_oldest_pick``      registered oldest-first pick, used for the replay and the predicted access
``ooe_load_pipe``           source select, AG, DC1 and DC2, result bus
``ooe_load_align``          forwarded-byte merge, alignment and extension in DC2
``ooe_load_slot_reserve``   address-stage slot reservation two cycles ahead
``ooe_store_queue``         entries, pointers, vectors, drain register
``ooe_sq_forward``          load search: overlap compare, youngest older store, data select
``ooe_sq_drain_merge``      drain group of up to four committed stores to one word
``ooe_sq_window``           trace window of the four oldest uncommitted stores
``ooe_store_pipe``          address generation, store-queue write, traps and completion
``ooe_lsu_atomic``          head-of-ROB sequencer for LR, SC and AMOs, with the reservation
==========================  ======================================================

Data cache
----------

The cache is 32 KiB, 8-way, with 64-byte lines and 64 sets, tree PLRU,
write-back and write-allocate. The data array is sixteen 256 x 64 one-port
macros (eight ways in two word-interleaved banks) without a write mask, so a
partial store reads and merges the word before writing it. A sequencer
access never shares a cycle with a load read, so each macro takes the
sequencer's row when the sequencer selects that macro and the load's row
otherwise. Every macro thus has its own address multiplexer. The tags are held
twice, in two sets of eight 64 x 28 one-port macros (one per way) that are
written together. The load copy is read in the address stage with the data
array, and the job copy serves the store, fill and clean sequencer. Valid,
dirty and PLRU bits are in flops.

The job copy is read only when the set it holds is not the one the sequencer
asks for, and its data is used only while that set matches. A store's set is
read in the cycle the store is accepted, so a store hit costs no extra cycle.
A dirty victim and a dirty set found by the clean walker wait one cycle for
their tags. A tag is written only by the last write of a fill, which never
shares a cycle with a load read, and the job copy is read again after it.
The victim's valid bit is cleared before the fill's first data write, in the
victim step for a clean line and after the last eviction read for a dirty
one. The load pipe reads the valid bits in DC1, a cycle after its tag and
data reads, so a load to the old line either misses or read the old data
before the first write.

The tree PLRU keeps seven node bits per set. Way bit 2 picks the subtree below
the root and way bit 0 the leaf, and each node bit points to the subtree that
was used less recently. A load hit updates the tree in DC1, and a fill or a
store write updates it in the cycle it writes the arrays. When a hit and a
fill or store write update the same set in one cycle, only the fill or store
write is applied. A fill into a set whose ways are all valid replaces the way
that the tree points to.

A load reads every way's tag and addressed word in DC1 and selects the way in
DC2. The response is a hit with the aligned 64-bit word, a miss that names the
MSHR to wait for, full when every MSHR is busy, or retry when the word has a
pending store write, the line is in the writeback buffer or the arrays are
busy. Each MSHR holds one line address and a 64-byte fill buffer. Secondary
misses merge onto the pending line, and a committed store that misses keeps its
bytes in the MSHR until the fill arrives. A store to a line whose fill is
already pending merges into that MSHR in the same way, so the store buffer is
free again before the fill returns and the line is read only once. The fill writes its whole line once
all four beats are in. MSHRs and writeback entries are never touched by a kill
or a flush.

The cache's side signals to the load-store unit behave as follows.

- ``load_dc1_hit`` is high in DC1 exactly when the DC2 status will be a hit.
- A request with ``load_no_fill`` that misses on a line that no MSHR holds
  gets a retry and allocates none. This includes the case where every MSHR
  is busy, in which any other load gets full. Its other outcomes are those
  of any load.
- ``fill_valid`` for an MSHR always follows every miss answer that named it. A
  load that meets its line being installed gets a retry.
- ``mshr_free`` is a level, high while any MSHR is idle.
- ``starve`` pulses once a fill, store write, eviction or clean step has waited
  eight cycles behind loads, and again every eight cycles while it waits.
- ``clean_done`` stays high until ``clean_req`` drops. The clean first waits for
  the store buffer and for every MSHR that holds store bytes.
- ``store_ready`` is registered. One store is buffered, a full-word store hit
  takes one free array cycle and a partial one takes a read and a write.
- ``busy`` is high while an MSHR, a writeback entry, the store buffer, a
  sequencer job or a clean is active. ``idle`` is high when ``busy`` is low,
  DC1 holds no load or lead fill and no lead fill waits in its register. A
  request in DC1 can allocate an MSHR at the next edge and a waiting lead fill
  two edges later, which is why both count. Both levels come from flops only.
  An idle cache has no AXI transfer presented or outstanding, and presents
  none in the next cycle.

Tag pool
--------

``ooe_tag_pool`` holds an owned bit and the owner's 12-bit branch mask for
each of the ``NUM_TAGS`` tags. Its ports and rules are in the speculation
units note.

Grants are made from registers. At the end of every cycle in which the owned
bits change, the pool computes the four lowest free tags and the free count
from the next owned bits and registers them. In rename the *k*-th requesting
slot takes the *k*-th registered pick, when *k* is below the free count, so the
grant path is a prefix count of four requests and a 4:1 mux. A kill or flush
cycle grants nothing.

The VIQ slices' requests are ORed outside the pool and registered. A request is
registered only for a tag that is owned, is not resolving in this cycle and
whose owner is not killed or flushed in this cycle, so the next cycle's
``tag_clear`` never names a free tag. ``tag_clear`` and ``tag_misspeculate``
are these registers as they are. A tag whose owner is killed in the broadcast
cycle stays in the broadcast, which is harmless because every holder of the
tag dies in the same kill. We keep the kill out of the broadcast because the
broadcast feeds the squash of every execution unit, and a mask there put the
flush, the branch kill and the squash in series in one cycle. A tag becomes
free at the end of the cycle in which it is cleared,
killed or flushed, and the picks registered at that edge can give it out in
the following cycle.

Power. The owned bits, picks and free count load only when an owned bit
changes. The broadcast registers load only when a request arrives or a
broadcast ends. An owner mask loads on its grant and on a resolve that
touches it.

Verification issue queue
------------------------

``ooe_viq`` is one slice per issue queue with one row for each queue row. The
queue tells the slice where each op went, which rows were selected and which
were killed, so the slice keeps no branch masks.

=====================  =========  ===================================================
field                  bits       meaning
=====================  =========  ===================================================
``valid_reg``          1          row holds an op (reset)
``issued_reg``         1          op selected and not reissued, equal to the no-request bit (reset)
``own_valid_reg``      1          op owns a tag that has not resolved (reset)
``memo_reg``           1          memorization bit: check passed while the vector was not empty (reset)
``vector_reg``         NUM_TAGS   tags the op depends on
``own_tag_reg``        TAG_W      the op's own tag
``dst_valid_reg``      1          op writes a physical register
``dst_preg_reg``       8          that register
``branch_reg``         1          op is a control op with a checkpoint
``checkpoint_reg``     4          its checkpoint
=====================  =========  ===================================================

Verify and invalidate. Each row ANDs its vector with ``tag_misspeculate``
and reduces it (invalidate) and reduces its vector alone (empty). Both inputs
come from flops of the tag pool, and every output to the queue is a row flop
ANDed with one of these reductions:

- ``remove_rows``: valid, issued, empty vector and no own tag, and not killed;
- ``reissue_rows``: valid, issued and invalidated, and not killed;
- ``select_inhibit_rows``: valid and invalidated;
- ``pending_rows``: valid and not empty.

A report from the load-store unit never reaches these outputs, so the queue's
select loop sees only early signals. The kill is left out of
``select_inhibit_rows`` because ``row_kill`` comes from the queue's late
``kill_mask`` compare in the same cycle and would put that compare on the
select path. The queue drops a killed row from its own request, so it selects
the same rows. ``remove_rows`` and ``reissue_rows`` keep the kill, because
the replay counts and the checkers read them as events of surviving rows. In
the queue they reach only row flops.

Decision logic. A report is compared with the own tag of every row. It acts
only on a valid, issued row with an unresolved own tag that is neither killed
nor invalidated in the cycle. A failing report raises ``misspeculate_request``
for the tag and marks the row's destination unavailable. A passing report
raises ``verify_request`` when the row's vector is empty after this cycle's
``tag_clear``, and otherwise sets the memorization bit. A row with the bit set
raises ``verify_request`` in the first cycle in which its vector empties
after the clear, unless it is invalidated in that cycle, and then clears the
bit. A reissue clears it. At most one row fails in a cycle, so its
destination is muxed out and decoded once. Reissued rows decode their own
destinations.

Removal waits for the own tag to resolve, so a tag-owning load leaves its
queue one cycle after ``tag_clear`` carries its tag. Every other row leaves
one cycle after its select or after the clear of its last vector tag,
whichever is later. That gives at most two cycles from a verify request to
removal.

The tables follow a hit-speculated load L that owns tag T and an issued
consumer C whose vector is {T}. The load-store unit reports L's check in
cycle *p*, and L's vector is empty.

.. list-table:: One verify
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - events
   * - *p*
     - Report pass for T. L's slice raises ``verify_request`` for T. The pool
       registers it.
   * - *p+1*
     - ``tag_clear`` carries T. Every holder clears column T at the end of the
       cycle. L loses its own-tag valid bit. The pool frees T.
   * - *p+2*
     - L and C raise ``remove_rows``. T can be granted again.

.. list-table:: One misspeculate
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - events
   * - *p*
     - Report fail for T. L's slice raises ``misspeculate_request`` for T
       and puts L's destination in ``unavailable_pregs``.
   * - *p+1*
     - ``tag_clear`` and ``tag_misspeculate`` carry T. C raises
       ``reissue_rows`` and ``select_inhibit_rows`` and puts its
       destination in ``unavailable_pregs``. A waiting row that holds T
       raises ``select_inhibit_rows`` only. Column T clears everywhere, and C's
       issued bit clears.
   * - *p+2*
     - L is removed. C requests again once L's real data is announced.

If a branch kill in *p+1* kills L, T is dropped from both broadcasts in
that cycle, and C, which is younger than L, is killed too.

Power. A row's control bits load only on an insert or, while the row is
valid, on a kill, select, remove, reissue, report, own-tag resolve or a set
memorization bit. The vector loads only on an insert or when a column it
holds clears, so a waiting row whose tags do not resolve holds its vector
with the enable low. The payload fields load only on an insert. An idle row,
an issued row with nothing pending and every invalid row therefore hold all
their flops. Each row also ANDs ``tag_clear`` and ``tag_misspeculate`` with
its valid bit before they meet its vector, and the own-tag resolve with its
own-tag valid bit. A killed row keeps its old vector, and without this gate
its terms would follow every broadcast. With it, every verify, invalidate and
clear term of an invalid row, or of a row that holds and owns no tag, stays
constant.

Collapsed graph table
---------------------

``ooe_cgt`` keeps one ``NUM_TAGS``-bit vector for each of x1 to x31 and a
copy of all 31 for each of the 12 checkpoints. x0 has no storage and reads as
empty. Its ports and rules are in the speculation units note.

The four slots of a group are resolved in one pass. Each slot reads its
sources from the table and then replaces them with the write vector of the
youngest older slot that writes the same register, so a group behaves as if
its slots wrote the table one after another. The clear mask is applied to
every source and write vector as it is formed, so the next table, a
checkpoint capture and the outputs never see a resolving column.

A copy is written only when it is captured, with the table as it is after the
group's writes and the cycle's clear. Beside each copy a ``NUM_TAGS``-bit mask
collects the columns cleared since its capture. A kill restores the table from
the named copy less its mask and less the clear of the kill cycle, which is
the same as clearing every copy in place. Capture zeroes the mask, and a flush
or reset sets every mask, which empties every copy. The copy bits are not
reset, because their mask guards them.

Each copy is clocked through its own ``ooe_clock_gate``, enabled by its
capture, so its bits need neither a clear gate nor an enable multiplexer.
Each table entry and each mask has a register enable. An entry loads when a
slot writes it, on a kill or flush, or when it holds a column that is being
cleared, and a mask loads on a capture, a flush or any clear.

``make synth-cgt`` synthesizes the table alone with 16 tags at 3,125 ps. It
gives 35,206 cells, of which 6,640 are flops and 12 are clock gates, and a
worst setup slack of +1,150 ps before placement. The worst path runs from
``rename_rs1`` through the in-group forwarding to ``source_vector``. Place and
route has not been run.

Load-address predictor
----------------------

``ooe_lap`` looks up four slots a cycle and answers in the next cycle, and
``ooe_lap_train`` trains one completed load a cycle in three stages. The rules
that a model needs are in the speculation units note. This section covers how
they are built.

==========================  =========================================================
structure                   implementation
==========================  =========================================================
four entry banks            256 x 121 each, ``ooe_ram_1r1w`` with a registered read,
                            four 128 x 64 register-file macros a bank
context table               1,024 x 40, the same wrapper, eight macros
entry valid bits            1,024 flops, read by the lookups and the training
context valid bits          1,024 flops
in-flight records           eight records of 58 bits in flops, the lowest free one allocated first
checkpoint copies           the eight accept counts and a stale bit per record, for each
                            of the 12 checkpoints
instance slots              48 x 11 bits in flops (counted, record, number), one per
                            load-queue entry, written at rename and read by the
                            training
pipeline registers          lookup keys, training stages T1 and T2, and the two
                            bypass registers
==========================  =========================================================

The banks and the context table use the wrapper's registered-read option. In
the ASAP7 build it places ``fakeregfile_128x64`` macros, which have one read
and one write port and a registered read. A second read port is not needed,
because the training takes its bank's read port in its first cycle and the
lookups of that bank give no prediction in that cycle.

A macro read in the cycle of a write to the same word is never used. The
training bypasses the entry from its own T2 stage and from a register that
holds the write of the cycle before, and the lookups use that register too.
The context table read has the same register, and a training whose old and
new context slots are the same takes its own address. The bypasses make
trainings behave as if each was applied alone and in order.

The slowest path is in the predict cycle. It runs from the bank macro's
output through the bypass multiplexer, the tag compare and the in-flight
record match, to the 40-bit stride add and the output multiplexer. The
training's slowest path runs from the context macro through the T2 bypass
into the next training's 40-bit subtract and counter update.

``make synth-lap`` gives 53,716 cells, of which 4,333 are flops, and 24
``fakeregfile_128x64`` macros, with a worst setup slack of +456.1 ps before
placement. The worst path is the predict-cycle path above, ending at
``predict_addr``. Place and route has not been run.

A record is free when it is invalid or has no pending instance. A checkpoint
copy takes every record's accept count after the group that took the
checkpoint, and a record allocated later is marked stale in the copy. A branch
kill restores the accept counts from the killed checkpoint's copy, lowers each
pending count by the instances killed, and invalidates the stale records,
because all of their instances are younger than the branch. A flush clears
every record. A kill that drops instances of a load holds its record, which
gives no stride address until an instance renamed after the kill trains.

A training names its load-queue entry, and the instance slot of that entry
gives the record and the number of the instance, so the record's pending
count follows the trained instance exactly, whatever the training order. The
slot is read in T0, and the order check in T1 compares the number with the
record's trained field or with the training in T2, so neither the prediction
path nor the training's address path is longer.

Power
-----

Every register group has an enable. Register-file reads and operand registers
load only on a valid issue, and the trace reads only for valid slots. In WFI
the engine clock is stopped by ``ooe_clock_gate``.

Store-set predictor
-------------------

``ooe_store_set`` sits in ``ooe_predict_stage``. Its ports, tables and update
rules are in the speculation units note.

The SSIT is four banks of 256 set IDs, each bank an ``ooe_store_set_ram`` of
1,536 bits, with the 1,024 valid bits in flops so that the periodic clear takes
one cycle. A bank is a flop array with one clock gate per six-bit word, so no
bit needs a load multiplexer and the predictor fits in one place-and-route
unit. A read in the cycle of a write to the same word returns the old word. One read port per bank serves the lookups of a group and the training
reads, so we steal the port for training and let the losing lookups go
unpredicted. A training occupies the table for four cycles. Both training
reads are registered before the set IDs are merged, so the SSIT write comes
from flops and does not hang off the lookup pcs through the shared read
multiplexer. Each violation
already costs a commit-time flush, so a dropped training only delays the
set by one more violation.

The LFST is 64 entries of flops. In the rename cycle every entry compares its
store-queue index with the executing store and looks up its bit in the kill
mask, and the surviving table is read through four 64-to-1 multiplexers. The
in-group check compares the set IDs of the earlier slots, so a load behind a
store of its own set in the same group waits for that store.

The answers of a slot depend only on its own fields and those of earlier
slots, so the prefix that rename takes does not feed back into them.

Speculation governor
--------------------

``ooe_governor`` sits in ``ooe_predict_stage``. Its rules are in the
speculation units note.

The hit table and the address-confidence table are 512 two-bit counters each,
in flops with reset. Each table has four lookup read ports and one training
read-modify-write port, so every slot of a group gets an answer without bank
conflicts. The lookup answers are registered, as the LAP's are, so rename
sees them in the cycle after the decode-buffer register is read.

The replay monitor adds the per-queue issue and reissue counts each cycle and
closes a window after ``WINDOW_ISSUES`` issues. Its throttle level moves one
step per window, up when the window's reissues pass ``HIGH_WATER`` and down
when they are at or below ``LOW_WATER``, so a burst of replays is corrected
within one window and a quiet phase restores speculation within two.

The reserve caps are registered from ``mspecctl.RESERVE``, which the issue
queues' ``reserve_cap`` inputs take. The cap gate stops a row with pending
tags from issuing once the registered count of issued rows with pending tags
plus twice the queue's ports would pass the cap. The slack covers the selects
of this cycle and those of the cycle before, which the registered count has
not yet seen, so the count never passes the cap, and a fill can stop short of
it by as much as twice the ports. A ``RESERVE`` of 0 is taken as 1, so the cap
is at most the depth less one, and the op at dispatch always finds a row that
no issued op with pending tags can hold.

The engine feeds the replay monitor with the select count of each queue and
the population count of each queue's ``reissue_rows``. A throttle level above 0
raises the counter a load PC needs before it is speculated, as the governor's
table in the speculation notes gives, until a quiet window lowers it again. With the tables trained by the load-store unit,
``make test-perf`` gives 0.31% replayed issues on the pointer chase and 0.05%
on the hash program, against the 6% limit.
