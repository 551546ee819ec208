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
occupancy           mean owned tags, cycles with no free tag, mean load-queue and memory-queue
                    entries, and mean issued memory-queue rows with pending tags
==================  ==========================================================================

Note that the testbench's front-end model fetches four ops a cycle down the
predicted path, across taken branches, and never fell short in any measured
window. A group that ends early at a control op is the engine's own rule
(a group holds at most one checkpoint), not a limit of the model.

What limits each program
------------------------

The figures below are from ``make test-perf`` before the changes of the next
section. Shares are of the measured call's cycles.

- ``array_sum`` (4 ops an iteration: load, two ALU ops, branch) is bound by
  ALU0. Every branch must issue there, and the steering puts part of the ALU
  ops there too, so ALU0 is busy in 90% of cycles while ALU1 and ALU2 are
  busy in 47%. Checkpoints run out in 26% of cycles, which we attribute to
  branches waiting for ALU0, and groups end at the branch in 22%. The loads hit, and their latency is not
  on a loop-carried chain, so neither kind of speculation can shorten it.
  With speculation on, the consumers of hit-speculated loads stay in their
  integer queue until their tags resolve, the free-row steering sees IQ1 as
  fuller, and about 390 more ALU ops went to ALU0 (179 cycles lost).
- ``indirect`` (a gather through an index array) is bound by ALU0 as well
  (85%), with groups ending at the branch in 35% of cycles. With speculation
  on, memory-queue dispatch stalls rose from 6.9% to 15.2% of cycles: a
  hit-speculated load keeps its row until its tag resolves, and the mean
  memory-queue occupancy rose from 6.0 to 10.8 rows. The same steering shift
  as above moved about 680 ALU ops to ALU0, and tags ran out in 7% of cycles
  (the loads then go untagged, which costs nothing). 620 cycles were lost.
- ``aos`` is bound by the store queue, full in 65% of cycles in both
  settings. Why the drain does not keep up with two stores in a 13-op
  iteration has not been traced.
  52 loads were predicted with speculation on and 48 of those addresses were
  wrong, each costing a failed check and a load-queue replay (39 cycles lost).
- ``stride`` walks a 64 KiB array, twice the cache, and is bound by misses:
  the ROB is full in 24% of cycles, retirement waits on a miss in 19 to 21%
  and on loads waiting for their replay slot after a fill in about 22%, and a
  load takes about 140 cycles from select to data. The LAP is right on 98%
  of the 1,891 predicted loads, but only 619 predicted accesses reached the
  address stage before their verifying issues cancelled them, although the
  stage was idle in 62% of cycles. Why the others were not picked has not
  been traced. A miss gains little from an access a few cycles early, and
  517 cycles were lost.
- ``two_array`` is bound by the store queue (full in 39 to 41% of cycles).
  It is the one program that gains (2.76%): retirement is blocked in 23.9%
  of cycles instead of 28.6%, with 2,529 predicted loads right in 99.6% of
  checks.

The two programs of the replay limit run with speculation on only.

- ``pointer_chase`` is bound by misses on its chain: retirement waits on a
  miss in 71% of cycles and the memory queue is full in 89%.
- ``hash`` ends its groups at a branch in 54% of cycles, and retirement waits
  on load data in 26% (hit or miss).

In ``array_sum`` and ``indirect`` every prediction made was throttled,
because the governor's confidence in the LAP stays low for their loads. The
results below show why: the LAP's address is wrong for nearly every
instance of a load whose instances follow each other closely. In ``aos`` the
LAP is right for 99% of the loads it is checked on, but 48 of the 52 loads
that were renamed with a pending base and predicted got a wrong address. The
predictor's in-flight state under back-to-back instances of one load is
therefore one cause of the missed target, outside the changes below.

Changes
-------

One cost of speculation that the accounting shows is removed in the RTL.
Steering counts held rows as free. An ALU op goes to the integer queue with
more rows free or held, where a held row is an issued row that waits only for
its tags (``held_count``, the count that the cap gate already keeps). With
speculation off no row is held and the steering is unchanged. The
verification issue queue and the cap gate are unchanged.

We also tried holding hit speculation back while the memory queue had 8 or
fewer free rows, because a hit-speculated load keeps its row four cycles
longer than an untagged one. It took ``indirect`` from -2.11% to -0.01%, but
with the steering change alone ``indirect`` was already at -0.02%, and the
rule stopped nearly every hit speculation of ``packed_records`` and
``pool_list`` (83 and 53 loads against 6,644 and 7,254), whose gains fell to
0.1%. The rule is not in the RTL.

Results
-------

Committed ops per cycle of the measured call, off and on by ``mspecctl``,
from ``make test-perf``. Before is the RTL without the steering change, after
is the current RTL.

====================  ==========  =========  =======  ========  =======
program               before off  before on  gain     after on  gain
====================  ==========  =========  =======  ========  =======
``array_sum``         2.448       2.422      -1.06%   2.551     +4.22%
``indirect``          2.569       2.515      -2.11%   2.569     -0.02%
``two_array``         2.093       2.151      +2.76%   2.151     +2.76%
``aos``               1.478       1.475      -0.19%   1.475     -0.19%
``stride``            1.239       1.230      -0.75%   1.230     -0.75%
``packed_records``    0.740       0.797      +7.74%   0.797     +7.73%
``pool_list``         1.094       1.143      +4.49%   1.143     +4.54%
``row_table``         1.774       1.746      -1.56%   1.757     -0.94%
====================  ==========  =========  =======  ========  =======

The figures with speculation off did not move, so the change acts only where
speculation is on. ``packed_records`` meets the specification's 6% gain and
the other seven do not. The before figures of the last three programs were
measured on the RTL before the change with the test runner alone.

- ``array_sum`` now gains 4.2%. ALU0 issues 15,024 times instead of 15,464
  with speculation on, fewer than with it off (15,081), and checkpoint stalls
  fall from 26.1% to 23.0% of cycles. The program stays bound by ALU0.
- ``indirect`` no longer loses. The steering keeps its ALU ops off ALU0, and
  the remaining limit is ALU0 (85%) and groups that end at the branch (36%).
- ``aos``, ``two_array`` and ``stride`` ran the same cycles as before. Only in
  ``two_array`` did the steering change (ALU0 issued 256 more ops, because
  there the multiply that consumes a load waits in IQ0), which the full store
  queue absorbed. Their limits are as in the list above.
- The three newer programs were not analysed with the accounting.

The LAP is the other cause. With speculation on, the load-store unit found
the LAP's address right for 3 and wrong for 3,723 loads of ``array_sum``, 4
and 3,338 in ``indirect``, and 3,543 and 2,736 in ``two_array`` (7,084 and 627
with speculation off, when no load is predicted). A load whose instances
follow each other closely is therefore never confident, and the strided loads
that could use a prediction run as hit-speculated loads. A predictor that
counts every accepted instance of a load in its in-flight record reached
98.9% constant-stride accuracy under saturated lookups in ``make test-lap``,
but it sees no branch kill, so a killed instance stays on its count. In the
engine every loop exit left the counts ahead, nearly every predicted address
was wrong, and the gains of ``packed_records``, ``pool_list`` and
``two_array`` were lost. That version is not in the RTL.

Replayed issues on the programs of the replay limit, from ``make test-perf``:
``pointer_chase`` 0.31% and ``hash`` 0.05%, against the specification's 6%.
