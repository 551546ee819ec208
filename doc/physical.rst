Physical build
==============

The engine is built for ASAP7 at 320 MHz (3,125 ps) at the slow corner, with
one clock. The full design is too large to place in one piece on a 24 GB
machine, so place and route runs unit by unit. Every unit goes through the
stock OpenROAD flow with one configuration (``syn/ooe_config.mk``) and one
constraint file (``syn/ooe_constraints.sdc``), and only the top module, the
file lists and the parameters change from unit to unit.

Flow
----

``make synth`` runs the flow's synthesis step for each unit and then times the
netlist at the slow corner with OpenSTA. ``make pnr`` takes each unit to a
routed layout, one unit at a time, and ``make pnr-<unit>`` runs one unit. All
runs happen in ``build/syn/<unit>``, never in the source tree.

The configuration sets the following:

* the slang front end, with ``OOE_ASAP7`` defined so that ``ooe_ram_1p``
  instantiates ``fakeram_256x64`` and ``ooe_clock_gate`` instantiates
  ``ICGx1_ASAP7_75t_R``;
* the LEF and Liberty of ``fakeram_256x64`` as additional views, with empty
  GDS allowed for the ``fake*`` macros;
* ``CORNER = WC`` for synthesis and ``CORNERS = WC BC`` for every later step;
* ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``;
* a macro halo of 2 um, a core utilization of 45% and a placement density of
  0.60.

We keep ``-noabc`` on ASAP7. The option only drops Yosys's technology-free ABC
pass, which restructures the parallel-prefix adders that the flow's own
operator mapping builds. Mapping to cells is still done by ABC against the
slow-corner Liberty and the clock period. With the adder map left empty, no
full-adder cell chains are built. A run of the integer cluster without the
option, to measure the difference on ASAP7, has not been made.

The fakeram macros have a single Liberty view. Both corners read it, so the
macro timing is the same at WC and BC.

Constraints
-----------

=====================  ==========  ===========================================
constraint             value       reason
=====================  ==========  ===========================================
clock ``clk``          3,125 ps    320 MHz
input delay, max       625 ps      a fifth of the cycle for the driving unit
input delay, min       50 ps       clock-to-output of a fast-corner flop
output delay, max      625 ps      a fifth of the cycle for the receiving unit
output delay, min      0 ps        hold at the receiving flop
input drive            BUFx2       every data input
output load            2 fF        every output
=====================  ==========  ===========================================

There is one timing exception. Before placement the synchronous reset
``rst_n`` is a single unbuffered net to every flop, so its delay is
meaningless. The timing run after synthesis sets ``OOE_PRE_PLACEMENT=1``, which
makes ``rst_n`` a false path there, and only data pins are timed. The layout
flow leaves the variable unset, so the reset is timed as a data input once it
has been buffered.

Units
-----

``syn/units.txt`` lists the place-and-route units with their top module, file
list and parameters. Each is a leaf block that is meant to stay below about
50,000 cells. Every unit also reads ``rtl/common/common.f``.

================  ===================  ====================  ======================
unit              top module           file list             parameters
================  ===================  ====================  ======================
regfile_slice     ooe_regfile_slice    regfile/regfile.f     SLICE_W=8 (8 instances)
iq_int0           ooe_issue_queue      issue/issue.f         DEPTH=24, NUM_PORTS=2
iq_int1           ooe_issue_queue      issue/issue.f         DEPTH=24, NUM_PORTS=3
iq_mem            ooe_issue_queue      issue/issue.f         DEPTH=20, NUM_PORTS=2
int_cluster       ooe_int_cluster      exec/exec.f
load_queue        ooe_load_queue       lsu/lsu.f
store_queue       ooe_store_queue      lsu/lsu.f
dcache            ooe_dcache           dcache/dcache.f       NUM_MSHRS=8
commit            ooe_commit           commit/commit.f       ROB_DEPTH=128
front             ooe_front            front/front.f         ROB_DEPTH=128
viq_int           ooe_viq              viq/viq.f             DEPTH=24, NUM_TAGS=16
tag_pool          ooe_tag_pool         viq/viq.f             NUM_TAGS=16
store_set         ooe_store_set        predict/store_set.f
governor          ooe_governor         predict/governor.f
================  ===================  ====================  ======================

Results after synthesis
-----------------------

Each unit was synthesized by ``make synth-<unit>`` on the RTL as it stood on
the day of the run, and timed by OpenSTA at the slow corner (WC) without
placement. Cells are the instance count of the mapped netlist, buffers from
ABC included. Slack is the worst setup slack over every timed path, with
``rst_n`` excluded as described above.

