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
loads               committed loads by kind at rename (predicted, hit-speculated, untagged),
                    with the mean cycles from rename to the queue select, from the select
                    to the first load-bus write of the destination, and from rename to
                    that write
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
wakeup              selects of a predicted load's row, those whose vector less that
                    cycle's ``tag_clear`` still held a tag (``pending``), those whose
                    destination was already ready because the access had announced
                    (``delivered``), the others that started the wakeup counter
                    (``counter``), and the DC1 announcements of a predicted load's own
                    read
lap_check           wrong LAP checks by the offset of the real address from the LAP's:
                    short by 1 to 48 strides (``behind``), past it by 1 to 48 strides
                    (``ahead``), an instance that no in-flight record counted
                    (``uncounted``), a check whose instance was right after its reissue
                    (``base``), and any other offset (``break``, a walk that wrapped or
                    restarted, or a stride change)
fills               MSHRs allocated by a predicted access, by a load whose address waits
                    for tags, and by any other load
stores              committed store-queue entries, words that the data cache took from the
                    drain register, cycles with the store queue full, the mean number of
                    committed entries not yet released, cycles in which the drain register
                    waited for the cache, cycles in which the cache's store write waited
                    behind a load's array read, and the cache's starve pulses
occupancy           mean owned tags, cycles with no free tag, mean load-queue and memory-queue
                    entries, mean issued memory-queue rows with pending tags, mean busy
                    MSHRs, cycles with every MSHR busy, and line reads on the AXI port
==================  ==========================================================================

The stride of a ``lap_check`` class is the entry's stride when the load was
looked up. Besides the accounting table, the report prints the mean cycles
from rename to the load-bus write of the predicted and of the hit-speculated
loads of each program with speculation on. ``make test-perf
PERF_SEEDS="101 202"`` runs every program again with each listed L2-model
seed in place of the one that the runner derives from the test name, and
adds the mean and the spread (largest minus smallest) of each speedup figure
over all the seeds.

Note that the testbench's front-end model fetches four ops a cycle down the
predicted path, across taken branches, and never fell short in any measured
window. A group that ends early at a control op is the engine's own rule
(a group holds at most one checkpoint), not a limit of the model.

Results
-------

The figures of this section are from ``make test-perf PERF_SEEDS="101 202"``
on commit ce24c08, and those of ``chase_ordered`` from ``make test-perf`` at
the runner's seed on 8970411, whose RTL is the same and whose
``chase_ordered`` measures the second of two walks. The causes given for each program below were
measured on the commits that they name. ``make test-perf`` at the runner's
seed alone on f44c1f0 gives the same ops per cycle, gains and replayed
shares at that seed as ce24c08.

Ops per cycle are of the measured call, with speculation off and on by
``mspecctl``, at the seed that the runner derives from the test name. The
mean gain and its spread are over that seed and L2-model seeds 101 and 202.

====================  =======  =======  ========  =========  ========  ==============
program               off      on       gain      mean gain  spread    6% gain
====================  =======  =======  ========  =========  ========  ==============
``pool_list``         1.094    1.323    +20.93%   +20.95%    0.03%     met
``packed_records``    0.740    0.889    +20.19%   +20.19%    0.00%     met
``two_array``         2.093    2.286    +9.19%    +9.19%     0.00%     met
``stride``            1.209    1.291    +6.79%    +6.25%     1.76%     missed at 202
``aos``               1.478    1.555    +5.20%    +5.21%     0.01%     missed
``indirect``          2.569    2.569    +0.01%    -0.00%     0.01%     missed
``array_sum``         3.311    3.309    -0.04%    -0.01%     0.10%     missed
``row_table``         1.775    1.774    -0.05%    -0.01%     0.09%     missed
====================  =======  =======  ========  =========  ========  ==============

Three of the eight programs meet the specification's 6% gain at every seed.
``stride`` meets it on the mean and at two seeds, and fails its own check at
seed 202. Only ``stride`` moves with the seed, because it is bound by line
fills and so by the L2 model's latency.

