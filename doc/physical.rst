Physical build
==============

The engine is built for ASAP7 at 320 MHz (3,125 ps) at the slow corner, with
one clock. The full design is too large to place in one piece on a 24 GB
machine, so place and route runs unit by unit. Every unit goes through the
stock OpenROAD flow with one configuration (``syn/ooe_config.mk``) and one
constraint file (``syn/ooe_constraints.sdc``), and only the top module, the
file lists, the parameters and the black boxes change from unit to unit.

Flow
----

``make synth`` runs the flow's synthesis step for each unit and then times the
netlist at the slow corner with OpenSTA. ``make pnr`` takes each unit to a
routed layout, one unit at a time, and ``make pnr-<unit>`` runs one unit. All
runs happen in ``build/syn/<unit>``, never in the source tree, and every log
stays there. ``make synth`` ends with ``syn/ooe_summary.sh``, which prints
each unit's cells, flops, macros, area, worst setup slack, whether it is
within the 50,000-cell budget, its black boxes, and the start and end of its
worst path. A unit without a timing report fails the summary.

The configuration sets the following:

* the slang front end, with ``OOE_ASAP7`` defined so that the RAM wrappers
  instantiate fakeram macros and ``ooe_clock_gate`` instantiates
  ``ICGx1_ASAP7_75t_R``;
* the LEF and Liberty of the macros in use as additional views
  (``fakeram_256x64`` for the data array, ``fakeram7_64x28`` for the tags,
  ``fakeregfile_128x64`` for the LAP tables, ``fakeregfile_32x46`` and
  ``fakeregfile_64x64`` for the reorder-buffer banks), with empty GDS allowed
  for the ``fake*`` macros;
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

Black boxes
~~~~~~~~~~~

A unit that is too large for one place-and-route run is cut along a module
boundary. The fifth column of ``syn/units.txt`` names the modules that a unit
leaves out, because each of them is a unit of its own. Such a module is passed
to the flow as ``SYNTH_BLACKBOXES``, so its instance stays in the parent's
netlist with no cells below it.

* The flow's database step links the netlist against LEF masters, and a black
  box has none until it has been placed. A unit with black boxes therefore
  stops the flow at the Yosys netlist (``1_2_yosys.v``).
* The timing run (``syn/ooe_sta.tcl``) reads each black box from the netlist
  of its own unit, so paths through the boundary are timed. It drops the
  parameter list from the black-box instance, which OpenSTA does not read,
  and counts only the parent's own cells. The child is the unit named after
  the parent (``iq_int1_matrix`` for ``iq_int1``) or else the first unit with
  that top module, and it must have been synthesized first. The unit list
  places it ahead of its parent.
