Formal verification
===================

We prove at small sizes the invariants of five units that random simulation
reaches least often: the rename tables with their free list and checkpoints,
the issue queue with its release pipeline, the data-cache MSHRs, a
verification issue queue slice with its tag pool, and the load-queue ordering
check. Every proof runs a wrapper (``formal/ooe_<unit>_formal.sv``) that
instantiates the unmodified RTL, builds legal inputs from free ones, keeps a
small reference model where the property needs one, and checks the
invariants. ``make formal`` runs every proof with SymbiYosys and then the
same wrappers in Verilator with random stimulus, where each invariant is a
concurrent assertion.

Wrappers
--------

The wrappers drive the unit from free inputs and turn them into legal
stimulus by construction rather than by ``assume``, so the simulation run sees
exactly the environment of the proof. Each property is computed once as a
signal (``ok_*``). Under ``FORMAL`` it is checked by an immediate assertion in
a clocked block, which is the form Yosys ``read_slang`` accepts, and otherwise
by a concurrent ``assert property`` for Verilator. Internal state is read with
hierarchical references, and no RTL file is changed.

The rename wrapper keeps a shadow ROB of the ops in flight. With each op it
keeps the destination, the stale register, ``rd``, the checkpoint, and the
free-list head and RAT as they stand after the op. Each rename check compares
an op with the one before it, and the oldest op with the commit head and the
retirement RAT, so no check replays the ROB from its head. In this form,
and with the lemma ``ok_map_owned``, the rename properties are inductive at
the two reduced sizes below.

The first cycle of a proof is a reset cycle, and checks start in the second.
Registers of the RTL that have no reset (row payloads, checkpoint arrays, fill
buffers) start with free values.

