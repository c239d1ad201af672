===================================
Synthesis, layout and netlist tests
===================================

The block is taken through the stock OpenROAD flow on ASAP7 one unit at a
time. The whole 16-SM block would be millions of cells, and the slang
frontend emits one module per instance, so the node would be mapped
sixteen times. Every unit is therefore synthesized and laid out as its
own top level from one flow configuration (``syn/config.mk``) and one
SDC (``syn/imd.sdc``), at one clock of 533 MHz (1,875 ps). The netlists
of the 4-SM, 64 KiB build are then stitched with the logic of the node
and the top level into one netlist of the block. That netlist is started
from X, timed across the unit boundaries and run through the top-level
testbench.

None of these targets runs in CI. You need the OpenROAD flow scripts,
named by the environment variable ``FLOW_HOME``. The start from X needs
Icarus Verilog 13, and the netlist tests need Verilator. A missing tool,
netlist, library or report fails the target.

=========================== =============== =============================== ==========================================
Make target                 Build           Writes                          Fails when
=========================== =============== =============================== ==========================================
``make synth``              16 SMs, 256 KiB ``build/syn``                   the flow fails, or a report or one of its
                                                                            sections is missing
``make pnr``                4 SMs, 64 KiB   ``build/pnr``                   a unit's layout does not finish, or it
                                                                            has an unrouted net, a DRC violation,
                                                                            negative slack or a clock spread over
                                                                            the skew allowance, or is too large to
                                                                            lay out whole
``make gate-netlist``       4 SMs, 64 KiB   ``build/gate/imd_top.v``        a unit netlist is missing or older than
                                                                            the RTL, or a port differs between the
                                                                            glue and a unit netlist
``make timing-block``       4 SMs, 64 KiB   ``build/gate/timing_block.txt`` a slack is missing or negative
``make xstart``             4 SMs, 64 KiB   ``build/xstart``                a checked control output is X or Z after
                                                                            reset
``make xstart-top``         4 SMs, 64 KiB   ``build/xstart``                as ``make xstart``
``make gate-test``          4 SMs, 64 KiB   ``build/gate_test``             the build fails or the test fails against
                                                                            the reference model
=========================== =============== =============================== ==========================================

Units
=====

A unit is named by the suffix of its make targets (for example
``make synth-target`` and ``make pnr-scope``).

============== ==================== =================== =========================================
Unit           Top module           Instances at 16 SMs Notes
============== ==================== =================== =========================================
``req_agent``  ``imd_req_agent``    16                  laid out as seven parts
``target``     ``imd_target``       16                  contains the atomic unit and the
                                                        transaction barriers, laid out as parts
``req_router`` ``imd_router``       1                   one port per SM, 2 channels, multicast
``rsp_router`` ``imd_rsp_router``   1                   ``imd_router`` with one channel and the
                                                        response flit
``ctrl``       ``imd_ctrl``         1
``scope``      ``imd_scope``        16
``txbar``      ``imd_txbar``        in the target
``bulk``       ``imd_bulk``         16
``mcast``      ``imd_mcast``        in the request      synthesized alone with its default flit
                                    router              type
``cbar``       ``imd_cbar``         1
``exit``       ``imd_exit``         1                   laid out only
``lmem_mux``   ``imd_lmem_mux``     16                  the node's local port merge, laid out
                                                        only
============== ==================== =================== =========================================

The request router takes its port count and channels as top-level
parameters from the flow. The response router needs the wrapper
``syn/imd_rsp_router.sv``, because a type parameter cannot be set from
the flow, and the wrapper ties off the channel ports that one channel
leaves unused. The multicast stage synthesized alone carries the whole
request flit, while the request router instantiates it with a 16-bit
buffer row number as its flit, so its own figures describe a larger
stage than the one in the design.

Clock and port constraints
==========================

The SDC sets one clock and gives every port other than the clock a
maximum and a minimum delay, a driving cell or a load.

======================= ======================= ==========================================
Constraint              Value                   Meaning for the unit
======================= ======================= ==========================================
``clk_period``          1,875 ps                533 MHz
Input delay, maximum    30% (562.5 ps)          an input can be used from 562.5 ps after
                                                the edge, which leaves 1,312.5 ps to the
                                                capturing register, setup included
Input delay, minimum    −18 ps                  an input may change from 18 ps before the
                                                edge
