Performance
===========

Each measurement program calls its kernel twice with speculation off and
twice with it on, and measures the second call of each pair with ``mcycle``
and ``minstret``. The specification asks that committed ops per cycle rise by
at least 6% with speculation on, on strided-array programs, and that replayed
issues stay at or below 6% of all issues on the pointer-chasing and hash-table
programs. We account for every cycle of the measured calls to find what limits
each program and where speculation gains or costs cycles.

Cycle accounting
----------------

``ooe_tb_perf_account`` sits in the engine testbench and reads the engine
through hierarchical references, so it is left out of the netlist build. A
window opens at a retired read of ``mcycle`` and closes at the next one, which
brackets exactly the call that the program measures. The monitor prints one
record group a line per window (``tb: account``), and ``make test-perf``
turns them into one table with a column per program and setting. The report
fails when a window, a group or a field is missing or a line does not parse.

==================  ==========================================================================
group               counted per cycle of the window
==================  ==========================================================================
front               the front-end model offered fewer ops than the decode buffer would take
retire              no op retired, by what the ROB head waits on: an empty ROB, its row not
                    yet selected, execution, load data in the pipe after a hit, a load ready
                    and waiting for its replay slot, a miss, a store that holds the load, a
                    done op whose row holds a pending tag (verify), a verified row not yet
                    removed, or anything else
dispatch            rename took fewer than four ops, by the first slot it did not take: the
                    decode buffer was short, the group ended after a control op, a recovery,
                    or the resource that failed (ROB, each issue queue, with ``_cap`` when its
                    cap gate was closed, load queue, store queue, checkpoint, free list)
ports               each of the seven ports issued (``issue_valid``)
load_port           what used the load pipe's address stage: a queue-issued load, a verifying
                    issue, a predicted access, a load-queue replay, an atomic, a slot left to
                    the cache, or nothing; and the cycles with the load select inhibited
loads               committed loads by kind at rename, with the mean cycles from rename to
                    the queue select, from the select to the first load-bus write of the
                    destination, and from rename to that write
speculation         LAP predictions of renamed loads with a pending base (made), used,
                    throttled by the governor or ``mspecctl``, refused a tag; verifying
                    issues whose address matched or not; every LAP address the load-store
                    unit checked (``lap_right``, ``lap_wrong``); failed hit checks; issues,
                    replayed issues and load-queue replays
access              predicted accesses sent, delivered, cancelled by the row's select (with
                    the mean cycles from rename to the cancel), missed and sent on a wrong
                    address; the cycles in which an access was pending and not sent, by
                    cause (no pick offered, a queue-issued load, a replay, a slot left to
                    the cache, an atomic); verifying issues whose real data waited for the
                    base's tags (``held``)
lap_check           wrong LAP checks by the offset of the real address from the LAP's:
                    short by 1 to 48 strides (``behind``), past it by 1 to 48 strides
                    (``ahead``), an instance that no in-flight record counted
                    (``uncounted``), a check whose instance was right after its reissue
                    (``base``), and any other offset (``break``, a walk that wrapped or
                    restarted, or a stride change)
fills               MSHRs allocated by a predicted access, by a load whose address waits
                    for tags, and by any other load
occupancy           mean owned tags, cycles with no free tag, mean load-queue and memory-queue
                    entries, mean issued memory-queue rows with pending tags, mean busy
                    MSHRs, cycles with every MSHR busy, and line reads on the AXI port
==================  ==========================================================================

The stride of a ``lap_check`` class is the entry's stride when the load was
looked up. ``make test-perf PERF_SEEDS="101 202"`` runs every program again
with each listed L2-model seed in place of the one that the runner derives
from the test name, and adds a table of the mean and the spread (largest
minus smallest) of each speedup figure over all the seeds. The default run
uses one seed.

Note that the testbench's front-end model fetches four ops a cycle down the
predicted path, across taken branches, and never fell short in any measured
window. A group that ends early at a control op is the engine's own rule
(a group holds at most one checkpoint), not a limit of the model.

What limits each program
------------------------

The figures below are from ``make test-perf`` on the RTL of 2cabeaf, before
the two changes of the next section, except where a line says otherwise. Shares are
of the measured call's cycles.