.. list-table:: Legal inputs
   :header-rows: 1
   :widths: 20 80

   * - unit
     - environment
   * - rename
     - Rename takes an in-order prefix that fits the free registers, the shadow
       ROB and a free checkpoint, ends after its first control op, and is empty
       in a kill or flush cycle. Commits retire the oldest shadow ROB entries in
       order, with the destination, the stale register and ``rd`` that rename
       gave them, and never a branch whose checkpoint is still held. A kill
       names a held checkpoint and truncates the shadow ROB after its branch. A
       resolve names held checkpoints other than the killed one. A flush may
       come with commits in the same cycle.
   * - issue queue
     - Inserts never exceed ``free_count``, each bound to one of the two ports.
       ``kill_mask`` is one-hot and never overlaps ``resolve_mask``. The
       reserve cap is a configuration value held from reset. A row's pending
       tags may clear at any time but are never set again once it is issued.
       ``reissue_rows`` names only issued rows and never a row in the cycle of
       its removal. Ready bits, head and head enable, select inhibits, MOP
       fields and branch masks are free.
   * - MSHRs
     - An allocation is made only when some MSHR is free and no busy MSHR holds
       the line, which is the check the cache controller makes. AXI read
       responses, install and release requests, merges and the writeback
       buffer are free.
   * - VIQ and tag pool
     - The wrapper stands in for rename, dispatch, the issue queue and the
       load-store unit around one slice of 4 rows and a pool of 4 tags.
       Up to four inserts a cycle take the free rows in slot order, and none
       come in a kill or flush cycle. An insert that wants a tag asks the pool
       in the same cycle and takes the grant as its own tag. Its vector is
       free but may hold only tags owned at the start of the cycle whose
       owner's branch mask lies within the insert's mask, so every holder is
       younger than the owner (a tag that resolves in that cycle may be held).
       Branch masks use two checkpoints. ``kill_mask`` is one-hot and never
       overlaps ``resolve_mask``, and a flush may come at any time. Any subset
       of the valid, unissued rows that are neither inhibited nor killed is
       selected. A report carries a free tag and result. When the tag is the
       own tag of a valid row, that row must be issued, not killed and not yet
       reported since its select, which is the load-store unit's one report
       per execution. A report that matches no row is allowed and must be
       dropped. Destination valid and branch flags are free, and the
       destination register and checkpoint are free in their two low bits.
   * - ordering check
     - The wrapper keeps the load queue and the store queue as a head and a
       count each, and program order as age matrices written at allocation.
       One load or one store is allocated a cycle. Commit takes the oldest op
       in program order, a load from the load-queue head or the oldest
       uncommitted store, and committed stores drain from the store-queue
       head. A kill keeps a program-order prefix of both queues and no
       committed store. A load's address is written while it waits for its
       address stage, and its DC2 outcome comes only after that. The outcome
       names any store-queue entry as the forwarding store, because that store
       can drain and its entry be reused between the search and the outcome.
       A done load can lose its data at any time, as on a reissue. A check
       names a store in the queue that has not committed. Load, predicted and
       store addresses are aligned to their size. The fields that the load
       queue passes to the check (``entry_sq``, ``entry_sq_full``,
       ``entry_done``, ``entry_forward``, ``entry_store``) are kept as
       ``ooe_load_queue`` keeps them.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - unit
     - signal
     - invariant
   * - rename
     - ``ok_partition``
     - The eight list entries from the commit head to the tail and the
       retirement RAT hold every physical register except register 0 exactly
       once. With ``ok_flight_order`` every register is then free, retired or
       the destination of one op in flight.
   * - rename
     - ``ok_flight_order``
     - An op in flight with a destination has an ``rd`` other than x0 and
       holds the list entry at the position left by the op before it (the
       commit head for the oldest op), and its stale register is the mapping
       of ``rd`` before it. The position kept with the op is the one before it
       plus its destination, so the entries from the commit head to the head
       are the destinations in flight, in program order.
   * - rename
     - ``ok_rat_injective``
     - No two architectural registers map to one physical register, and none
       maps to register 0.
   * - rename
     - ``ok_rat_model``
     - The RAT kept with an op in flight is the one before it (the retirement
       RAT for the oldest op) with ``rd`` mapped to its destination, and the
       speculative RAT is that of the youngest op, or the retirement RAT when
       none is in flight.
   * - rename
     - ``ok_ckpt_valid``
     - The checkpoint valid bits equal the checkpoints held by unresolved
       branches in flight, so a checkpoint is freed exactly once, by its
       resolve, by a kill of it or of an older branch, or by a flush.
   * - rename
     - ``ok_ckpt_held``
     - Every unresolved branch in flight holds a live checkpoint whose end
       slot is the branch itself, and every live checkpoint belongs to such a
       branch. The shadow ROB never holds more than its depth.
   * - rename
     - ``ok_ckpt_contents``
     - A held checkpoint contains the RAT kept with its branch.
   * - rename
     - ``ok_map_owned``
     - Lemma. For every op in flight, the RAT kept with it, the list entries
       from its own position to the tail and the stale registers of it and
       the older ops hold every register except register 0 at most once,
       which is the partition the machine would have with that op
       committed. Without it the induction at more than one renamed register
       did not finish in three minutes.
   * - rename
     - ``ok_ckpt_order``
     - The older-checkpoint vector of a held checkpoint is exactly the set of
       held checkpoints taken before it.
   * - rename
     - ``ok_free_count``
     - The tail is the commit head plus the list depth, and the head lies
       between them.
   * - rename
     - ``ok_list_heads``
     - A held checkpoint keeps the list position kept with its branch, which
       a kill restores, and the free-list head is the position of the
       youngest op in flight, or the commit head when none is in flight.
   * - issue queue
     - ``ok_no_double_select``
     - A row is not selected again before it is reinserted or reissued.
   * - issue queue
     - ``ok_removed_selected``
     - A row that leaves without a kill or flush was selected since its insert
       or last reissue, so it is removed once per select.
   * - issue queue
     - ``ok_release``
     - A selected row that is not reissued is gone three cycles after its
       select.
   * - issue queue
     - ``ok_reissue_kept``
     - A reissued row stays valid, so a release that follows a reissue does
       not remove it.
   * - issue queue
     - ``ok_age_order``
     - The age matrix is irreflexive, antisymmetric and transitive on the
       valid rows, so it is a total order.
   * - issue queue
     - ``ok_reserve_cap``
     - The issued rows with pending tags never exceed ``reserve_cap``, also
       when both ports grant such rows in one cycle (finding R7).
   * - issue queue
     - ``ok_oldest_first``
     - A requesting row on an uninhibited port with no older requester on
       that port is granted in the same cycle.
   * - issue queue
     - ``ok_progress``
     - With no reissues, a row that requests on an uninhibited port in
       consecutive cycles is selected within ``DEPTH`` cycles.
   * - MSHRs
     - ``ok_unique_lines``
     - No two busy MSHRs hold the same line.
   * - MSHRs
     - ``ok_filled_beats``
     - An MSHR in the filled or install state has taken exactly four beats
       since its allocation.
   * - MSHRs
     - ``ok_free_after_fill``
     - An MSHR becomes free only from the install state and after four beats.
   * - MSHRs
     - ``ok_beats_bounded``
     - A busy MSHR never counts more than four beats.
   * - VIQ
     - ``ok_shadow``
     - The valid, issued and own-tag bits, the own tags and the vectors of the
       slice equal the wrapper's shadow rows, which apply the clear mask to
       every held and inserted vector.
   * - VIQ
     - ``ok_remove_once``
     - A remove names only a valid, issued row that is not killed, and never a
       row that is reissued in the same cycle. The shadow row then leaves, so
       an issued op is removed once or reissued, never both.
   * - VIQ
     - ``ok_reissue_exact``
     - A row is reissued exactly when it is valid, issued, not killed and its
       shadow vector holds a tag in ``tag_misspeculate``.
   * - VIQ
     - ``ok_no_poison``
     - A row that held a tag while it misspeculated since its select is never
       removed and is no longer issued, so no op is removed having used an
       invalidated operand.
   * - VIQ
     - ``ok_verify_sound``
     - A tag is verified only by its owner, while the owner is issued and not
       killed, after a passing check of the current issue, with the owner's
       vector empty after the clear and nothing it holds misspeculating. This
       is the pairing that the memorization bit makes.
   * - VIQ
     - ``ok_misspeculate_exact``
     - ``misspeculate_request`` is exactly the tag of a row whose check fails
       in the cycle.
   * - VIQ
     - ``ok_side_outputs``
     - ``unavailable_pregs`` holds exactly the destinations of the reissued
       rows and of a row whose check fails, and ``branch_verified`` and
       ``branch_reissued`` hold exactly the checkpoints of removed and
       reissued branch rows.
   * - tag pool
     - ``ok_owners``
     - The owned bits equal the own tags of the live shadow rows, and no two
       live rows own one tag, so no tag is lost or duplicated.
   * - tag pool
     - ``ok_no_double_grant``
     - No slot is granted an owned tag, and no two slots one tag.
   * - tag pool
     - ``ok_free_not_held``
     - No valid row's vector holds a free tag and ``tag_clear`` names only
       owned tags, so a tag is freed only after every holder is verified or
       squashed.
   * - tag pool
     - ``ok_requests``
     - No tag gets both requests in one cycle, and requests name only owned
       tags that are not resolving and whose owner is not being killed.
   * - tag pool
     - ``ok_pool_state``, ``ok_owner_masks``
     - Lemmas. The free count and the registered picks follow the owned bits,
       the broadcast registers hold owned tags, every owner mask equals its
       row's mask, and a set memorization bit belongs to an issued row with
       an unresolved own tag. Without them ``ok_owners`` did not converge in
       ten minutes.
   * - VIQ
     - ``ok_remove_progress``
     - A valid, issued row with an empty vector and no own tag that is not
       killed is removed in that cycle, which is one cycle after the later of
       its select and its last clear and within the two-cycle bound.
   * - VIQ
     - ``ok_resolve_progress``
     - A row whose check was taken, whose vector is empty and whose own tag
       is unresolved does not stay so for two cycles. ``tag_clear`` carries the
       tag at most one cycle after the later of the report and the cycle its
       vector empties.
   * - ordering check
     - ``ok_found``
     - In the check cycle the candidates are exactly the loads in the queue,
       not killed in that cycle, that are younger than the store, have read
       their data (done, or a DC2 outcome with data in that cycle), share at
       least one byte with the store, and did not take their data from a
       store that is younger than the checking store. The reference compares
       byte ranges, not masks, and takes every age from the matrices.
   * - ordering check
     - ``ok_stale``
     - ``stale_mark`` holds exactly the younger loads, not killed, whose
       delivered predicted access shares a byte with the store.
   * - ordering check
     - ``ok_oldest``
     - A cycle later ``order_valid`` is set exactly when a found load is still
       in the queue and not killed, and ``order_idx`` names the oldest of them
       in program order.
   * - ordering check
     - ``ok_queue``, ``ok_ages``
     - Lemmas. The queue positions give the loads and stores of the reference,
       the age matrices follow the positions, a load's older stores are the
       stores below its store-queue position, committed stores are older than
       every load in the queue, and a forward link names a store in the queue
       that is older than its load. Without them k-induction finds
       unreachable counterexamples.