Output delay, maximum   80% (1,500 ps)          every output must arrive within 375 ps
                                                (20%) of the edge
Output delay, minimum   −32 ps                  every output must hold until 32 ps after
                                                the edge
Driving cell            ``BUFx2_ASAP7_75t_R``   every input but the clock, at 5 ps input
                                                slew
Load                    5.94 fF                 every output
======================= ======================= ==========================================

A unit drives its outputs by 20% of the period and may take its inputs
from 30%, so a crossing between two units leaves a tenth of the period
(187.5 ps) for the wires and the clock skew between them. An output that
comes straight from a flop meets this easily. An output that goes
through logic must fit that logic in 375 ps.

The minimum delays cover hold on a crossing from both ends. The
receiving unit checks its inputs against the earliest change that the
driving unit is held to, less the clock skew between the two units:

============================== ======== ==========================================
Figure                         Value    Source
============================== ======== ==========================================
Least clock-to-output          32 ps    ``DFFHQNx1_ASAP7_75t_R`` at the fast
(``flop_clock_to_output``)              corner, 5 ps clock slew and 0.72 fF, the
                                        least of the platform's flops
Skew allowance (``unit_skew``) 50 ps    above the largest clock latency spread of
                                        the unit layouts at the fast corner (41.5
                                        ps after clock-tree synthesis, 31.8 ps
                                        routed), with room for larger units
Minimum output delay           −32 ps   minus the least clock-to-output
Minimum input delay            −18 ps   least clock-to-output less the skew
                                        allowance
============================== ======== ==========================================

An output that comes from a flop holds for at least its clock-to-output
time, so it needs no hold buffer unless its flop is clocked earlier than
the unit's reference register. The inputs carry the rest, and the
layout's hold repair adds delay before every input register. The driving
cell is the platform's smallest usable buffer, at the least slew of its
Liberty table. The timer adds only the part of its delay that the load
causes, so the minimum input delay stays the time at which the driver
changes. The load is four flop data pins (0.62 fF each at the fast
corner) and 20 um of signal wire at the platform's 0.173 fF/um.

The clock latency spread of a unit is the difference between the latest
and the earliest clock arrival at its registers. A unit laid out alone
must keep it within the skew allowance, and the top level must keep the
latency of any two registers of different units within it.

The SDC checks itself. After the port constraints are set, it writes
them back from the timer and stops the flow unless every data input has
a driving cell and a minimum delay, every output has a load and a
minimum delay, and the latest minimum input delay plus the skew
allowance is no later than the earliest output hold. A port that a later
command overrides is checked as well. The check runs wherever the SDC is
read, so synthesis (``make synth``, ``make pnr-synth-<unit>``) and
``make timing-block`` fail on constraints whose ends do not agree. On
success the flow log prints one line per unit (for example ``sdc: port
ends of imd_cbar agree on 361 inputs and 12 outputs``).

The target's bank grant loop is the one exception. Its offer, grant and
entering-operation ports are named in ``syn/imd.sdc`` with a split of
their own, which the target document gives under Grant loop budget.

The flow hands ABC the value of the first line that sets
``clk_period``, so the variable must keep that name.

Every port delay is referenced to the clock pin of one of the unit's
registers rather than to the clock edge. In the chip the register on the
other side of a port is clocked from the same tree, so after clock-tree
synthesis both ends of a port path see the tree's insertion delay.
Against the ideal edge, every input register would fail hold by that
insertion delay. Before the tree is built the pin sits on the edge, so
timing before placement is the same either way.

Recovery and removal checks are left out of every timing before
placement, because the reset net stays unbuffered until placement.
Figures before placement therefore cover data pins only.

Synthesis
=========

``make synth`` synthesizes every unit of the default build (16 SMs,
256 KiB, 32 banks, 64 trackers, every feature) and times each netlist at
the slow corner. The target is synthesized as its parts
(``TARGET_PARTS`` in ``syn/pnr.mk``), because the whole target takes
longer than an hour. You can run one unit with ``make synth-<unit>``, and
``SYNTH_UNITS`` sets the list. The flow's work folder is ``build/syn``,
and each unit's logs are under ``build/syn/logs/asap7/imd/<unit>``. Each
unit's flow runs with one job, because its rule for the netlist names two
files and a parallel make would start the Yosys step twice, but
``make -j`` runs several units at once.