The three programs of the replay limit run with speculation on only. At the
default build ``hash`` and ``pointer_chase`` meet the specification's limit of
6% replayed issues at all three seeds, and ``chase_ordered`` at the runner's
seed and at L2-model seeds 1 to 14. The shares below are at the runner's
seed.

=====================  ========  ========  =======  ========
program                issues    replayed  share    6% limit
=====================  ========  ========  =======  ========
``hash``               46,880    15        0.03%    met
``pointer_chase``      32,709    97        0.30%    met
``chase_ordered``      2,642     84        3.18%    met
=====================  ========  ========  =======  ========

A predicted load should reach the load bus no later than a hit-speculated
one, or its prediction buys nothing. The mean cycles from rename to the
load-bus write with speculation on are:

====================  ===============  ======  ================  ======
program               predicted loads  cycles  hit-spec. loads   cycles
====================  ===============  ======  ================  ======
``packed_records``    5,161            16.89   1,418             32.45
``pool_list``         4,765            19.38   2,644             27.21
``indirect``          3,698            12.45   12,102            14.82
``two_array``         2,373            7.37    6,846             7.50
``array_sum``         3,827            8.55    4,369             8.47
``row_table``         4,005            16.39   6,052             13.49
``aos``               13               29.31   8,183             8.52
``stride``            2,569            162.25  1                 8.00
====================  ===============  ======  ================  ======

The replay programs predict no load. ``hash`` has 3,808 hit-speculated loads
at 11.91 cycles and ``pointer_chase`` 194 at 316.78.

The longer times of ``row_table``, ``stride`` and ``array_sum`` come from
which loads are predicted, not from the predicted-load path. A load is
predicted only when its base is pending at rename, so the two columns hold
different loads. In ``row_table`` the predicted loads are column loads, about
one in eight of which misses, while most of its hit-speculated loads are
row-pointer loads, which hit. The 13 predicted loads of ``aos`` are wrong
predictions that complete by a load-queue replay. The selects of the predicted rows show that in the five
programs that miss the target a predicted load almost never waits with a tag
in its vector and almost never finds its access delivered. It therefore starts
the same wakeup counter as a hit-speculated load, and its access gains
nothing.

====================  =======  ===============  =================  ==============
program               selects  pending vector   access delivered   counter started
====================  =======  ===============  =================  ==============
``packed_records``    5,179    3,623            4,051              338
``pool_list``         4,776    2,369            2,585              699
``indirect``          3,698    0                1                  3,697
``two_array``         2,376    0                0                  2,376
``array_sum``         3,838    0                5                  3,833
``row_table``         4,017    6                101                3,913
``aos``               13       0                0                  13
``stride``            2,576    0                0                  2,576
====================  =======  ===============  =================  ==============

A select can fall in both of the first two classes. The access seldom goes
before the select because the address stage holds a queue-issued load
(``wait_load``), and in ``row_table`` 3,801 of its 4,005 predicted loads had
their access cancelled by the select.

Every wrong LAP check of the measured calls falls in the ``break`` class, a
walk that wrapped or restarted or a stride change. No check was behind,
ahead, uncounted or on a wrong base. The LAP is looked up and trained in both
settings.

====================  ================  ================  ===================
program               LAP wrong (off)   LAP wrong (on)    predictions wrong
====================  ================  ================  ===================
``aos``               10 of 8,106       14 of 8,129       13 of 13
``array_sum``         8 of 8,159        8 of 8,158        0 of 3,843
``indirect``          4 of 8,165        4 of 8,167        0 of 3,705
``packed_records``    10 of 8,105       10 of 8,138       9 of 5,211
``pool_list``         16 of 9,104       26 of 9,129       14 of 4,804
``row_table``         10 of 8,890       19 of 8,843       4 of 4,223
``stride``            12 of 9,938       18 of 9,932       17 of 2,583
``two_array``         9 of 9,158        13 of 9,162       6 of 2,381
====================  ================  ================  ===================

The last column counts the verifying issues that found a used prediction
wrong.