Sizes and engines
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 15 25

   * - proof
     - size
     - engine
     - result
   * - ``issue_queue.depth4_pdr``
     - 4 rows, 2 ports, reissue
     - abc pdr
     - full proof
   * - ``issue_queue.depth6_pdr``
     - 6 rows, 2 ports, reissue
     - abc pdr
     - full proof
   * - ``issue_queue.depth4_progress_pdr``
     - 4 rows, 2 ports, no reissue
     - abc pdr
     - full proof
   * - ``dcache_mshr.mshr4_pdr``
     - 4 MSHRs, 3-bit lines
     - abc pdr
     - full proof
   * - ``rename.ckpt2_kind``
     - two-checkpoint size, all rename properties
     - smtbmc bitwuzla, k-induction
     - full proof
   * - ``rename.ckpt2_cover7``
     - two-checkpoint size, nested kill cover
     - smtbmc bitwuzla
     - reached at step 5
   * - ``rename.reg1_kind``
     - one-register size, all rename properties
     - smtbmc bitwuzla, k-induction
     - full proof
   * - ``rename.reg1_cover7``
     - one-register size, both nested kill covers
     - smtbmc bitwuzla
     - both reached at step 6
   * - ``rename.reg1_rob8_kind``
     - one-register size with an 8-op shadow ROB, all rename properties
     - smtbmc bitwuzla, k-induction
     - full proof, ``make formal-long`` only
   * - ``rename.bmc4``
     - formal size, all rename properties
     - smtbmc yices
     - bounded, one cycle of operation
   * - ``rename.ckpt3_bmc8``
     - formal size, ``ok_ckpt_valid``, ``ok_ckpt_order`` and ``ok_ckpt_held``
     - smtbmc yices
     - bounded, five cycles of operation
   * - ``rename.ckpt3_cover7``
     - formal size, nested kill cover
     - smtbmc yices
     - reached at step 6
   * - ``viq.rows4_tags4_pdr``
     - 4 rows, 4 tags, 4 insert slots, 2 checkpoints
     - abc pdr
     - full proof
   * - ``lq_order.lq3_sq4_kind``
     - 3 loads, 4 stores, 5-bit addresses
     - smtbmc yices, k-induction
     - full proof
   * - ``lq_order.lq4_sq4_kind``
     - 4 loads, 4 stores, 5-bit addresses
     - smtbmc yices, k-induction
     - full proof