- ``array_sum`` (4 ops an iteration: load, two ALU ops, branch) is bound by
  ALU0. Every branch must issue there, and the steering puts part of the ALU
  ops there too, so ALU0 is busy in 90% of cycles while ALU1 and ALU2 are
  busy in 47%. Checkpoints run out in 23% of cycles, which we attribute to
  branches waiting for ALU0, and groups end at the branch in 23%. The loads
  hit, and their latency is not on a loop-carried chain, so neither kind of
  speculation can shorten it.
- ``indirect`` (a gather through an index array) is bound by ALU0 as well
  (85%), with groups ending at the branch in 36% of cycles.
- ``aos`` is bound by the store queue, full in 65% of cycles in both
  settings. 52 loads were predicted with speculation on and 48 of those
  addresses were wrong, each costing a failed check and a load-queue replay.
- ``two_array`` is bound by the store queue (full in 41% of cycles). Its
  result follows the store drain, which reaches the cache arrays only through
  address-stage slots that the load pipe leaves to it. Such slots were taken
  in 1,020 cycles with speculation off and in 511 with it on, and the run
  with speculation on was 606 cycles shorter. We attribute the 2.76% gain to
  the drain, because the 2,529 predicted loads gained nothing. Their rows
  were selected 2.6 cycles after rename and only 2 accesses went.
- ``packed_records`` gains 7.7% from hit speculation alone. The LAP was
  right for 3 and wrong for 7,428 of its checked loads, so no load was
  predicted.

``stride`` walks a 64 KiB array, twice the cache, and is bound by line
fills. It reads 3,842 lines in 68,628 cycles with speculation off, one every
17.9 cycles, with 4.3 MSHRs busy on average and all eight in 19% of cycles.
The ROB is full in 24% of cycles and a load takes about 140 cycles from
select to data. With speculation on, 1,882 predicted loads reached their
verifying issue. Their accesses went in 619 cases and 1,271 were cancelled
by the row's select, a mean 6.4 cycles after rename. In the cycles in which
an access was pending and did not go, the cause was:

- no pick offered (1,892 cycles). The oldest-first pick is registered, so a
  newly allocated entry is offered one cycle late, and an entry that was
  just sent was offered again in the next cycle.
- a queue-issued load in the address stage (1,324 cycles).
- a load-queue replay (248 cycles) or a slot left to the cache (73 cycles).

None of the 619 accesses delivered data. With both changes of the next
section (923526a), 201 of the 287 accesses sent missed and the others were cancelled in DC1 by the row's
select. An access can start a fill about six cycles ahead of a load that
waits 140 cycles for it, and the line count does not change (3,842 off,
3,845 on), so speculation cannot reach the 6% gain on this program. The
small loss with speculation on depends on the miss timing. Over three seeds
of the L2 model it averages -0.5% both before and after the changes of the
next section (see Results).

``pool_list`` walks a linked list whose next-pointer load is on the loop's
critical path. The walk hits in the cache (5 line reads), and the memory
queue is full at dispatch in 62% of cycles with speculation off and 60% with
it on, because each iteration's loads wait for the previous next pointer
(32 to 38 cycles from rename to select).

- The LAP was right for 3 and wrong for 8,120 of the checked loads, so the
  governor throttled all 8,194 predictions and no load was predicted. The
  walk's loads follow each other within a few cycles, which is the LAP's
  accuracy problem with many instances in flight that the Known issues list
  in the README describes.
- The gain of 4.5% comes from hit speculation. A hit-speculated load takes
  37.5 cycles from rename to its load-bus write, against 42.8 for a load with
  speculation off.
- Hit speculation costs tags. A load takes its tag at rename and keeps it
  while it waits in the memory queue, so 11.2 of the 16 tags are owned on
  average and none is free in 30% of cycles. 2,032 of the 9,220 loads went
  untagged and woke their consumers only with their data.

``row_table`` sums a table column by column through row pointers. The
column walk misses (651 line reads, retirement waiting on a miss in 13% of
cycles with speculation off), and the initialization is bound by the store
queue (full in 27% of cycles). With speculation on, it lost 0.94%.

