Replay protocol
===============

Every load that is issued on a predicted address or an assumed hit owns a speculation tag. Every op carries the set of tags it depends on, in its rename register, its queue and VIQ rows and every in-flight stage. The VIQ removes an issued row once its vector is empty and it owns no unresolved tag, and it reissues an issued row when a tag in its vector misspeculates. This note states the rules as the Murphi models checked them, the points the models had to decide, and what they found.

Rules
-----

Normal operation:

- Rename ORs the CGT entries of an op's sources into its vector. A predicted load writes only its own tag to its destination entry. A hit-speculated load writes its sources' vector and its own tag. A load that finds no free tag is untagged.
- Selection sets the no-request bit and the VIQ issued bit together. They clear together on reissue, so the two bits always agree.
- A tag-owning load starts its latency counter at select. A predicted load whose destination is already available, because its predicted access announced, starts none. An untagged load, a replay, a fill and a load completing on its real access wake consumers by LSU announcement.
- The LSU reports pass or fail once per tag-owning execution. Pass with an empty vector verifies the tag. Pass with pending tags sets the memorization bit, and the tag verifies when the vector empties. Fail misspeculates the tag.
- A resolving tag is cleared in every holder in that cycle, including every vector written in that cycle, and returns to the pool in the next cycle.
- An issued row with an empty vector and no unresolved own tag is removed in the next cycle.

Recovery:

- A misspeculate invalidates the issued rows holding the tag (issued, no-request and memorization bits clear, destination column unavailable) and kills in-flight ops holding it. A row holding the tag is not selected in that cycle.
- A failing load marks its own destination unavailable in the misspeculate cycle, until the LSU announces the real data.
- A branch kill is applied in the cycle after the branch unit fires. It acts before misspeculate, remove and reissue in that cycle.

Rules added by the review cases and the models:

- A store forwards only while its own vector is empty. An overlapping load meanwhile waits as a blocked forward, and a tag-owning load reports fail. Invalidating a store clears its SQ address and data valid bits.
- A predicted load whose access has not delivered by its select runs as a hit-speculated load from then on, if its vector is empty at the select. Its counter wakes its consumers, and its report passes only when its own read hits or forwards and its computed address equals the prediction. Its consumers do not carry its base tags, so a load whose vector still holds a tag at its select starts no counter, its report passes on the address alone with the memorization bit set, and its data is used only once the vector is empty. A base tag that failed after a counter wakeup would kill the load's write with no consumer reissued.
- A predicted load that fails its check completes by a replay, and the replay's data wakes its consumers only once the load's own vector is empty. The test is made when the data returns, not at select.
- A branch row is removed by the normal rule. The branch unit's per-checkpoint entry holds a resolved bit and a verified bit, set when the row is removed. The redirect fires, or the checkpoint is freed, when both are set. Invalidation of the branch clears the resolved bit.
- An LSU report or branch resolution already produced but not yet acted on carries its execution's vector, and a misspeculate drops it with the execution.
- A load whose tag has resolved and which is reissued completes as an untagged load. It sends no report and its data is announced.

Decisions
---------

These points are not fixed by the architecture, and the models take them as follows. The RTL must follow them or this note changes first.

- The removal that follows verification is one cycle later, so the two-cycle removal target has one cycle to spare.
- Removal does not wait for the op's execution to finish. Retirement does.
- A tag-owning load in the cap count is the same as any row: it counts while its vector is non-empty.
- The cap gate uses the count at the start of the cycle, with no lag.
- A predicted load that is invalidated keeps completed predicted-access data, because that data does not depend on the base. Its column is still made unavailable, its reselect starts the counter, and its check is again on the address alone.
- A predicted access that announces in the cycle of its load's select counts as delivered. The announcement makes the column available in the next cycle, the select starts no counter, and the verifying issue sees the delivered bit and checks the address alone.
- A poisoned base can match only a wrong prediction, and a branch that read a poisoned operand may resolve either way.
- A predicted access to a wrong address can return the right value, so a load can fail its check while its consumers hold right data.
- A blocked forward on a store that has not yet executed waits, as if the store-set predictor had held the load. Ordering violations are not modeled.