The issue queue keeps the full MOP, branch mask and 160 physical registers,
because only the row count and port count are parameters. The MSHR line
address is cut to 3 bits so that allocations and writeback hazards collide
often, and the data paths are left free.

Rename runs with a reduced machine set by ``formal/ooe_rename_sizes.vh``.
Every size has 4 rename slots and a free list of 8, and the physical
registers are the list plus one per architectural register.

.. list-table:: Rename sizes
   :header-rows: 1
   :widths: 30 30 14 14 12

   * - size
     - macros
     - architectural registers
     - checkpoints
     - shadow ROB
   * - formal
     - none
     - 8
     - 3
     - 8
   * - two-checkpoint
     - ``OOE_RENAME_TWO_CKPT``
     - 4
     - 2
     - 4
   * - one-register
     - ``OOE_RENAME_ONE_REG``
     - 2
     - 3
     - 4

The one-register size renames only x1, so every destination in a group names
the same register and the in-group forwarding is used on every slot. Its
shadow ROB of 4 ops holds a branch for each of the 3 checkpoints but cannot
hold 8 destinations, so the free list never runs empty in that proof.
``rename.reg1_rob8_kind`` repeats it with an 8-op shadow ROB
(``ROB_W`` = 3), which can empty the list. It takes more than three
CPU-minutes, so it runs only in ``make formal-long``, outside CI. The
other sizes with a 4-op shadow ROB set ``ROB_W`` = 2. The header includes
``ooe_defs.vh`` and then redefines those sizes, so it must be read first and
``read_slang`` runs with ``--single-unit``. The free list needs at least 8
entries because its pointer arithmetic pads ``INDEX_W - 3`` bits.
``OOE_RENAME_BOOKKEEPING`` leaves only the checkpoint bookkeeping asserted.