Yosys reads the RTL with ``read_slang`` (``SYNTH_HDL_FRONTEND = slang``).
``SYNTH_ARGS = -noabc`` leaves the mapping to the flow's own ABC pass.
Modules above 20,000 NAND2 areas (``SYNTH_MINIMUM_KEEP_SIZE``) are kept
and the rest are flattened into their parents, because slang gives every
instance its own module and each kept module costs one ABC start-up. The
submodules of the target and the parts of the request agent carry the
``keep_hierarchy`` attribute and are kept whatever their size, because
the target mapped as one flat module does not finish in ABC.

The define ``IMD_ASAP7_MACROS`` switches the RAM wrappers to the
platform macros. Simulation and ``make elab`` use the wrappers'
behavioural models, in which a read returns its word one cycle later and
the output holds until the next read.

================== ========================================= ==============================================
Wrapper            Use                                       Macro
================== ========================================= ==============================================
``imd_sram_1rw``   one per bank                              one ``fakeram7_2048x39``
``imd_sram_1r1w``  response slots and context queues         ``fakeregfile_64x64`` columns
                                                             (``fakeregfile_128x64`` at 128 trackers)
``imd_sram_1r1w``  the two banks of each router output       ``fakeregfile_32x46`` columns
                   buffer
================== ========================================= ==============================================

``syn/timing.tcl`` times each netlist in OpenSTA without wire
parasitics. It writes the worst setup slack and its path at the slow
corner (WC) and the worst hold path at the fast corner (BC) to
``synth_timing.txt``. ``syn/table.py`` then prints one row per unit from
that report and the Yosys statistics (``synth_stat.txt``), and fails if a
report or a section is missing. Cells exclude the RAM macros, and RAM
bits count the macros' capacity. The sum over the block multiplies each
unit by its instances. The transaction barriers and the multicast stage
are inside the target and the request router, so they are not added
again. The glue in the node and the top level is not in the sum.

The README gives the synthesis table of ``make synth``. The target and
request agent documents give their parts, and the router document gives
the routers.

Layout
======

``make pnr`` takes the 4-SM, 64 KiB build (32 banks, 64 trackers, every
feature) from synthesis to the final report at the slow (WC) and fast
(BC) corners. It passes ``SYNTH_BUILD=4sm_64k`` to the flow, which
selects the build's defines and gives the routers and the multicast
stage 4 ports. Every unit has its own flow variant under ``build/pnr``,
and the rules are in ``syn/pnr.mk``.

=========================== ===================================================================
Make target                 Runs
=========================== ===================================================================
``make pnr``                every unit of ``PNR_UNITS``, then the table of results of all of them
``make pnr-<unit>``         one unit through the whole flow (for example ``make pnr-scope``)
``make pnr-synth-<unit>``   the synthesis step alone, whose netlist the netlist checks use
``make pnr-timing-<unit>``  the synthesis step and the timing before placement
=========================== ===================================================================

A unit above about 60,000 cells needs more memory than a 24 GB build
machine has, so it must be laid out as its submodules. ``make pnr``
fails on every unit listed in ``PNR_TOO_LARGE`` until it is split. No
unit is listed today.

The target is laid out as its kept submodules (``TARGET_PARTS``), each
as its own top level from the same configuration and SDC:
``target_banks``, ``target_ingress``, ``target_flit_ordered``,
``target_flit_bulk``, ``target_flit_own``, ``target_rsp_ordered``,
``target_rsp_own``, ``target_bulk``, ``target_arb``, ``target_core``,
``target_merge``, ``atomic``, ``target_lrsp_slots``,
``target_lrsp_lanes``, ``target_warp_load``, ``target_warp_head`` and
``target_warp_picks``, with the transaction barriers as ``txbar``. The
wrappers under ``syn/`` set the queue and entry types of the parts that
need them.

The request agent is laid out in the same way as the parts of
``PNR_REQ_AGENT_PARTS``: ``req_coalesce`` (with the lane check),
``req_image``, ``req_gather``, ``req_reassemble``, ``req_tracker``,
``req_send`` and ``req_done``. Each is one module of the agent that
carries the ``keep_hierarchy`` attribute and needs no wrapper. The lane
images are a part of their own because the coalescer with them is past
60,000 cells.

The exit unit and the node's local port merge are laid out as units of
their own. The logic of the target and the request agent that belongs to
no part, the rest of the node's glue and the reset synchronizer are not
laid out.