- The LAP was right for 962 and wrong for 4,632 checked loads, so the
  governor throttled 4,742 of 5,642 predictions. Of the 897 that were used,
  the verifying issue found 739 right and 125 wrong.
- 281 accesses went, 123 delivered data, and 588 were cancelled by the row's
  select a mean 8.4 cycles after rename. A predicted load took 43.4 cycles
  from rename to its load-bus write, against 13.3 for a hit-speculated one.
  Its select starts no wakeup counter, so a predicted load whose access did
  not deliver wakes its consumers only with its real data.
- The ROB was full in 4,991 cycles against 4,687 with speculation off, and
  retirement waited on a miss in 4,067 cycles against 3,817. 212 hit checks
  failed.

The two programs of the replay limit run with speculation on only.

- ``pointer_chase`` is bound by misses on its chain: retirement waits on a
  miss in 71% of cycles and the memory queue is full in 89%.
- ``hash`` ends its groups at a branch in 54% of cycles, and retirement waits
  on load data in 26% (hit or miss).

Changes
-------

Three costs of speculation that the accounting shows are removed in the RTL.

- Steering counts held rows as free. An ALU op goes to the integer queue
  with more rows free or held, where a held row is an issued row that waits
  only for its tags (``held_count``, the count that the cap gate already
  keeps). With speculation off no row is held and the steering is unchanged.
  This took ``array_sum`` from -1.06% to +4.22% and ``indirect`` from -2.11%
  to -0.02%.
- The predicted-access pick leaves out the entry sent in the same cycle
  (``ooe_load_queue``). Before, the next pick named the entry just sent
  again, and a cycle was lost after every access. On ``stride`` it raised
  the accesses sent from 619 to 719.
- A predicted load whose access delivered nothing before its verifying
  issue trains the governor's confidence counter as wrong
  (``ooe_load_pipe``). Such a prediction gains nothing and costs the load its
  wakeup at select, so the governor stops predicting its pc, and its next
  instances run hit-speculated. Against the pick change alone, the
  predicted loads fell from 2,237 to 1,142 on ``stride``, from 4,983 to
  2,499 on ``two_array`` and from 910 to 465 on ``row_table``. On
  ``row_table`` the accesses that delivered data went from 132 to 101, and
  the result from -1.04% to -0.43%.

The verification issue queue, the cap gate and the select are unchanged.

We also tried two changes that are not in the RTL. Both were measured by
``make test-perf`` on copies of the RTL of 4a25f85, which recorded them, and
neither copy is kept.

- Holding hit speculation back while the memory queue had 8 or fewer free
  rows stopped nearly every hit speculation of ``packed_records`` and
  ``pool_list`` (83 and 53 loads against 6,644 and 7,254), whose gains fell
  to 0.1%.
- Reserving the address stage for a pending access, by inhibiting the load
  select at most one cycle in three, took ``stride`` to -3.13% and
  ``row_table`` to -2.75%. ``two_array`` rose to +13.16%, because most of the
  reserved slots found no access and went to the store drain (slots left to
  the cache fell from 1,020 to 7). That gain belongs to the store drain, not
  to speculation.

Results
-------

Committed ops per cycle of the measured call, off and on by ``mspecctl``,
from ``make test-perf``. Before is the RTL before the access pick and the
training changes (2cabeaf), after is that RTL with the two changes alone
(923526a), with the LAP of the time and the predictors looked up from the
decode buffer's next state. The figures with speculation off did not move.
The figures of later RTL are in the next section.

====================  ========  =========  =======  ========  =======
program               off       before on  gain     after on  gain
====================  ========  =========  =======  ========  =======
``array_sum``         2.448     2.551      +4.22%   2.551     +4.22%
``indirect``          2.569     2.569      -0.02%   2.569     -0.02%
``two_array``         2.093     2.151      +2.76%   2.092     -0.07%
``aos``               1.478     1.475      -0.19%   1.475     -0.25%
``stride``            1.239     1.230      -0.75%   1.238     -0.09%
``packed_records``    0.740     0.797      +7.73%   0.797     +7.73%
``pool_list``         1.094     1.143      +4.54%   1.143     +4.54%
``row_table``         1.774     1.757      -0.94%   1.766     -0.43%
====================  ========  =========  =======  ========  =======