A clocked immediate assertion is checked one step after the values it
samples, and the first step of every proof is the reset cycle. A bounded
proof of depth N therefore checks the reset state and the states after up to
N - 3 cycles of operation. The cover runs show the offset. At the formal size
the trace takes the three checkpoints in steps 1 to 3 and kills the oldest in
step 4, the flag register is set in step 5, and the cover is reported in step
6. So ``rename.ckpt3_bmc8`` checks the state after a kill of the oldest
checkpoint with every checkpoint in use, and one more cycle after it. At the
two-checkpoint size the kill of the older checkpoint, with the younger one
live, comes in step 3 and the cover in step 5.

``rename.ckpt2_kind`` and ``rename.reg1_kind`` are k-induction of depth 2,
for the same reason as the ordering check below, so they hold in every
reachable state and need no depth to reach a kill. Their cover runs show
that the environment reaches the nested kills: at two checkpoints a kill of
the older one with the younger one live, and at three a kill of the oldest,
which frees all three, and a kill of the middle one, which keeps the oldest
(``middle_kill_reg``). The middle kill needs three checkpoints, so its cover
is built only then.

The ordering check runs with ``formal/ooe_lq_order_sizes.vh``, which cuts the
store queue to 4 entries and the physical address to 5 bits (four 8-byte
words), so that most accesses overlap. A depth of 3 loads is not a power of
two, like the 48-entry queue, and the Verilator run takes 6 loads. The
k-induction has depth 2, because with the one-step offset above a depth of 1
would assume nothing about the first state.

Results
-------

``make formal`` prints one line per run and closes with ``N passed, N
failed``. A proof is limited to ``FORMAL_TIMEOUT`` (1,800 s), and a time-out,
an error or an undecided result counts as a failure. The limit is that long
because the VIQ proof ran past 600 s in a full ``make ci`` on a loaded
machine. The target exits
non-zero when a run fails that ``formal/known_failures.txt`` does not list,
or when a listed run passes. The list is empty.

In the clean-clone ``make ci`` on e03f9f1, which holds the logic of the
current RTL, ``make formal`` passed 22 of 22 runs (the 14 proofs and the 8
Verilator runs below).

