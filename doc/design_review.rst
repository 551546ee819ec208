Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who had only the requirements and the plan. They worked concrete
cases through the plan and reported the faults they could show. A second
reading of the plan added the cases S1 to S6. Each row gives the failing case,
its severity, the fix now in the architecture, the tests, runs and proofs that
cover it, and a status judged from what those tests and proofs do:

- met: the fix is in the RTL, and a directed test, a proof or a model fault
  run fails on the case without it;
- partly met: the fix is in, but the case is reached only by random traffic,
  only in part or not observably, or a figure it depends on is missing;
- not met: the case is not covered, or the fix is not done.

``make model-faults`` runs the replay protocol models with one review fix
removed at a time. It covers R1, R2, R3, R5, R7, R8, S1 (case (a)), S2 (case
(b)) and S6 (case (c)), and each of those runs ends in an error trace.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 25 22 10

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R1
     - A hit-speculated or predicted load fails its check. Its consumer is
       invalidated and the tag is cleared, but the load's own destination
       stays available, so the consumer reissues at once on the unwritten
       register and retires a wrong value.
     - high
     - On fail, the load's destination is marked unavailable in the
       misspeculate cycle until the load-store unit announces the real
       data.
     - ``make model-faults`` (both models fail without the fix).
       ``ok_side_outputs`` of ``viq.rows4_tags4_pdr`` in ``make formal``
       proves the slice's part (the failing load's destination in
       ``unavailable_pregs``). ``model_r1`` in ``make test-top`` is built
       around the sequence, and every top-level program is checked by the
       ISA model.
     - met
   * - R2
     - In a pointer chase the second load is invalidated, but its first
       execution with a garbage base goes on, reports pass and verifies its
       own tag. An invalidated divide or untagged load still announces its
       data.
     - high
     - Every in-flight op carries its tag vector, and a misspeculate kills
       the ops that hold the tag.
     - ``make model-faults``. ``make test-exec`` kills ops in every stage
       of every integer unit, a divide mid-division among them, and its
       checkers assert that no killed op writes, announces or completes.
       ``misspeculate_kills_dc1_dc2`` in ``make test-lsu``, the
       register-read drop in ``make test-issue``, ``viq_kill_report`` in
       ``make test-viq``, and ``spec_inflight_kill`` and ``model_r2`` in
       ``make test-top``.
     - met
   * - R3
     - A tag verifies in the cycle that a branch takes a checkpoint holding
       it, or that a mispredicted branch restores the graph from such a
       checkpoint. The freed tag survives in a vector, is reallocated, and
       a load waits on itself forever.
     - high
     - The clear mask applies to every vector written in the resolve cycle.
     - ``make model-faults``. ``ok_shadow`` and ``ok_free_not_held`` of
       ``viq.rows4_tags4_pdr`` for VIQ rows. ``kill_restore_clear`` and
       ``capture_clear`` in ``make test-cgt``, ``viq_clear_same_cycle`` in
       ``make test-viq``. The integer-cluster checker asserts in ``make
       test-exec`` and every ``make test-top`` program that no vector in
       flight holds a tag the pool does not own. ``model_r3`` cannot place
       the verification in a chosen rename cycle and relies on the spread
       of gaps.
     - met
   * - R4
     - ``sd a0,0(sp)`` then ``ld a1,0(sp)``, with the load issued a cycle
       before the store. Neither search sees the other and the load returns
       stale memory.
     - high
     - The store's search runs the cycle after its address is written, so a
       load in DC1 then already sees the address. It covers done loads and
       the load in DC2, taken from its outcome, and the store completes a
       cycle after its check so that no marked load can retire first.
     - ``order_load_queue_search``, ``order_load_two_ahead``,
       ``order_load_one_ahead_dc2``, ``order_same_cycle``,
       ``order_store_one_ahead`` and ``order_forward_from_younger_store``
       in ``make test-lsu`` and ``make test-lsu-order``, one for each
       address-stage distance. ``ok_found`` and ``ok_oldest`` of
       ``lq_order.lq4_sq4_kind`` in ``make formal`` (the check alone). The
       ``ORDER`` flush cases of ``make test-commit``, and
       ``order_violation`` and ``order_one_cycle`` in ``make test-top``.
     - met
   * - R5
     - A branch with no tags is removed before it resolves, so its held
       redirect never fires and the wrong path retires.
     - high
     - Resolved and verified bits per checkpoint in the branch unit. The
       redirect or checkpoint release fires when both are set, and the
       branch row leaves its queue by the normal removal rule (see S6).
     - ``make model-faults``. ``viq_branch_early_remove`` in ``make
       test-viq``. ``model_r5`` and ``model_c`` in ``make test-top`` are
       built around the case, and ``branch_mispredict``, ``branch_chain``,
       ``branch_checkpoints``, ``user_mode`` and the ``irq_*`` programs,
       which retired wrong-path ops before the hold was built, run in every
       ``make test-top``.
     - met
   * - R6
     - A flush empties an MSHR with a read outstanding and a writeback
       halfway through its burst. The dirty line is lost and a reused ID
       receives old data.
     - high
     - MSHRs and writeback entries ignore kills and flushes and finish
       their transactions.
     - The data cache has no kill or flush input, so no flush can reach an
       MSHR or the writeback buffer. ``flush_under_misses`` and
       ``slow_l2_flush`` in ``make test-top`` flush at commit with fills and
       writebacks outstanding, and the L2 model fails a reused read ID or a
       read of a line with a write outstanding. The cover point
       ``review_r6_flush_with_fill_and_writeback``, bound into the engine
       top, is hit by the top-level runs of ``make ci``.
     - met
   * - R7
     - IQ1 has three ports. With 21 of 22 capped rows used, all three ports
       grant rows with pending tags in one cycle, the queue fills and a
       divide waits past the 16-cycle bound.
     - high
     - A row with pending tags is not selected when the registered count
       plus twice the queue's port count could pass the cap, and a
       ``RESERVE`` of 0 is taken as 1.
     - ``ok_reserve_cap`` in ``make formal`` at 4 and 6 rows with 2 ports.
       The three-port queue only in ``make test-issue`` (cap blocks with
       every port selecting). ``make model-faults``. The dispatch-bound
       monitor runs in every ``make test-top`` program.
       ``bound_capped_int`` and ``bound_capped_int_no_reserve`` bring both
       integer queues to the capped state with an ALU op at dispatch, at
       ``RESERVE`` 2 and 0, and pass in ``make test-top``. Their
       ``INT_IQ_DEPTH`` 16 forms run in ``make test-top-bound-small``, which
       has not been run on the current RTL. No program brings IQ1 to its
       cap itself, and the three listed ``no_reserve`` programs that expect
       a blocked integer queue would report a wait past the bound as XFAIL.
     - partly met
   * - R8
     - A row wins the load port before its predicted access. Its check
       fails and frees the tag, and the predicted access then writes the
       register from the wrong address and wakes consumers that no longer
       carry the tag.
     - high
     - A predicted access is sent only when the base was not ready at
       dispatch and is cancelled with its write and wakeup once the row is
       selected.
     - ``make model-faults``. ``predicted_access_cancel_in_flight`` and
       ``predicted_access_cancel_by_select`` in ``make test-lsu``.
       ``model_r8`` and the programs with predicted loads in ``make
       test-top``, each checked by the ISA model.
     - met
   * - R9
     - A 160 x 64 register file with 17 read and 5 write ports is about
       214,000 cells and does not place on this machine.
     - high
     - Slices of the register file, each with its own decoders, each a
       place-and-route unit. The register file is now sixteen four-bit
       slices.
     - ``make synth-regfile_slice``: 27,853 cells a slice after ASAP7
       synthesis, within the 50,000-cell budget. No slice has been placed.
       A one-bit slice on older RTL (``make pnr-regfile_slice`` with
       ``SLICE_W`` 1) was stopped in the detailed router with violations
       left.
     - partly met
   * - R10
     - The context component of the address predictor needs a second table
       read after rename, and a one-port bank looked up every cycle never
       trains.
     - high
     - The entry holds the context component's next prediction, and banks
       have one read and one write port.
     - ``context_learn``, ``chooser`` and ``train_bank_every_cycle`` in
       ``make test-lap``, against the unit's own model.
     - met
   * - R11
     - With a one-port data array, prediction doubles the array reads of a
       strided loop and makes speculation slower than none. Byte stores
       each take a read and a write.
     - high
     - Predicted accesses only for loads whose base was not ready, a
       verifying issue with a matching address skips the array read, and
       committed stores to one word merge before they drain.
     - ``predicted_access_hit_and_verify`` (one array read per load) and
       ``store_drain_merging`` in ``make test-lsu``, and the ``base_ready``
       case of the predictor build of ``make test-front``.
       ``spec_governor_throttle`` in ``make test-top`` for the store-queue
       search of a skipped read. The outcome the finding is about is met
       only in part. ``make test-perf`` measures speculation on against off
       at -2.91% (``row_table``) to +20.19% (``packed_records``) on the
       eight strided programs and meets the 6% limit on two of them. The
       limit of each program is in Performance, section What limits each
       program.
     - partly met
   * - R12
     - Rename with graph checkpoints and the load-store unit are near the
       placement memory limit.
     - medium
     - The graph table with its checkpoints, the load queue, the store
       queue and the store-set predictor are separate place-and-route
       units, and the store queue, issue queues, data cache, integer
       cluster and front end are split further along module boundaries.
     - ``make synth-<unit>``: every unit is within 50,000 cells at the
       default build except the load queue (102,784), which is taken to
       place and route at a depth of 16 (38,712), and the commit unit at
       ``ROB_DEPTH`` 192 (60,512). ``make pnr`` has placed and routed the
       tag pool, the scoreboard and the store queue's forwarding search
       (``sq_forward``). The graph table, the load queue, the store-set
       predictor and the other parts of the store queue have not been
       placed.
     - partly met
   * - S1
     - A store holding tag T1 forwards wrong data to a younger untagged
       load, which passes and is removed. T1 then misspeculates, the store
       reissues with the right data, and the load retires the wrong value
       because the ordering search skips loads that took data from the
       store itself.
     - high
     - A store forwards only while its own tag vector is empty. Until then
       an overlapping load waits as a blocked forward. A reissued store
       clears its address and data valid bits.
     - ``make model-faults`` (case (a)). The store-queue vector checker
       asserts in every ``make test-top`` program that a misspeculated
       entry drops its address valid bit. No assertion checks the
       forwarding rule, and no unit test of the load-store unit gives a
       store a tag vector. ``model_a`` is built around the case. The cover
       point ``review_s1_forward_blocked_by_tagged_store`` is hit in ``make
       ci``, so a top-level run reaches a blocked forward, but which one is
       not recorded.
     - partly met
   * - S2
     - A predicted load whose data comes from its real access wakes a
       consumer that lacks the base's tags. The base's tag later
       misspeculates, the load reissues, and the consumer has already left
       with a wrong value.
     - high
     - When a predicted load's data comes from its real access, its
       consumers are woken only once the load's own vector is empty.
     - ``make model-faults`` (case (b)). ``predicted_check_mismatch`` in
       ``make test-lsu``. ``model_b`` in ``make test-top`` is built around
       the case, but whether it reaches it is not counted.
     - met
   * - S3
     - A program stores a new instruction, runs FENCE.I and jumps to it.
       The store sits in the store queue or a dirty line, and the front end
       fetches the old instruction from memory.
     - high
     - FENCE.I drains the store queue, writes back every dirty line and
       waits for every write response before its redirect, as the interface
       specification states.
     - ``fence_i`` in ``make test-top`` (self-modifying code), and the
       cleans of ``make test-dcache``.
     - met
   * - S4
     - A committed store misses, and its line fill returns an error. No
       load waits on the line and the store cannot trap, so it either
       retries forever or installs bad data.
     - high
     - The line is not installed, the store is dropped, ``FILL_ERROR`` is
       set and local interrupt 16 becomes pending.
     - ``make test-dcache``, which fails unless a read error drops a
       committed store, and ``bus_error`` in ``make test-top``.
     - met
   * - S5
     - The engine sleeps in WFI with its clock stopped and a one-cycle
       reset arrives. No engine flop sees an edge, so the engine resumes
       with its old state.
     - high
     - The clock-gate enable is forced on while ``rst_n`` is low, directly
       from the reset pin.
     - ``wfi_sleep_reset`` in ``make test-top``, and the sleep-control
       checker on the clock-gate enable.
     - met
   * - S6
     - An untagged branch issued at *t* resolves at *t+3*, so a removal
       that waits for resolution misses the two-cycle removal target.
     - medium
     - Branch rows leave by the normal rule. The branch unit keeps resolved
       and verified bits per checkpoint and fires the redirect or frees the
       checkpoint when both are set.
     - ``make model-faults`` (case (c), pipeline model).
       ``viq_branch_remove_latency`` in ``make test-viq``, and the removal
       monitor on the IQ0 slice in every ``make test-top`` program.
     - met