With these changes alone ``packed_records`` met the specification's 6% gain
and the other seven did not.

- ``two_array`` lost its gain because the store drain now gets its slots in
  1,020 cycles in both settings, as it did with speculation off before. The
  load pipe's use of the address stage barely changed (2 and 6 accesses).
- ``row_table`` now loses less. It still reads 679 lines with speculation
  on against 651 off, 20 accesses went on a wrong address, and 151 hit
  checks failed.
- ``stride`` gained on the seed of ``make test-perf`` only. The table below
  shows the two programs with two more seeds of the L2 model's random
  latency. They were run on 2cabeaf and 923526a with the engine simulator
  that ``make test-perf`` builds (``build/dv/tb_default``), given
  ``+seed=101`` or ``+seed=202`` in place of the seed that the runner
  derives from the test name. The loss of ``row_table`` fell on every seed, and that of
  ``stride`` stayed at -0.5% on average.
- ``pool_list`` and ``packed_records`` predict no load, so the changes do
  not reach them. Their gains need a LAP that is right for back-to-back
  instances of a load.

==============  ======  =========  =========
program         seed    before     after
==============  ======  =========  =========
``stride``      3357    -0.75%     -0.09%
``stride``      101     -0.13%     -1.04%
``stride``      202     -0.74%     -0.45%
``row_table``   11971   -0.94%     -0.43%
``row_table``   101     -1.17%     -0.32%
``row_table``   202     -1.19%     -0.42%
==============  ======  =========  =========

LAP instance counts and registered lookups
------------------------------------------

The current RTL adds three changes to the above. The LAP counts every renamed
instance of a load in its in-flight records and restores the counts from the
killed branch's checkpoint (the speculation notes), so its address is right
for more than 99% of checked loads on six of the eight programs. A load
instance lowers its record's count once, however often it trains (next
section). The predictors are looked up from the decode buffer's registered
state, which costs a memory op a cycle after an issue-queue stall. Figures
from ``make test-perf`` on the current RTL, in which only ``pool_list``
moved when the count was made once per instance:

====================  ========  ========  ========  ===============  =========
program               off       on        gain      loads predicted  LAP wrong
====================  ========  ========  ========  ===============  =========
``packed_records``    0.740     0.889     +20.19%   4,987            37
``pool_list``         1.094     1.249     +14.20%   2,302            1,971
``array_sum``         2.448     2.554     +4.35%    4,602            32
``two_array``         2.093     2.093     +0.01%    3,507            37
``stride``            1.237     1.237     -0.00%    1,511            46
``indirect``          2.569     2.568     -0.04%    3,803            17
``aos``               1.478     1.475     -0.21%    52               63
``row_table``         1.771     1.720     -2.91%    3,790            1,098
====================  ========  ========  ========  ===============  =========

``packed_records`` and ``pool_list`` meet the specification's 6% gain, now
that loads on their chains are predicted, and six programs do not.

- ``pool_list`` gains although its LAP is wrong for 1,971 of 4,858 checked
  loads with speculation on (52 of 9,140 with it off). The governor
  throttles 2,323 predictions, and the 2,302 predicted loads take their data
  17.9 cycles before their own select. Why the LAP is less accurate with
  speculation on is explained in the next section.

- ``array_sum`` and ``indirect`` stay bound by ALU0. Their predicted loads
  gain nothing over hit speculation, because a predicted load's select starts
  no wakeup counter.
- ``aos`` and ``two_array`` stay bound by the store queue and by the
  address-stage slots that the load pipe leaves to the store drain. The
  predicted loads of ``two_array`` are selected 2.4 cycles after rename and
  send almost no access.
- ``stride`` stays bound by line fills (3,854 line reads in 68,746 cycles,
  about 186 cycles from rename to data for a predicted load), and a
  predicted access starts its fill only about six cycles before the load's
  own issue would.