The run times below come from one ``make formal FORMAL_JOBS=2`` run with an
empty ``build/formal`` and a warm compiler cache, timed with
``/usr/bin/time``, on a machine with a load average of about 16 on 8 cores.
It took 384 s of CPU time (375 s user, 10 s system) and 289 s of wall-clock
time. The commit of the run was not recorded. The figures were written down
with ca6300f and predate later RTL changes. We keep the target within about
ten CPU-minutes so that CI finishes on two cores, and a proof over about
three CPU-minutes runs in ``make formal-long`` instead. Seconds are
wall-clock time as ``make formal`` prints it, and CPU seconds the process
time that SymbiYosys reports. A Verilator time includes its build and three
seeds of 50,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - run
     - result
     - seconds
     - CPU seconds
   * - ``issue_queue.depth4_pdr``
     - PASS
     - 23
     - 8
   * - ``issue_queue.depth6_pdr``
     - PASS
     - 40
     - 15
   * - ``issue_queue.depth4_progress_pdr``
     - PASS
     - 23
     - 10
   * - ``dcache_mshr.mshr4_pdr``
     - PASS
     - 4
     - 1
   * - ``rename.bmc4``
     - PASS
     - 57
     - 31
   * - ``rename.ckpt2_kind``
     - PASS
     - 191
     - 127
   * - ``rename.ckpt2_cover7``
     - PASS
     - 15
     - 8
   * - ``rename.ckpt3_bmc8``
     - PASS
     - 44
     - 27
   * - ``rename.ckpt3_cover7``
     - PASS
     - 6
     - 4
   * - ``rename.reg1_kind``
     - PASS
     - 54
     - 45
   * - ``rename.reg1_cover7``
     - PASS
     - 16
     - 12
   * - ``viq.rows4_tags4_pdr``
     - PASS
     - 44
     - 40
   * - ``lq_order.lq4_sq4_kind``
     - PASS
     - 10
     - 8
   * - ``lq_order.lq3_sq4_kind``
     - PASS
     - 6
     - 4
   * - Verilator, issue queue, 6 rows with reissue
     - PASS
     - 2
     - not split out
   * - Verilator, issue queue, 4 rows without reissue
     - PASS
     - 1
     - not split out
   * - Verilator, MSHRs
     - PASS
     - 2
     - not split out
   * - Verilator, rename, formal size
     - PASS
     - 3
     - not split out
   * - Verilator, rename, two-checkpoint size
     - PASS
     - 21
     - not split out
   * - Verilator, rename, one-register size
     - PASS
     - 8
     - not split out
   * - Verilator, VIQ and tag pool with their bound checkers
     - PASS
     - 1
     - not split out
   * - Verilator, ordering check, 6 loads and 4 stores
     - PASS
     - 1
     - not split out

``make formal-long`` runs ``rename.reg1_rob8_kind`` alone. It passed in
366 s of wall-clock time and 327 s of CPU time. Its commit was not recorded
either, and the figure was written down with ca6300f.

Checks of the checks
--------------------

Each proof was run once against a copy of the RTL with a one-line fault, to
show that its properties are not vacuous. These runs are not a make target,
and their commits were not recorded.

- halving ``CAP_SLACK`` in the issue queue fails ``ok_reserve_cap`` at step 5;
- dropping the same-cycle insert order from the age matrix fails
  ``ok_age_order`` at step 3;
- ending an MSHR fill after three beats fails ``ok_filled_beats`` at step 7;
- dropping the in-group forwarding into the last rename slot fails
  ``ok_flight_order`` and ``ok_map_owned`` in ``rename.bmc4`` at step 3;
- letting the memorization bit verify its tag in the cycle the row is
  invalidated fails ``ok_verify_sound`` at step 10;
- removing a tag-owning row before its own tag resolves fails ``ok_shadow``
  and ``ok_owners`` at step 5;
- a kill that frees only its own checkpoint and not the younger ones fails
  ``ok_ckpt_valid`` in ``rename.ckpt3_bmc8`` at step 5.

The same two faults, and a kill that leaves the free-list head at its pop
position instead of the checkpoint's head, each fail the induction step of
``rename.reg1_kind`` and of ``rename.ckpt2_kind``. A bounded run of depth 10
at the one-register size gives a trace from reset for each: ``ok_ckpt_valid``
fails at step 5 for the kill that frees only its own checkpoint,
``ok_list_heads`` at step 5 for the head, and ``ok_flight_order`` and
``ok_map_owned`` at step 3 for the forwarding.

The ordering check was run the same way, as a bounded proof of depth 12 at 3
loads, against a copy of ``ooe_lq_order_check`` with each of these faults:

- skipping a load whose data was forwarded from the checking store itself
  (``forward_dist`` not tested against zero) fails ``ok_found`` at step 5;