``make pnr`` lays out every unit even after one has failed, and then
prints the table of all of them, so one run shows every miss. A unit
counts only with the mark that ``make pnr-<unit>`` writes under
``build/pnr/finished`` when the flow has finished, which each run removes
before synthesis. Reports that an earlier run of a unit left behind are
therefore never read as a result.

Floorplan
---------

The floorplan is set per unit in ``syn/config.mk``. Units run at 40%
utilization, and units with many ports for their logic run lower,
because the pins need about one micron of die edge per nine ports. A
unit's utilization is set near the highest that its ports allow, up to
40%, because a larger die than the pins need only lengthens the wires
and the clock tree. The detailed router's memory grows with the die, so
the units whose die is set by their pins (``UNIT_PINS_TWO_LAYERS``)
place their pins on two metal layers at each edge (M4 and M6 on the top
and bottom, M5 and M7 on the sides), which fits about twice the pins per
micron, and their dies are sized to match. Every RAM macro has a 2 um
halo.

The flow routes with four threads (``PNR_THREADS``). The thread count
changed little of the memory: on the coalescer's earlier die of 20%
utilization the detailed router reached 20 GB with eight threads and
19 GB with four. A whole ``make pnr`` still needs the machine to itself.

The 32 bank macros of ``target_banks`` (20 by 167 um each) are placed by
``syn/imd_target_banks_macros.tcl`` on a fixed die of 490 by 388 um, in
two rows of eight pairs. The pins of a macro are on one long edge, so the
two macros of a pair face each other across a 14 um channel that holds
their drivers and hold buffers. The flow's macro placer packs the macros
with only their halos between them, which leaves no rows beside the pins
for the hold buffers.

The routers' input buffer and output bank macros are placed by
``syn/imd_router_macros.tcl``, which serves both routers because it
reads the ports and flit columns from the design. Each
``fakeregfile_32x46`` is 6.08 by 16.8 um with every pin on its left
edge. Every input bit that is written into an input buffer macro needs a
hold buffer, because the macro's 50 ps hold exceeds the minimum input
delay, so these buffers crowd the macro pins. The crossbar moves
bit k of an input buffer only to bit k of an output bank, so each flit
column of 46 bits gets a strip of its own. A strip stacks six facing
pairs of macros. The two banks of each output form a pair, and so do the
input buffers of ports 0 and 1 and of ports 2 and 3. The input pairs sit
in the middle, with the outputs of ports 0 and 1 below them and those of
ports 2 and 3 above, so every output bank is near a die edge. The left
macro of each pair is mirrored, so both face a 14 um channel that holds
their drivers, hold buffers and tie cells. Neighbouring strips stand back
to back with one 4 um halo between them, and the array is centered in
the core with about 10 um of rows on every side for the port buffers and
the output link registers.

=================================== ======= ============= ===============
Unit                                Macros  Strips        Die (um)
=================================== ======= ============= ===============
Response router (``rsp_router``)    84      7 of 6 pairs  232.2 by 128.16
Request router (``req_router``)     96      8 of 6 pairs  262.44 by 128.16
=================================== ======= ============= ===============

Hold is repaired to a 20 ps margin rather than 0, because the routed
parasitics take the last fraction of a picosecond back on the reset
removal check at the slow corner. Every register that an input loads
needs about 60 ps of hold delay, because inputs may change 18 ps before
the clock. ``syn/pnr_repair.tcl`` therefore lets the repair after
clock-tree synthesis and after global routing add hold buffers up to
half the unit's instance count, where the resizer stops at 20% by
default.

Pass criteria
-------------

After the flow's final report, ``syn/pnr_corners.tcl`` writes the routed
net count, the setup and hold slack at each corner and the clock latency
spread at the fast corner. ``syn/pnr_table.py`` prints one row per unit
from that report, the detailed router's DRC count (``5_2_route.json``)
and the final area (``6_report.json``). A unit without its finished mark,
or with a report or a line missing, gets a ``FAIL`` row that says why.
Every other unit is marked ``FAIL`` unless every net is routed, the
router reports no DRC violation, no setup or hold slack is negative at
either corner and the clock latency spread is within the skew allowance
of ``syn/imd.sdc``. The table fails if any row is ``FAIL``.

Layout results
--------------

