Implementation
==============

The design is implemented on ASAP7 with one clock, ``core_clk`` on
``i_clk``, at 320 MHz (3125 ps). Synthesis uses the slow-corner (SS)
RVT standard-cell libraries and the Liberty and LEF views of the fakeram and
fakeregfile macros that the RAM wrappers instantiate. Layout runs the stock
OpenROAD-flow-scripts from the synthesized netlist, under the team's router,
and is timed at the slow (WC) and fast (BC) corners. Which tool runs each step,
and its version, is listed in ``tools/README.rst``.

Constraints
-----------

``syn/lme_top.sdc`` serves synthesis, layout and the timing of the routed
netlist, for ``lme_top`` and for every unit top. Times are in picoseconds.

==========================  ==============================================
constraint                  value
==========================  ==============================================
clock period                3125 on ``i_clk``
setup uncertainty           50
hold uncertainty            50
input delay, maximum        625 (a fifth of the period), every input but
                            ``i_clk``, the reset included
input delay, minimum        20, the same inputs
output delay, maximum       625, every output
output delay, minimum       20, every output
input driver                ``BUFx2_ASAP7_75t_R``
output load                 2 fF
==========================  ==============================================

There are no timing exceptions. Hold is checked with the same uncertainty as
setup, and hold violations are repaired by the layout flow at its default
margin.

Port clock
~~~~~~~~~~

Inside the chip the ports of a block are driven and read by flops on the same
clock tree as its own registers. The port delays of a block that has been laid
out are therefore timed against a virtual clock ``io_clk`` of the same period,
whose source latency is the insertion delay of the block's own clock tree.
Without it, an input with its 20 ps minimum delay counted from the ideal clock
edge reaches flops behind some 100 to 260 ps of tree, and no hold repair can
close that. The port delays, uncertainties and budgets above are unchanged.

The insertion delay is read after clock-tree synthesis, where the layout flow
prints ``report_clock_latency`` for each corner (``syn/cts_latency.tcl``, in
``4_1_cts.log``). The figure is the latest clock arrival at a register at that
corner, and it is written per block and per corner in the table
``tree_delay`` of ``syn/lme_top.sdc``. A block missing from the table keeps
its ports on ``core_clk``, as the full-size synthesis runs do.

Sign-off timing runs one corner at a time, and there the virtual clock takes
that corner's figure. The layout flow times both corners in one run, where a
latency cannot differ by corner. Before the clock tree exists, ``core_clk``
carries the larger figure as ideal latency, so that the ports see the same
balance during placement, and the synthesis tool then takes every clock as
given instead of estimating a tree. From clock-tree synthesis on, the hooks
before clock-tree synthesis and global routing (``syn/hold_buffers.tcl``)
have the router keep the latency of ``io_clk`` on the tree it has built, with
the soonest arrival at a register at either corner as the early latency and
the latest arrival as the late one (the router's own command, in
``tools/``). The figures of the table then only place the block and time
its sign-off, and a first layout of a block needs only a rough figure. The
range that the flow repairs to contains both corners' sign-off figures, so
it is never more lenient than sign-off. It is wider than either corner,
however, because an early latency taken from the fast corner meets a late
one taken from the slow corner. The flow therefore pads outputs for hold and
reads ports worse than sign-off does, and the router warns of it.

Before this, the flow took the smaller table figure early and the larger
late, from a measuring run with ``PNR_FLOW_GOAL=cts``. That is how the units
in the layout results below were run.

Synthesis
---------

``make synth`` synthesizes the shipped builds (``equities`` and ``futures``)
at full size once their file lists exist, and otherwise each unit top of
``SYNTH_TOPS`` (``syn/pnr.mk``) at its own default sizes. ``SYNTH_RUNS``
overrides the list. Every register keeps its polarity, so that equivalence
checks can pair registers. Each run writes into ``build/synth/<build or
top>/``:

================  ============================================================
file              contents
================  ============================================================
``<top>.v``       netlist
``report.txt``    results, worst slack, cell usage, the layout estimate and
                  the latest paths