=============  ========  ========  ======  ============  ==============================
unit           cells     buffers   flops   setup slack   measured by
=============  ========  ========  ======  ============  ==============================
regfile_slice  51,479    8,326     1,280   +1,402.9 ps   ``make synth-regfile_slice``
store_queue    78,137    10,252    3,948   +537.5 ps     ``make synth-store_queue``
front          50,209    6,268     6,630   +237.3 ps     ``make synth-front``
iq_int0        82,985    13,498    9,117   +893.3 ps     ``make synth-iq_int0``
commit         134,146   16,800    19,578  +501.3 ps     ``make synth-commit``
int_cluster    57,621    4,566     2,665   +960.3 ps     ``make synth-int_cluster``
viq_int        16,053    2,312     912     +1,312.6 ps   ``make synth-viq_int``
tag_pool       3,575     500       261     +1,509.8 ps   ``make synth-tag_pool``
store_set      50,243    6,276     7,640   +1,075.4 ps   ``make synth-store_set``
governor       30,079    4,881     2,090   +1,804.6 ps   ``make synth-governor``
=============  ========  ========  ======  ============  ==============================

Buffers are the BUFx2 cells that ABC inserts, which the floorplan step
removes. These units have no timing result:

* dcache, whose third run had not finished ABC mapping (see below);
* iq_int1, stopped after 7 minutes to make room for the other units;
* iq_mem, load_queue and ``ooe_core``, not started.

The VIQ slice's worst path runs from ``report_tag`` through the tag compare
and the failing row's destination mux to ``unavailable_pregs``, both ports
carrying the fifth-of-a-cycle port budget. Its remove, reissue and inhibit
outputs start at flops. The integer slice stands for all three, because the
memory slice (20 rows) is smaller and the rows are identical.

Every slack is measured before placement, with no wire delay. A path with
less than about a quarter of the cycle to spare is at risk after placement,
and the front's is the first to watch.

The register-file slice has 1,280 flops. Its 17 read ports of 160 to 1
multiplexers and 5 write ports give about 43,000 cells once the ABC buffers
are gone. That is inside the limit, but well above the architecture's
estimate of about 30,000.

The integer issue queue with two ports has 9,117 flops, of which the
dependence matrix (24 rows of 160 columns) is 3,840. The store queue, the
issue queue, the commit unit and, narrowly, the integer cluster (53,000) are
over the limit even without buffers, so
the split into units must be revisited. The
dependence matrix of each queue can become a unit of its own, as the
register-file slices are.

The store-set predictor is at the limit with buffers and about 44,000 cells
without them. Of its 7,640 flops, 6,144 are the SSIT's set IDs in four
``ooe_ram_1r1w`` banks of 256 x 6, which fall back to flops because no ASAP7
macro of that shape is available. The SSIT banks are the part to move if the
unit grows.

The store queue has 3,948 flops and is half again over the limit. Its
address search and data forwarding can be split from the entry storage into
a unit of their own.

The commit unit is the largest. Its 19,578 flops are mostly the 128 ROB
entries, and the ROB must be split from retire, the CSRs and the trace, or
its entry storage moved behind RAM wrappers.

Paths that miss 320 MHz
-----------------------

No unit that finished synthesis misses 320 MHz before placement. The paths
with the least margin are listed here so that their owners can act before
layout adds wire delay. Each one is a combinational path from an input port
to an output port, so its delay adds to the logic on both sides of the unit.

* Front (+237 ps). From ``iq1_free_count`` through queue steering and the
  dispatch prefix to ``s_dispatch_ready`` and ``sq_alloc_count``, 33 cell
  stages and 1,640 ps of logic. The path starts at the issue queue's free
  count and leaves the engine as the front end's ready, so it crosses three
  blocks in one cycle. Registering the free counts (steering on last cycle's
  counts, less the rows granted since) would take it out of the cycle.
* Store queue (+538 ps). From ``search_word`` through the per-entry address
  compare, the rotation to head order, the youngest-older-store pick, the
  add of ``head_reg`` to the picked position (``hit_idx``) and the 32 to 1
  multiplexer of ``data_reg`` to ``search_data``, 28 cell stages and
  1,340 ps of logic. Selecting the data with the one-hot pick, rotated back
  to entry order, would remove the encode, the add and the second decode.
* Integer issue queue, two ports (+893 ps). From ``rob_head`` through the
  compare with each head-only row's ROB index, the row request, the
  age-matrix select and the grant multiplexer to ``select_dst_preg``, 21
  cell stages and 980 ps of logic.
* Commit (+501 ps). From ``u_rob.rob_head`` through the retire slot index,
  the 128 to 1 entry read multiplexer and the retire checks to
  ``commit_dst_preg``, 39 cell stages. Of those, 28 are the buffer tree on
  the read select, which placement will rebuild, but the mux over 128
  entries stays. Reading the four retire slots from registers loaded one
  cycle ahead would take it out of the output path.
* Integer cluster (+960 ps). From ``ex_src2`` into the multiplier's first
  stages to ``u_multiplier.stage2_partial_reg``, 32 cell stages and
  1,516 ps of logic, in a unit whose input arrives at a fifth of the cycle.
* Store-set predictor (+1,075 ps). From ``kill_sq_mask`` through the kill
  check of each LFST entry, the 64 to 1 read of the slot's set and the
  in-group override to ``wait_sq_index``, 19 cell stages and 800 ps of
  logic. It is an input-to-output path, so the load-store unit's logic on
  both sides adds to it.