Storage changes
---------------

Five later changes were reviewed in the same way from their text alone: the
reorder buffer's PC and payload in banked RAMs read a cycle ahead, the issue
queues' row payload in a multi-port store read at select, the data-cache tags
in two copies of one-port RAMs, the store-set training pipeline, and the
rename checkpoints behind clock gates. No case showed a wrong result in the
RTL. The findings below are cases the text left open, and each was checked
against the RTL named in the fix column.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 25 22 10

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - T1
     - A predicted load's micro-op bit moves into the payload store, which
       is read a cycle after select. The select-cycle wakeup would then
       start a latency counter for a predicted load, and a consumer could
       issue on a missed verifying access.
     - high as worded, none in the RTL
     - The predicted bit is kept per memory-queue row in the engine top
       from dispatch (``mq_predicted_rows``) and masks the select-cycle
       wakeup. The text now names the fields kept with the row:
       destination, ROB index, head-only bit, branch mask, own tag and
       vector.
     - The predicted loads of the ``make test-top`` programs, checked by
       the ISA model. No directed test of a verifying issue that misses
       after a matching predicted access.
     - partly met
   * - T2
     - A store's read of the job tag copy falls in the cycle of a fill's
       tag write, or a tag write changes the set the job copy holds, so the
       sequencer compares against stale tags.
     - high as worded, none in the RTL
     - A tag write takes the port and clears the held set, and the
       sequencer uses the job tags only while ``job_tags_ready`` is high,
       so a job waits for the read after the write.
     - Random traffic of ``make test-dcache`` at three MSHR counts. No
       directed test of a store accepted one cycle before a fill of its own
       set.
     - partly met
   * - T3
     - A load to a clean victim between a fill's first and last data write
       could read the new line's words under the old tag.
     - question
     - Not changed by the tag RAMs: the tag and valid bit are written with
       the last data write as before. The case was not worked through the
       RTL.
     - No directed test, and the case has not been worked through the RTL.
     - not met
   * - T4
     - A branch kill moves the ROB tail into the head window and a new op
       is written there. If the banks were read only when the head moves,
       the killed op's fields would retire.
     - question
     - The banks are read every cycle at the next head, with a bypass of a
       word written in the same cycle.
     - The ``order killed`` case of ``make test-commit`` writes a new op
       into a killed entry behind the head and checks that two ops retire,
       but not their fields. Every ``make test-top`` program checks the
       fields of each retired op with the ISA model. The random stream of
       ``make test-commit`` has no kills.
     - partly met
   * - T5
     - The flop-hold figures list 13 gated clocks, which predate the twelve
       rename-checkpoint gates.
     - low
     - The figures are stated as measured before that change.
     - ``make test-flop-hold`` was run after the rename checkpoints were
       gated (575,681 flop and memory bits, WFI 100.0%, miss stall 98.7%),
       but before the LAP, predict-stage, load-queue and timing changes.
       Physical build, section Results of the flop-hold count, still gives
       the run before the gating. No figure of the current RTL exists.
     - partly met
   * - T6
     - The rename proof clocks the checkpoint copies with the gate's
       enable, so the gate itself is not in the proof.
     - low
     - Stated in the microarchitecture notes. The gate's enable is the
       checkpoint take of rename.
     - The rename proofs of ``make formal`` are unbounded at two reduced
       sizes and bounded at the formal size, and leave the gate out. ``make test-front`` and
       ``make test-top`` run the gated checkpoints in simulation.
     - partly met
   * - T7
     - Store-set training wording: four cycles of table use beside a new
       training every three, same bank and index rather than same pc, and
       the forwarded valid bit across a clear.
     - low
     - Wording only. The text has not been reworded.
     - ``make test-store-set`` (back-to-back trainings and clears) checks
       the behaviour against its model.
     - not met

Status
------

Of the 25 findings, 13 are met (R1 to R6, R8, R10 and S2 to S6), 10 are
partly met (R7, R9, R11, R12, S1, T1, T2, T4, T5 and T6) and 2 are not met
(T3 and T7).