``summary.txt``   cells, registers, area, macros, the slack by the layout
                  estimate and the slack with an ideal clock
``stages/``       inner stages that guide the equivalence checker
``ref/``          the RTL written as a reference for the equivalence checker
``synth.log``     log
================  ============================================================

A run fails when the netlist or a report section is missing, when a value
cannot be parsed, or when the slack by the layout estimate (wires, clock tree
and port buffers) is negative. The slack with an ideal clock and wires by
fan-out alone is recorded but not judged, because the synthesis tool trades
spare time for area against the layout estimate. Arrays over 4096 bits must
reach a macro through a RAM wrapper, and synthesis refuses a larger array
built from registers.

Layout
------

``make pnr`` lays out each top of ``PNR_TOPS`` (``syn/pnr.mk``) at reduced
sizes, from ``syn/config.mk`` and ``syn/lme_top.sdc``. The tops run in
parallel (``PNR_JOBS``), each in ``build/pnr/<top>/``, through these steps:

#. synthesis at the reduced sizes, as above (``synth/``),
#. OpenROAD-flow-scripts with the netlist as ``SYNTH_NETLIST_FILES``
   (``flow/``, log in ``flow.log``),
#. static timing of ``6_final.v`` with ``6_final.spef`` in OpenSTA, once with
   the SS libraries (WC) and once with the FF libraries (BC), by
   ``syn/signoff.tcl`` (``signoff_WC.log``, ``signoff_BC.log``),
#. equivalence in two steps, the synthesized netlist against the RTL
   (``equiv/synth/``) and the routed netlist ``6_final.v`` against the
   synthesized one with every register paired with its own
   (``equiv/layout/``),
#. a gate-level run of the synthesized netlist from unknown values, with the
   kit's cell models and their timing left out, through reset, and for a
   shipped build through the top-level smoke test (``xcheck.log``).

``PNR_FLOW_GOAL=cts`` stops the flow after clock-tree synthesis, which
measures the clock-tree figures of the port clock ahead of a layout. A whole
layout reports them at the same point (``4_1_cts.log``). ``PNR_KEEP_SYNTH=1``
lays out the netlist of an earlier synthesis of the same top instead of
synthesizing again.

The layout settings in ``syn/config.mk`` are:

=========================  ===============================================
variable                   value
=========================  ===============================================
``CORNER``, ``CORNERS``    WC, then WC BC
``WC_LIB_FILES``           the platform's WC NLDM files and the macros'
``BC_LIB_FILES``           the platform's BC NLDM files and the macros'
``ADDITIONAL_LEFS/LIBS``   every fakeram7 and fakeregfile view
``MACRO_PLACE_HALO``       2 2
``GDS_ALLOW_EMPTY``        ``fake.*``
``CORE_UTILIZATION``       40
``PLACE_DENSITY``          0.60
``HOLD_SLACK_MARGIN``      10
``POST_CTS_TCL``           ``syn/cts_latency.tcl``, the insertion delay
``PRE_CTS_TCL``,           ``syn/hold_buffers.tcl``, hold buffers up to 80%
``PRE_GLOBAL_ROUTE_TCL``   of the design instead of the default 20%, and the
                           port clock kept on the tree
=========================  ===============================================

The hold margin covers the difference between the flow's estimated
parasitics and the extracted ones of sign-off. The higher buffer cap is
needed because the 50 ps hold uncertainty asks for delay on most short
register-to-register paths, and the flow stops repairing at its default cap.

``lme_top`` alone adds three settings that save run time and leave every
constraint and check as it is:

==========================  ==  ==============================================
variable                    =   reason
==========================  ==  ==============================================
``GPL_TIMING_DRIVEN``       0   the timing-driven passes took most of the 66
                                minutes of the last placement of the top,
                                and the repairs after placement, clock-tree
                                synthesis and global routing still run
``GPL_ROUTABILITY_DRIVEN``  0   at 40% utilization the top is not expected to
                                congest, and the global router still reports
                                overflow
