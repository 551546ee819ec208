Physical build
==============

The engine is built for ASAP7 at 320 MHz (3,125 ps) at the slow corner, with
one clock. The engine is far past the specification's 40,000 cells for a
block placed whole, so place and route runs unit by unit. Every unit goes through the
stock OpenROAD flow with one configuration (``syn/ooe_config.mk``) and one
constraint file (``syn/ooe_constraints.sdc``), and only the top module, the
file lists, the parameters and the black boxes change from unit to unit.

Flow
----

``make synth`` runs the flow's synthesis step for each unit and then times the
netlist at the slow corner with OpenSTA. It ends with ``make synth-core``,
which times the whole engine from the units' netlists (section Engine
timing). ``make pnr`` takes each unit to a
routed layout, one unit at a time, and ``make pnr-<unit>`` runs one unit. All
runs happen in ``build/syn/<unit>``, never in the source tree, and every log
stays there. ``make synth`` ends with ``syn/ooe_summary.sh``, which prints
each unit's cells, flops, macros, area, worst setup slack, whether it is
within the specification's 40,000 cells for a block placed whole, its black
boxes, and the start and end of its worst path. A unit without a timing report fails the summary.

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

``make pnr`` lays out a parent without its black boxes, as described in
section Place and route.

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

``syn/units.txt`` lists the place-and-route units with their top module,
file lists, parameters and black boxes. Every unit also reads
``rtl/common/common.f``. Six blocks are cut into units along module
boundaries, and the parent keeps what is left:

================  ===================================================================
parent            units of its own
================  ===================================================================
issue queue       dependence and age matrices with select (``ooe_issue_matrix``), row
                  payload (``ooe_ram_multiport``), for each of IQ0, IQ1 and MQ
integer cluster   multiplier (``int_mul``)
load queue        ordering check (``lq_order_check``)
store queue       forwarding search (``sq_forward``), drain merge (``sq_drain_merge``),
                  trace window (``sq_window``)
data cache        MSHR file (``dcache_mshr``)
front end         collapsed graph table, LAP, governor and store-set predictor
================  ===================================================================

The register file is sixteen instances of one four-bit slice. The VIQ is
given at both of its depths, 24 rows for IQ0 and IQ1 (``viq_int``) and 20
rows for MQ (``viq_mem``), because the engine timing needs a netlist of
each. The load-store unit contains
both queues and is synthesized as a whole only for a figure, and ``make
pnr`` leaves it out.

Results after synthesis
-----------------------

Each unit below was synthesized by its ``make synth-<unit>`` target, one
unit at a time on two cores, and timed by OpenSTA at the slow corner (WC)
without placement. The RTL column names the commit that recorded the row.
Cells are the instance count of the mapped netlist, the BUFx2 cells that ABC
inserts included, and for a parent only its own cells. Area is the cell area that Yosys reports, macros
included. Slack is the worst setup slack over every timed path, with
``rst_n`` excluded as described above, and for a parent it includes the paths
through its children. The limit column compares the cell count with the
specification's 40,000 cells, past which a block is placed at a reduced size
or unit by unit.

================  ======================  ========  ======  ======  ========  ===========  ======  ===========
unit              parameters              cells     flops   macros  area um²  slack ps     limit   RTL
================  ======================  ========  ======  ======  ========  ===========  ======  ===========
regfile_slice     SLICE_W=4               27,853    636     0       2,833     +1,420.0     met     a67ca85
iq_int0_matrix    DEPTH=24, 2 ports       38,133    4,464   0       4,992     +1,341.8     met     a67ca85
iq_int1_matrix    DEPTH=24, 3 ports       39,908    4,488   0       5,169     +1,321.8     met     a67ca85
iq_mem_matrix     DEPTH=20, 2 ports       32,118    3,640   0       4,147     +1,342.8     met     a67ca85
iq_int0_payload   24 x 144, 4 W, 2 R      38,209    3,744   0       4,666     +2,057.1     met     a67ca85
iq_int1_payload   24 x 144, 4 W, 3 R      38,410    3,888   0       4,954     +2,057.8     met     a67ca85
iq_mem_payload    20 x 144, 4 W, 2 R      26,503    3,168   0       3,626     +2,049.2     met     a67ca85
iq_int0           DEPTH=24, 2 ports       14,152    1,097   0       1,747     +776.2       met     f43228b
iq_int1           DEPTH=24, 3 ports       15,080    1,149   0       1,877     +769.1 ¹     met     a67ca85 ²
iq_mem            DEPTH=20, 2 ports       12,048    933     0       1,473     +804.2 ¹     met     a67ca85 ²
scoreboard                                3,590     477     0       511       +2,190.7     met     a67ca85
int_mul           NUM_TAGS=16             30,768    1,038   0       3,768     +1,089.5     met     f43228b
int_cluster                               43,329    4,412   0       5,342     +1,089.5     over    f43228b
lq_order_check                            15,479    112     0       1,805     +1,297.7     met     a67ca85
load_queue                                102,784   11,468  0       12,415    +78.2        over    a67ca85 ²
load_queue        DEPTH=16, no boxes      38,712    3,956   0       4,708     +835.1       met     a67ca85 ²
sq_forward                                7,757     0       0       865       +667.7       met     a67ca85
sq_drain_merge                            22,411    0       0       2,050     +991.5       met     a67ca85
sq_window                                 24,323    0       0       2,236     +1,274.2     met     a67ca85
store_queue                               25,218    4,524   0       3,629     +667.7       met     a67ca85
dcache_mshr       NUM_MSHRS=8             38,826    4,993   0       5,122     +1,351.3     met     a67ca85
dcache            NUM_MSHRS=8             35,998    4,175   32      16,714    +1,136.3     met     a67ca85 ²
commit            ROB_DEPTH=128           48,291    4,086   12      6,869     +718.3       over    f43228b
commit            ROB_DEPTH=192           60,512    4,659   12      9,993     +586.4       over    a67ca85
cgt               NUM_TAGS=16             35,206    6,640   0       5,017     +1,150.0     met     a67ca85
lap                                       53,716    4,333   24      12,862    +456.1       over    0ce0513
governor                                  29,683    2,090   0       3,234     +1,790.1     met     f43228b
store_set                                 36,657    7,658   0       5,749     +1,073.9     met     a67ca85
front             ROB_DEPTH=128           48,268    6,724   0       6,577     +174.1       over    415af87 ²
viq_int           DEPTH=24, NUM_TAGS=16   15,890    912     0       1,903     +1,285.9     met     a67ca85
viq_mem           DEPTH=20, NUM_TAGS=16   13,401    760     0       1,598     +1,302.6     met     f43228b
tag_pool          NUM_TAGS=16             3,387     261     0       418       +1,481.0     met     f43228b
================  ======================  ========  ======  ======  ========  ===========  ======  ===========