- counting the store as older than a load at the load's own store-queue
  position (``<=`` for ``<`` in ``entry_younger``) fails ``ok_stale`` at
  step 4;
- keeping loads that are killed in the check cycle fails ``ok_found`` at
  step 5;
- starting the upper search one entry above the head fails ``ok_oldest`` at
  step 7;
- ignoring ``entry_sq_full``, so that a load with every store-queue entry
  older counts none, fails ``ok_found`` at step 8 (depth 14).

The VIQ wrapper in Verilator also carries the bound checkers of both units,
and one-line faults in a copy of the RTL were caught there as follows: removal
before the own tag resolves by ``a_remove_resolved``, an insert vector without
the clear by ``a_shadow``, picks not reloaded after a grant by ``a_owners``, a
memorization bit kept across a reissue by ``a_verify_sound``, killed owners
kept in ``tag_clear`` by the pool checker's ``a_killed_quiet``, and a failing
load's destination left out of ``unavailable_pregs`` by ``a_side_outputs``.
Two faults were not caught, and both are unobservable in a legal environment:
taking a report for a row that is not issued (the load-store unit reports only
issued rows) and taking a request for a tag that is resolving (a row requests
its own tag once).

The fault of the nested kill passes ``rename.bmc4``, which does not reach a
kill with two checkpoints held, and the Verilator run fails it on
``a_ckpt_valid`` within about 100 cycles.

Neither the rename nor the ordering-check wrapper found a fault in the RTL.
The ordering check's reference treats a forwarding store that drains in the
cycle of the load's outcome as gone.

What is not proved
------------------

- Rename is proved unbounded at reduced sizes only. In ``make formal`` both
  unbounded proofs have a 4-op shadow ROB, so the free list never runs
  empty. That case is proved only at the one-register size by
  ``make formal-long``. At the formal size (8 registers, 3 checkpoints,
  8-op shadow ROB) every property is proved for one cycle of operation and
  the checkpoint bookkeeping for five. k-induction of depth 2 there was
  stopped after 19 minutes without a result (smtbmc bitwuzla). The
  Verilator run at the formal size is the evidence for it.
- The MSHR line uniqueness rests on the controller's rule that it allocates
  only after a miss in every MSHR. ``ooe_dcache_ctrl`` itself is not in the
  proof.
- The issue-queue progress bound assumes no reissues, as in this build. With
  reissues, two older rows can take turns and starve a younger row, which is
  the VIQ's concern.
- ``ok_reserve_cap`` relies on a row's tag vector being fixed at select. The
  harness lets a row's pending tags clear at any time but never rise once it
  has issued, which is the rule the VIQ keeps in the engine.
- The issue-queue proofs cover 4 and 6 rows with 2 ports. The three-port
  queue (IQ1) and the full depths are covered only by ``test-issue``.
- Payload values (MOP fields, fill data) are free and are not checked.
- The VIQ proof gives destinations and checkpoints two bits each, so the
  other bits of ``unavailable_pregs``, ``branch_verified`` and
  ``branch_reissued`` are proved only to stay low. A vector can hold only
  tags owned at the start of the cycle, so a consumer in the same dispatch
  group as its load is not covered, and the wrapper grants and inserts in one
  cycle where the engine has a rename stage between them.
- The slice is proved alone with its pool. Three slices sharing one pool, and
  the wiring into ``ooe_core``, are not proved.
- The ordering check is proved alone. The wrapper keeps the load-queue fields
  that feed it as ``ooe_load_queue`` keeps them, but the load queue itself is
  not in the proof. Its full flag comes from the store queue's count after the
  whole group, which differs from a load's own older stores when a younger
  store of the same group fills the queue. At 32 entries such a load has 29
  to 31 older stores, while the flag is read only at 0 or 32 and is cleared
  by the next drain, so it has no effect. The wrapper allocates one op a
  cycle and does not show this.
- Misaligned loads and stores, which trap, and the store's pc and the load's
  reorder-buffer index, which are payload, are not checked.