``SKIP_LAST_GASP``          1   leaves out the last setup pass of each
                                repair, an optional pass that runs after
                                the main passes have ended
==========================  ==  ==============================================

The equities run was also given the router's own deadline (``tools/``),
which ends its long steps at that time with a whole design, so that a run
cut short for time still leaves a design and its figures.

Reduced sizes
~~~~~~~~~~~~~

The units laid out alone and their sizes are:

================  ===========================================================
unit              sizes
================  ===========================================================
``lme_regs``      NUM_GATEWAYS 2, NUM_INSTRUMENTS 4, NUM_PARTICIPANTS 16
``lme_freelist``  NUM_ORDERS 1024
``lme_journal``   DEPTH 64 (its default, kept so that two fakeram7_64x256
                  macros are placed)
``lme_seq``       NUM_GATEWAYS 2, HOLD_DEPTH 16
``lme_match``     NUM_INSTRUMENTS 4, NUM_ORDERS 1024, NUM_LEVELS 1024,
                  LADDER_TICKS 512, NUM_PARTICIPANTS 16, NUM_CONTEXTS 4
================  ===========================================================

The sizes of ``lme_seq`` and ``lme_match`` are those of the reduced
``lme_top`` below.

The shipped builds run as ``lme_top`` under their own names (``equities``
and ``futures``), each with its own allocation mode (ALLOC_MODE 0 and 1) and
the reduced sizes NUM_GATEWAYS 2, NUM_INSTRUMENTS 4, NUM_ORDERS 1024,
NUM_LEVELS 1024, LADDER_TICKS 512, NUM_PARTICIPANTS 16, NUM_CONTEXTS 4,
HOLD_DEPTH 16, PENDING_DEPTH 16 and REPORT_DEPTH 16. Many arrays of the top
do not scale with these sizes, so the reduced equities top still synthesizes
to 637,256 cells (164,926 registers, 195 macros).

Pass criteria
~~~~~~~~~~~~~

A top passes when every criterion below holds. A missing log or an
unparsed figure fails it.

==================  ==========================================================
criterion           source
==================  ==========================================================
setup slack ≥ 0     OpenSTA, WC and BC
hold slack ≥ 0      OpenSTA, WC and BC
route DRC = 0       ``detailedroute__route__drc_errors`` of the route step
unrouted nets = 0   signal nets of two or more pins without wiring in
                    ``6_final.def``
equivalence         the checker's exit 0 in both steps (a time-out or no
                    answer fails)
X check             exit 0, ``TEST PASSED``, and every control output known
                    on each of 64 cycles after reset is released
==================  ==========================================================

``make pnr`` prints one line a top, a table of these figures, and the
closing count, and writes them to ``build/pnr/summary.txt``.

Reset check
~~~~~~~~~~~

The testbenches in ``dv/gate/`` (``tb_gate_<unit>.sv``) drive every input to
0, except the core enable of ``lme_match``, which is held at 1 so that its
init sweep runs. They hold ``i_rst_n`` low for 8 cycles and then check that each control output
(valid, ready, room, done and interrupt flags) is neither X nor Z at each
falling edge over 64 cycles. The netlist starts with every register unknown. A
copy of the ``lme_regs`` testbench that never asserts the reset was seen to
fail.

The netlist of a shipped build runs the top-level smoke test instead
(``+test=smoke``). The class-based testbench of ``dv/tb`` is compiled with
``LME_GATE`` defined, which instantiates the netlist without parameters and
leaves out the one monitor that reads inner signals. Traffic, model and
scoreboard are those of the RTL run. The same define adds the reset check of
every control output (gateway ready and valid, market data and journal valid,
replay ready, the register bus handshakes and the interrupt) over 64 cycles
from the first cycle with reset released. A copy of the testbench that never
asserts the reset reported an unknown control output on each of the 64 cycles
(that run was stopped there, before the end of its traffic).

Results
-------