Replay at the parameter ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chase_ordered`` walks its list twice, with 500 probes of a 2 MiB hash table
between the calls, and the counters bracket the second call. The probes evict
the nodes of the first call, so no node of the measured call is in the cache
when it starts (393 to 418 line reads in the call for its 401 lines). Its L2
model answers reads after 16 to 32 cycles and writes after 4 to 12.
``make test-perf-params`` runs the three
replay programs on the all-low and the all-high build, and ``chase_ordered``
also at five fixed L2-model seeds (4, 8, 32, 40 and 41) from the top of its
spread at the all-high build.

We ran the measured call of ``chase_ordered`` at many L2-model seeds with the
runner's ``--seed`` (``ooe_run_tests.py --mode top --group perf --only
perf_replay_chase_ordered --seed N``, with ``--params high`` or ``--params
low`` for the ends) on 8970411:

=============  ==========  =======  =======  =======  ========================
build          seeds       lowest   median   highest  above the 6% limit
=============  ==========  =======  =======  =======  ========================
default        1 to 14     2.40%    3.58%    5.55%    none
all-low        1 to 8      2.76%    3.93%    5.33%    none
all-high       1 to 48     2.48%    4.19%    6.37%    seed 4 (6.37%, 172 of
                                                      2,701), seed 32 (6.04%,
                                                      164 of 2,713)
=============  ==========  =======  =======  =======  ========================

Three more high-end seeds are above 5.2% (8, 40 and 41). The
specification's limit is therefore missed at the all-high build, and the two
seeds are listed as known issues. At seed 4 all 322 used address predictions are right, and
each of the 137 misspeculated tags is a failed hit check, of a predicted
load whose own read missed or of one of the 45 hit-speculated loads. No tag
is free in 121 cycles of that call. At the same seeds ``pointer_chase``
replays 0.31% (seeds 1 to 3) at the high end and 0.33% (seeds 1 and 2) at
the low end, and ``hash`` 0.03% and 0.02% (seeds 1 and 2).

What limits each program
------------------------

Shares are of the measured call's cycles, off then on.

- ``pool_list`` is bound by the memory queue, full at dispatch in 24.9% and
  25.3%, because each iteration's loads wait for the previous next pointer.
  Predicted loads reach the load bus in 19.38 cycles against 42.44 for an
  untagged load with speculation off, which gives the gain. No tag is free in
  22% of the cycles with speculation on, and 1,096 predictions were refused a
  tag.
- ``packed_records`` is bound by the store queue, full in 47.4% and 57.0%.
  Its predicted accesses delivered data for 4,496 loads, and the memory queue
  is full in 8.6% against 19.0%. No tag is free in 14% of the cycles with
  speculation on.
- ``two_array`` is bound by the store queue, full in 40.5% and 35.1%.
  Retirement waits on load data after a hit in 4.5% and 1.3%, and the slots
  that the load pipe leaves to the store drain fall from 4.5% to 1.2%. Only 3
  predicted accesses went, and a predicted load reaches the load bus as soon
  as a hit-speculated one. Its calls hit in the cache, so the figure does not
  depend on the L2 model. It does depend on the front-end model, which
  presents four ops in every cycle (short in no cycle of either setting),
  starts each group at the first op that the engine did not take and runs
  it across the taken loop branch, and sends no wrong-path op in the
  measured call beyond its own few mispredictions (dispatch waits on a
  recovery for 8 cycles in each setting). The eight-op loop body therefore
  falls into groups wherever the store-queue stalls leave it, and a group
  ends early at the loop branch in 13.7% and 22.1% of the cycles.
- ``aos`` is bound by the store queue, full in 64.7% and 68.0%, because the
  data cache takes a store word at most every second cycle and gives loads
  the data array first. Its gain comes from 1,001 fewer cycles of store
  writes waiting behind loads, not from a shorter load latency (hit
  speculation alone gives +0.04%). Its 13 predicted loads are the first
  loads of a call, predicted on the previous walk's stride past the end of
  the array, and all were wrong.