Models
------

Both models are in ``model/``. Each review fix, and the check rule of a predicted load woken by its counter (``FIX_W``), is a constant switch at the top of the model. The committed models have every switch set, and ``make model-faults`` builds a copy with one switch cleared, or two where one fix covers the other, and requires an error trace.

The message model (``ooe_replay_messages.m``) has four rows: a hit-speculated load (tag 1), a predicted load on it (tag 2), a branch on the predicted load and a younger ALU op. Executions, LSU reports, data announcements, the predicted access, the branch resolution, the kill and tag frees are messages that can be delivered in any order. A message that its receiver does not expect in its state is an error, as is a tag freed while any vector still holds it. Liveness requires every row to leave the queue.

The pipeline model (``ooe_replay_pipeline.m``) steps the engine one cycle per rule, in the order kill, counters, execution and LSU, decision, misspeculate, load write, remove, branch unit, select, dispatch, rename, clear mask and retire. A predicted access that completes in a cycle is therefore seen by the select of the same cycle, which is the RTL's same-cycle rule. A tag-owning load keeps the address outcome of its first stage until its report, so that a load that fails and replays carries a poisoned base into its replay data. It holds queue rows with no-request bits, VIQ rows with vectors, issued and memorization bits, the CGT and one checkpoint copy, the tag pool, scoreboard columns with latency counters and values, in-flight stages with their vectors, LQ predicted and real access state, SQ valid bits and the branch unit entry.

A register holds no value, the right value or a wrong one. An op that reads a wrong operand produces a wrong value, and retirement checks every register and store value. A load that started its counter writes its register one cycle after its report. An op woken by the counter takes the load's data when it is selected, and it is marked as having read a wrong value if a misspeculate kills the write before it lands, because the register then keeps its old contents. The model runs five four-op programs, and each cycle chooses the check outcome, the predicted-access hit, whether a wrong predicted address holds the right value, the arrival of a fill, the prediction or branch outcome at rename, and whether the front end withholds an op.

.. list-table:: Pipeline model programs
   :header-rows: 1

   * - Program
     - Ops
     - Aimed at
   * - 0
     - ALU on a late register, predicted load on it, hit-speculated load on that, ALU
     - R2, R8, memorization
   * - 1
     - predicted load, store of its result, plain load forwarding from the store, ALU
     - case (a)
   * - 2
     - predicted load on a late register, predicted load on it, two ALU ops
     - case (b), S2
   * - 3
     - hit-speculated load, branch on it, hit-speculated load on the first, ALU
     - R3, R5, case (c)
   * - 4
     - predicted load on a late register, store, plain load and store on its result
     - R1, R7

The pipeline model checks:

- no op is removed having read a poisoned operand or a killed write, and no op or store retires a wrong value;
- a row is never selected while its earlier execution is in flight, so an issued op is removed once or reissued, never both;
- every owned tag has one live owner, no holder keeps a free tag, and no op waits on its own tag;
- each queue stays within its cap, and an issued row with an empty vector and no own tag is removed within two cycles;
- a verified branch resolved on good data, and a mispredicted branch does not retire without its redirect;
- an op retires within 15 cycles of the previous one, and every program retires (liveness).

Sizes and results
-----------------

Measured with ``make model`` on 6826260, two verifier threads.

.. list-table::
   :header-rows: 1

   * - Model
     - Sizes
     - States
     - Rules fired
     - Check time
   * - messages
     - 4 rows, 2 tags, 1 branch entry
     - 6,866
     - 35,185
     - 1 s or less
   * - pipeline
     - 4 ops, 4 rows per queue, 2 tags, 1 checkpoint, IQ 1 port, MQ 2 ports, reserve 2
     - 8,203
     - 524,032
     - 22 s

Neither model needed cutting down. Generating and compiling the C takes about 4 s per model, and ``make model`` took 31 s.