The README gives the cells, the worst slack at each corner and the
result of every unit laid out with the present RTL and SDC. The table
below gives the rest of their ``make pnr`` rows. TNS is the total
negative setup slack and the clock skew the clock latency spread at the
fast corner, both in ps.

The rows of ``exit``, ``bulk``, ``target_merge`` and ``req_send`` were
routed with eight threads, before ``PNR_THREADS`` lowered the count, and
the rows of ``target_arb`` and ``txbar`` are of their earlier dies of
10% and 25% utilization.

====================== ================ ==== ========= ======= ========== =========== =========== ==============================
Unit                   Nets routed      DRC  WC TNS    BC TNS  BC clock   Core area   Utilization Make target
                                                               skew       (um²)
====================== ================ ==== ========= ======= ========== =========== =========== ==============================
``cbar``               268 of 268       0    0.0       0.0     2.8        405         7.6%        ``make pnr-cbar``
``exit``               455 of 455       0    0.0       0.0     4.6        86          55.5%       ``make pnr-exit``
``bulk``               41,068 of 41,068 0    0.0       0.0     32.2       21,038      26.8%       ``make pnr-bulk``
``target_merge``       13,296 of 13,296 0    0.0       0.0     18.1       3,564       45.1%       ``make pnr-target_merge``
``req_send``           16,362 of 16,362 0    0.0       0.0     15.7       4,387       47.2%       ``make pnr-req_send``
``ctrl``               25,210 of 25,210 0    0.0       0.0     24.8       8,201       33.6%       ``make pnr-ctrl``
``target_lrsp_lanes``  22,347 of 22,347 0    0.0       0.0     19.9       7,201       40.9%       ``make pnr-target_lrsp_lanes``
``target_lrsp_slots``  15,941 of 15,941 0    0.0       0.0     16.6       5,330       42.7%       ``make pnr-target_lrsp_slots``
``target_bulk``        3,345 of 3,345   0    0.0       0.0     12.3       1,017       42.3%       ``make pnr-target_bulk``
``target_arb``         13,469 of 13,469 0    −136.9    0.0     7.1        9,899       12.7%       ``make pnr-target_arb``
``atomic``             15,322 of 15,322 0    0.0       0.0     20.3       6,144       27.7%       ``make pnr-atomic``
``txbar``              9,822 of 9,822   0    −209.0    0.0     17.3       5,213       26.1%       ``make pnr-txbar``
``mcast``              998 of 998       0    0.0       0.0     11.4       1,374       9.9%        ``make pnr-mcast``
``req_done``           5,025 of 5,025   0    0.0       0.0     31.8       23,050      2.7%        ``make pnr-req_done``
``req_tracker``        8,382 of 8,382   0    0.0       0.0     15.2       2,893       42.4%       ``make pnr-req_tracker``
``scope``              7,628 of 7,628   0    0.0       0.0     18.9       4,273       21.4%       ``make pnr-scope``
====================== ================ ==== ========= ======= ========== =========== =========== ==============================

Stitched netlist
================

``make gate-netlist`` joins the unit netlists of the 4-SM, 64 KiB build
into one gate-level netlist of ``imd_top``, written to
``build/gate/imd_top.v``. The units are the netlists that
``make pnr-synth-<unit>`` writes for the request agent, target, bulk
engine, scope unit, both routers, control unit and cluster barrier.
``make gate-netlist`` does not synthesize them itself. It fails if one
of them is missing or older than the RTL, and you then run
``make pnr-synth-<unit>`` for that unit.

The glue is the top level's and the node's own logic: the local memory
multiplexer (``imd_lmem_mux``), the exit unit (``imd_exit``) and the
reset synchronizer.
``dv/gate/imd_glue.tcl`` maps it with a plain Yosys synthesis of
``imd_top``, not with the flow. The RTL is read with ``read_slang`` at
the build's defines, every unit instance becomes a black box that keeps
its ports, and the rest is mapped to the ASAP7 RVT cells with the
slow-corner Liberty files, the flow's dont-use list and its tie cells.
Each node keeps a module of its own. The glue is not constrained here,
and ``make timing-block`` times it.