* A reduced-size run gives ``SYN_PARAMS``, and ``SYN_BOXES`` on the command
  line replaces the black-box list, because the children have no netlist at
  the reduced size (for example ``make synth-load_queue SYN_PARAMS="DEPTH=16
  IDX_W=4" SYN_BOXES=``).

``make pnr`` of a parent needs abstracts (LEF and Liberty) of its placed
children, which the flow builds for the modules named in ``BLOCKS``.
``mk/syn.mk`` does not pass them yet, so no parent with black boxes can be
placed by ``make pnr`` today.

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
lists and parameters. Each is a leaf block that is meant to stay below
50,000 cells. Every unit also reads ``rtl/common/common.f``, and a unit
that contains another unit's top reads that unit's file list as well.

================  ===================  =========================  ======================
unit              top module           file lists                 parameters
================  ===================  =========================  ======================
regfile_slice     ooe_regfile_slice    regfile/regfile.f          SLICE_W=8 (8 instances)
iq_int0           ooe_issue_queue      issue/issue.f              DEPTH=24, NUM_PORTS=2
iq_int1           ooe_issue_queue      issue/issue.f              DEPTH=24, NUM_PORTS=3
iq_mem            ooe_issue_queue      issue/issue.f              DEPTH=20, NUM_PORTS=2
scoreboard        ooe_scoreboard       issue/issue.f
int_cluster       ooe_int_cluster      exec/exec.f
load_queue        ooe_load_queue       lsu/lsu.f
store_queue       ooe_store_queue      lsu/lsu.f
lsu               ooe_lsu              lsu/lsu.f                  NUM_TAGS=16
dcache            ooe_dcache           dcache/dcache.f            NUM_MSHRS=8
commit            ooe_commit           commit/commit.f            ROB_DEPTH=128
front             ooe_front            front/front.f, cgt/cgt.f   ROB_DEPTH=128
cgt               ooe_cgt              cgt/cgt.f                  NUM_TAGS=16
lap               ooe_lap              predict/predict.f
viq_int           ooe_viq              viq/viq.f                  DEPTH=24, NUM_TAGS=16
tag_pool          ooe_tag_pool         viq/viq.f                  NUM_TAGS=16
store_set         ooe_store_set        predict/store_set.f
governor          ooe_governor         predict/governor.f
================  ===================  =========================  ======================

The load-store unit contains both queues, so its figure includes theirs. It
is synthesized only for that figure, and ``make pnr`` leaves it out. The
front end contains the collapsed graph table, so its figure includes the
CGT's.

Results after synthesis
-----------------------

Each unit below was synthesized by its ``make synth-<unit>`` target, one
unit at a time on two cores, on the RTL of this tree, and timed by OpenSTA
at the slow corner (WC) without placement. Cells are the instance count of
the mapped netlist, the BUFx2 cells that ABC inserts included. Area is the
cell area that Yosys reports, macros included. Slack is the worst setup
slack over every timed path, with ``rst_n`` excluded as described above.
The budget column compares the cell count with the 50,000-cell limit for
one place-and-route unit.

==============  ========  ======  ========  =============  ======  ==============================
unit            cells     flops   area um²  setup slack    budget  measured by
==============  ========  ======  ========  =============  ======  ==============================
tag_pool        3,575     261     423       +1,509.8 ps    met     ``make synth-tag_pool``
scoreboard      3,590     477     511       +2,190.7 ps    met     ``make synth-scoreboard``
cgt             35,206    6,640   5,017     +1,150.0 ps    met     ``make synth-cgt``
viq_int         16,053    912     1,917     +1,312.6 ps    met     ``make synth-viq_int``
lap             41,659    3,094   11,468    +1,337.8 ps    met     ``make synth-lap``
governor        30,079    2,090   3,253     +1,804.6 ps    met     ``make synth-governor``
load_queue      44,686    4,549   5,339     +1,310.2 ps    met     ``make synth-load_queue``
store_set       50,243    7,640   6,839     +1,075.4 ps    over    ``make synth-store_set``
store_queue     77,264    3,948   8,187     +520.0 ps      over    ``make synth-store_queue``
front           81,304    13,358  11,315    +178.9 ps      over    ``make synth-front``
iq_int0         86,852    9,321   11,056    +905.6 ps      over    ``make synth-iq_int0``
lsu             134,381   9,280   14,846    +594.7 ps      over    ``make synth-lsu``
iq_mem          72,249    7,749   9,128     +897.1 ps      over    ``make synth-iq_mem``
==============  ========  ======  ========  =============  ======  ==============================

The data cache has no figure. Its synthesis stalled in ABC mapping twice,
after the tag array and then the MSHR fill buffer had been moved from
memories into registers.

Without the ABC buffers, which the floorplan step removes, the store-set
predictor is at 43,967 cells and inside the budget. The store queue (67,112),
the front end (71,770), the integer issue queue (72,502), the memory issue
queue (60,094) and the load-store unit (118,666) stay over it.

* The front end now contains the CGT (35,206 cells and 6,640 flops on its
  own), which takes it from 50,209 cells to 81,304. The CGT can be placed
  as a unit of its own, beside the rest of the front end.
* The issue queue with the VIQ changes has 9,321 flops (9,117 before) and
  86,852 cells. The dependence matrix (24 rows of 160 columns) is still the
  part to split into a unit of its own.
* The store queue is unchanged and still needs its address search and data
  forwarding split from the entry storage.
* The load-store unit is the two queues, the load and store pipes and the
  atomic unit in one block, 134,381 cells. It is a measurement of the whole
  rather than a unit to place, and its queues are placed on their own.
* The LAP's tables are 24 ``fakeregfile_128x64`` macros, which are more
  than half of its area.

These figures replace the earlier ones of the same units. The integer
cluster, the commit unit and the register-file slice were not run again,
and their last figures (57,621, 134,146 and 51,479 cells) are from older
RTL.

Paths with the least margin
---------------------------

No unit that finished synthesis misses 320 MHz before placement. Every slack
is measured with no wire delay, so a path with less than about a quarter of
the cycle to spare is at risk after placement. Each path below is the
unit's worst one, with its start, its end and the logic between them.

==============  ===========================  ============================  ======  ===============================================
unit            start                        end                           stages  logic
==============  ===========================  ============================  ======  ===============================================
front           ``iq0_free_count``           ``lq_alloc_count``            38      queue steering on the free counts, the
                                                                                   dispatch prefix and the allocation counts,
                                                                                   1,696 ps
store_queue     ``search_word``              ``search_data``               29      address compare per entry, rotation to head
                                                                                   order, youngest older store, add of
                                                                                   ``head_reg`` and the 32 to 1 data multiplexer,
                                                                                   1,355 ps
iq_int0         ``rob_head``                 ``select_dst_preg``           21      compare with each head-only row's ROB index,
                                                                                   row request, age-matrix select and grant
                                                                                   multiplexer, 969 ps (iq_mem, 19 stages and
                                                                                   978 ps)
store_set       ``kill_sq_mask``             ``wait_sq_index``             18      kill check of each LFST entry, 64 to 1 read of
                                                                                   the slot's set and the in-group override, 800 ps
cgt             ``rename_rs1``               ``source_vector``             17      table row read by the source register and the
                                                                                   merge with the older slots of the group, 725 ps
lap             ``predict_key_reg``          ``predict_addr``              23      key compare with each in-flight record, the
                                                                                   record's base and stride, the chooser and the
                                                                                   base-plus-stride add, 1,162 ps from the flop
load_queue      ``kill_ckpt``                ``state_reg``                 24      snapshot read of the kill tail, compare of
                                                                                   every entry with it and the state update,
                                                                                   1,180 ps
viq_int         ``report_tag``               ``unavailable_pregs``         12      tag compare and the failing row's destination
                                                                                   multiplexer, 562 ps
governor        ``hit_train_pc``             ``hit_counter_reg``           16      index decode of the training write to a hit
                                                                                   counter's enable, 677 ps
lsu             ``ex_mop``                   ``dc_load_valid``             27      the micro-op's kind and size through the
                                                                                   address-generation stage's exception and fault
                                                                                   checks to the cache load request, 1,280 ps
tag_pool        ``alloc_request``            ``alloc_tag``                 8       free-tag pick, 365 ps
scoreboard      ``alloc_preg``               ``count_reg``                 7       register decode to the count enable, 289 ps
==============  ===========================  ============================  ======  ===============================================

The front end's path is the first to watch (+179 ps). It starts at the
issue queue's free count and ends at the load queue's allocation count, so
it crosses three units in one cycle. Registering the free counts (steering
on last cycle's counts, less the rows granted since) would take it out of
the cycle. The store queue's path would lose the encode, the add and the
second decode if the data were selected with the one-hot pick, rotated back
to entry order. Only the LAP's worst path starts at a flop. The others start
at an input port, so the logic of the driving unit adds to them.

Flop hold
---------

The requirement asks that at least 90% of flops hold, with their enable
low, in WFI and while the engine is stalled on a miss. We measure it on a
netlist rather than on the RTL, because what counts is the enable that
synthesis finds for each register.

``make test-flop-hold`` runs the measurement:

* Yosys reads the whole engine (``rtl/ooe_core.f``, default parameters)
  with its own front end (``read_verilog -sv``), flattens it and runs ``proc; opt; wreduce; memory -nomap -nordff;
  opt_dff`` (``syn/ooe_flop_hold.tcl``). Every register is then a word-level
  ``$dffe``, ``$sdffe`` or ``$sdffce`` cell with an enable, a ``$dff`` or
  ``$sdff`` cell without one, or a write port of a ``$mem_v2`` memory. The
  clock gates are read as black boxes, so each keeps its enable as a port.
* ``dv/scripts/ooe_flop_hold.py`` adds a named wire for every flop enable,
  every memory write enable and every clock-gate enable. The netlist is
  written as Verilog, and a counter block is added to its ``ooe_core``.
* The top-level testbench runs the netlist in Verilator in place of the
  RTL. It is built with ``OOE_NETLIST`` defined, which leaves out the engine
  parameters and the monitors that are bound into ``ooe_viq`` or that reach
  inside the engine, because the flat netlist has neither. Every other check
  of the testbench, the ISA model comparison included, stays on.
* At each rising edge of ``clk`` the block classifies the cycle and, in the
  two states below, adds up the bits that hold, weighted by width. A report
  step prints both figures and the groups that load most, and fails if a
  figure is below 90% or a run did not pass.

==========  ==================================================================
state       cycles counted
==========  ==================================================================
WFI         ``sleep`` is asserted (``wfi_wake``, and ``wfi_sleep_reset`` with
            ``+reset_in_sleep``)
miss stall  an AXI read is outstanding, no op retires and none is dispatched
            (``kernel_pointer_chase`` with ``+l2_lat_min=40 +l2_lat_max=200
            +l2_ready=40``)
==========  ==================================================================

A flop bit holds in a cycle when its enable is low. A memory holds every bit
except those that a write port writes in that cycle. A flop without an
enable never holds on its own. A flop on a gated clock whose gate is off
(the engine gate, or the engine gate and a CGT checkpoint's copy gate) holds
whatever its enable is, because its clock does not toggle. We count such
flops as holding and report that share apart from the share held by
enables. For WFI we also print what the enables alone would give, with
the engine clock running.

The clock-gate latches are not counted. The pointer chase stands for a
chain of missing loads because its 64 KiB list is twice the cache and each
load's address comes from the previous load.

Results of the flop-hold count
------------------------------

The netlist has 373,028 flop and memory bits. All but one (``sleep_reg`` in
``ooe_sleep_ctrl``, which runs on the free clock) sit behind the engine
clock gate, and 5,952 of them (the CGT's twelve checkpoint copies) sit
behind a second gate as well.

==========  ========  ========  ==================  ==============  ===========  ======
state       cycles    hold      by a stopped clock  by an enable    enables      result
                                                                    alone
==========  ========  ========  ==================  ==============  ===========  ======
WFI         543       100.0%    100.0%              0.0%            97.3%        pass
miss stall  436,003   99.1%     1.6%                97.5%           97.5%        pass
==========  ========  ========  ==================  ==============  ===========  ======

Both figures pass, and the three runs pass every testbench check on the
netlist, the ISA model comparison included. In the miss stall, the share held by a stopped clock is the CGT's
checkpoint copies, whose gates are off while no checkpoint is taken.

The flow reads the RTL with ``read_verilog`` rather than slang. A netlist
read by slang and written at word level fails the ISA model comparison on
programs with stores (for example ``mem_loadstore`` and
``kernel_pointer_chase``), while the RTL passes them. The netlist itself is
right. Slang keeps the MSHR store masks (``store_mask_reg`` in
``ooe_dcache_mshr``) as a memory, and ``write_verilog`` writes its byte-lane
writes as part-selects with a negative start, which Verilator 5.052
simulates as if the start were 0. Icarus simulates them correctly.
``read_verilog`` splits that memory into registers, so no such select is
written. A netlist mapped to gates has no such selects either, so the ASAP7
netlists are not affected. The gate-level runs in the verification notes
give the reproducer.

In WFI every loading bit is ``sleep_reg``. In the miss stall, the registers
that load most are the following, in bits a cycle out of 373,028:

=============================================  ============
register                                       bits a cycle
=============================================  ============
``u_lsu.u_load_queue.br_mask_reg``             576
``u_iq0.br_mask_reg``                          288
``u_iq1.br_mask_reg``                          288
``u_front.u_rename.rat_reg``                   248
``u_front.u_rename.rrat_reg``                  248
``u_mq.br_mask_reg``                           240
``u_scoreboard.ready_reg``                     159
``u_front.u_rename.ckpt_older_reg``            144
``u_iq0.pick_reg``, ``u_iq1.pick_reg``         96 each
``u_mq.pick_reg``                              80
=============================================  ============

By module, the rename unit (652 bits a cycle), the load queue (597) and the
three issue queues (522, 502 and 437) load most. Each of these registers is
written on every cycle with a computed next value (for example
``br_mask_reg[q] <= br_mask_reg[q] & ~resolve_mask``, or ``rat_reg <=
rat_next``), so synthesis finds no enable for it. Writing a branch mask only
when ``resolve_mask`` is non-zero, and the RAT and the ready bits only when
an op renames or a register is written, would give them enables. Together
they are about 0.7% of the bits, so they do not decide the figure, but they
are the part of the stall power that the enables do not remove.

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

Run on the RTL of this tree:

* ``make synth-<unit>`` for tag_pool, scoreboard, cgt, viq_int, lap,
  governor, front, load_queue, store_queue, store_set and iq_int0, one after
  the other with ``SYN_CORES=2`` and ``TMPDIR=/tmp``, then lsu and iq_mem;
* ``make test-flop-hold`` with the read_verilog front end, which passes
  (23 minutes in all). Yosys takes about 6 minutes and 1.5 GB for the
  netlist, and Verilator 10 to 20 minutes on a loaded machine, so the
  target runs outside CI;
* the same flow with the slang front end, which failed as described above,
  and the same testbench on slang and read_verilog netlists written right
  after ``proc; flatten``, with ``mem_loadstore`` and
  ``kernel_pointer_chase``, to place the failure;
* ``kernel_pointer_chase`` and ``mem_loadstore`` on the RTL build of the
  same testbench (``make dv-tb``), both of which pass, to tell a netlist
  failure from an RTL one.

Run earlier, on older RTL (figures in the sections above):

* ``make synth-<unit>`` for regfile_slice, int_cluster, commit and dcache,
  the last stopped in ABC;
* ``make pnr-regfile_slice SYN_PARAMS="SLICE_W=1"`` through clock-tree
  synthesis and global routing.

Not run:

* ``make synth-<unit>`` again for iq_int1, int_cluster, regfile_slice and
  commit, for lack of time;
* ``make synth-dcache``, whose synthesis stalled in ABC twice;
* ``make synth-core``. From the unit results the whole engine is above
  600,000 cells, which is past what this machine synthesizes in a few hours;
* ``make pnr`` on any unit, and the sign-off checks on a routed database;
* the gate-level test of a synthesized netlist in Icarus from unknown
  values, which the flow here does not yet cover;
* a comparison run without ``-noabc`` on ASAP7.