``make model-faults`` on 6826260 took 123 s, and all 15 fault copies ended in an error trace. The S2 copy stops after 7,616 states (8 s) and the W copy after 6,802 states (7 s), each in program 2.

What the models leave out:

- Physical registers are one per op, so free-list reuse is not exercised. A killed op's register is reset at rename.
- Only one checkpoint and one branch, and only the programs above. Multi-op dispatch groups, and so in-group forwarding, are not modeled.
- Commit-time flushes, exceptions, interrupts, ordering violations, MSHR limits and the divider are left out.
- The count lag of the cap gate is zero, and the 16-cycle dispatch bound is not checked because four ops never fill a queue.
- Pipeline depths are shortened (ALU 1, load report 2 cycles after select, register write of a counter wakeup 3, branch resolution 3). A consumer woken by a counter is selected in the cycle after its load, before the load's report, where the RTL selects it after the report. The model therefore also lets consumers read a load that fails.
- A predicted load's first stage sees its vector without that cycle's clears. A load whose last base tag clears in its DC1 cycle holds its data for one more cycle in the model, where the RTL uses it in DC1.
- Only a predicted access can return the right value from a wrong address. A poisoned base always gives a wrong value.
- The message model has no stores, no CGT and no cap, which the pipeline model covers. It has no timing either, and wakes every tag owner at select, so the counter rules of predicted loads are checked in the pipeline model only.

Counterexamples
---------------

Each row is a trace found by the models, with the fix removed or before a rule was added. Five rows are directed tests of that name in the VIQ testbench (``viq_kill_report``, ``viq_reissue_without_tag``, ``viq_clear_same_cycle``, ``viq_branch_early_remove`` and ``viq_branch_remove_latency``), and ``spec_pred_wakeup`` is a top-level program. The other eight have no test of their name. Where their case is checked, the Design review note names the top-level program or cover point that does it.