- ``stride`` walks 64 KiB, twice the cache, and is bound by line fills:
  3,844 and 3,852 line reads, every MSHR busy in 18% and 19%, and the ROB
  full in 23.5% and 24.3%. None of the 620 accesses sent delivered data,
  and a predicted load takes 162.25 cycles to the load bus. Predicted
  accesses started 203 fills on 4ab445f, where a fill needs full
  confidence. An access starts a fill only a few cycles ahead of the load's
  own issue, so a predicted access alone cannot shorten the walk. Lead
  fills (b90ac96) start the fills 1 KiB ahead instead, which gives the
  gains of section Results. On b90ac96 the loads of the
  measured call with speculation on allocate 2,211 MSHRs against 2,819
  with it off, for 3,861 and 3,844 line reads, so about 600 lines come in
  by lead fills, and a predicted load takes 99.79 cycles to the load bus.
  The walk is still bound by fills, with every MSHR busy in 22.6% of the
  cycles and retirement waiting on a miss in 31.8%.
- ``row_table`` is bound by the column walk's misses (652 and 662 line
  reads, retirement waiting on a miss in 13.2% and 13.9%), the ROB (full in
  15.9% and 16.9%) and the store queue of its initialization (27.4% and
  26.4%). 41 predicted accesses missed and 214 hit checks failed.
  Predicted accesses started 3 fills on 4ab445f. Only one column load in
  eight misses, and the row-pointer loads hit, so lead fills are allowed
  for few of its loads. On b90ac96 it made 668 line reads against 652 at
  the runner's seed.
- ``array_sum`` dispatches four ops in every cycle but the 2,037 in which
  the stores of its fill loop fill the store queue, and its three ALU ports
  are each busy in 83% of the cycles in both settings. Its loads hit and are
  not on a loop-carried chain, so neither kind of speculation can shorten
  it.
- ``indirect`` is bound by groups that end at a branch (35.7% in both) and
  by the store queue (21.2%), both the same in the two settings.
  Speculation lowers the cycles in which retirement is blocked from 14.5% to
  10.4%, but dispatch stays where it was, so the gain is nil.
- ``hash`` ends its groups at a branch in 53.8% of the cycles, and
  ``pointer_chase`` waits on a miss at retirement in 71.5%, with the memory
  queue full in 84.9%.

Design changes
--------------

The figures on 62da9d5 include every change below except three. The drop by
LAP entry and the fill rule came with 4ab445f, and before it a wrong check
dropped the unsent accesses of every load. The access pick leaves out
dropped entries from 595d3b4 on.

- ALU steering weighs each integer queue by its unissued rows, counted a
  cycle late and corrected by the dispatches of this and the last cycle
  (``ooe_dispatch``). An ALU op goes to IQ1 while the load of IQ1, with the
  ALU ops placed ahead of it in the group, stays within a margin of twice
  that of IQ0, because IQ1 has two ALU ports and IQ0 one.
  Issued rows, among them those that wait only for their tags, do not count.
- A predicted load starts its wakeup counter at select only when its vector
  is empty (``ooe_core``), and the load pipe uses its real DC1 data only
  after a matching check with an empty vector (``ooe_load_pipe``). Its
  consumers carry only its own tag, so a base tag that failed after they
  woke would leave nothing to reissue them. Otherwise the load-queue entry
  replays once the vector is empty.
- The LAP keeps an instance slot for every load-queue entry, written at
  rename with the record and the instance number, and each training names
  its entry (``lap_train_lq_index``). A record's pending count is the
  accepted count minus the trained instance number, so a training out of
  order, on a wrong base or a second time leaves it exact.
- A kill that drops instances of a load holds its record, which then gives
  no stride address until an instance accepted after the kill trains.
- A verifying issue that finds its predicted address wrong drops the
  unsent predicted accesses of its own LAP entry (``access_flush`` with
  ``access_flush_entry``), because the younger predictions of that load are
  likely wrong the same way. Accesses of other loads stay pending, and a
  load whose access was dropped trains the governor on its address alone.