``dv/gate/imd_stitch.py`` then checks every black box against its unit
netlist and fails unless each port has the same name, direction and
width in both. A port that the unit netlist lacks is accepted only when
the glue ties it off or leaves it open, and that connection is dropped.
This applies to the channel ports of the response router, which
``syn/imd_rsp_router.sv`` ties off inside. Every module of a unit
netlist is renamed with the unit as a prefix (for example
``target__imd_target``), so that submodules of different units cannot
clash, and each black box is pointed at its renamed unit top. The script
prints the cells, flops and macros of each unit and of the glue.

The table is from ``make gate-netlist``. The rows marked earlier are of
an earlier RTL of the target, the bulk engine and the glue, and they are
the only figures of those netlists.

======================================== ====== ========== ======== ======
Part                                     Copies Cells      Flops    Macros
======================================== ====== ========== ======== ======
Request agent (``imd_req_agent``)        4      205,555    25,748   11
Target (``imd_target``), earlier         4      419,931    43,156   32
Bulk engine (``imd_bulk``), earlier      4      31,959     5,907    0
Scope unit (``imd_scope``)               4      6,573      889      0
Request router (``imd_router``)          1      36,154     3,548    96
Response router (``imd_rsp_router``)     1      24,741     2,252    84
Control (``imd_ctrl``)                   1      14,696     2,508    0
Cluster barrier (``imd_cbar``)           1      143        16       0
Glue, earlier                            1      62,583     14,238   0
Whole block, earlier                            2,794,389  325,362  352
======================================== ====== ========== ======== ======

The cells, flops and macros of a unit are for one copy. Cells exclude
the RAM macros, and flops are counted among the cells.

Timing across unit boundaries
=============================

Each unit is timed alone against the port delays of the SDC. Where
every unit meets them, a path that crosses a unit boundary fits in one
period with a tenth to spare, unless glue between the units adds delay
of its own. ``make timing-block`` checks this on the stitched 4-SM
netlist of ``make gate-netlist``. It runs ``syn/timing_block.tcl`` in
the flow's OpenROAD with the flow's libraries for both corners, and
reads the netlist with its hierarchy and ``syn/imd.sdc`` on the block's
ports. The nets inside every unit are marked dont-touch, and the flow's
repair (``repair_design -pre_placement``) then buffers the nets of the
glue, which Yosys mapped without any fanout or slew limit. These include
every net between units and its loads inside them. The unit cells are
left free, because the repair leaves the dont-touch loads of a net out
of its buffer tree, so a unit cell that drives such a net can be sized.

A path through any port of a unit instance is a crossing, and it is
timed end to end, from the register in one unit to the register in the
next. The clock is ideal and there are no wire parasitics. Recovery and
removal checks are left out, because the reset nets inside the units are
not buffered before placement.

The report ``build/gate/timing_block.txt`` begins with the worst setup
slack at the slow corner (WC) and the worst hold slack at the fast corner
(BC), over the whole block and over the crossings alone. The four paths
follow in full, and then the worst crossing into each of the 200 worst
endpoints at each corner. The target fails if a slack is missing or
negative.

``TIMING_BLOCK_EMPTY`` lists nodes whose modules keep only their ports
(for example ``make timing-block TIMING_BLOCK_EMPTY="1 2 3"``), and the
report names them. Every emptied node holds the same unit netlists as
node 0, but its paths, and its loads on the nets that the control unit
and the top level send to every node, are not timed. The whole block
needs about 18 GB, more than a shared 24 GB build machine can spare, so
you should empty nodes 1 to 3.

The results below are from ``make timing-block TIMING_BLOCK_EMPTY="1 2 3"``
on an earlier RTL, the only run of the target, so they cover node 0,
both routers, the control unit and the cluster barrier.

.. list-table::
   :header-rows: 1
   :widths: 22 12 33 33

   * - Check
     - Slack
     - Start
     - End
   * - Setup at WC, whole block and crossings
     - −1,639.5 ps
     - transaction barriers, ``busy_o`` register
     - target warp head, ``plain_banks_o`` register
   * - Hold at BC, whole block
     - +3.6 ps
     - request agent, write pointer of the walk FIFO
     - request agent, write address of the FIFO's RAM macro
   * - Hold at BC, crossings
     - +3.6 ps
     - request agent, ``link_flit_o`` register of the send stage
     - request router, write data of an input buffer macro

The worst setup path lies inside the target's netlist, from the
transaction barriers through the target's own logic and its arbiter into
its warp head. All 200 crossings listed in the report start at the same
register, so the worst crossing between the other units is hidden behind
them.

Starting from X
===============