¹ Synthesized by ``make synth-iq_int1`` and ``make synth-iq_mem`` and timed
with their children's netlists by a standalone OpenSTA run with the same
libraries and constraints, before ``syn/ooe_sta.tcl`` read black boxes. The
make target itself was run for ``iq_int0`` only.

² The unit's RTL changed after that commit, and the row has not been
measured again. The load queue changed with the predicted-access pick
(5409acc), the fill-error drop (75c8729), the predicted access's branch
mask (03e60a9) and the access drop after a wrong prediction (0ce0513), the data cache with the data-array address multiplexer per
macro (95ec9b9), IQ1 and MQ (``ooe_issue_queue``) with the steering on held
rows (c6fd965) and the path cuts of 228dc9e, and the front end's own logic
with the LAP's instance counts (0005495) and the load-queue entry of each
renamed load (0ce0513). Every unmarked row has the same
RTL in its commit and now.

What the figures say:

* Five units at the default build are over the specification's 40,000
  cells: the load queue (102,784), the LAP (53,716), the commit unit
  (48,291), the front end (48,268) and the integer cluster (43,329). Each must be
  placed at a reduced size or cut further, none of them has been placed, and
  all five are a listed miss. The load queue is to be placed at a reduced
  depth of 16 entries (38,712 cells) and has not been placed yet.
* The front end came down to 48,268 cells when its twelve rename checkpoints
  were put behind clock gates.
* The commit unit came down from 143,244 cells when the reorder buffer's PC
  and payload (131 bits an entry) moved from flops into twelve
  ``fakeregfile_32x46`` macros. At ``ROB_DEPTH`` 192 it grows to 60,512
  cells, because the per-entry status logic grows with the depth.
* The data cache had no figure until its tag array moved into sixteen
  ``fakeram7_64x28`` macros (two copies, one for loads and one for the
  sequencer). With the tags in flops, ABC mapping did not finish.
* The issue queues were 87,763 (IQ0) and 72,249 (MQ) cells as one module.
  The parts now add up to 3% more, because nothing is optimized across the
  unit boundaries.
* The store queue's drain and trace read ports (four 32-to-1 reads of about
  110 bits each) were most of its 78,817 cells. Its forwarding search is the
  smallest part.
* The store-set predictor's SSIT moved into flop words behind one clock gate
  per word, with the write data gated per group of sixteen words, which took
  it from 50,243 to 36,657 cells.
* The load-store unit as a whole was not synthesized again. Its last figure
  (134,381 cells) is from the RTL before ordering speculation.

Paths with the least margin
---------------------------

Every slack is measured with no wire delay, so a path with less than about
a quarter of the cycle to spare is at risk after placement. Each path below
is the worst one of its unit, with its start, its end and the logic between
them. A path through a black box is timed on the child's own netlist.

==============  ======  ========================  ===========================  =================================================
unit            slack   start                     end                          logic
==============  ======  ========================  ===========================  =================================================
load_queue      +78     ``kill_ckpt``             ``order_rob``                kill check of every entry against the killed
                                                                               checkpoint, then the ordering check's pick of the
                                                                               oldest overlapping load, 40 stages
front           +174    ``iq0_free_count``        ``s_dispatch_ready``         queue steering on the free counts, dispatch prefix
                                                                               and take count, then the decode buffer's free
                                                                               slots, 35 stages
lap             +456    ``predict_key_reg``       ``predict_addr``             tag compare and in-flight record match, stride
                                                                               times the pending count and the add to the
                                                                               trained address, 44 stages
store_queue     +668    ``search_word``           ``search_data``              address compare per entry, youngest older store
                                                                               and the 32-to-1 data multiplexer, in
                                                                               ``sq_forward``
commit          +718    ``cmpl_rob``              ``u_rob.exc_tval``           oldest-exception tracking on a completion
iq_int1         +769    ``kill_mask``             ``select_own_valid``         kill of rows, request, age-matrix select and grant
                                                                               in ``ooe_issue_matrix``
iq_int0         +776    ``rob_head``              ``select_dst_preg``          compare with each head-only row's ROB index,
                                                                               request and select in ``ooe_issue_matrix``
iq_mem          +804    ``kill_mask``             ``select_own_valid``         as IQ1
int_cluster     +1,090  ``ex_src1``               multiplier stage 2           first partial-product stage of ``int_mul``
store_set       +1,074  ``kill_sq_mask``          ``wait_sq_index``            kill check of each LFST entry and the 64-to-1 read
dcache          +1,136  ``mshr_install_id``       data-array macro address     install way and set to the data RAM address
==============  ======  ========================  ===========================  =================================================

Every path but the data cache's starts at an input port, so the 625 ps
input delay stands for the driving unit's logic.

The front end missed the clock by 68.3 ps while the predictors were looked
up with the decode buffer's next state, which waits on rename's take count
and so on the issue-queue free counts, and the store-set lookup result
(``set_id``) was its worst endpoint. The lookup group is now formed from the
decode-buffer register, the dispatch port and the resource counts that
rename reads, without the issue-queue steering. The take count now reaches
only the buffer's own registers and ready output, the LAP's
``lookup_accept`` and the store-set rename inputs. The worst path left is
rename's resource check itself.

