Formal verification
===================

We prove at small sizes the invariants of four units that random simulation
reaches least often: the rename tables with their free list and checkpoints,
the issue queue with its release pipeline, the data-cache MSHRs, and a
verification issue queue slice with its tag pool. Every
proof runs a wrapper of our own (``formal/ooe_<unit>_formal.sv``) that
instantiates the unmodified RTL, builds legal inputs from free ones, keeps a
small reference model where the property needs one, and checks the
invariants. ``make formal`` runs every proof with SymbiYosys and then runs the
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
     - Every physical register except register 0 is in exactly one of: the
       free list between head and tail, the retirement RAT, or the
       destinations of ops in flight.
   * - rename
     - ``ok_flight_order``
     - The list entries from the commit head to the head are the destinations
       of the ops in flight, in program order, and the stale register of each
       is the mapping its ``rd`` had before it.
   * - rename
     - ``ok_rat_injective``
     - No two architectural registers map to one physical register, and none
       maps to register 0.
   * - rename
     - ``ok_rat_model``
     - The speculative RAT equals the retirement RAT replayed with the ops in
       flight.
   * - rename
     - ``ok_ckpt_valid``
     - The checkpoint valid bits equal the checkpoints held by unresolved
       branches in flight, so a checkpoint is freed exactly once, by its
       resolve, by a kill of it or of an older branch, or by a flush.
   * - rename
     - ``ok_ckpt_contents``
     - A held checkpoint contains the RAT and free-list head after its branch.
   * - rename
     - ``ok_ckpt_order``
     - The older-checkpoint vector of a held checkpoint is exactly the set of
       held checkpoints taken before it.
   * - rename
     - ``ok_free_count``
     - The tail is the commit head plus the list depth, and the head lies
       between them.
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
       is unresolved does not stay so for two cycles: ``tag_clear`` carries the
       tag at most one cycle after the later of the report and the cycle its
       vector empties.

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
   * - ``rename.bmc4``
     - see below
     - smtbmc yices
     - bounded, 4 cycles from reset
   * - ``viq.rows4_tags4_pdr``
     - 4 rows, 4 tags, 4 insert slots, 2 checkpoints
     - abc pdr
     - full proof

The issue queue keeps the full MOP, branch mask and 160 physical registers,
because only the row count and port count are parameters. The MSHR line
address is cut to 3 bits so that allocations and writeback hazards collide
often, and the data paths are left free.

Rename runs with a reduced machine set by ``formal/ooe_rename_sizes.vh``: 8
architectural registers, 16 physical registers, a free list of 8, 3
checkpoints and 4 rename slots. The header includes ``ooe_defs.vh`` and then
redefines those sizes, so it must be read first and ``read_slang`` runs with
``--single-unit``. The free list needs at least 8 entries because its pointer
arithmetic pads ``INDEX_W - 3`` bits. The shadow ROB holds 8 ops.

Run times
---------

The times below are wall-clock seconds measured by ``make formal`` with two
jobs in parallel, about two and a quarter minutes in all before the VIQ proof
was added. The VIQ rows come from the last full run, which took 202 s in all
on a shared machine, with the Verilator builds of the other wrappers already
up to date. A simulation time
includes its Verilator build and three seeds of 50,000 cycles. A proof is
limited to ``FORMAL_TIMEOUT`` (1,800 s), and a time out, an error or an
undecided result counts as a failure. The VIQ proof, which takes about
130 s on a quiet machine, ran past 600 s in a full ``make ci`` on a loaded
machine, so the limit was raised to 1,800 s. ``make formal`` prints one line per run
and closes with ``N passed, N failed``. It exits non-zero when a run fails
that is not listed in ``formal/known_failures.txt``, or when a listed run
passes. The list is empty today.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - run
     - result
     - seconds
   * - ``issue_queue.depth4_pdr``
     - PASS
     - 19
   * - ``issue_queue.depth6_pdr``
     - PASS
     - 43
   * - ``issue_queue.depth4_progress_pdr``
     - PASS
     - 22
   * - ``dcache_mshr.mshr4_pdr``
     - PASS
     - 5
   * - ``rename.bmc4``
     - PASS
     - 29
   * - ``viq.rows4_tags4_pdr``
     - PASS
     - 132
   * - Verilator, issue queue, 6 rows with reissue
     - PASS
     - 45
   * - Verilator, issue queue, 4 rows without reissue
     - PASS
     - 32
   * - Verilator, MSHRs
     - PASS
     - 26
   * - Verilator, rename
     - PASS
     - 29
   * - Verilator, VIQ and tag pool with their bound checkers
     - PASS
     - 67

Checks of the checks
--------------------

Each proof was run once against a copy of the RTL with a one-line fault, to
show that the properties are not vacuous:

- halving ``CAP_SLACK`` in the issue queue fails ``ok_reserve_cap`` at step 5;
- dropping the same-cycle insert order from the age matrix fails
  ``ok_age_order`` at step 3;
- ending an MSHR fill after three beats fails ``ok_filled_beats`` at step 7;
- dropping the in-group forwarding of the last rename slot fails
  ``ok_flight_order`` at step 3;
- letting the memorization bit verify its tag in the cycle the row is
  invalidated fails ``ok_verify_sound`` at step 10;
- removing a tag-owning row before its own tag resolves fails ``ok_shadow``
  and ``ok_owners`` at step 5.

The VIQ wrapper in Verilator also carries the bound checkers of both units,
and one-line faults in a copy of the RTL were caught there as follows:
removal before the own tag resolves by ``a_remove_resolved``, an insert
vector without the clear by ``a_shadow``, picks not reloaded after a grant by
``a_owners``, a memorization bit kept across a reissue by ``a_verify_sound``,
killed owners kept in ``tag_clear`` by the pool checker's
``a_killed_quiet``, and a failing load's destination left out of
``unavailable_pregs`` by ``a_side_outputs``. Two faults were not caught, and both are unobservable in
a legal environment: taking a report for a row that is not issued (the
load-store unit reports only issued rows) and taking a request for a tag that
is resolving (a row requests its own tag once).

A kill that frees only its own checkpoint and not the younger ones passes
``rename.bmc4``, because two nested checkpoints and a kill need five cycles.
The Verilator run fails it on ``a_ckpt_valid`` within about 100 cycles.

The rename wrapper found no fault in the RTL. Its early failures in simulation
were all in the shadow model (a kill did not release the killed branch's hold
on its checkpoint, and 32-bit pointer differences wrapped), and were fixed in
the wrapper.

What is not proved
------------------

- Rename is proved only to 4 cycles from reset, which covers rename, commit,
  one checkpoint with its resolve or kill, and a flush, but not nested
  checkpoints. We ran abc pdr for up to thirteen minutes, abc bmc3 and smtbmc with yices,
  boolector and bitwuzla on it. Every engine stalls at the fifth step, also
  with 2 rename slots and also without ``ok_partition``, so the cost is not
  only the pigeonhole shape of the partition check. The Verilator run is the
  evidence for longer sequences. A next step is to compare the RTL with a
  reference free list and RAT entry by entry and prove the reference apart.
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
  ``branch_reissued`` are proved only to stay low. A vector can hold only tags owned at
  the start of the cycle, so a consumer in the same dispatch group as its
  load is not covered, and the wrapper grants and inserts in one cycle where
  the engine has a rename stage between them.
- The slice is proved alone with its pool. Three slices sharing one pool, and
  the wiring into ``ooe_core``, are not proved.