- A predicted access starts a line fill only when the governor's confidence
  for its pc was full at rename (``fill_allow``). Below that the data cache
  answers a miss on a line that no MSHR holds with a retry and takes no MSHR
  (``load_no_fill``). A wrong prediction clears the confidence, so a pc
  whose wrong access cost a fill starts no other fill until a used
  prediction of it is right again. The allowance is taken at rename, so two kinds of access can
  still start a fill after the clear: those of instances renamed in the
  cycle of the wrong check or the cycle after, and one sent in the wrong
  check's own DC1 cycle, which the drop does not reach.
- The predicted-access pick in the load queue is registered and leaves out
  the entry sent in the same cycle and the entries that a wrong check drops
  in it, so no cycle is lost after an access or a drop.
- A predicted load whose access delivered nothing before its verifying
  issue trains the governor as wrong, although its address matched. Such a
  prediction gains nothing over hit speculation, so the governor stops
  predicting its pc.
- A governor counter reaches full confidence only through a speculation of
  its own kind that paid, and the hit of a predicted load does not train the
  hit table, because its read can hit on the line that its own access
  brought in. Before this rule a walk over a list in address order (600
  nodes 4,160 bytes apart, a hash loop before each walk so that every node
  misses, L2 latency 16 to 32 cycles) replayed 4.80% to 6.45% of its issues
  at the default build and 5.76% to 7.03% with every parameter at its high
  end, over L2-model seeds 1 to 5. Its two load pcs came back to full
  confidence after three unspeculated loads and were speculated again at
  every throttle level, in bursts as long as the instances in flight. With
  the rule the same walk replays 2.73% to 4.55% at the default build and
  3.80% to 5.05% at the high end. These figures are from a scratch copy of
  the walk. The perf program of the same walk, ``perf_replay_chase_ordered``, in
  its earlier form with a single measured walk, replayed 4.91% to 6.98%
  over eight L2-model seeds before the rule. Its present figures are in
  section Results.
- A renamed load with a stride address at full LAP stride confidence asks
  the data cache for a lead fill of the line 1 KiB to 2 KiB ahead, or two
  strides ahead for strides of 512 bytes and more (b90ac96). The lead
  returns no data, reads the tags only in a cycle the load pipe leaves free
  and takes an MSHR only while two or more are idle. The governor allows it
  only for a pc that missed in one of its last three reads, so a walk that
  hits asks for nothing. The governor's address confidence is not used,
  because a predicted access that delivers nothing clears it and it seldom
  reaches 3 on a walk that misses. ``NO_ADDR_PRED`` turns leads off.

Not done
--------

- The specification's 6% gain is missed on ``aos``, ``stride``,
  ``row_table``, ``array_sum`` and ``indirect``.
- The specification's 6% replay limit is missed by ``chase_ordered`` at the
  all-high build at two of 48 L2-model seeds (section Replay at the
  parameter ends).
- In the five programs that miss, a predicted load runs as a hit-speculated
  load, because its access is seldom sent before its select. A faster
  predicted-load path cannot give those programs the specification's gain.

Store drain of aos, indirect and array_sum
------------------------------------------

Committed stores leave the store queue in order through one drain register,
which holds one word merged from the consecutive committed stores to it. The
data cache takes the word into a one-entry store buffer. The buffer's ready is
registered from its next state, so it takes a word at most every second
cycle, and its array write waits for a cycle in which no load reads the data
array, in either bank. After eight cycles of waiting the cache raises a starve
pulse and the load pipe leaves a later slot free. A queue entry is released
when the cache takes its word.

The ``stores`` group of the accounting shows where ``aos``, ``indirect`` and
``array_sum`` lose their cycles. The figures are from ``make test-perf
PERF_SEEDS="101 202"`` on commit b6b16c9 at the runner's own seed. The RTL
of b6b16c9 is that of the Results table, and the run gave the same gains and
spreads.