The load queue's path is the one to fix first. Its
kill check and the ordering pick could be split over two cycles, because
the ordering result is used at commit.

Engine timing
-------------

A flat synthesis of the engine did not finish in Yosys, so ``make
synth-core`` times the engine from the units' own netlists:

* The flow synthesizes ``ooe_core`` with every unit that sits directly
  under it, or under its glue, black-boxed (``ooe_commit``, ``ooe_dcache``,
  ``ooe_front``, ``ooe_int_cluster``, ``ooe_issue_queue``,
  ``ooe_load_queue``, ``ooe_regfile_slice``, ``ooe_scoreboard``,
  ``ooe_store_queue``, ``ooe_tag_pool`` and ``ooe_viq``). The top's netlist
  keeps the glue: the top's own logic, the load and store pipes and the
  atomics of the load-store unit, the bypass network, the register-file
  wrapper, the sleep control and the engine clock gate.
* Each black box has the port widths of its own instance's parameters
  (section Black-box port widths). The top is read by Yosys's own front end
  rather than slang, and its hierarchy pass derives a module for every
  parameter set. ``syn/ooe_core_boxes.tcl`` runs in the flow's first Yosys
  step (``SYNTH_CANONICALIZE_TCL``), turns every derived module of a unit
  into a black box, and names it with its parameter values
  (``$paramod\ooe_issue_queue\DEPTH=24\NUM_PORTS=3\NUM_TAGS=16\TAG_W=4``).
  The units themselves are still read by slang.
* ``syn/ooe_link_units.py`` joins the top's netlist and the netlist of every
  unit (``1_2_yosys.v``) into one file. Each unit is synthesized with its
  own parameters, so a module that several units share (the issue-queue
  parts and the VIQ) is written under the same name by each of them. Such a
  unit's module is renamed ``ooe_<unit>``, and every black-box instance is
  pointed at the unit whose parameters in ``syn/units.txt`` it carries. The
  parameters are read from the black box's name in the top and from the
  instance's parameter list in a unit. A black box of the top that is no
  unit's top module, an instance that matches no unit or more than one, and
  a missing netlist each fail the run.
* OpenSTA reads the slow-corner Liberty views of the cells and the macros,
  links ``ooe_core`` with no black box allowed, and reads
  ``syn/ooe_constraints.sdc`` with ``OOE_PRE_PLACEMENT=1``
  (``syn/ooe_core_sta.tcl``). Every path between two units is timed with the
  real cells on both sides and with no wire delay.

The report, ``build/syn/core/sta.rpt``, gives the cells, flops, macros and
cell area of the whole engine, its worst setup slack and its ten worst
paths. It also gives the worst path of each pair of owners among the 5,000
worst endpoints, where an owner is a unit instance, the sixteen
register-file slices taken as one, or the glue. The target prints
``synth-core: pass`` only when every unit is linked and no setup slack is
negative. A missing netlist or report fails it.

Two options are meant for a slow machine:

* ``SYN_NETLIST_ONLY=1`` stops ``make synth-<unit>`` at the netlist, with no
  database step and no timing run of the unit, because the netlist is all
  that ``synth-core`` reads.
* ``SYN_CORE_PARTIAL=1`` links a unit that has no netlist as an empty black
  box, so that the paths between the units that have one can be looked at.
  No path into or out of a missing unit is timed, and such a run always
  fails.

Results of the engine timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-core`` on the default build, with every unit linked and every
black box at its instance's parameters, measured the figures below on
commit 226c23e, whose RTL predates the register-enable and LAP-training
changes. The units' netlists were those of section Results after
synthesis, and only the top was synthesized again. The target printed
``synth-core: pass, worst setup slack 106.0 ps``.

=========================  =================
figure                     engine
=========================  =================
cells                      1,372,022
flops                      105,070
macros                     68
cell area                  181,488 um²
worst setup slack          +106.0 ps
total negative slack       0.0 ps
failing endpoints          0
=========================  =================

The top's own netlist has 28,464 cells in the flow's statistics, its 30
unit instances included. The sixteen register-file slices are 445,648 of
the cells above. No pair of owners fails. The five closest pairs
are these:

=======  ==================================  ==================================  ===================================
slack    start                               end                                 route
=======  ==================================  ==================================  ===================================
+106.0   ``u_multiplier.out_present`` in     predicted-access pick in the load   the top's glue
         ``u_int_cluster``                   queue (``u_access_pick.pick_idx``)
+185.3   store-queue ``tail_reg``            ``tag_misspeculate`` in the tag     the top's glue and MQ's VIQ
                                             pool
+266.0   load-queue ``head_reg``             LAP record stride in the front end  port to port
+371.0   LAP ``predict_key_reg``             CGT checkpoint copy                 within the front end, through the
                                                                                 tag pool
+385.7   load-queue ``head_reg``             reorder-buffer ``head_valid``       through the front end
=======  ==================================  ==================================  ===================================

The 5,000 worst endpoints give nine pairs of owners, one more than before.
The new pair runs from the integer cluster to the data cache through the
glue (+403.7 ps).

The worst path starts and ends where it did before the black boxes were
changed, and its cells in the integer cluster and the load queue are the
same. Only its glue differs, because the top is now read by Yosys's own
front end. From the integer cluster's output pin to the first cell of the
load queue it takes 1,477.0 ps, against 1,401.9 ps before. The glue cells
have no net names in the report. Their types (a compare, an adder carry
chain and wide ORs) fit the bypass of the load's base operand, the address
add and its range check, from where the load pipe's source select reaches
the load queue's next access pick through ``access_take``. That reading was
not traced net by net.

Earlier runs
~~~~~~~~~~~~