``make xstart`` starts the synthesized netlist of each unit from X in
Icarus Verilog 13 and checks that it leaves reset with every control
output known. ``make xstart-<unit>`` runs one unit (for example
``make xstart-scope``), and ``XSTART_UNITS`` sets the list. The netlist
is the 4-SM one of ``make pnr-synth-<unit>``, which runs first, so the
flow synthesizes the unit again only if the RTL has changed. The cells
are simulated with the ASAP7 RVT models of the flow (under
``platforms/asap7/verilog/stdcell`` in ``FLOW_HOME``), and the RAM
macros with the models in ``dv/gate/imd_macros.v``. The pin names,
directions and widths of those models are those of the platform's
Liberty files for the four macros.

Every flop starts unknown. The unit's testbench in ``dv/gate`` holds
reset for 5 cycles with every input idle (valids low, readies high, no
cluster live), releases it between clock edges, and fails on the first
X or Z bit of a control output in the first cycle after reset or in the
64 idle cycles after it. Each testbench lists the outputs it checks:
valids, readies, requests, starts, busy and idle flags, the APB ready,
error and interrupt, and the cluster maps that the control unit drives
to every node. Data that goes with a valid is not checked. An output
whose width differs from the testbench's fails the unit, because Icarus
would pad or cut it with only a warning.

``make xstart-top`` starts the stitched netlist from X in the same way,
with the testbench ``dv/gate/imd_xstart_top_tb.sv``. Every input is idle,
and the testbench checks the block's control outputs, the valids and
credits on both sides of the links between the nodes and the routers,
the cluster maps, remote share and error injection that the control unit
sends the nodes, and the arrivals and releases of the cluster barrier.
These are read at the unit instances, whose port names the stitched
netlist keeps. Icarus takes about 9 KB for each cell instance, so
``make xstart-top`` first writes ``build/gate/imd_top_gates.v``, in which
``dv/gate/imd_inline.py`` has replaced each standard cell with the gates
and UDPs of its flow model. The timing section of each model is left
out, the model's output buffer is dropped where it only repeats an
internal net, and the UDPs that flag an unknown clock are tied to X,
which is the only value they hold while the clock is known. The compile
still takes about 10 GB, so you should run it alone on the build
machine.

The flops without reset hold data and masks that are loaded together
with a reset valid or busy flag (the parked waits of the transaction
barriers, the stage flits and destination masks of the multicast stage,
and the packet buffer, command check stage and copy descriptors of the
bulk engine).

The results below are from ``make xstart`` and ``make xstart-top`` on an
earlier RTL, with the cells and flops of ``make pnr-synth-<unit>``. They
are the only runs of either target.

============================================ ========== ========== ========== ============== ======
Unit                                         Cells      Flops with Flops      Control        Result
                                                        reset      without    outputs
                                                                   reset      checked
============================================ ========== ========== ========== ============== ======
Cluster barrier (``imd_cbar``)               143        16         0          3 (12 bits)    pass
Scope unit (``imd_scope``)                   6,173      807        0          12 (140 bits)  pass
Control (``imd_ctrl``)                       14,060     2,504      0          6 (372 bits)   pass
Transaction barriers (``imd_txbar``)         9,097      147        1,249      7 (133 bits)   pass
Multicast stage (``imd_mcast``, 4 ports)     5,304      60         1,476      7 (72 bits)    pass
Bulk engine (``imd_bulk``)                   33,542     238        5,261      10 (39 bits)   pass
Request agent (``imd_req_agent``)            193,546    2,337      20,915     17 (286 bits)  pass
Request router (``imd_router``)              30,276     648        1,280      2 (12 bits)    pass
Response router (``imd_rsp_router``)         20,787     388        688        2 (8 bits)     pass
Target (``imd_target``)                      320,411    1,081      21,338     14 (141 bits)  pass
Stitched block (``make xstart-top``)         2,303,022                        24 (460 bits)  pass
============================================ ========== ========== ========== ============== ======

Top-level tests on netlists
===========================

``make gate-test`` runs the top-level testbench (``dv/tb/imd_tb_top.sv``
in Verilator) on the stitched netlist of the whole 4-SM, 64 KiB block
(``build/gate/imd_top.v``, or the file that ``GATE_TEST_NETLIST``
names), and the testbench checks the design against the reference model
as it does on the RTL. Two lighter targets run the same test on the RTL
with units replaced by their netlists from ``make pnr-synth-<unit>``.