Each figure below names the make target that measured it. Slacks are in
picoseconds. The figures marked as earlier were measured on the tree before
the changes described in this section and were not measured again. The
synthesis figures at full size were measured before the auction unit and
pro-rata allocation joined the matching core. The layouts of the units are
of the present design. The reduced builds were synthesized before the
mass-cancel arbitration reached the dispatcher and the matching core, and
were not synthesized again. With the auction unit and before the
pro-rata changes, ``make synth SYNTH_RUNS=lme_match`` gave +61 ps on the
layout estimate and -1,362 ps with an ideal clock, on a path from the execute
stage's context index to the order store's read address.

Synthesis
~~~~~~~~~

``make synth SYNTH_RUNS=equities`` on the present design, with the auction
unit, pro-rata allocation and the mass-cancel arbitration, and three threads,
gave:

========  =========  ==========  ======  ============  ==========  ===========
build     cells      registers   macros  area (um2)    slack (ps)  ideal clock
========  =========  ==========  ======  ============  ==========  ===========
equities  1,163,109  300,182     1,199   2,515,939     64          -1,772
futures   -          -           -       -             -           -
========  =========  ==========  ======  ============  ==========  ===========

The macros are 616 fakeram7_2048x39, 490 fakeram7_256x32, 32
fakeram7_256x256, 20 fakeram7_128x64, 2 fakeram7_64x256, 26
fakeregfile_128x64 and 13 fakeregfile_32x46. The latest path by the layout
estimate runs between two check stages of ``lme_pretrade``, and the worst
ideal-clock path is in a report egress, as below. The run took 19 minutes.
The futures build was not synthesized at full size on the present design,
because that run would not have ended in the time left.

Before the auction unit and pro-rata allocation, ``make synth`` gave:

========  =========  ==========  ======  ==========  ===========
build     cells      registers   macros  slack (ps)  ideal clock
========  =========  ==========  ======  ==========  ===========
equities  1,079,968  282,803     1,183   30          -1,506
futures   -          -           -       -           -
========  =========  ==========  ======  ==========  ===========

The slack is that of the synthesis tool's layout estimate (wires, clock tree
and port buffers), which is judged. The ideal-clock slack (ideal clock, wires
by fan-out, before any repair) is recorded only. The futures run of the same
``make synth`` call had not finished when these figures were recorded, so no
figure of the futures build after these changes exists. The worst
ideal-clock path of the equities build is now in a report egress
(``g_egress[4].u_egress``), from its front counter to the input stage of its
buffer, ending in one gate that drives 51 pins with no buffers. The unit alone
showed the same kind of path (-1,580 ps below). Before the write stage of
``lme_ram_pdp`` the same runs gave -1,899 ps (equities) and -1,796 ps
(futures) with an ideal clock, on a path from the execute stage's context
select through the step's writes to the order store's address, 2,312 ps of
which was one gate driving 64 macro address pins.

The unit tops were synthesized alone at their default (full) sizes with
``make synth SYNTH_RUNS=<unit>``. The rows of ``lme_seq`` and ``lme_match``
were measured again after the changes below. The other rows are earlier
figures.

==============  =======  ========  ======  ==========  ===========  ======
unit            cells    area um2  macros  slack (ps)  ideal clock  result
==============  =======  ========  ======  ==========  ===========  ======
lme_seq         107949   104443    32      74          -143         pass
lme_match       153378   1362046   464     42          -1196        pass
lme_pretrade    50922    16119     35      1           -411         pass
lme_freelist    13221    3998      8       87          136          pass
lme_journal     19738    5889      2       209         122          pass
lme_regs        6412     905       0       82          -160         pass
lme_evgen       116058   17676     0       266         725          pass
lme_mdtx        15892    7002      14      168         215          pass
lme_egress      16822    18967     48      197         -1580        pass
lme_ingress     41749    6178      0       13          -310         pass
lme_dispatch    44589    11881     16      542         805          pass
lme_replay      6165     927       0       12          26           pass
==============  =======  ========  ======  ==========  ===========  ======