Before the change of section Black-box port widths, with the top read by
slang, ``make synth-core`` measured 1,369,412 cells, 104,751 flops, 68
macros, 181,114 um² and a worst setup slack of +165.4 ps, with no failing
endpoint, on the same unit netlists. The top's netlist had 25,854 cells.
A second run from a fresh synthesis of every unit (``SYN_NETLIST_ONLY=1``,
``SYN_CORES=1``) gave the same figures. IQ1's DIV port was not connected
in that netlist, so its paths were not among them.

The first ``make synth-core`` run measured a worst setup slack of -629.8 ps,
a total negative slack of -1,075,947.8 ps and four failing pairs. Its worst
path ran from the commit flush through the branch kill, the tag pool's
``tag_misspeculate``, the multiplier's squash and the MUL/DIV bus to the
data-array macro address. The second ran from the reorder-buffer head
through IQ0's ``retire_busy`` to ``minstret`` (-383.7 ps). The RTL cuts them
in three places:

* The tag pool drives ``tag_clear`` and ``tag_misspeculate`` from its
  registers, without the mask of the cycle's kill and flush.
* The bypass matches the integer buses on ``wb_forward``, which is taken
  before the cycle's squash, and the MUL/DIV bus is steered by the held
  results. The ALUs and the multiplier load their data registers on
  ``ex_issued``.
* ``minstret`` adds the retire count of the previous cycle from a register.

After those cuts, on RTL before the latest merges, the engine still missed
the clock by 100.4 ps (total negative slack -12,250.5 ps, 133 failing
endpoints). Both failing pairs started at the branch unit's kill checkpoint
(``u_branch.brk_kill_ckpt``) and passed the load queue's kill check of every
entry by its position (``entry_killed``). The load pipe used that check to
kill a predicted access in DC1, DC2 and WB, because the access carried no
branch mask. One path went on to ``dc_load_valid`` and the data cache's
address multiplexer, whose last gate was one AO21x1 driving the address pins
of all sixteen data macros (80 fF, 540.8 ps). The other reached the
multiplier's stage 2 through the top's glue (-9.1 ps). Two more cuts
removed both:

* A predicted access carries the branch mask of its load, which the load
  queue writes at allocation, and the load pipe kills it from its own stage
  registers like a queue-issued load. No output of the load queue that the
  pipe uses depends on the queue's kill check by position any more.
* Each data macro has its own address multiplexer, steered by the
  sequencer's select of that macro. In the data cache's netlist the address
  pins of the sixteen macros are driven by sixteen separate buses.

The run with both cuts is the only one made after them, so their separate
effects were not measured.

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

The last run (aa26ea2) was made after the rename checkpoints were put behind
clock gates and before the LAP, predict-stage, load-queue and timing changes
and the register enables described at the end of this section, so it is not
of the current RTL. Its netlist has 575,681 flop and memory
bits. The RTL of that run has 1,049 clock gates: the engine gate, the twelve
copy gates of the CGT checkpoints, the twelve of the rename checkpoints and
the store-set predictor's 1,024 SSIT word gates. Only ``sleep_reg`` in
``ooe_sleep_ctrl`` runs on the free clock.

==========  ========  ========  ======
state       cycles    hold      result
==========  ========  ========  ======
WFI         564       100.0%    pass
miss stall  442,195   98.7%     pass
==========  ========  ========  ======

Both figures pass, and the three runs pass every testbench check on the
netlist, the ISA model comparison included. The split below was not
recorded for that run. The run before it (f325da5), made before the rename checkpoints
were gated, had 575,663 bits on 1,037 gated clocks and the same two figures.
Its split was this:

==========  ==================  ==============  =================
state       by a stopped clock  by an enable    enables alone
==========  ==================  ==============  =================
WFI         100.0%              0.0%            96.5%
miss stall  2.1%                96.6%           96.6%
==========  ==================  ==============  =================

In the miss stall, the share held by a stopped clock is the CGT's checkpoint
copies and the SSIT words, whose gates are off while no checkpoint is taken
and no training writes.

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

In WFI every loading bit is ``sleep_reg``. In the miss stall of the run
before the gating, about 7,500 bits load in each cycle, 1.3% of the total.
The registers that load most are these:

========================================================  ============
register                                                  bits a cycle
========================================================  ============
``u_front.u_predict_stage.u_store_set.ssit_valid_reg``    1,024
``u_commit.u_rob.cause_reg``                              640
``u_lsu.u_load.u_load_queue.br_mask_reg``                 576
``u_iq0.br_mask_reg``, ``u_iq1.br_mask_reg``              288 each
``u_front.u_rename.rat_reg``, ``rrat_reg``                248 each
``u_lsu.u_load.u_load_queue.store_reg``                   240
``u_mq.br_mask_reg``                                      240
``u_scoreboard.ready_reg``                                159
the read registers of the four ROB entry banks            131 each
========================================================  ============

Each of these registers except ``store_reg`` was then written on every cycle
with a computed next value, so synthesis found no enable for it (for example
``br_mask_reg[q] <= br_mask_reg[q] & ~resolve_mask``, or
``rat_reg <= rat_next``). They now have enables that are high only when their
value can change:

* A branch mask in an issue queue loads on an insert or a non-zero
  ``resolve_mask``. In the load queue it loads on allocation, on the address
  write or on a non-zero ``resolve_mask``. A checkpoint's older mask loads on
  its capture or a non-zero ``resolve_mask``.
* A RAT entry loads when an op of the group renames it, or on a kill or a
  flush. A retirement RAT entry loads when an op that writes it commits.
* A ready bit and its written bit load on allocation, a wakeup, an expiring
  latency counter, an unavailable column or a flush.
* An SSIT valid bit loads on the periodic clear or on a training write to its
  entry.
* A ROB entry's exception and cause bits load on a dispatch write or a
  completion. Its written, done and mark bits also load on allocation, issue
  and a mark.