* Governor (+1,805 ps). From ``hit_train_pc`` through the index decode of
  the training write to a hit counter's enable, 16 cell stages. The lookup
  read multiplexers (512 to 1, four slots and two tables) have more margin.
  It is not at risk.
* Register-file slice (+1,403 ps). From ``read_preg`` through the read
  decoder and the 160 to 1 multiplexer to ``read_data``, 11 stages. It is not
  at risk.

Two units failed synthesis at first:

* ``ooe_dcache``. The first run stopped because ``tag_reg`` in
  ``ooe_dcache_tags`` (512 lines of 28 bits, 14,336 bits, read by 16 ports)
  was inferred as one memory, which the flow refuses above 4,096 bits. Each
  line's tag is now a register of its own with a write enable. A second run
  then spent more than 90 minutes in ``opt_mem_priority`` without finishing.
  The MSHR fill buffer was one array written byte by byte by the allocating
  store, the fill beats and merging stores, 32 write ports per entry and 256
  in all, and the pass weighs them against each other in pairs. Each MSHR
  now holds its line as eight 64-bit word registers with byte enables, and
  each writeback entry as four 128-bit beat registers with one enable each.
  The memories left in the unit are the PLRU bits (64 x 7) and the small
  per-entry state of the MSHRs and the writeback buffer. The third run got
  through the memory passes and was still in ABC mapping after 55 minutes,
  so the unit has no cell count or slack yet.
* ``ooe_commit``. The first run failed because ``wrap_add`` and
  ``wrap_dist`` in ``ooe_rob`` were static functions called three times in one
  ``always`` block, which gave their local ``sum`` several drivers and a
  logic loop through ``head_next``. The functions were made ``automatic``
  later that day, and the second run, reported above, passed.

Place and route
---------------

One unit was taken through the layout flow to show it end to end, by
``make pnr-regfile_slice SYN_PARAMS="SLICE_W=1" NUM_CORES=2``. The register-file
slice was built one bit wide (7,670 cells after synthesis, 7,240 after
placement, 159 flops) so that it fits in a few hours of this machine. It uses
the same module, configuration and constraints as the full slice.

==============================  ===========================================
step                            result
==============================  ===========================================
floorplan                       778 um², 45% utilization
global placement and resize     728 um², 42% utilization
clock tree                      setup +1,139.7 ps (WC), hold +22.6 ps
                                (WC) and +31.6 ps (BC), with placement
                                parasitics
global route                    51,163 um, no overflow on any layer
detailed route                  not finished, 5,254 violations after the
                                first pass and 4,379 halfway through the
                                second
==============================  ===========================================

The detailed router was stopped after about 25 minutes in its second pass,
so there is no final database, and none of the three sign-off checks (routed
nets, router DRC and slack at both corners) has passed. Global routing had
no overflow, so the violations are most likely local, at the pins of the
dense read multiplexers, rather than a lack of tracks. The next run of this unit should
lower ``CORE_UTILIZATION`` to about 30% for the register file.

``make pnr`` adds ``syn/ooe_signoff.tcl`` after the flow. It reads the final
database with extracted parasitics and fails on any unrouted signal net, on a
router violation count other than zero (or no count in the router log), and
on negative setup or hold slack at WC or BC. The script was tried on the
clock-tree database of this run, where it reported the unrouted nets and the
router violations as failures, as it should.

What was run and what was not
-----------------------------

Run:

* ``make synth-<unit>`` for regfile_slice, store_queue, front, iq_int0,
  commit (twice), dcache and int_cluster, two at a time on two cores;
* ``make synth-viq_int`` and ``make synth-tag_pool``, one after the other on
  two cores;
* ``make synth-dcache`` again with the tags in registers, stopped in
  ``opt_mem_priority`` on the MSHR fill buffer;
* ``make synth-store_set SYN_CORES=1`` and ``make synth-governor
  SYN_CORES=1``, at the same time, on the RTL of those units as committed
  with this table (the store set spent 27 minutes in ABC);
* ``make synth-dcache`` a third time with the fill and writeback buffers in
  registers, on two cores of a loaded machine, still in ABC mapping after 55
  minutes (34 minutes of CPU);
* ``make pnr-regfile_slice SYN_PARAMS="SLICE_W=1"`` through clock-tree
  synthesis and global routing, with detailed routing stopped in its second
  pass.

Not run:

* synthesis to the end of iq_int1, iq_mem and load_queue, for
  lack of time in the session (the issue queue alone spent over 40 minutes
  of CPU in ABC);
* ``make synth-core``. From the unit results the whole engine is above
  600,000 cells (eight register-file slices are 412,000), which is past what
  this machine synthesizes in a few hours. It must be run on its own;
* ``make pnr`` on any full-size unit, and the sign-off checks on a routed
  database;
* the gate-level test of a synthesized netlist in Icarus from unknown
  values, which the flow here does not yet cover;
* a comparison run without ``-noabc`` on ASAP7.