Sequencer
   ``lme_seq`` missed the clock by 48 ps, on the path from ``i_hold_w`` with
   its input delay through the due-time adder and the late compare into the
   input stage of a hold-back queue. The late flag is now computed from the
   queue head one cycle after it (the Sequencer document), which leaves only
   the adder on that path. ``make synth SYNTH_RUNS=lme_seq`` gives +74 ps
   (-143 ps with an ideal clock), where it gave -48 ps (-283 ps).

Matching core
   The writes of the execute stage reached the macro address pins of the
   order store through the write placement of ``lme_ram_pdp``, in the same
   cycle. Every write of the wrapper is now registered first and reaches its
   bank in the next enabled cycle, with reads forwarded from the staged write
   (the Common blocks document). ``make synth SYNTH_RUNS=lme_match`` gives
   +42 ps on the layout estimate and -1,196 ps with an ideal clock, where it
   gave +54 ps and -2,020 ps. The worst path now runs from the execute
   context index through the ready mask, the arbiter, the context select and
   the issue plan to the order store's read address, 1,922 ps, and then
   through one gate with no buffers to 64 macro address pins (2,299 ps with
   ideal wires). The read address has to reach the macros in the issue cycle,
   so only buffering shortens that last stage. That is done by the layout and
   left out of the ideal-clock figure. The fill cost of two cycles per fill
   beyond the first is unchanged (``match_sweep``, ``top_fill_sweep``).

Layout
~~~~~~

The units were laid out again under the port clock, one at a time with three
cores. Their clock-tree figures were measured first by ``make pnr
PNR_FLOW_GOAL=cts`` and are those of ``syn/lme_top.sdc``. The tree of the final layout, which the same report
gives, is listed beside them (latest arrival at a register, WC and BC):

============  ============  ==================  =======================
unit          figure        tree of the layout  hold buffers (CTS, GRT)
============  ============  ==================  =======================
lme_regs      109.9, 70.6   146.8, 79.4         2,681, 54
lme_freelist  150.8, 88.1   150.3, 81.8         7,492, 63
lme_journal   286.9, 172.4  265.0, 151.6        16,568, 717
lme_seq       259.2, 156.2  266.9, 161.3        23,627, 996
============  ============  ==================  =======================

``make pnr PNR_TOPS="lme_seq lme_journal lme_regs lme_freelist" JOBS=3 PNR_JOBS=1``
then gave, with every criterion met:

============  =====  ========  =======  ========  =======  =====  ========  ===========  =======
unit          cells  setup WC  hold WC  setup BC  hold BC  DRC    unrouted  equivalence  X check
============  =====  ========  =======  ========  =======  =====  ========  ===========  =======
lme_regs      5850   256.37    66.45    1378.72   9.67     0      0         equivalent   pass
lme_freelist  9417   1157.71   78.21    1571.16   9.97     0      0         equivalent   pass
lme_journal   33067  236.52    73.31    1342.51   7.33     0      0         equivalent   pass
lme_seq       32465  298.80    67.86    1335.33   2.84     0      0         equivalent   pass
============  =====  ========  =======  ========  =======  =====  ========  ===========  =======

Cells are those of synthesis, before layout adds buffers, taps and fillers.
The measuring runs were synthesized under the constraints without a figure,
and the final runs under those with one, so the netlists and trees differ a
little. The figure was below the final tree of ``lme_regs`` by 37 ps at WC and
above that of ``lme_journal`` by 22 ps. The flow takes the smaller figure
early and the larger late at both corners, and that spread covered the
difference, but a figure that follows the layout more closely would need the
measuring run to use the final netlist.

``lme_seq`` failed hold by 165.46 ps (WC) and 119.63 ps (BC) before the port
clock, with its ports timed from the ideal clock edge and the hold repair
stopped at its buffer limit. It now passes every criterion.

The first runs under the port clock, at the flow's default hold margin of 0
and buffer cap of 20%, missed hold at BC. ``lme_regs`` missed by 0.32 ps, and
``lme_freelist`` by 13.26 ps on a flop's own enable loop, after the repair
had stopped at the cap with 2,665 ends short. Both were equivalent and passed
the X check. The margin and the cap of ``syn/config.mk`` come from these runs.