* The read register of a ROB entry bank loads when its row at the next head
  moves and in the cycle after a write to the row it holds.

On this tree the netlist of ``make test-flop-hold`` (its probe step, which
writes ``build/power/flops.json``) has 576,392 flop and memory bits, and every
register above except ``store_reg`` has an enable. In all, 2,111 bits load on
the engine clock with no enable. The largest groups are these:

* the read registers of the LAP banks and context table (524 bits), which
  read in every cycle;
* the free-row picks of the three issue queues (272 bits);
* ``store_reg`` (240 bits) and ``forward_reg`` (48 bits) in the load queue;
* the branch masks of the execution and memory pipeline stages (fifteen
  registers of 12 bits), which are still written with a computed value in
  every cycle.

A further 15,168 bits have no enable of their own but sit behind the clock
gates of the SSIT words and of the CGT and rename checkpoints. The flop-hold
runs were not repeated on this tree.

Place and route
---------------

``make pnr-<unit>`` takes one unit of ``syn/units.txt`` through the stock
flow to a routed layout with the configuration and constraints above, and
then runs ``syn/ooe_signoff.tcl`` on the final database. The sign-off script
reads the extracted parasitics and fails on any unrouted signal net, on a
router violation count other than zero (or no count in the router log), and
on negative setup or hold slack at WC or BC. Timing has separate minimum and
maximum delays on every port. ``make pnr`` runs every unit but ``lsu`` in
the order of the unit list and stops at the first failure.

We place units smallest first, one at a time on two cores
(``NUM_CORES=2``), to bound the memory that the detailed router takes on a
shared machine.

Results of place and route
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit below was placed by its own ``make pnr-<unit>``, and its line was
printed by ``make pnr-summary``. The RTL of ``sq_forward`` and
``sq_drain_merge`` has not changed since they were placed. The scoreboard was
placed before its ready and written bits got register enables. The tag pool
was placed on the RTL of b9f3add, before 228dc9e made its registers drive
``tag_clear`` and ``tag_misspeculate``. Neither has been placed since. The die is the placed size in microns, cells
exclude fill and tap cells, and the target is the core utilization that the
floorplan was sized for. Slacks are in ps.

==============  ===========  =============  ======  ======  ====  ========  ========  =======  =======  ===  ========
make target     parameters   die um         cells   target  util  setup WC  setup BC  hold WC  hold BC  DRC  unrouted
==============  ===========  =============  ======  ======  ====  ========  ========  =======  =======  ===  ========
pnr-tag_pool    NUM_TAGS=16  ¹              3,448   45%     46%   +1,218.4  +1,651.8  +26.8    +32.9    0    0
pnr-scoreboard               37.7 x 37.7    4,095   45%     50%   +2,042.0  +2,279.9  +21.2    +33.9    0    0
pnr-sq_forward               108.0 x 108.0  11,049  8%      11%   +69.3     +915.9    +244.8   +145.0   0    0
pnr-sq_drain_merge           107.9 x 107.9  24,321  19%     21%   +121.4    +965.6    +251.2   +147.6   0    0
==============  ===========  =============  ======  ======  ====  ========  ========  =======  =======  ===  ========

¹ The tag pool was placed before ``syn/ooe_pnr_summary.py`` existed. Its
figures were read from the files that the summary reads (``6_report.log``,
``6_report.json`` and ``signoff.rpt`` of that run), and its die size was not
recorded.

Every unit in the table passes every sign-off check.

* The scoreboard took 24 minutes on a machine with a load average of 13 to
  20, 20 of them in the detailed router, and at most 2.0 GB. The router
  needed four passes (1,472, 339 and 197 violations, then none).
* ``sq_forward`` took 40 minutes, 32 of them in the detailed router, and at
  most 3.7 GB. The router needed eight passes, from 3,662 violations after
  the first to none after the eighth. Its die is sized for its pins
  (section Pin-limited units), so wires are long. The flow added 4,078
  timing-repair buffers to the 7,757 cells of the synthesized netlist, and
  the worst setup path at WC has only 69.3 ps to spare. It runs from
  ``search_word`` through the address compare, the pick of the youngest
  older store and the data multiplexer to ``search_data``, and 250 ps of it
  is a chain of three buffers on one long net.
* The tag pool took 89 minutes in an earlier run, 68 of them in the
  detailed router, which needed five passes.
* ``sq_drain_merge`` took 140 minutes on the RTL of fd7de24 with
  ``SYN_CORES=2``, on a machine with a load average of 11 to 17, 89 of them
  in the detailed router, and at most 4.7 GB. The router needed five passes
  (9,248, 1,143, 924 and 10 violations, then none). Its die is sized for its
  pins, like that of ``sq_forward``.

``make pnr-viq_mem`` (13,401 cells after synthesis, 920 port bits) is not
finished. It reached 46% utilization with no global-route overflow, and
+910.5 ps of setup and +26.6 ps of hold slack on the global route's
estimate. Its detailed router had 13,396 violations after the first pass
and 6,929 at 90% of the second when it was stopped, after 60 minutes in
all and 45 in the router. A second run, with ``SYN_CORES=3``, was lost in its
detailed router with its build folder, and left no report. Under the rule of
two attempts a unit, ``viq_mem`` is listed as a miss with the first run's
figures.

``make pnr-summary`` runs ``syn/ooe_pnr_summary.py`` on every unit, or on
the build folders named in ``PNR_SUMMARY``, and ``make pnr-<unit>`` ends
with the unit's own line. The script reads only files that the run wrote:

* the unit, its parameters and its core utilization from ``pnr_unit.txt``,
  which ``make pnr-<unit>`` writes before the flow starts;
* the die from the header of ``6_final.def``;
* the cells from the flow's cell-usage table in ``6_report.log``;
* the utilization from the flow's metrics in ``6_report.json``;
* the slacks, the router violations and the unrouted nets from
  ``signoff.rpt``.