- ``row_table`` lost more than before. Its LAP is wrong for 1,098 of 9,420
  checked loads, and the wrong predictions cost 161 replayed issues and 78
  more line reads than with speculation off (730 against 652).

Replayed issues on the programs of the replay limit, from the same run:
``pointer_chase`` 0.31% and ``hash`` 0.04%, against the specification's 6%.

LAP accuracy on ``pool_list``
-----------------------------

The LAP is looked up and trained with ``mspecctl`` off as well, and a check
is counted at every queue issue of a load that the LAP gave an address, used
or not. The two figures of ``make test-perf`` (52 wrong of 9,140 off, 5,033
wrong of 6,293 on, before the fix at the end of this section) are therefore
counted the same way. With speculation off, 49 of the 52 are the first
lookups of a walk, whose last address is still that of the previous walk's
end, and 3 are loads of the killed path.

Before the fix, nearly every wrong address with speculation on was short by
a whole number of strides, because the pending count of the load's in-flight
record was lower than the number of its older instances still in flight. Two
events lower it:

- A second training of one load. A load that issues on the data of a
  mispredicted next pointer computes a wrong address and trains the LAP in
  DC1, because only a misspeculation that arrives before the load leaves DC1
  stops its training. When its base misspeculates it is reissued and trains
  again with the right address. Each training takes one off pending, so the
  record loses one instance.
- A caught-up training out of order. A load that issues on a predicted base
  can train before older instances of its pc whose bases are still waiting.
  When it is the youngest accepted instance, the caught-up rule sets pending
  to the accepts of that cycle and drops every older instance not yet
  trained. A wrong-base training whose address matches the youngest does the
  same.

Nothing raises the count again before the loop exit. The walk keeps its
instances in flight without a break, so pending never reaches zero, and the
youngest address that the caught-up rule compares against is formed from the
same low count. Only the kill at the loop exit, which brings pending to
zero, clears it. One event therefore makes every later prediction of that pc
wrong until the end of the walk, and the governor throttles most of them.

We classified the wrong checks of the measured call with speculation on.
The counts of 5,033 and 6,293 are from ``make test-perf``. The breakdown comes
from one run of ``perf_speedup_pool_list`` with the runner's seed on a copy
of the engine simulator that ``make test-perf`` builds from fd7de24, whose RTL
is that of 4d9de79, with a monitor added. The monitor is not in the
repository, so the breakdown cannot be repeated from it.

===================================================================  ============
state of the load's record at the lookup                             wrong checks
===================================================================  ============
pending 1 below the older instances in flight                        2,232
pending 2 below                                                      1,510
pending 3 below                                                      255
pending 5 or 6 below                                                 755
pending exact, last address from an out-of-order training            244
first lookup of a walk                                               24
second trainings, wrong-base trainings and killed instances          13
total                                                                5,033
===================================================================  ============

- 12 events lowered a count in the call. 9 were second trainings, the three
  loads of one iteration in the second walk and of two iterations in the
  fourth, each behind a mispredicted next pointer. 3 were caught-up
  trainings, two out of order (dropping 5 and 3 instances) and one on a
  wrong base (dropping 4).
- 694 of the 9,225 first trainings of the call came before an older instance
  of the same pc had trained, each on a base still speculative in DC1 behind
  a predicted load. With speculation off there were none. An out-of-order
  pair moves the entry's last address ahead and back again and resets its
  stride confidence. This is why fewer loads are checked with speculation on
  and why 244 predictions are one stride short with an exact count.

A change in the LAP alone, a caught-up rule that acts only when the training
followed the stride (the stride-holds term of T1), removes the out-of-order
and wrong-base onsets but not the second trainings. On a copy of the RTL
before the fix it took the wrong checks from 5,033 to 4,910 and the measured
call from 22,184 to 22,322 cycles, so it is not in the RTL.

The fix lowers the count once for each instance. Each load-queue entry keeps
a trained bit, cleared at allocation and set by the entry's first training,
and the load pipe sends it with every training (``lap_train_repeat``). The
LAP writes the entry for a repeated training as for any other, but leaves
pending unchanged and does not apply the caught-up rule (the speculation
notes). This removes the second trainings, 9 of the 12 events above, and
leaves the caught-up trainings out of order and on a wrong base as they
were. ``make test-perf`` before and after the fix:

==========================================  ===============  ===============
``pool_list``                               before           after
==========================================  ===============  ===============
LAP wrong, speculation on                   5,033 of 6,293   1,971 of 4,858
LAP wrong, speculation off                  52 of 9,140      52 of 9,140
predictions throttled by the governor       5,378            2,323
predicted loads                             864              2,302
cycles of the measured call, on             22,184           21,585
committed ops per cycle, on                 1.216            1.249
gain over speculation off (1.094)           +11.12%          +14.20%
==========================================  ===============  ===============

The other seven strided programs and the two programs of the replay limit
gave the same cycle counts as before. The caught-up trainings were left by
this fix, and the next section removes them with the pending count itself.

LAP instance numbers and the kill hold
--------------------------------------

The testbench now classifies every wrong LAP check of a measured call
(``lap_check`` in Cycle accounting). We ran ``make test-perf`` on 27d22bd,
the RTL of the table above, with the classifying testbench on a copy of that
tree. The three programs whose predicted loads were wrong most often gave:

================================  ===============  ===============  ===============
wrong checks, speculation on      ``aos``          ``pool_list``    ``row_table``
================================  ===============  ===============  ===============
checked loads                     8,174            4,858            9,420
count below the instances         0                1,930            2
trained address ahead             0                1                5
all eight records busy            0                0                0
wrong base                        0                0                0
walk wrap, restart or other       63               40               1,091
predicted loads, wrong            52 of 52         103 of 2,302     498 of 3,790
================================  ===============  ===============  ===============

- In ``pool_list`` nearly every wrong check is short by whole strides, so
  the pending count was below the instances in flight. This is the onset
  that the trained bit left (caught-up trainings out of order).
- In ``row_table`` nearly every wrong check is off by more strides than the
  load queue holds. These are the column wraps. The inner loop leaves every
  64 rows, and the instances renamed after the exit are predicted past the
  last row. With speculation off the LAP is wrong for 966 checks of the same
  kind, because it is looked up and trained in both settings.
- In ``aos`` every wrong check is of that kind too, and all 52 predicted
  loads were wrong. A load is predicted only while its base is pending, and
  the walk of each call starts again at the array's first element.

Three changes remove these causes.

- Every load-queue entry has an instance slot in the LAP, which rename
  writes with the record and the number of the instance, and the training
  carries its load-queue entry (``lap_train_lq_index``) in place of the
  trained bit. The record keeps the number of the trained instance, and its
  pending count is recomputed as the accepted count minus that number, so a
  training out of order, on a wrong base or a second time leaves it exact.
  Only the instance right after the last trained one checks the stride, so
  an out-of-order pair no longer breaks the stride confidence. The slot is
  read in T0 and compared in T1, off the predict-cycle path.
- A kill that drops instances of a load holds its record, which then gives
  no stride address until an instance accepted after the kill trains. The
  kill is usually the loop exit, after which the walk starts elsewhere, and
  it can drop the trained instance itself.
- A verifying issue that finds its predicted address wrong drops every
  predicted access that has not been sent (``access_flush`` from the load
  pipe to the load queue). The younger instances of the same pc are most
  likely wrong the same way, and their accesses would spend load-pipe slots
  and line fills.

``make test-perf`` on 0ce0513, with the same seeds as the runs above:

====================  ========  ========  ========  ===============  ===============  ===========
program               off       on        gain      LAP wrong (on)   predicted wrong  line reads
====================  ========  ========  ========  ===============  ===============  ===========
``packed_records``    0.740     0.889     +20.21%   10 of 8,138      9 of 5,161       0, 0
``pool_list``         1.094     1.328     +21.43%   26 of 9,134      19 of 4,916      5, 5
``two_array``         2.093     2.278     +8.83%    13 of 9,164      6 of 2,444       0, 0
``array_sum``         2.448     2.555     +4.37%    8 of 8,170       7 of 4,596       0, 0
``stride``            1.237     1.239     +0.15%    22 of 9,952      19 of 1,502      3,842, 3,846
``indirect``          2.569     2.568     -0.02%    4 of 8,167       0 of 3,810       0, 0
``aos``               1.478     1.478     -0.04%    15 of 8,117      13 of 13         1, 0
``row_table``         1.771     1.755     -0.91%    25 of 8,972      14 of 4,073      652, 677
====================  ========  ========  ========  ===============  ===============  ===========

