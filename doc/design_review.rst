Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who had only the requirements and the plan. They worked concrete
cases through the plan and reported the faults they could show. A second
reading of the plan added the cases S1 to S6. Each row gives the failing case,
its severity, the fix now in the architecture, and the test or run that covers
it. "Not yet covered" means that no test in the repository shows the case
today.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A hit-speculated or predicted load fails its check. Its consumer is
       invalidated and the tag is cleared, but the load's own destination stays
       available, so the consumer reissues at once on the unwritten register and
       retires a wrong value.
     - high
     - On fail, the load's destination is marked unavailable in the
       misspeculate cycle until the load-store unit announces the real data.
     - ``make model``. The VIQ slice's part (the failing load's destination
       in ``unavailable_pregs`` in the misspeculate cycle) is proved by
       ``viq.rows4_tags4_pdr`` in ``make formal``. At the top level every
       hit-speculated load that misses fails its check, and every program of
       ``make test-top`` (``kernel_pointer_chase``, ``spec_tag_exhaustion``
       and the others) is checked by the ISA model.
   * - R2
     - In a pointer chase the second load is invalidated, but its first
       execution with a garbage base goes on, reports pass and verifies its own
       tag. An invalidated divide or untagged load still announces its data.
     - high
     - Every in-flight op carries its tag vector, and a misspeculate kills the
       ops that hold the tag.
     - ``make model``. In RTL every issued op carries its vector from select
       through register read, execute, the ALU, multiplier and divider
       stages, the divide queue and the store pipe, and store-queue entries
       keep theirs. A misspeculate kills the holders in the cycle it is
       broadcast. ``make test-exec`` kills ops in every stage of every integer
       unit, including a divide mid-division and after its announcement, and
       its bound checkers assert that no killed op writes, announces or
       completes. ``make test-issue`` checks the drop in register read.
       ``viq_kill_report`` in ``make test-viq``, and ``spec_inflight_kill``
       and the other ``spec_*`` programs in ``make test-top``. The load pipe
       carries the vector through AG, DC1, DC2 and write-back and drops a
       killed load's write, announcement, report, completion and training,
       covered by the misspeculate-kill cases of ``make test-lsu``. With
       address prediction on, ``model_r2``, ``rand_spec_1`` and
       ``spec_kill_restore`` in ``make test-top`` invalidate rows by two
       different tags.
   * - R3
     - A tag verifies in the cycle that a branch takes a checkpoint holding it,
       or that a mispredicted branch restores the graph from such a checkpoint.
       The freed tag survives in a vector, is reallocated, and a load waits on
       itself forever.
     - high
     - The clear mask applies to every vector written in the resolve cycle.
     - ``make model``. For VIQ rows written in the resolve cycle,
       ``viq.rows4_tags4_pdr`` in ``make formal``. For the graph table and
       its checkpoints, ``kill_restore_clear`` and ``capture_clear`` in
       ``make test-cgt``. ``viq_clear_same_cycle`` in ``make test-viq``. For
       vectors in flight, which take the clear of every cycle including the
       one in which they are written, ``make test-issue`` checks the issue
       vector and the integer-cluster checker asserts in ``make test-exec``
       and every ``make test-top`` program that no vector in the cluster
       holds a tag that the pool does not own.
   * - R4
     - ``sd a0,0(sp)`` then ``ld a1,0(sp)``, with the load issued a cycle before
       the store. Neither search sees the other and the load returns stale
       memory.
     - high
     - The store's search runs the cycle after its address is written, so a
       load in DC1 then already sees the address. It covers done loads and the
       load in DC2, taken from its outcome, and the store completes a cycle
       after its check so that no marked load can retire first.
     - ``order_load_queue_search``, ``order_load_two_ahead``,
       ``order_load_one_ahead_dc2``, ``order_same_cycle``,
       ``order_store_one_ahead`` and ``order_forward_from_younger_store`` in
       ``make test-lsu``, each checked for its address-stage distance. The
       ``order_*`` cases of ``make test-commit`` for the flush.
       ``order_violation`` and ``order_one_cycle`` in ``make test-top``.
   * - R5
     - A branch with no tags is removed before it resolves, so its held
       redirect never fires and the wrong path retires.
     - high
     - Resolved and verified bits per checkpoint in the branch unit. The
       redirect or checkpoint release fires when both are set, and the branch
       row leaves its queue by the normal removal rule (see S6).
     - ``make model``. ``viq_branch_early_remove`` in ``make test-viq``. At
       the top level the verified bit comes from the IQ0 slice, and the
       branch unit holds a resolution that executes before its row is
       removed and fires it when the row is removed, while retirement waits
       for every held resolution to fire. ``spec_branch_misspeculate``,
       ``branch_mispredict``, ``branch_chain``, ``branch_checkpoints`` and the
       ``user_mode`` and ``irq_*`` programs in ``make test-top``, which
       retired wrong-path ops before the hold was built.
   * - R6
     - A flush empties an MSHR with a read outstanding and a writeback halfway
       through its burst. The dirty line is lost and a reused ID receives old
       data.
     - high
     - MSHRs and writeback entries ignore kills and flushes and finish their
       transactions.
     - ``make test-dcache`` (resets and errors in traffic), ``flush_under_misses``
       and ``slow_l2_flush`` in ``make test-top``.
   * - R7
     - IQ1 has three ports. With 21 of 22 capped rows used, all three ports
       grant rows with pending tags in one cycle, the queue fills and a divide
       waits past the 16-cycle bound.
     - high
     - A row with pending tags is not selected when the count plus the queue's
       port count could pass the cap.
     - ``make test-issue`` (cap blocks with every port selecting), ``make model``.
       At the top level the caps come from the governor (queue depth less
       ``RESERVE``), and the dispatch-bound monitor runs in every
       ``make test-top`` program, ``spec_row_reserve`` among them. The
       ``bound_int`` programs fill IQ0 and IQ1 with issued rows together with
       a ``RESERVE`` of 0, at the default build and with ``INT_IQ_DEPTH`` 16
       and ``NUM_TAGS`` 8, and the op behind them waited 1 cycle. With the
       reset ``RESERVE`` neither queue was blocked. With a ``RESERVE`` of 0
       the fix still lets the selects of one cycle take the count up to the
       cap, which is then the depth: ``bound_iq0_pairs_no_reserve`` fills
       IQ0 with issued rows holding a tag and a multiply waits past the
       bound. It is an open known issue.
   * - R8
     - A row wins the load port before its predicted access. Its check fails
       and frees the tag, and the predicted access then writes the register
       from the wrong address and wakes consumers that no longer carry the tag.
     - high
     - A predicted access is sent only when the base was not ready at dispatch
       and is cancelled with its write and wakeup once the row is selected.
     - ``make model``. ``predicted_access_cancel_in_flight`` and
       ``predicted_access_cancel_by_select`` in ``make test-lsu``. At the top
       level, predicted loads in ``kernel_stride``, ``spec_row_reserve``,
       ``model_r8`` and the ``rand_spec_*`` programs, each checked by the ISA
       model.
   * - R9
     - A 160 x 64 register file with 17 read and 5 write ports is about 214,000
       cells and does not place on this machine.
     - high
     - Eight byte-wide slices, each with its own decoders, each a
       place-and-route unit.
     - ``make synth``: one slice is 51,479 cells after ASAP7 synthesis, above
       the estimate, so the fix is only partly met (see the README's known
       issues).
   * - R10
     - The context component of the address predictor needs a second table read
       after rename, and a one-port bank looked up every cycle never trains.
     - high
     - The entry holds the context component's next prediction, and banks have
       one read and one write port.
     - ``make test-lap`` against its own model of the stride and context
       components, including trainings and lookups in the same bank and
       cycle.
   * - R11
     - With a one-port data array, prediction doubles the array reads of a
       strided loop and makes speculation slower than none. Byte stores each
       take a read and a write.
     - high
     - Predicted accesses only for loads whose base was not ready, a verifying
       issue with a matching address skips the array read, and committed stores
       to one word merge before they drain.
     - Store merging and the skipped array read
       (``predicted_access_hit_and_verify`` counts one array read per load):
       ``make test-lsu``. The choice of loads to predict (base not ready at
       rename) is covered by the predictor cases of ``make test-front``. A
       skipped read still searches the store queue, and an older overlapping
       store found there fails the check (``spec_governor_throttle`` in
       ``make test-top`` retired stale data before this rule).
   * - R12
     - Rename with graph checkpoints and the load-store unit are near the
       placement memory limit.
     - medium
     - The graph table with its checkpoints, the load queue, the store queue
       and the store-set predictor are separate place-and-route units, and the
       store queue, issue queues, data cache, integer cluster and front end are
       split further along module boundaries.
     - ``make synth-<unit>``: every unit is within 50,000 cells at the default
       build except the load queue (102,784), which is placed at a depth of
       16. Not yet covered by a layout: ``make pnr`` has not been run.
   * - S1
     - A store holding tag T1 forwards wrong data to a younger untagged load,
       which passes and is removed. T1 then misspeculates, the store reissues
       with the right data, and the load retires the wrong value because the
       ordering search skips loads that took data from the store itself.
     - high
     - A store forwards only while its own tag vector is empty. Until then an
       overlapping load waits as a blocked forward. A reissued store clears its
       address and data valid bits.
     - ``make model``. In RTL the store queue holds each entry's vector and
       a misspeculate clears the entry's address, and the load pipe forwards
       only from an entry whose vector is empty and otherwise waits as
       blocked. The store-queue vector checker asserts both in every
       ``make test-top`` program.
   * - S2
     - A predicted load whose data comes from its real access wakes a consumer
       that lacks the base's tags. The base's tag later misspeculates, the load
       reissues, and the consumer has already left with a wrong value.
     - high
     - When a predicted load's data comes from its real access, its consumers
       are woken only once the load's own vector is empty.
     - ``make model``. ``predicted_check_mismatch`` in ``make test-lsu``.
   * - S3
     - A program stores a new instruction, runs FENCE.I and jumps to it. The
       store sits in the store queue or a dirty line, and the front end fetches
       the old instruction from memory.
     - high
     - FENCE.I drains the store queue, writes back every dirty line and waits
       for every write response before its redirect, as the interface
       specification states.
     - ``fence_i`` in ``make test-top`` (self-modifying code), ``make
       test-dcache`` (clean).
   * - S4
     - A committed store misses, and its line fill returns an error. No load
       waits on the line and the store cannot trap, so it either retries
       forever or installs bad data.
     - high
     - The line is not installed, the store is dropped, ``FILL_ERROR`` is set
       and local interrupt 16 becomes pending.
     - ``make test-dcache`` (read error on a line with committed store bytes).
   * - S5
     - The engine sleeps in WFI with its clock stopped and a one-cycle reset
       arrives. No engine flop sees an edge, so the engine resumes with its old
       state.
     - high
     - The clock-gate enable is forced on while ``rst_n`` is low, directly from
       the reset pin.
     - ``wfi_sleep_reset`` in ``make test-top``, and the sleep-control checker
       on the clock-gate enable.
   * - S6
     - An untagged branch issued at *t* resolves at *t+3*, so a removal that
       waits for resolution misses the two-cycle removal target.
     - medium
     - Branch rows leave by the normal rule. The branch unit keeps resolved and
       verified bits per checkpoint and fires the redirect or frees the
       checkpoint when both are set.
     - ``make model``. ``viq_branch_remove_latency`` in ``make test-viq``, and
       the removal monitor on the IQ0 slice in every ``make test-top``
       program.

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
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - A predicted load's micro-op bit moves into the payload store, which is
       read a cycle after select. The select-cycle wakeup would then start a
       latency counter for a predicted load, and a consumer could issue on a
       missed verifying access.
     - high as worded, none in the RTL
     - The predicted bit is kept per memory-queue row in the engine top from
       dispatch (``mq_predicted_rows``) and masks the select-cycle wakeup.
       The text now names the fields kept with the row: destination, ROB
       index, head-only bit, branch mask, own tag and vector.
     - Predicted loads in every ``make test-top`` program. No directed case of
       a verifying issue that misses after a matching predicted access.
   * - T2
     - A store's read of the job tag copy falls in the cycle of a fill's tag
       write, or a tag write changes the set the job copy holds, so the
       sequencer compares against stale tags.
     - high as worded, none in the RTL
     - A tag write takes the port and clears the held set, and the sequencer
       uses the job tags only while ``job_tags_ready`` is high, so a job waits
       for the read after the write.
     - ``make test-dcache`` (random traffic at three MSHR counts). No directed
       case of a store accepted one cycle before a fill of its own set.
   * - T3
     - A load to a clean victim between a fill's first and last data write
       could read the new line's words under the old tag.
     - question
     - Not changed by the tag RAMs: the tag and valid bit are written with the
       last data write as before. The case was not worked through the RTL.
     - Not yet covered by a directed case.
   * - T4
     - A branch kill moves the ROB tail into the head window and a new op is
       written there. If the banks were read only when the head moves, the
       killed op's fields would retire.
     - question
     - The banks are read every cycle at the next head, with a bypass of a
       word written in the same cycle.
     - ``make test-commit`` (random stream with kills) and ``make test-top``.
   * - T5
     - The flop-hold figures list 13 gated clocks, which predate the twelve
       rename-checkpoint gates.
     - low
     - The figures are stated as measured before that change.
     - ``make test-flop-hold``, not run after the change.
   * - T6
     - The rename proof clocks the checkpoint copies with the gate's enable,
       so the gate itself is not in the proof.
     - low
     - Stated in the microarchitecture notes. The gate's enable is the
       checkpoint take of rename.
     - ``make formal`` (rename, bounded), ``make test-front``.
   * - T7
     - Store-set training wording: four cycles of table use beside a new
       training every three, same bank and index rather than same pc, and the
       forwarded valid bit across a clear.
     - low
     - Wording only, and the text is not yet reworded.
     - ``make test-store-set`` (60 runs, back-to-back trainings and clears).