A unit with a missing file or figure is printed as NO REPORT. The script
exits with an error if any unit has no report or fails a check.

Pin-limited units
~~~~~~~~~~~~~~~~~

The pin placer puts about ten pins on each micron of die edge, two tracks
apart on M4 and M5. Several units of the load-store unit are wide
combinational blocks whose port bits outnumber the places on a die sized at
45% utilization, and so is the own logic of each issue queue (section Parent
units). The table gives their port bits, counted on the flow's first Yosys
checkpoint, their cell area after synthesis and the core utilization that
``mk/syn.mk`` sets for them. Only ``sq_forward`` has been run at its value.
The own logic of the other parents has not been counted.

======================  =========  ===============  ===========
unit                    port bits  cell area (um²)  utilization
======================  =========  ===============  ===========
``sq_forward``          3,712      865              8%
``sq_drain_merge``      3,611      2,050            19%
``sq_window``           3,857      2,236            18%
``lq_order_check``      5,013      1,805            8%
``iq_int0``, own logic  3,388      1,838            19%
``iq_int1``, own logic  3,770      1,973            16%
``iq_mem``, own logic   3,252      1,553            18%
======================  =========  ===============  ===========

At 45% the pin placer stopped ``sq_forward`` with 3,712 pins for 1,932
places (error PPL-0024). ``mk/syn.mk`` therefore gives such a unit its own
core utilization (``PNR_UTILIZATION_<unit>``), chosen so that the die edge
holds about a fifth more places than the unit has pins. The value is
written to ``pnr_unit.txt`` and shown in the summary. ``PNR_UTILIZATION`` on
the command line overrides it for one run. The flow does not track the
setting, so a floorplan made at another value must be deleted before the
run. Every other setting of the configuration is unchanged.

Parent units
~~~~~~~~~~~~

A parent is laid out as its own logic alone, without its black boxes,
rather than with abstracts of its placed children. The children are placed
with the full power grid up to M6 and route on every layer up to M7, so an
abstract (LEF and Liberty, which the flow builds for the modules named in
``BLOCKS``) would block the parent's grid and routing above it. Placing
children as blocks would need a second power grid and a lower routing
ceiling for those units. Paths between a parent and its children are timed
on real cells at both ends by ``make synth-core``.

``make pnr-<parent>`` runs the flow in its variant ``own``
(``results/asap7/<unit>/own``), so the synthesis run in ``base`` keeps the
black-box instances that its timing run reads. After the flow's first Yosys
step, ``syn/ooe_own_logic.tcl`` removes every black-box instance with
Yosys's ``expose -evert`` and makes each of its connections a port of the
parent, named after the instance and the pin (``u_matrix_grant_rows``).
Note that the clock connection of each instance is dropped instead, so that
no output port is driven by the clock tree. The new ports are timed with
the same port budgets as every other unit port.

We ran the steps of ``make pnr-iq_int0``, ``make pnr-iq_int1`` and ``make
pnr-iq_mem`` at 45% utilization, before their values above were set. Each
was synthesized (15,368, 16,424 and 13,156 cells), floorplanned and stopped
by the pin placer (error PPL-0024), which had 2,768, 2,864 and 2,552 places
for 3,388, 3,770 and 3,252 pins. No parent has been laid out further.

Earlier runs
~~~~~~~~~~~~

The register-file slice was built one bit wide (``make pnr-regfile_slice
SYN_PARAMS="SLICE_W=1"``, 7,670 cells) on older RTL. Its detailed router
was stopped after about 25 minutes with 4,379 violations left in its second
pass, and there was no final database. The tag pool and the scoreboard
also started with more than a thousand violations and needed four or five
passes, so the slice may need no more than a longer run. It has not been
repeated.

Gate-level runs
---------------

``make test-gate`` runs the engine netlist that ``make synth-core`` writes
(``build/syn/core/ooe_core_linked.v``), which holds the ASAP7 cells of
every unit and of the glue. The target never builds that netlist, and it
fails if the file is missing. The PDK has no simulation views of the
fakeram macros, so ``dv/tb/ooe_tb_gate_macros.v`` models them under their
macro and pin names. A one-port RAM keeps its read register through write
and idle cycles, and a register-file macro returns the old word for a read
of a word written in the same cycle.

The netlist is checked in two runs:

* ``gate-reset`` compiles it in Icarus with the platform's ``*RVT*.v`` cell
  models and ``empty.v``, and runs ``dv/tb/ooe_tb_gate_reset.sv`` from an
  all-X state with no random initialization. The testbench holds ``rst_n``
  low for one rising edge and checks at each of the 16 cycles after reset
  that every control output of the engine is 0 or 1.
* ``gate-program`` builds the top-level testbench around the netlist in
  Verilator, with ``OOE_NETLIST`` defined. The platform's cell models are
  built on UDPs, which Verilator does not run, so ``syn/ooe_gate_cells.tcl``
  writes models of the cells from their slow-corner Liberty functions. The
  integrated clock gate has no function there and is modelled in
  ``dv/tb/ooe_tb_gate_icg.v``. The run uses ``irq_mem_burst`` with
  ``+fe_noisy=30``, so loads and stores that miss in the cache, interrupts
  taken in the middle of the copy and wrong-path ops all occur. The ISA model
  checks every retired op, and the commit trace is compared with Spike.

A run that cannot build its netlist, its testbench or its simulator counts
as failed, and so does a program that does not finish within
``GATE_TIMEOUT`` (1,800 s unless given). The target prints the pass and
fail counts of both runs.

Unit libraries
~~~~~~~~~~~~~~

A flat Verilator build of the linked netlist does not fit in the memory of
one job. Verilator 5.052 held 10.7 GB after 13 minutes, still verilating,
when it was stopped. ``gate-program`` therefore builds the netlist unit by
unit:

* ``dv/scripts/ooe_gate_split.py`` writes each module of the linked netlist
  to a file of its own and a make fragment (``units.mk``) with the order of
  the units and the children of each parent.