.. list-table::
   :header-rows: 1
   :widths: 14 36 30 20

   * - Test
     - Stimulus
     - Expected outcome
     - Found by
   * - viq_fail_own_column
     - Hit-speculated load misses. A consumer was woken and is invalidated.
     - Load's column is unavailable until the fill is announced. The consumer reissues only after it and retires the filled value.
     - pipeline R1, messages R1
   * - viq_kill_in_flight
     - Pointer chase. The first load fails while the second is in flight.
     - The second load's execution sends no report and no wakeup. It reissues once.
     - pipeline R2
   * - viq_kill_report
     - The second load's report is produced in the cycle its base load fails.
     - The report is dropped. The second load's tag does not verify from it.
     - messages, before the report rule
   * - viq_reissue_without_tag
     - A load fails, then its base fails, and the load reissues.
     - The reissued load sends no report and completes by announcement.
     - messages, before the untagged rule
   * - viq_clear_same_cycle
     - A tag verifies in the cycle that an op on its register is renamed or dispatched, or a branch takes or restores a checkpoint.
     - No vector, CGT entry or checkpoint holds the tag after that cycle. A load later given the tag does not wait on itself.
     - pipeline R3
   * - viq_branch_early_remove
     - Untagged mispredicted branch, removed before it resolves.
     - The redirect fires once when the branch resolves, and the younger ops are killed.
     - pipeline R5, messages R5
   * - viq_cap_two_ports
     - Memory queue with one pending row. The load and store ports both have a ready row with pending tags.
     - Neither is selected, and the pending count never passes the cap.
     - pipeline R7
   * - viq_predicted_access_late
     - The row wins the load port before its predicted access. The check fails.
     - The predicted access is cancelled and writes nothing.
     - pipeline R8, messages R8
   * - viq_forward_tagged_store
     - Predicted load returns wrong data. A store of it holds its tag. A younger plain load overlaps the store.
     - The load waits until the store's vector is empty. The store's reissue clears its SQ valid bits, and the load retires the correct value.
     - pipeline case (a)
   * - viq_predicted_base
     - Predicted load A on a late base returns wrong data. Predicted load P on A fails its check, and its consumer C is invalidated.
     - P's replay data does not wake C while P holds A's tag. C retires the correct value after A's misspeculate and P's reissue.
     - pipeline case (b)
   * - viq_wake_after_clear
     - Predicted load with no predicted access is selected in the cycle its base's tag verifies.
     - Its consumers are woken by its counter, or by its data after a failed check. The program does not hang.
     - pipeline, first form of the case (b) fix
   * - viq_branch_remove_latency
     - Untagged branch issued with no pending tags.
     - The row is removed within two cycles of issue, and the redirect or checkpoint free follows resolution.
     - pipeline case (c)
   * - spec_pred_wakeup
     - Predicted load P on predicted load A. A's access delivers wrong data, P's access is cancelled by its select, and P's read on the poisoned base hits at P's wrong prediction. In the RTL, P's vector holds A's tag at its select, so P starts no counter and its data waits for the vector.
     - P's tag waits on the memorization bit. A's failure reissues P, P's next check fails on its address, and C reissues and retires the correct value.
     - pipeline W
   * - spec_pred_killed_write
     - Predicted load A on a late base delivers the right value from a wrong predicted address. Predicted load P on A is selected with A's tag in its vector and its access cancelled, and its check passes. A's check fails while P's write is in flight.
     - P starts no counter and its DC1 data waits for the vector, so its consumer C is not woken. A's failure reissues P, and C issues on P's later data and retires the correct value.
     - pipeline S2

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Fix in the models
     - Coverage
   * - R1
     - Failing load's column unavailable until the announcement
     - Switch ``FIX_R1`` in both models. The pipeline removes a consumer on poisoned data, and the message model sees an announcement for an available column.
   * - R2
     - Misspeculate kills holders in flight, with their reports
     - Switch ``FIX_R2`` in both models. The pipeline reselects a row with its stale execution still in flight, and the message model receives a report for a row that is not waiting.
   * - R3
     - Clear mask covers every vector written in the cycle
     - Switch ``FIX_R3`` in the pipeline model. A free tag stays in a vector written that cycle.
   * - R5
     - Resolution held across removal
     - Switches ``FIX_R5`` and ``FIX_C`` in both models. A mispredicted branch retires without its redirect.
   * - R7
     - Cap gate counts every port of the queue
     - Switch ``FIX_R7`` in the pipeline model. The memory queue passes its cap.
   * - R8
     - Predicted access cancelled by the row's issue
     - Switch ``FIX_R8`` in both models. The pipeline retires a wrong value, and the message model receives predicted data after the load issued.
   * - (a)
     - Store forwards only with an empty vector
     - Switch ``FIX_A`` in the pipeline model. A consumer of the forwarding load is removed on poisoned data.
   * - (b)
     - Replay data of a predicted load that failed its check waits for an empty vector, tested when the data returns
     - Switch ``FIX_B`` in the pipeline model. The consumer is removed on poisoned data.
   * - (c)
     - Branch unit entry with resolved and verified bits
     - Switch ``FIX_C`` in the pipeline model. The branch row outlives the two-cycle removal bound. The message model has no timing, so it finds no fault here.
   * - W
     - A predicted load woken by its counter passes only on a hit at its predicted address
     - Switches ``FIX_W`` and ``FIX_S2`` in the pipeline model. With the check on the hit alone, the consumer is removed on poisoned data. With ``FIX_S2`` set, no predicted load woken by its counter has a pending base, so clearing ``FIX_W`` alone finds nothing.
   * - S2
     - A predicted load starts its counter only when its vector, less that cycle's clears, is empty, and uses its DC1 data only with an empty vector
     - Switch ``FIX_S2`` in the pipeline model. A consumer of a predicted load reads a write that the misspeculate of the load's base kills, and it is removed when the load's tag verifies.

Running
-------

``make model`` builds and runs both models into ``build/model/`` and fails if rumur is missing, a model reports an error, or a run does not finish in 300 s. ``make model-messages`` and ``make model-pipeline`` run one model each, and ``make model-faults`` runs the 15 fault copies. These targets run outside CI.