================  =======  ========  ==========  ============  ============  ==========  ======
program           setting  cycles    queue full  committed     drain wait    array wait  starve
================  =======  ========  ==========  ============  ============  ==========  ======
``aos``           off      20,503    69.6%       28.65         70.0%         39.9%       1,020
``aos``           on       19,488    68.1%       28.85         68.4%         36.9%       510
``indirect``      off      28,742    28.2%       12.36         29.9%         1.5%        38
``indirect``      on       28,740    28.2%       12.37         29.9%         1.5%        39
``array_sum``     off      12,401    16.4%       9.32          17.9%         1.4%        15
``array_sum``     on       12,393    16.4%       9.36          18.1%         1.6%        17
================  =======  ========  ==========  ============  ============  ==========  ======

The committed column is the mean number of committed entries not yet
released, out of 32.

- In ``aos`` the queue is almost entirely committed stores that wait for the
  cache. The on setting saves 1,001 cycles of array wait and 1,015 cycles in
  all, so the gain of ``aos`` comes from how its loads and the store writes
  share the data array, not from a shorter load latency.
- ``array_sum`` dispatches four ops in every cycle except the 2,037 cycles in
  which the stores of its fill loop fill the queue. Its summing loop is one
  group of four ops per iteration and already runs one iteration a cycle in
  both settings.
- ``indirect`` ends a group at its branch in 35.7% of the cycles in both
  settings, because its six-op loop needs two groups. Its stores are those of
  the initialization and do not meet its loads.

Candidates
~~~~~~~~~~

We measured two changes on a copy of the tree of b6b16c9 with the perf
group of ``make test-perf``, at the runner's seed only. Neither is in the
tree.

- A cache store path that takes a word every cycle (the buffer's ready is
  given in the cycle its write completes) and lets a store write one bank
  while a load reads the other (the data array's write enable and the
  array-free assertion taken per bank).
- Address prediction held off in the on setting, so that only hit
  speculation acts. This is the effect of not predicting the first loads of
  each ``aos`` call.

==================  ======================  ======================  ======================
program             b6b16c9                 store path on copy      no prediction on copy
==================  ======================  ======================  ======================
``aos``             1.478, 1.555, +5.21%    2.934, 2.930, -0.13%    1.478, 1.479, +0.04%
``array_sum``       3.311, 3.313, +0.06%    3.968, 3.959, -0.23%    3.311, 3.246, -1.95%
``indirect``        2.569, 2.569, +0.01%    2.996, 2.996, 0.00%     not run
``two_array``       2.093, 2.286, +9.19%    3.518, 3.520, +0.04%    not run
``packed_records``  0.740, 0.889, +20.19%   0.862, 1.073, +24.36%   not run
``pool_list``       1.094, 1.323, +20.95%   1.248, 1.557, +24.77%   not run
==================  ======================  ======================  ======================

Each cell gives ops per cycle off, on and the gain.

- The faster store path doubles the ops per cycle of ``aos`` and brings
  ``array_sum`` to 3.97, but it speeds both settings alike. The gains of
  ``aos`` and ``two_array`` go to zero, which shows that they came from the
  arbitration of the data array and not from speculation. With the ready
  change alone, and the array shared as before, the two settings run
  ``aos`` at 2.106 and 2.107 ops per cycle, ``array_sum`` at 3.960 and 3.959
  and ``two_array`` at 2.706 in both.
- With hit speculation alone ``aos`` gains 0.04%, and its store writes wait
  8,194 cycles for the array, as many as with speculation off. Its 13 wrong
  predictions at the start of each call replay through the load queue, and
  with them the writes wait 1,001 cycles less. A fix of those predictions is
  therefore likely to take the gain of ``aos`` with it.
- ALU steering cannot raise ``array_sum``, because dispatch is at four ops a
  cycle wherever the store queue is not full.
- A group that runs past its first control op would need a second checkpoint
  per group in rename, the graph table, the LAP checkpoints and the load-store
  unit's tail copies. It was not built. It would speed both settings of
  ``indirect`` alike, since no load of its loop is on a loop-carried chain.

None of the three kernels has a load on a loop-carried dependence chain.
Speculation lets a load's consumers issue a cycle earlier, which pays only
when the load is on the critical path. We found no change to the store
drain, the steering or the group rule that gives these programs the
specification's 6% gain, and we left the RTL as it is.