* Each unit module is verilated into a library of its own (``--lib-create``),
  children first, and a parent reads the wrappers of its children. The
  sixteen register-file slices share one library. Libraries are compiled by
  clang at -O0, except the register-file slice, which is compiled at -O1.
* The testbench is built around the top's glue (``ooe_core``) and the
  wrapper of each unit, and links every library.

A library is evaluated through DPI calls from its wrapper: every change of
an input runs its combinational update, and every edge of its clock input
runs its sequential update. Every unit runs on the engine clock after the
engine gate, so the libraries step together.

We built the 30 libraries and the testbench on this tree, on a machine
shared with other jobs (load average 13 to 22 on eight cores):

* 14 libraries were built one at a time by their own make targets
  (``build/gate/libs/<module>.stamp``) while the units were still being
  synthesized, from the same module text that the split later wrote. The
  other 16 and the testbench took 1,598 s with two jobs, and no process of
  that build passed 1.2 GB resident.
* The load queue (91,132 cells) is the largest library. Its Verilator run
  took 304 s and 2.1 GB, the most of any library, and with its C++ it took
  514 s.
* The testbench, with the glue and every library linked, is one executable
  of 115 MB. Verilator reports 137 UNOPTFLAT warnings on it, each on a
  combinational path that runs through the wrappers.

Black-box port widths
~~~~~~~~~~~~~~~~~~~~~

The top is synthesized with its units black-boxed (section Engine timing),
and each black box must have the port widths of its own instance's
parameters. Two instances differ from their module's defaults:

* IQ1 (``u_iq1``, ``NUM_PORTS`` 3 against a default of 2), whose third port
  is the DIV port (``issue_valid[4]`` of the top);
* MQ and its VIQ slice (``u_mq``, ``u_mq_viq``, ``DEPTH`` 20 against a
  default of 24).

Slang imports a black box at its module's default parameters, whatever the
instance sets. The earlier runs read the top that way, so the linked
netlist kept only the first two of IQ1's issue and select ports, and MQ's
row nets were four rows wider than its ports. OpenSTA reported 26 ports
whose width differed from the net that they were linked to. The DIV port's
paths were not timed, and a divide could not issue in the gate-level runs.

The top is now read by Yosys's own front end, and its black boxes are made
after the hierarchy pass from the modules that it derives
(``syn/ooe_core_boxes.tcl``). The units are still read by slang, and their
netlists were not synthesized again. In the run of section Results of the
engine timing, OpenSTA reports no port whose width differs from its net.
The top's netlist connects ``issue_valid[4:2]`` to IQ1's three issue ports,
and the unit map that the link step writes is the same as before.

IQ1's third port is now timed. We took the worst path through each pin
group of that port with ``report_checks -through`` on the linked netlist of
that run, in OpenSTA with the same libraries and constraints. This query is
not part of a make target.

==============================  ==========  ==================================================================
pins of IQ1's third port        slack (ps)  worst path
==============================  ==========  ==================================================================
``select_inhibit[2]``           +570.3      ``u_retire.flush_valid`` in the commit unit, through the
                                            integer cluster, the glue, IQ1's matrix and the glue
                                            again, to ``u_csr.predicted_count_reg`` in the commit unit
``select_valid[2]``             +909.4      ``u_retire.flush_valid`` to the governor's ``throttle_level``
``issue_valid[2]``              +1,528.2    ``u_retire.flush_valid`` to the DIV operand register of the
                                            bypass (``g_port[4].operand1_reg``)
``issue_mop``, third slot       +2,191.7    IQ1's ``issue_mop`` register to the reorder buffer's
                                            ``window_done_reg``
``issue_br_mask``, third slot   +2,472.2    ``u_retire.flush_valid`` to the bypass's ``g_port[4].ex_valid_reg``
``issue_vector``, third slot    +2,644.6    the tag pool's ``tag_clear`` to the bypass's
                                            ``g_port[4].ex_vector_reg``
==============================  ==========  ==================================================================

No constrained path passes the third port's ``select_own_valid``,
``select_dst_preg``, ``issue_own_valid`` or ``issue_own_tag``. The worst
path of the engine does not pass IQ1's third port.

Results of the gate-level runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make -j2 test-gate GATE_TIMEOUT=1200`` printed ``test-gate: 1 passed, 1
failed``. It ran on the netlist of the earlier ``make synth-core`` runs,
before every black box took its instance's parameters (section Black-box
port widths).

======================  ======  =================================================
run                     result  what it did
======================  ======  =================================================
``gate-reset``          pass    every control output known in each of the 16
                                cycles after reset, 20 data outputs still unknown
                                in the first cycle
``gate-program``        fail    ``irq_mem_burst`` did not finish within 1,200 s
======================  ======  =================================================

The Icarus build of ``gate-reset`` took 671 s with its run, in ``make
gate-reset`` before ``make test-gate``, and 13.0 GB at most. When the
time-out stopped ``gate-program``, its commit log held 70,080 retired ops
of the program's about 113,000. The log is buffered, so more may have
retired, and the run's own output was lost with the process.

To see how fast the netlist runs, we started the same testbench with the
same plusargs and ``+max_cycles=15000``. It ran the 15,000 cycles in 473 s
(32 cycles a second) and retired 19,917 ops. The ISA model and the
testbench checkers reported no error in them, and the run ended on the
cycle limit. That run shared the machine with ``make test-gate``. At 42 to
58 retired ops a second, the two rates seen, ``irq_mem_burst`` needs 32 to
45 minutes, more than the default ``GATE_TIMEOUT`` of 1,800 s. It has not
been run to its end, and its commit trace has not been compared with Spike.