=========================== ======================================================================
Make target                 Netlists
=========================== ======================================================================
``make gate-test``          the whole stitched block
``make gate-test-<unit>``   one unit (for example ``make gate-test-req_agent``)
``make gate-test-units``    the units of ``GATE_TEST_UNITS``, by default the request agent, bulk
                            engine, scope unit, transaction barriers, control and cluster barrier
=========================== ======================================================================

``GATE_TEST_RESULTS`` names a folder that already holds the unit
netlists, and then the synthesis step is not run. The routers are left
out of the default list, because both are the one RTL module
``imd_router``. The target is left out and its transaction barriers are
taken instead, so that a run need not wait for the target's synthesis.

The test is ``sizes`` from ``dv/tests/cases/top_tests.txt``
(``GATE_TESTS`` sets the list). Every SM stores and loads back every
access size from 1 to 16 bytes, 240 instructions in all, first to its
own rank and then to random ranks of its 4-SM cluster or spread over all
of them. The test ends by reading every word of every SM's memory
through the local port against the model, and it runs about 2,000
cycles.

Netlist build
-------------

Verilator does not take the UDPs and timing checks of the flow's ASAP7
cell models. ``dv/gate/imd_gate_netlist.py`` therefore writes every cell
instance as its function from the flow's RVT Liberty files, with one
assignment per output and one process per flop or latch that includes
its asynchronous clear and preset. It accepts only the NOT, AND and OR
operators of Liberty. A cell without a function (the clock gates) is
left as an instance with no model, so the build fails on it. The RAM
macros use ``dv/gate/imd_macros.v``.

The script gives every netlist module a plain name ending in ``_gate``,
because Verilator finds a hierarchical block's instances by a plain name
and slang's names hold instance paths. It places the netlist's top,
which has no parameters, under a wrapper with the RTL module's own
header. The wrapper connects every port by name, and the build fails on
a port name that differs and, through ``-Werror-USERERROR``, on a width
that differs. The netlist's top and every module of 20,000 cells or more
(``GATE_TEST_BLOCK_CELLS``) are verilated as hierarchical blocks, one at
a time, so each is verilated once however often it is instantiated. The
netlists compile at -O0 with ``GATE_TEST_JOBS`` compile jobs (2 by
default), because a test of a few thousand cycles loses little to the
slower model.

Flops without reset start at 0, as every register does in the RTL tests,
and the start from X is covered by ``make xstart``. With the scope unit
as a netlist, its property checker (``dv/formal/imd_scope_bind.sv``) and
the node's assertions are left out, because both read its internal
counters. Every other RTL assertion stays on.

The multicast stage cannot be tested this way. Its netlist is
synthesized with the default flit type, while the request router passes
it 16-bit row numbers, and the width check stops the build.

The results below are from an earlier RTL, and they are the only runs
of these targets.

============================= ============================================== =========== =========
Make target                   Netlists                                       Cells       ``sizes``
============================= ============================================== =========== =========
``make gate-test-ctrl``       control                                        14,060      pass
``make gate-test-req_agent``  request agent in each node                     4 x 193,546 pass
``make gate-test-units``      request agent, bulk engine, scope unit and     983,635     pass
                              transaction barriers in each node, control,
                              cluster barrier
============================= ============================================== =========== =========

With the inverter that drives ``prdata_o[0]`` in the control netlist
changed to a buffer, ``make gate-test-ctrl`` fails at the first check of
``LAUNCH_STATUS`` (reads 0x100, expected 0x101).

Not run
=======

The following has not been run or checked:

* the layout of every unit and part missing from the README's layout
  table,
* a stitched netlist of the present RTL, and of the 16-SM block, so no
  crossing of the present RTL or of the default build is timed,
* nodes 1 to 3 of the stitched 4-SM netlist in ``make timing-block``,
  and the worst crossing between units other than the transaction
  barriers and the target,
* the boundary of the multicast stage, which is flattened into the
  request router's netlist and timed only as part of the router,
* the wires between units and the clock skew after placement, because
  ``make timing-block`` uses an ideal clock and no wire parasitics,
* ``make gate-test`` on the whole stitched block, ``make xstart``,
  ``make xstart-top`` and ``make gate-test-units`` on the present RTL,
  and a netlist test of the multicast stage.
