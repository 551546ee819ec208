Coverage
========

Code coverage is measured on the RTL under ``rtl/`` with Verilator's line
coverage, over the top-level ``top`` group and every unit testbench. The
specification asks for 90% of lines and 90% of branches after exclusions,
every exclusion with a written reason, and every cover point of the test plan
hit.
``make coverage`` fails when any of these is not met.

Flow
----

Each test target runs unchanged in its own build folder,
``build/coverage/<set>``, so the coverage builds use the same sources, flags
and plusargs as ``make test``. For the length of the run a wrapper,
``dv/coverage/ooe_coverage_verilator.sh``, is placed first on ``PATH`` under
the name ``verilator``. On a ``--binary`` build it adds:

- ``--coverage-line`` and ``--coverage-user``;
- ``dv/coverage/ooe_coverage.vlt``, which turns the counters off in ``dv/``
  so that testbench code neither costs run time nor enters the figures. Cover
  points and covergroups in the testbench are still recorded.

The wrapper then renames the simulator to ``<name>.cov`` and puts a short
script of the old name in its place. The script gives each run its own data
file under ``build/coverage/data/<set>`` with
``+verilator+coverage+file+``, named after the test where the run has a
``+commit_log`` plusarg. Lint calls and other Verilator calls pass through.

The sets run one after another, so no more jobs run at once than each test
target uses on its own (three for the top level).

=========  =====================================================
set        test target and builds
=========  =====================================================
top        ``test-top``: default build, group ``top``
front      ``test-front``: ROB depth 128 and 192
commit     ``test-commit``: ROB depth 64, 128 and 192
issue      ``test-issue``: seven queue configurations, operand path
exec       ``test-exec``: seeds 1 to 3
lsu        ``test-lsu``: default build
dcache     ``test-dcache``: 4, 8 and 16 MSHRs, two seeds each
=========  =====================================================

``dv/coverage/ooe_coverage_report.py`` then merges the data files, applies
the exclusions and writes to ``build/coverage``:

- ``coverage.dat``, the merged and filtered data;
- ``annotated/``, every RTL file annotated by ``verilator_coverage`` with a
  minimum count of 1 (uncovered points are marked ``%000000``);
- ``uncovered.txt``, one line per uncovered point.

It prints the table by unit and the total, and fails on any of these:

- a set whose test target did not pass or wrote no data, or a run that
  stopped without writing its data (an assertion stop or a crash);
- an RTL file that changed after a build read it, found from the file list
  that Verilator keeps in each build folder, because its line numbers no
  longer match the data;
- a line of a data file that cannot be parsed, or an exclusion without a
  reason or that matches no point;
- line or branch coverage below 90%, or a cover point that was never hit, or
  no cover points at all.

Running it
----------

.. code-block:: sh

   make coverage                          # every set, then the report
   make coverage-run COVERAGE_SETS=lsu    # one set only
   make coverage-report                   # report again from the stored data

The top-level build takes several minutes of compile time. ``coverage-report``
reads only the sets named in ``COVERAGE_SETS``.

Counting
--------

Verilator 5.052 writes two kinds of point for ``--coverage-line``:

- line points (``v_line``), one per statement block, case item and else-if
  arm;
- branch points (``v_branch``), one per arm of an ``if``/``else`` and of a
  ``?:``.

A line is one line point. A branch is one arm of a decision: every branch
point, and also every line point that stands for a case item or an ``if``,
``else`` or else-if arm. A case item therefore counts once as a line and once
as a branch. A point is covered when it was reached at least once.

Points are merged by source position (file, line, column and kind). The
instance path is dropped, so the three ALUs, both integer queues, every
parameter build and the unit and top benches all add to one point. A point
reached in only one parameter build is therefore covered.

Note that this is a coarse measure. A line point stands for a whole block, so
a statement inside a block that was entered is covered even when its values
never changed. The 454 continuous assignments carry no line point, only the
branch points of their ``?:`` operators. Code inside ```ifdef OOE_ASAP7`` is
not compiled in simulation and has no points. ``ooe_core.v`` holds only
instances and assignments and does not appear in the table.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file pattern,
optionally followed by ``:first-last`` line numbers, then the reason. A line
without a reason stops the report, and so does an exclusion that no longer
matches a point.

=====================================  ========================================
excluded                               reason
=====================================  ========================================
``rtl/*/*_checker.sv``                 bound assertion checkers, simulation only
``ooe_bypass.v`` lines 45 to 61        functions used only for localparams, run
                                       at elaboration and never at run time
=====================================  ========================================

Results
-------

We ran the ``top``, ``front``, ``commit``, ``exec``, ``lsu`` and ``dcache``
sets with Verilator 5.052 and reported them with
``make coverage-report COVERAGE_SETS="top front commit exec lsu dcache"``.
Every test in those sets passed and every run wrote its data (48 top-level
runs, 15 unit runs).

=========  ===============  =======  ================  =======
unit       lines            %        branches          %
=========  ===============  =======  ================  =======
commit     109 of 110       99.1     161 of 162        99.4
common     6 of 6           100.0    10 of 10          100.0
dcache     124 of 124       100.0    284 of 284        100.0
exec       93 of 93         100.0    209 of 209        100.0
front      87 of 87         100.0    111 of 111        100.0
issue      55 of 55         100.0    37 of 37          100.0
lsu        150 of 150       100.0    261 of 261        100.0
regfile    14 of 14         100.0    26 of 26          100.0
total      638 of 639       99.8     1099 of 1100      99.9
=========  ===============  =======  ================  =======

Line and branch coverage meet the 90% goal. The target still fails, because
no cover points exist. The ``top`` set alone reaches 99.5% of lines and 99.4%
of branches, and the unit benches add these:

- the atomic unit waiting for a free MSHR and retrying its request
  (``ooe_lsu_atomic.v`` lines 106 to 110), from ``test-lsu``;
- the idle clean finding a dirty line with no writeback buffer free
  (``ooe_dcache_ctrl.v`` line 370), from ``test-dcache``;
- a read of ``marchid`` and one arm of the skip queue in the integer cluster
  (``ooe_csr.v`` line 181, ``ooe_int_cluster.v`` line 327), from
  ``test-commit`` and ``test-exec``.

The one point that no measured test reaches is a CSR write of ``mcycle``
(``ooe_csr.v`` line 344). A ``csrw mcycle`` in ``csr_engine``, followed by a
read that checks the new count, would cover it.

The largest gaps are the ones this measure cannot see. Continuous
assignments, most of the datapath in these files, are only measured through
their ``?:`` arms, and a block that was entered counts in full. Expression
coverage (``--coverage-expr``) or toggle coverage would show them and is the
next step once the cover points exist.

What was not run
----------------

- The ``issue`` set did not finish. A coverage build of the issue-queue
  testbench takes about nine minutes here, and the set builds eight of them,
  so it was stopped before its first run. The issue and register-file RTL is
  covered in full by the ``top`` set, but the unit configurations at depths
  16 and 32 were not measured. With this set the full target takes well over
  the half hour that CI allows.
- ``test-top-params`` and the ``long`` group are not part of the measurement.
  The parameter end points use the same source lines as the default build and
  would mainly add the generate branches of other sizes.
- The ``model`` group runs the ISA model alone and contains no RTL.
- There are no cover points in the testbenches or the test plan yet, so the
  cover-point part of the goal cannot be checked and the target fails
  on it until they are written.