On the current netlist, ``make gate-program GATE_TIMEOUT=3600`` rebuilt only
the testbench, because only the glue changed. ``irq_mem_burst`` finished in
2,131 s (69,160 cycles, 113,061 trace slots), and the testbench printed
``TEST PASSED`` with the ISA model checking every retired op. The target
then failed (``gate-program: irq_mem_burst commit trace differs from
Spike``). At op 10,288, right after the program sets ``mie`` and
``mstatus.MIE``, Spike enters the trap handler, while the engine's
interrupts come from the testbench's interrupt source and none was raised
there. The test list gives ``irq_mem_burst`` no Spike comparison, and
``gate-program`` now follows the test list, as the RTL runs do, and waits up
to 3,600 s by default. ``make gate-program`` with those rules passed on the
same netlist: ``irq_mem_burst`` ran its 69,160 cycles (113,061 trace slots,
8 interrupts, 654 AXI reads and 89 AXI writes) in 2,237 s, and the
testbench printed ``TEST PASSED`` with the ISA model checking every retired
op. ``gate-reset`` has not been repeated on the current netlist, so ``make
test-gate`` has not been run as a whole on it.

What was run and what was not
-----------------------------

Run for the figures in this note:

* ``make synth-<unit>`` for every unit of ``syn/units.txt`` except
  ``iq_int1``, ``iq_mem`` and ``lsu``, one or two at a time with
  ``SYN_CORES=2`` and ``TMPDIR=/tmp``. The parents with black boxes were
  timed with their children's netlists by the make target, except
  ``iq_int1`` and ``iq_mem`` (see the note under the results table);
* ``make synth-<unit>`` again, with ``SYN_CORES=1``, for ``regfile_slice``,
  ``lq_order_check``, ``iq_int0_matrix``, ``iq_int0_payload`` and
  ``load_queue``, which gave the figures of the table again, and with
  ``SYN_NETLIST_ONLY=1`` for ``sq_forward``, ``iq_int0``, ``scoreboard``,
  ``tag_pool``, ``viq_int``, ``viq_mem``, ``sq_drain_merge``, ``front``,
  ``commit``, ``int_cluster``, ``store_queue``, ``iq_int1``, ``iq_mem``,
  ``dcache``, ``int_mul``, ``sq_window``, ``store_set``, ``cgt``,
  ``governor``, ``dcache_mshr`` and ``lap``;
* ``make synth-core SYN_CORE_PARTIAL=1`` with up to 26 units missing, while
  the units were synthesized, and then ``make synth-core`` with every unit
  linked, both with the top read by slang (section Engine timing, Earlier
  runs);
* ``make gate-reset`` on the linked netlist;
* every unit but ``lsu`` again from a clean build folder, by ``make
  synth-<unit> SYN_NETLIST_ONLY=1 SYN_CORES=1``, two at a time, and then
  ``make synth-core`` with the top read by slang, which gave the same
  figures again;
* ``make gate-reset`` and ``make test-gate GATE_TIMEOUT=1200`` on that
  netlist, with the libraries and the testbench built as in section Unit
  libraries (section Gate-level runs);
* ``make synth-core`` with every black box at its instance's parameters, on
  the unit netlists above, and the OpenSTA query of the paths through IQ1's
  third port on its linked netlist (sections Results of the engine timing
  and Black-box port widths);
* ``make gate-program GATE_TIMEOUT=3600`` on that netlist, and ``make
  gate-program`` again after it took the test list's Spike column (section
  Results of the gate-level runs);
* ``make pnr-scoreboard`` and ``make pnr-sq_forward`` with
  ``NUM_CORES=2``, each to a database that passes every sign-off check.
  ``sq_forward`` was first run at 45% utilization, which the pin placer
  stopped (section Pin-limited units);
* ``make pnr-sq_drain_merge`` with ``SYN_CORES=2`` on fd7de24, to a
  database that passes every sign-off check;
* ``make pnr-summary`` on the scoreboard and ``sq_forward``;
* ``make pnr-viq_mem``, stopped in the second pass of the detailed router;
* the steps of ``make pnr-iq_int0``, ``make pnr-iq_int1`` and ``make
  pnr-iq_mem`` at 45% utilization, up to the pin placer, which stopped each
  (section Parent units), and the flow's first Yosys step for the other
  units of the pin table, to count their port bits;
* a flat synthesis of the engine, stopped after 25 minutes in Yosys's
  generic optimization, before any mapping, when the machine ran short of
  memory;
* the data cache's old RTL, with its tags in flops, by ``make synth-dcache``,
  stopped after 13 minutes, about 9 of them in ABC mapping 95,586 gates.

Run earlier, on older RTL:

* ``make gate-reset`` on the netlist linked before the LAP, predict-stage and
  load-queue changes;
* ``make pnr-tag_pool`` with ``NUM_CORES=2`` on b9f3add, to a database that
  passes every sign-off check;
* ``make test-flop-hold`` with the read_verilog front end on f325da5, before
  the rename checkpoints were gated (about 60 minutes beside a CI run, most
  of it in Verilator), and again on aa26ea2, after the gating;
* ``make synth-lsu`` (134,381 cells);
* ``make pnr-regfile_slice SYN_PARAMS="SLICE_W=1"`` into the second pass
  of the detailed router.

Not run:

* ``make synth-lsu`` on the current RTL;
* ``make pnr`` as a whole, and ``make pnr-<unit>`` to its end on any unit
  but the four above. ``make pnr-sq_window`` was started on fd7de24 after
  ``sq_drain_merge`` and was in its detailed router, with no report, when
  these notes were written;
* a layout of any parent beyond its floorplan, and of any unit at the
  utilization given for pin-limited units except ``sq_forward`` and
  ``sq_drain_merge``;
* ``make pnr-scoreboard`` on its current RTL;
* ``make gate-reset`` on the netlist linked with every black box at its
  instance's parameters, and a gate-level run of any program with a divide;
* ``make test-flop-hold`` on the current RTL;
* ``make pnr-tag_pool`` on its current RTL;
* a comparison run without ``-noabc`` on ASAP7.