``lme_journal`` places its two fakeram7_64x256 macros and ``lme_seq`` its four.
The equivalence of ``lme_regs`` holds with x of the reference free to take any
value, because reads past the end of five arrays give x there (SV-276 in the
synthesis log).

Matching core at reduced size
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``lme_match`` was laid out again under the port clock in one run, with the
port clock on the tree from clock-tree synthesis on, by ``make pnr
PNR_TOPS=lme_match PNR_KEEP_SYNTH=1 JOBS=2 PNR_JOBS=1``. Its synthesis step
was run first with the same command and one thread. The make call was
stopped after sign-off timing, to leave memory for the equities layout, and
the equivalence and X check steps were then run by hand with the commands of
the make steps. Synthesis took 18 minutes at 1.3 GB and the flow 53 minutes
on two cores at 5.4 GB, on a machine shared with other runs.

=================================  ==========================================
figure                             value
=================================  ==========================================
cells, registers (synthesis)       284,752, 71,652
area (synthesis)                   66,925 um2, 72 fakeram7_256x32
synthesis slack, ideal clock       -211 ps by the layout estimate, -554 ps
instances after routing            434,302 standard cells (fill and taps
                                   apart), 72 macros
area, utilization after routing    78,540 um2, 48.4%
hold buffers                       118,933 at clock-tree synthesis, 9,835
                                   at global routing
clock tree after synthesis of it   WC 457.7 to 580.0 ps, BC 263.0 to 349.1
                                   ps (the table takes 580.0 and 349.1)
port clock at global routing       291.3 ps early, 729.5 ps late
route DRC, unrouted nets           0, 0
setup WC, TNS                      -356.11 ps, -3,527.05 ps
hold WC, TNS                       +25.97 ps, 0
setup BC, TNS                      +1,278.04 ps, 0
hold BC, TNS                       +2.07 ps, 0
equivalence                        layout step equivalent, synthesis step
                                   no answer (budget)
X check                            pass
=================================  ==========================================

Hold now meets at both corners, where the last layout missed by 6.13 ps at
BC. Setup misses at WC on the event index (``evidx``) of the context
registers: the worst ends are its bit 11 in each of the four
``g_ctx[*].ctx_r``, from -310.28 to -356.11 ps, and its bit 13 at -199.25
ps. At global routing the same end came from the order
store's read-hold register (``u_ord...rdata_hold_r``) through the fill
arithmetic of ``lme_match_exec`` (two chains of full adders and a compare)
and a wide AND tree that drives long wires to the four context registers,
3,200 ps of data path. After clock-tree synthesis, with placement
parasitics, that path still met by 92.68 ps. This is the second attempt at
this layout, and -356.11 ps is its best setup figure. The path needs a
pipeline stage between the order word and the context update, which the
layout cannot add.

The direct proof of the routed netlist against the RTL, which did not end
on the last attempt, asks the checker to match every one of the 71,652
registers freely through both synthesis and layout at once. The one clock
is listed, the unit has no clock gate, and the 72 macros are compared at
their pins in either form, so neither a missing clock nor the macros held it
back. What is left is its size against the budget of 1,800 s. A run of the synthesis step alone under the same job, on one thread
of a loaded machine, held 6.2 GB after 15 minutes with no verdict and was
stopped. The proof is therefore split in two at the synthesized netlist. The
layout moves no register, so its step pairs every register with its own and
proves the logic between them (``equiv/layout``): the routed netlist is
equivalent to the synthesized one, proved in 7 minutes at 1 GB, with the 72
macros compared at their pins. The synthesis step (``equiv/synth``) keeps
the free registers of the direct proof. Run on two threads with a 5 GB
memory budget and a 3,000 s wall budget, it gave no answer: the wall budget
ran out after 2,984 s (4,288 s of processor time, 3.7 GB at its peak) with
34,262 compare points undecided. The equivalence criterion is therefore not
met. The RTL step needs a longer budget than this run had, or a synthesis that keeps the units of ``lme_match`` apart so that each can
be proved alone, which the flat netlist of the layout does not allow.