Line reads are with speculation off and on. Of the wrong checks that remain,
3 are ahead (``pool_list``), none is below, uncounted or on a wrong base, and
every other one is a walk wrap or restart. With the instance numbers alone
(the first change) ``pool_list`` reached +21.89% with 72 wrong checks, and
``row_table`` stayed at -2.35% with 1,061, because its wrong checks are the
wraps.

- ``pool_list`` gains from predicted loads whose addresses are now right,
  4,916 predicted against 2,302.
- ``row_table`` predicts the column wrap no longer. Of its remaining loss,
  the 24 line fills started by predicted accesses are the visible part
  (``fills``), and the figure moves with the L2 model's latency (Seeds
  below).
- ``two_array`` now meets the specification's 6% gain. The store queue is
  full at dispatch in 35.3% of the measured cycles against 40.5% with
  speculation off, and the address-stage slots left to the store drain fell
  from 4.5% to 1.2% of the cycles. We have not found which change in the load
  pipe's use gives the drain its time.
- ``aos`` still predicts the first loads of each call on the previous walk's
  stride. The record of such a load is idle or gone by then, so the kill
  hold does not reach it.

The LAP unit test (``make test-lap``) counts the same accuracy in isolation.
In its tight-loop phases, one or two constant-stride loads with up to 48
instances in flight, the LAP is right for 99.5% to 99.7% of the instances it
predicts. In its saturated phases, with more loads in flight than there are
records, instances that no record counts bring the accuracy down to 85.3%
to 88.9% (seeds 21 and 22). No engine program shows this, because
``uncounted`` is 0 in all of them.

Seeds
~~~~~

``make test-perf PERF_SEEDS="101 202"`` on 0ce0513 gives each program with
the runner's seed and with seeds 101 and 202 of the L2 model. Gains are of
committed ops per cycle with speculation on over those with it off.

====================  ==============  ========  ========  ========  ========  ========
program               runner's seed   101       202       mean      spread    on >= off
====================  ==============  ========  ========  ========  ========  ========
``pool_list``         +21.43%         +21.45%   +21.41%   +21.43%   0.04%     yes
``packed_records``    +20.21%         +20.21%   +20.21%   +20.21%   0.00%     yes
``two_array``         +8.83%          +8.83%    +8.83%    +8.83%    0.00%     yes
``array_sum``         +4.37%          +4.37%    +4.37%    +4.37%    0.00%     yes
``stride``            +0.15%          -0.04%    +0.30%    +0.14%    0.34%     yes
``indirect``          -0.02%          -0.02%    -0.02%    -0.02%    0.00%     no
``aos``               -0.04%          -0.02%    -0.02%    -0.03%    0.01%     no
``row_table``         -0.91%          -0.09%    -0.15%    -0.38%    0.82%     no
====================  ==============  ========  ========  ========  ========  ========

Three programs meet the specification's 6% gain, against two before these
changes. Five have a mean with speculation on at least that with it off, and
three stay below it.

- ``row_table`` and ``stride`` are the programs whose figures move with the
  seed. The predicted accesses of ``row_table`` start 24 line fills that
  speculation off does not need (652 line reads off, 677 on, with the
  runner's seed).
- ``aos`` loses its 13 wrong predictions at the start of each call, past the
  end of the array that the previous call walked.
- ``indirect`` predicts right, and its 7 lost cycles are not explained by the
  accounting. Its predicted loads wait 11.45 cycles from rename to data,
  against 14.36 for its hit-speculated ones.

A fill rule for predicted accesses is not in the RTL, so these fills remain.
Under it an access that misses would start its fill only at the governor's
full confidence for its pc. It needs that confidence carried from rename to
the load queue and a request on the data cache's load port that allocates no
MSHR. The governor is unchanged.