Shipped builds
~~~~~~~~~~~~~~

On the tree of the last layout attempt, the equities build at reduced size
synthesized to 634,105 cells (164,793 registers, area 147,268 um2) and 195
macros (104 fakeram7_256x32, 72 fakeram7_64x28, 6 fakeram7_64x256, 13
fakeregfile_32x46). That synthesis missed the layout estimate by 73 ps, on a
path of ``lme_pretrade`` from the first stage's message register to a check
register. With an ideal clock the worst path (-441 ps) was the issue path
of ``lme_match`` from the execute context index through the bucket hash to
the read register of a level bucket way, which is built from flops at this
size, the path on which ``lme_match`` alone missed by 93 ps. Synthesis took
21 minutes with three threads. It was the synthesis step of ``make pnr``,
run with the same command ahead of the layout, which then took its netlist
through ``PNR_KEEP_SYNTH=1``.

The second layout of the equities build started from a new synthesis of the
present tree by the synthesis command of ``make pnr`` (three threads, 26
minutes, 4.1 GB): 637,256 cells, 164,926 registers, area 147,563 um2 and the
same 195 macros. It misses the layout estimate by 100 ps, on a path from the
payload register of ``lme_pretrade`` (``u_payload_out.out_data_r``) to the
first record stage of ``lme_journal``, and by 409.6 ps with an ideal clock,
from the auction unit's state register to the read register of a level
bucket way in ``lme_match``.

The layout ran under ``make pnr PNR_TOPS=equities PNR_KEEP_SYNTH=1 JOBS=2
PNR_JOBS=1`` with the settings of ``lme_top`` above. That call was stopped
at the start of detailed routing, because the memory of detailed routing
beside the sign-off of ``lme_match`` would have passed the 12 GB that these
runs may take. The flow then went on from its global-route result through
its own stage targets (``do-5_2_route do-5_3_fillcell do-5_route
do-5_route.sdc do-finish`` of OpenROAD-flow-scripts, with the same
variables), and sign-off timing, the equivalence step of the layout and the
X check were run by hand with the commands of the make steps. The GDS merge
was not run. Each stage and its time on two cores:

=====================  ========  =========  ==================================
stage                  time      peak       figures at its end
=====================  ========  =========  ==================================
floorplan, macros      6 min     3.1 GB     195 macros placed
placement              8 min     4.0 GB     global placement 78 s
clock tree             24 min    7.9 GB     250,584 hold buffers, setup
                                            -20.4 ps, hold -14.0 ps
global routing         10 min    7.8 GB     15,130 more hold buffers, setup
                                            +122.1 ps, hold +10.0 ps
detailed routing       12 min    9.6 GB     0 violations after 6 passes
final report           5 min     7.6 GB     setup +122.7 ps, hold -9.6 ps
                                            (one end)
=====================  ========  =========  ==================================

The slacks of this table are the flow's own, over both corners at once with
the port clock's wide range, and are not the pass criterion. After routing
the top holds 964,647 standard cells (fill and taps apart) and 195 macros,
175,453 um2 in all, at 47.7% utilization. The clock tree after clock-tree
synthesis reaches the registers and macros from 463.3 to 728.2 ps at WC and
from 297.0 to 485.2 ps at BC, and the table of ``syn/lme_top.sdc`` takes
728.2 and 485.2. The latest arrivals are at macro clock pins of the price
level store.

Sign-off and the other criteria of ``make pnr`` gave:

============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
build         cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities      637256   89.83     47.27    1243.53   2.01     0    0         layout step  pass
============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

The total negative slack is 0 for setup and hold at both corners. Each
corner's timing took 18 to 19 minutes at up to 8.5 GB. The worst setup end at WC
is the ripe flag of ``lme_seq`` (``u_seq.ripe_r``), and the worst hold end
at BC is a write data pin of the payload ring's fakeregfile_32x46 in
``lme_pretrade``. The routed netlist is equivalent to the synthesized one,
register by register with the 195 macros compared at their pins (3 minutes,
1.6 GB). The synthesized netlist was not proved against the RTL, so the
equivalence criterion is not met and the build does not pass. The X check
ran the smoke test on the synthesized netlist and passed: 6 journal
records, 4 reports and 3 market data records with no model or testbench
error, and no control output unknown over the 64 cycles after reset (59
seconds, 1.3 GB).

The futures build at reduced size synthesizes, by the same command, to
677,291 cells (173,583 registers, area 157,247 um2) and 207 macros (116
fakeram7_256x32, 72 fakeram7_64x28, 6 fakeram7_64x256, 13 fakeregfile_32x46).
It misses the layout estimate by 7 ps, on a stage of the lot-size divider of
``lme_pretrade``, and with an ideal clock by 352 ps, on a stage of the
reference-price divider of the same unit. Synthesis took 10 minutes with
three threads. It was not laid out.

The netlists of both reduced builds ran the top-level smoke test from
unknown values with the command of the X check step (run by hand, since no
layout reached that step). Both passed: 6 journal records, 4 reports and 3
market data records judged by the model and scoreboard with no error, and no
control output unknown over the 64 cycles after reset. Each run took under
two minutes and 1.5 GB.

Known issues
~~~~~~~~~~~~

* ``lme_match`` at full size meets the layout estimate (+42 ps) but misses by
  1,196 ps with an ideal clock (``make synth SYNTH_RUNS=lme_match``), on the
  issue path to the order store's read address. This is the second attempt
  at this clock for that step, and -1,196 ps is its best figure.
* ``lme_match`` at reduced size misses setup at WC by 356.11 ps after
  routing (``make pnr``), on the execute stage's path from the order word to
  the event index of the context registers. This was the second and last
  attempt at this layout, and -356.11 ps is its best figure. The equivalence
  of its synthesized netlist against the RTL gave no answer within 3,000 s
  (34,262 compare points undecided), while the routed netlist is equivalent
  to the synthesized one. Every other layout criterion is met.
* The equities build at reduced size is routed with no DRC and meets setup
  and hold at both corners (``make pnr``), but its synthesized netlist was
  not proved against the RTL, so it does not pass.
* The reduced builds miss the synthesis tool's layout estimate, equities by
  100 ps in the path from ``lme_pretrade`` to ``lme_journal`` and futures by
  7 ps in ``lme_pretrade``. The futures build was not laid out.
* In a two-corner layout run the port clock has one latency, so the flow
  times an early launch at the fast corner against a late capture at the
  slow one. It pads outputs for hold and reads ports worse than sign-off does
  (a range of 291 to 730 ps in ``lme_match``, 337 to 739 ps in the equities
  build, at global routing).
* The figures of ``syn/lme_top.sdc`` for ``lme_match`` and ``lme_top`` are
  those after clock-tree synthesis, with placement parasitics. With
  global-route parasitics the latest arrival of ``lme_match`` grew from 580
  to 730 ps at WC. Sign-off times the ports against the table, which lies
  inside the range the flow repaired to, but not against the routed tree.
* The hold slack at BC of the units is small (+2.84 ps in ``lme_seq``,
  +2.07 ps in ``lme_match``)
  against the 10 ps margin that the flow repairs to, because the flow's
  estimated parasitics read faster than the extracted ones.
* The futures build was not synthesized again at full size. The equities
  build meets the layout estimate (+64 ps) but misses by 1,772 ps with an
  ideal clock, in a report egress.

Not run
-------

* The futures build was not laid out at reduced size, and neither build at
  full size, for time.
* The equivalence of the equities build's synthesized netlist against its
  RTL was not run, because a proof of 637,256 cells with free registers would
  not have ended in the time and memory left. Its layout step (routed against
  synthesized) was run and passed.
* The GDS merge of the equities layout was not run.
* ``make synth`` at full size was not run on the present design for the
  futures build, for time.
* Units other than the five named in the layout tables were synthesized at
  full size only.
* No DRC or LVS beyond the router's own check was run, since the platform has
  no sign-off deck.
