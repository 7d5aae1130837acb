Implementation
==============

The design is implemented on ASAP7 with one clock, ``core_clk`` on
``i_clk``, at 320 MHz (3125 ps). Synthesis uses the slow-corner (SS)
RVT standard-cell libraries and the Liberty and LEF views of the fakeram and
fakeregfile macros that the RAM wrappers instantiate. Layout runs the stock
OpenROAD-flow-scripts from the synthesized netlist, under the team's router,
and is timed at the slow (WC) and fast (BC) corners. The memory macros have
one view each, characterized at the typical corner (tt, 0.7 V, 25 C), which
synthesis, the WC and BC library lists of ``syn/config.mk`` and both runs of
sign-off read alike, so every path from or to a macro pin is timed with
typical macro delays and checks at both corners, and its setup at WC and its
hold at BC are not known from the figures of this document. Which tool runs
each step, and its version, is listed in ``tools/README.rst``.

Constraints
-----------

``syn/lme_top.sdc`` serves synthesis, layout and the timing of the routed
netlist, for ``lme_top`` and for every unit top. Times are in picoseconds.

==========================  ==============================================
constraint                  value
==========================  ==============================================
clock period                3125 on ``i_clk``
setup uncertainty           50
hold uncertainty            50 while the clock is ideal (synthesis,
                            floorplan, placement), 20 from clock-tree
                            synthesis on and at sign-off
input delay, maximum        625 (a fifth of the period), every input but
                            ``i_clk``, the reset included
input delay, minimum        20, the same inputs
output delay, maximum       625, every output
output delay, minimum       20, every output
input driver                ``BUFx2_ASAP7_75t_R``
output load                 2 fF
==========================  ==============================================

There are no timing exceptions. While the clock is ideal the hold
uncertainty also stands for the skew of a clock tree that is not yet built.
From clock-tree synthesis on the clock is propagated and its skew is timed,
so the hold uncertainty covers only jitter and variation and is 20 ps, as the
Release 1.1 closure decisions of the architecture allow. The setup
uncertainty stays 50 ps throughout. The constraints take the smaller figure
when they are read with the Tcl variable ``clock_propagated`` set. The
layout's hook before clock-tree synthesis (``syn/cts_constraints.tcl``)
reads them again in that way, and sign-off (``syn/signoff.tcl``) sets the
variable before it reads them. The steps after clock-tree synthesis read the
flow's own copy of the constraints, written at the end of each step, which
keeps the figure. Hold violations are repaired by the layout flow to the
margin of ``syn/config.mk``.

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
overrides the list. It also takes ``lme_match_equities`` and
``lme_match_futures``, which synthesize ``lme_match`` alone with the
parameters of that build. ``SYNTH_THREADS`` (8 by default) sets the threads
of a run. Every register keeps its polarity, so that equivalence checks can
pair registers. Each run writes into ``build/synth/<run>/``:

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

``filelist.txt``, ``params.txt`` and ``keep.txt`` hold the sources,
parameters and kept units of the run, which the unit proofs read.

A run fails when the netlist or a report section is missing, when a value
cannot be parsed, or when the slack by the layout estimate (wires, clock tree
and port buffers) is negative. The slack with an ideal clock and wires by
fan-out alone is recorded but not judged, because the synthesis tool trades
spare time for area against the layout estimate. Arrays over 4096 bits must
reach a macro through a RAM wrapper, and synthesis refuses a larger array
built from registers.

Kept units
~~~~~~~~~~

A netlist too large for one equivalence run is proved unit by unit, so the
synthesis step of ``make pnr`` keeps the units of ``<top>_PNR_KEEP``
(``syn/pnr.mk``) as modules. A kept unit keeps the ports of its RTL, and
nothing is optimized across them, but each instance is built where it
stands, with the timing of the whole design. Instances that come out
differently are written as variants of the module. Every other module is
flattened into the kept unit or top above it.

==================  ===================================================
top                 kept units
==================  ===================================================
``lme_freelist``    ``lme_ram_1r1w``, so that a small top runs the
                    hierarchical path of the flow
``lme_match``       ``lme_match_issue``, ``lme_match_bucket_hash``,
                    ``lme_match_exec``, ``lme_match_hash``,
                    ``lme_auction_walk``, ``lme_auction``,
                    ``lme_price_time_fill``, ``lme_ostore``, ``lme_ram_pdp``
``equities``        every unit of the block diagram (``lme_regs``,
                    ``lme_ingress``, ``lme_seq``, ``lme_replay``,
                    ``lme_freelist``, ``lme_pretrade``, ``lme_core_ctl``,
                    ``lme_dispatch``, ``lme_journal``, ``lme_match``,
                    ``lme_hash``, ``lme_pchain``, ``lme_mcancel``,
                    ``lme_evgen``, ``lme_egress``, ``lme_mdtx``), the
                    record check ``lme_crc64``, its check extension
                    ``lme_crc64_zeros`` and those of ``lme_match``
``futures``         as ``equities``
==================  ===================================================

The RAM wrapper ``lme_ram_pdp`` is kept wherever it appears, because at the
reduced sizes many of its arrays are built from flops and make most of the
registers of ``lme_match``. The bucket hash of the issue stage is kept so
that its products are proved alone between the ports of its unit. Without it
the proof of the issue stage gave no answer (Release 1.1 below). The
pro-rata units (``lme_match_prorata``, ``lme_alloc_prorata`` with its scan,
emitter and dividers) are flattened into ``lme_match`` and proved with it.
Kept apart, each of them was built with the wire estimate of its own size,
and the reduced futures synthesis then missed the layout estimate on paths
inside them or at their ports: by 195 ps on the tree before the carry-select
dividers, and by 72 to 280 ps over seven variants of the allocation unit's
RTL and of the synthesis effort and aim. Flattened, the same RTL met the
estimate by 34 ps (synthesis runs by hand at the settings of ``make pnr``).
The record check
``lme_crc64`` is kept for the same reason. With iceberg orders the journal
tap and the replay reader each hold a check over two beats and one over
three, and synthesis merged the two into one network of exclusive ors that
the proofs of ``lme_replay`` in both builds and of ``lme_journal`` in the
futures build left undecided in 1,792 s (Layouts with iceberg orders below).
With the check units kept, ``lme_replay`` and ``lme_journal`` synthesized
alone at their default sizes were proved in 8 s and 12 s, and their check
units in 5 to 14 s (the synthesis and unit proof scripts of the make step run
by hand, not a make target). With stop orders both units form the check of a
three-beat record from the check of its first two beats through the check
extension ``lme_crc64_zeros`` (the Common blocks document), so each holds one
check network, and the extension is kept as well. The other unit
tops are synthesized flat. With kept units, synthesis also keeps
a macro that nothing reads, as the reference of its unit does, and leaves
out the rewrites that are hardest to prove, because the unit proofs run
without the hints that a flat proof takes from the synthesis stages.

Layout
------

``make pnr`` lays out each top of ``PNR_TOPS`` (``syn/pnr.mk``) at reduced
sizes, from ``syn/config.mk`` and ``syn/lme_top.sdc``. The tops run in
parallel (``PNR_JOBS``), each in ``build/pnr/<top>/``, through these steps:

#. synthesis at the reduced sizes, as above (``synth/``, exit status in
   ``synth/synth.rc``),
#. OpenROAD-flow-scripts with the netlist as ``SYNTH_NETLIST_FILES``
   (``flow/``, log in ``flow.log``, exit status in ``flow.rc``),
#. static timing of ``6_final.v`` with ``6_final.spef`` in OpenSTA, once with
   the SS libraries (WC) and once with the FF libraries (BC), by
   ``syn/signoff.tcl`` (``signoff_WC.log``, ``signoff_BC.log``),
#. equivalence in two steps, the synthesized netlist against the RTL unit
   by unit (``equiv/synth/``, below) and the routed netlist ``6_final.v``
   against the synthesized one with every register paired with its own
   (``equiv/layout/``),
#. a gate-level run of the routed netlist ``6_final.v`` from unknown values,
   with the kit's cell models and their timing left out, through reset, and
   for a shipped build through the top-level smoke test (``xcheck.log``).

``PNR_FLOW_GOAL=cts`` stops the flow after clock-tree synthesis, which
measures the clock-tree figures of the port clock ahead of a layout. A whole
layout reports them at the same point (``4_1_cts.log``). ``PNR_KEEP_SYNTH=1``
lays out the netlist of an earlier synthesis of the same top instead of
synthesizing again.

Equivalence
~~~~~~~~~~~

The synthesis step of the equivalence proves each kept unit of the
synthesized netlist against a reference written from its own RTL module
with the parameters of its instance, and then the top above the units. In
each proof the kept units below the one proved are black boxes on both
sides, paired by instance name, and the macros are compared at their pins.
The registers are free, as in the direct proof of a flat netlist, and a
flat netlist is one unit, proved with the stages of its synthesis as hints.
A module of the netlist that no proof reaches fails the step. Each proof
has its own wall budget (``EQUIV_UNIT_BUDGET_S``, 1800 s by default), and
``EQUIV_JOBS`` proofs run at once (one by default). The verdict of each
unit, with its time, is written to ``equiv/synth/units.txt``.

The layout step proves the flat routed netlist against the synthesized
netlist, hierarchy included, with every register paired with its own. The
router flattens the kept units into names of the form ``u_unit/name``, which
the checker pairs with the hierarchical names of the synthesized netlist.

The layout settings in ``syn/config.mk`` are:

=========================  ===============================================
variable                   value
=========================  ===============================================
``CORNER``, ``CORNERS``    WC, then WC BC
``WC_LIB_FILES``           the platform's WC NLDM files and the macros'
                           typical views
``BC_LIB_FILES``           the platform's BC NLDM files and the same
                           typical macro views
``ADDITIONAL_LEFS/LIBS``   every fakeram7 and fakeregfile view
``MACRO_PLACE_HALO``       2 2
``GDS_ALLOW_EMPTY``        ``fake.*``
``CORE_UTILIZATION``       40
``PLACE_DENSITY``          0.60
``HOLD_SLACK_MARGIN``      35
``SLEW_MARGIN``            20 (%)
``CAP_MARGIN``             20 (%)
``POST_CTS_TCL``           ``syn/cts_latency.tcl``, the insertion delay
``PRE_CTS_TCL``            ``syn/cts_constraints.tcl``, the constraints
                           read again as for a propagated clock, then
                           ``syn/hold_buffers.tcl``
``PRE_GLOBAL_ROUTE_TCL``   ``syn/hold_buffers.tcl``, hold buffers up to 80%
                           of the design instead of the default 20%, a
                           repair of slew and capacitance after each timing
                           repair, and the port clock kept on the tree
=========================  ===============================================

The margins cover the difference between the parasitics of global routing,
which the last repairs read, and the extracted ones after detailed routing,
which the flow's final figures and sign-off read. With a hold margin of 20 ps,
``lme_match`` ended 1.04 ps short of hold at WC by the flow's own final
timing, on an input port path repaired to +20 ps after global routing, and
the equities build ended with nine hold buffers up to 33 ps over the slew
limit, because the hold repair runs after the flow's repair of slew and
capacitance and nothing repaired them after it. The hook therefore repairs
slew and capacitance again after every timing repair, with the margins above.
The higher buffer cap was needed while the hold uncertainty after clock-tree
synthesis was 50 ps, which asked for delay on most short register-to-register
paths, and the flow stopped repairing at its default cap.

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

Runs of the large tops
~~~~~~~~~~~~~~~~~~~~~~

The machine that runs the layouts is shared, so the large tops run one or
two at a time, within about 12 GB. Each command below is given
``SYNTH_THREADS=3``, and each layout also ``JOBS=2 PNR_JOBS=1 EQUIV_JOBS=2``
(two cores for the flow, two unit proofs at once). The steps of one top run
one after another, the two sign-off corners too, so its peak is that of one
step:

==================================================  =============  ===============================
command                                             peak           expected time
==================================================  =============  ===============================
``make pnr PNR_TOPS=equities``                      9.6 GB         3 to 3.5 h: synthesis 5 to 25
                                                    (detailed      min, flow 65 min, sign-off
                                                    routing)       2 x 19 min, unit proofs 40 min
``make pnr PNR_TOPS=futures``                       10 to 11 GB    somewhat longer than equities
                                                    (estimated)    (12% more cells)
``make pnr PNR_TOPS=lme_match``                     5.4 GB (flow)  1.5 to 2 h: flow 53 min, unit
                                                                   proofs 35 min
``make synth SYNTH_RUNS=equities``                  7.5 GB         11 min
``make synth SYNTH_RUNS=futures``                   13.0 GB        14 min
``make synth SYNTH_RUNS=lme_match_equities``, then  1.8 GB         5 to 13 min each
``lme_match_futures``
==================================================  =============  ===============================

The equities layout can run beside the two ``lme_match`` syntheses (11.4 GB
at most), and the ``lme_match`` layout beside nothing larger than those.
The futures layout and the full-size equities synthesis each run alone. The
full-size futures synthesis needs 13 GB, above the 12 GB of these runs, so
it runs with the machine otherwise idle. The times are those of the earlier
runs named in the results below, on a loaded machine, with unit proofs
bounded by the slowest unit and its 1,800 s budget. The futures layout has
not been run, so its figures are estimated from the cell counts.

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
to 646,587 cells (166,472 registers, 195 macros) on the tree of release 1.1,
before iceberg orders.

Pass criteria
~~~~~~~~~~~~~

A top passes when every criterion below holds. A missing log, report or
exit status and an unparsed figure fail it. The flow's figures are read from
its step logs (``flow/logs/asap7/<design>/base/<step>.json``) and reports.

==================  ==========================================================
criterion           source
==================  ==========================================================
synthesis           exit 0 of the synthesis step (``synth/synth.rc``), and
                    its layout estimate ``slack_ps`` ≥ 0 in
                    ``synth/summary.txt``
layout exit 0       the flow (``flow.rc``)
setup slack ≥ 0     OpenSTA, WC and BC
hold slack ≥ 0      OpenSTA, WC and BC
flow slack ≥ 0      ``finish__timing__setup__ws`` and
                    ``finish__timing__hold__ws`` of ``6_report``
flow counts = 0     ``setup_violation_count``, ``hold_violation_count``,
                    ``max_slew``, ``max_cap`` and ``max_fanout`` of
                    ``finish__timing__drv__`` in ``6_report``, the placement
                    check ``design__violations`` of ``5_3_fillcell``, and
                    ``placeopt__timing__drv__floating__nets`` and
                    ``__pins`` of ``3_4_place_resized``
route DRC = 0       ``detailedroute__route__drc_errors`` of ``5_2_route``,
                    and ``5_route_drc.rpt`` empty
antenna = 0         ``detailedroute__antenna__violating__nets`` and
                    ``__pins`` of ``5_2_route``, and ``drt_antennas.log``
                    empty
unrouted nets = 0   signal nets of two or more pins without wiring in
                    ``6_final.def``
equivalence         the checker's exit 0 for every kept unit and the top
                    above them, and for the layout step (a time-out, no
                    answer or a missing unit fails)
X check             exit 0, ``TEST PASSED``, and every control output known
                    on each of 64 cycles after reset is released
==================  ==========================================================

At a macro pin the slack criteria are judged with the macros' typical
timing. The flow's slacks are its final timing of both corners in one run,
with the parasitics it extracts and the port clock's latency of that run, so
they can differ from those of sign-off, and both are judged.

Only the last report of each figure is judged, because the repairs after an
earlier step change its figures (placement reports hold violations that the
hold repair after clock-tree synthesis removes). Three kinds of flow figures
are not criteria. The global router may end with overflow against the track
capacity it keeps back for detailed routing (``lme_seq`` and ``lme_journal``
in a run of this tree, every edge with tracks still free), and
detailed routing then finishes it, so the route DRC and unrouted criteria
stand for it. The flow counts one error in its netlist-reading and
clock-tree steps of every layout read so far, where the constraints ask the
timer for the design's name and catch its refusal. An error that stops a
step fails the layout's exit status instead. The power, IR drop and clock
skew figures have no limit.

``make pnr`` prints one line a top, a table of these figures, the verdict
and time of every unit proof of each top, and the closing count, and writes
them to ``build/pnr/summary.txt``.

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
figures of Layout flow mends were measured on this tree, those of Table
readout on the tree before it, those of Refusal of CMD
writes in replay on the tree before it, those of Sequencing and idle mends on
the tree before that, those of
Exact level totals on the tree with exact level totals, those of Iceberg orders on the tree with iceberg orders and those of
Stop orders on the tree with stop orders. Every figure after Stop orders, the
layouts included, was measured on the tree of release 1.1 or earlier, before
iceberg orders.

Layout flow mends
~~~~~~~~~~~~~~~~~

This tree changes the layout settings (hold margin 35 ps, slew and
capacitance margins of 20%, and the repair of slew and capacitance after each
timing repair), flattens the pro-rata units into ``lme_match`` in the reduced
futures synthesis, builds the share dividers with carry-select radix-4 stages
and forms the emitter's fills beside one compare. ``make pnr`` now also judges
the synthesis status and estimate, the flow's exit status and its own final
figures (Pass criteria above). Plain ``make pnr`` on a clean checkout, seven
tops at once on 8 cores, passed all seven in 160 minutes (394 minutes of
processor time), with a peak of about 22 GB of memory while both builds were
routed, and gave:

================  =======  ========  =========  =======  =========  =======  ==========  =========
top               cells    estimate  setup WC   hold WC  setup BC   hold BC  flow setup  flow hold
================  =======  ========  =========  =======  =========  =======  ==========  =========
``lme_regs``      5,951    +12       +242.98    +82.92   +1,356.59  +34.25   +206.74     +34.25
``lme_freelist``  10,100   +184      +1,312.83  +97.16   +1,585.34  +34.49   +1,254.72   +34.22
``lme_journal``   42,063   +48       +27.70     +88.81   +1,244.30  +24.98   +67.43      +24.97
``lme_seq``       36,930   +5        +254.64    +91.06   +1,399.35  +29.45   +253.81     +23.42
``lme_match``     413,432  +86       +266.37    +67.98   +1,501.38  +21.49   +266.06     +21.58
equities          837,700  +71       +137.44    +74.39   +1,301.76  +16.65   +137.12     +15.33
futures           910,574  +34       +150.99    +69.64   +1,240.46  +12.36   +147.34     +12.31
================  =======  ========  =========  =======  =========  =======  ==========  =========

Every layout has no route DRC, antenna, slew, capacitance, placement or
unrouted-net violation. The equities build proved 63 of 63 kept units
against their RTL and the futures build 67 of 67, where ``lme_match`` with
the pro-rata units inside it took 127 s and the longest proof, of a bucket
hash unit, 898 s. ``lme_match`` alone proved its 28 units, the longest
``lme_auction_walk`` in 801 s. Every routed netlist was proved equal to its
synthesized one, and every X check passed, the smoke test of both builds
included.
The same plain ``make pnr`` on the tree before passed by its summary of then,
but by the flow's own final figures ``lme_match`` was 1.04 ps short of hold
at WC and the equities build held nine slew violations, and the reduced
futures synthesis missed its estimate by 195 ps. The larger hold margin and
the repairs after it cost setup at WC: equities +208.94 to +137.44 ps, futures
+171.06 to +150.99 ps and ``lme_journal`` +177.14 to +27.70 ps, whose latest
path runs from its message input, which the hold repair pads. Hold at BC rose
in every layout, from +6.34 to +23.58 ps to +12.36 to +34.49 ps.

Plain ``make synth`` gave the equities build 1,403,371 cells and +27 ps by the
layout estimate, as on the tree before, whose RTL in that build is the same.
The futures build gave 2,188,389 cells (560,884 registers, 1,434 macros) and
+72 ps, where the tree before missed by 161 ps on a radix-4 stage of the share
divider. Its latest path now runs from pre-trade's instrument table read into
the unit that works out the REF and TICK arguments of an admin command
(``lme_pretrade_ref``), and with an ideal clock it is
198.85 ps short. Both runs took 11 minutes in all.

Table readout
~~~~~~~~~~~~~

The TBL_INDEX write that waits for its entry changes ``lme_regs`` (a write
state and the readout request), ``lme_pretrade`` and
``lme_pretrade_access`` (the read that goes ahead of a held stage 0 and the
reread after it). ``lme_seq`` and ``lme_match`` are unchanged, so they were
not laid out again, and their figures below stand. After these runs
``lme_regs`` gained concurrent assertions of the readout, which synthesis
does not see: ``make synth SYNTH_RUNS=lme_regs`` gave a byte-identical
netlist before and after them.

``make pnr PNR_TOPS='lme_regs equities futures'`` ran on this tree, the three
tops side by side (two cores each) while tests ran beside them. Every top met
in its first attempt every criterion that the summary judged then:

==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
top (make pnr)  cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities        837,700  +208.94   +44.64   +1265.13  +6.34    0    0         63 of 63     pass
futures         911,744  +171.06   +22.81   +1229.16  +7.00    0    0         73 of 73     pass
``lme_regs``    5,951    +245.20   +75.89   +1362.83  +23.58   0    0         1 of 1       pass
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

The whole runs took 73 minutes (equities) and 79 minutes (futures) of wall
time, and ``lme_regs`` 2 minutes. The peak memory was not recorded. The
latest WC setup end of both builds is the auction price search
(``u_match.u_auction.u_search.gap_r``), whose RTL is unchanged. The latest BC
hold ends are data pins of memory macros, the payload ring in pre-trade
(equities) and the dispatcher's message store (futures), timed with the
macros' typical views as above. The reduced futures synthesis missed the
layout estimate by 195 ps, and the layout met it. The reduced equities
synthesis met the estimate by 71 ps. The summary of these runs judged
neither the exit status of synthesis and of the flow nor the flow's own
figures (Pass criteria), which were added later and were not read for them.
On its estimate alone, futures fails ``make pnr`` now.

Full-size synthesis (``make synth SYNTH_RUNS=equities`` and ``futures``, one
after the other, three threads, and futures again with four):

=========  =========  =========  ======  ============  ========  ===========
build      cells      registers  macros  area (um2)    estimate  ideal clock
=========  =========  =========  ======  ============  ========  ===========
equities   1,403,371  346,394    1,370   3,125,281     +27 ps    -300.72 ps
futures    2,175,039  560,804    1,434   2,384,040     -161 ps   -301.87 ps
=========  =========  =========  ======  ============  ========  ===========

Equities meets the estimate, its latest path running from a read register of
the order store's macro bank to the market data register of the core
(``u_match.md_r``). Futures misses it by 161 ps on a radix-4 stage of the
16-bit share divider of an allocation lane (``u_div_narrow``, ``work_r[6]``
to ``remainder_r[7]``), the path that met by 14 ps on the tree before with
the same RTL. Synthesis of this tree gave the same netlist figures with three
and with four threads. The tree before, synthesized again on the same day,
gave +14 ps once more, so the move comes from the changed pre-trade logic
and not from the run. A variant of the pre-trade change that feeds the table
request without the admin write term to the ready and the port select, equal
at the ports, gave -64 ps on the same path. This path has met and missed by
up to 160 ps on trees whose divider RTL did not change, and it is listed in
the known issues with its figure.

Refusal of CMD writes in replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The refusal of a CMD write that finds the immediate queue full in replay
changes ``lme_regs`` (the refusal at the write's fire cycle and its response),
``lme_seq`` (the queue's room as an output), ``lme_host`` and ``lme_top``
(the wire between them). ``lme_match`` is unchanged, so it was not laid out
again, and its figures below Sequencing and idle mends stand. After these
runs ``lme_regs`` gained concurrent assertions and two reworded comments,
which synthesis does not see: ``make synth SYNTH_RUNS=lme_regs`` gave a
byte-identical netlist before and after them.

``make pnr`` ran on this tree, ``equities`` and ``futures`` side by side
(three cores each) with ``lme_regs`` and ``lme_seq`` beside them. Every top
met every criterion in its first attempt:

==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
top (make pnr)  cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities        837,343  +165.99   +55.55   +1284.02  +10.49   0    0         63 of 63     pass
futures         918,951  +247.23   +36.77   +1335.40  +2.64    0    0         73 of 73     pass
``lme_seq``     36,930   +240.69   +66.85   +1359.76  +16.09   0    0         1 of 1       pass
``lme_regs``    5,959    +265.38   +67.25   +1389.24  +20.92   0    0         1 of 1       pass
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

The whole runs took 44 minutes (equities) and 53 minutes (futures) of wall
time, and the two units 7 minutes. The peak memory was not recorded. The
latest BC hold end of the futures build is a data pin of a payload ring
macro in pre-trade (``u_payload_ring``), timed with the macro's typical view
as above. The reduced futures synthesis missed the layout estimate by 271 ps
(ideal clock -412.16 ps), on a path of the replay reader from its record
register to its output message (``u_replay.rec_r`` to ``out_msg_r``), which
is not new RTL, and the layout met it. The reduced equities synthesis met the
estimate by 38 ps.

Full-size synthesis (``make synth SYNTH_RUNS=equities`` and ``futures``, four
threads, one after the other, 5 minutes each):

=========  =========  =========  ======  ============  ========  ===========
build      cells      registers  macros  area (um2)    estimate  ideal clock
=========  =========  =========  ======  ============  ========  ===========
equities   1,410,219  346,393    1,370   3,125,700     +4 ps     -285.50 ps
futures    2,183,295  560,803    1,434   2,384,325     +14 ps    -266.00 ps
=========  =========  =========  ======  ============  ========  ===========

By the estimate the latest path of equities runs between two stages of
pre-trade's check pipeline (``u_pretrade.check_r[1]`` to ``check_r[2]``),
where the tree before had the auction price search, and that of futures
through a radix-4 stage of the 16-bit share divider of an allocation lane
(``u_div_narrow``), as before. With an ideal clock the latest ends are the
handle allocator's summary register into its leaf RAM's macro (equities) and
the pro-rata unit's pick request from a context register (futures), neither
in the changed units. Both builds meet the estimate, the futures build now by
14 ps where the tree before missed by 98 ps with unchanged RTL on that path.

Sequencing and idle mends
~~~~~~~~~~~~~~~~~~~~~~~~~

The mends of the disconnect marker's timestamp, the late and release windows,
the live number after a replay and STATUS.IDLE change ``lme_ingress``,
``lme_seq``, ``lme_host``, ``lme_regs`` and ``lme_top``. The sequencer gains
two registers of the time input, the two windows, the fall count and the
64-bit release horizon, and the first cycle of IDLE is formed from the
gateway inputs and the register file's write handshakes. ``lme_match`` is
unchanged, so its synthesized netlist is the one of the tree with exact level
totals, cell for cell.

``make pnr`` ran on that tree, ``lme_match`` first, then ``equities``,
``lme_seq`` and ``lme_regs`` beside it, then ``futures``:

==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
top (make pnr)  cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities        836,015  +186.85   +34.40   +1265.75  +10.19   0    0         63 of 63     pass
futures         918,250  +242.12   +37.98   +1262.27  +7.33    0    0         73 of 73     pass
``lme_match``   413,432  +258.84   +40.10   +1443.18  +17.09   0    0         27 of 28     pass
``lme_seq``     36,929   +293.82   +64.66   +1419.89  +15.35   0    0         1 of 1       pass
``lme_regs``    6,016    +296.94   +68.91   +1409.72  +22.13   0    0         1 of 1       pass
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

Every top met every criterion in its first attempt except ``lme_match``,
whose proof of ``lme_auction_walk`` gave no answer in 1,794 s of its 1,800 s
budget while the machine also ran the other layouts and the tests, so
``make pnr`` failed it. The same proof job, run again alone with the same
budget, proved the unit equivalent in about 780 s, and the same unit of both
shipped builds was proved inside ``make pnr`` (1,078 s and 292 s). The
routed ``lme_match`` netlist is equal to its synthesized one in the layout
step. As above, the WC and BC figures time the memory macros with their
typical views. The reduced futures synthesis missed the layout estimate by
258 ps (ideal clock -412.16 ps) on the path from the allocation unit's
share sum through the first emit step's rest, fill and remaining quantity
(``u_emit.share_sum_r`` to ``u_emit.qty_rem_r``), which is not new RTL, and
the layout's repair met it (+216.13 ps after global routing). The reduced
equities synthesis met the estimate by 72 ps.

Full-size synthesis (``make synth SYNTH_RUNS=equities`` and ``futures``, four
threads):

=========  =========  =========  ======  ============  ========  ===========
build      cells      registers  macros  area (um2)    estimate  ideal clock
=========  =========  =========  ======  ============  ========  ===========
equities   1,410,941  346,393    1,370   3,125,886     +2 ps     -245.06 ps
futures    2,177,871  560,803    1,434   2,383,961     -98 ps    -396.51 ps
=========  =========  =========  ======  ============  ========  ===========

The latest path by the estimate runs in equities through the auction price
search (``u_search.high_r`` to ``u_search.gap_r``), and in futures through a
radix-4 stage of the 16-bit share divider of an allocation lane, as with
exact level totals. Neither path is in the changed units. A second futures run
with three threads was stopped by the machine's memory limit while the
coverage compiles ran beside it, and was not repeated.

Exact level totals
~~~~~~~~~~~~~~~~~~

Exact level totals widen the level record by 35 bits (the total and the shown
aggregate to 50 bits each, the wide bit gone), which still fits six 39-bit
macros a bank, so the level store keeps its macros. They add a select on the
high bits behind each 32-bit level add, widen the auction's reader, price
search and fill cursors to 50 bits, and change the pro-rata allocation unit
(the count pass skipped without a self-trade group, two radix-4 dividers and a
register stage on the mirror reads). ``lme_pretrade`` and ``lme_match`` were
split, with the same registers.

Full-size synthesis (``make synth SYNTH_RUNS=equities`` and ``futures``) meets
the layout estimate, with less margin than with stop orders:

=========  =========  =========  ======  ============  ========  ===========
build      cells      registers  macros  area (um2)    estimate  ideal clock
=========  =========  =========  ======  ============  ========  ===========
equities   1,401,212  346,690    1,370   3,125,180     +15 ps    -309.37 ps
futures    2,191,915  561,620    1,434   2,384,760     +8 ps     -357.33 ps
=========  =========  =========  ======  ============  ========  ===========

The latest path by the estimate runs in equities from the order store's read
register to a report register of the core, as with stop orders (+89 ps
then), and in futures through a radix-4 stage of the 16-bit share divider of
an allocation lane. The equities path starts at a macro pin, which synthesis
times with the macro's typical view, so its slack at the slow corner is not
known. Both ran on the tree before the ingress change below,
which they do not contain. The synthesis of ``lme_match`` alone at the
equities sizes gave 338,604 cells, +13 ps and -455.66 ps, and at the futures
sizes 405,269 cells, +25 ps and -479.1 ps (``make synth
SYNTH_RUNS='lme_match_equities lme_match_futures'``, the first on the tree
before the pro-rata register stage).

Layouts with exact level totals
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make pnr`` ran on this tree with the settings of the stop-order layouts
(hold margin 20 ps), ``equities`` and ``lme_match`` beside each other and
``futures`` in a second call:

==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
top (make pnr)  cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities        836,423  +166.43   +45.00   +1321.64  +5.45    0    0         63 of 63     pass
futures         911,334  +188.04   +45.34   +1280.68  +4.46    0    0         73 of 73     pass
``lme_match``   413,432  +258.84   +40.10   +1443.18  +17.09   0    0         28 of 28     pass
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

The macro pins of this table are timed with their typical views at WC and BC
alike. The futures row is the second attempt. In the first, the reduced
synthesis missed the clock by 345 ps by the estimate, on the path from the
allocation unit's mirror read through the scan into the share product, and
the flow was stopped; the register stage on the mirror reads mended it. The
synthesis of the second attempt still missed the estimate by 36 ps, on the
auction price search's imbalance sum (50 bits now), and its layout met every
criterion. The equities row is the second attempt. The first (835,182
cells) missed setup at WC by 23.06 ps, with hold +29.06 ps, BC +1192.65 ps
and +1.48 ps, no DRC and 63 of 63 units proved, on the ingress's ahead limit
(``s1_ahead_limit_r``): a 65-bit add of the time input, whose path the hold
repair had lengthened with buffers, as in the first iceberg attempt. The
ahead check now compares the timestamp with the registered arrival time plus
the allowed lead in the first stage, so no adder follows the time input, and
the second attempt, on the last RTL, meets every criterion.
``lme_match`` met every criterion in the first attempt. The futures and
``lme_match`` layouts ran before the last two changes of the RTL, a
combinational block for the outputs of ``lme_match_book`` (for line coverage)
and the ingress change, and ``lme_match`` also before the pro-rata register
stage, which it does not contain. The GDS merge was not run.

Iceberg orders
~~~~~~~~~~~~~~

Iceberg orders change ingress (the display checks), pre-trade (the display
divider), the sequencer (the display quantity in the hold-back entry), the
dispatcher (the display quantity in its message store), the journal tap and the replay reader (the third beat), the state hash (the order
image of an iceberg) and the matching core with its allocation and auction
units. Each changed unit was synthesized alone at its default sizes, and
``lme_match`` at the sizes of each build, by ``make synth
SYNTH_RUNS=<run>`` on the present tree. Every unit but ``lme_match`` was
also run by the same target on a copy of the tree of release 1.1:

======================  =======  =========  ======  ==========  ===========  ==========================
run                     cells    registers  macros  slack (ps)  ideal clock  release 1.1: cells, slack,
                                                                             ideal clock
======================  =======  =========  ======  ==========  ===========  ==========================
``lme_ingress``         43,032   11,952     0       0           -345.90      41,749, 13, -309.68
``lme_pretrade``        58,447   13,870     36      70          -138.64      52,466, 63, -136.04
``lme_seq``             118,557  30,930     32      115         29.92        108,773, 27, -213.99
``lme_dispatch``        57,018   13,468     20      26          55.61        55,800, 122, 193.50
``lme_journal``         33,010   9,304      2       44          71.57        33,067, 28, 107.68
``lme_replay``          15,038   3,498      0       13          -11.91       11,499, 10, 9.75
``lme_hash``            11,030   1,566      12      1,534       1,340.00     9,974, 1,550, 1,287.69
``lme_alloc_prorata``   38,167   9,319      48      5           -274.84      37,739, 2, -290.58
``lme_auction_walk``    41,199   9,743      0       3           -178.13      38,207, 3, -130.31
``lme_match_equities``  265,262  -          -       46          -291.78      245,670, 66, -309
``lme_match_futures``   343,631  -          -       81          -481.82      321,891, 65, -385
======================  =======  =========  ======  ==========  ===========  ==========================

Every run meets the layout estimate. The registers and macros of the two
``lme_match`` runs were not recorded, and their release 1.1 figures are
those of Earlier rounds below. The latest path of ``lme_ingress`` by the
layout estimate runs from ``i_rate_window`` through the window-end adder, as
in release 1.1, where it had 13 ps. The display checks do not touch that
path, so the loss comes from a different netlist rather than a longer path.
The pre-trade macro added is the register file that the payload ring needs
for the display quantity. The dispatcher's latest path by the layout
estimate runs from ``i_core_en`` to the report output ``o_rpt``, where
release 1.1 had it from ``i_done_ctx`` to the same output with 122 ps. The
journal tap keeps its cell count with the third beat, and the replay reader
grows by 3,539 cells. These runs made no layout.

Layouts with iceberg orders
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make pnr PNR_TOPS=equities`` and ``futures`` ran twice on the tree with
iceberg orders, one top a run and the two beside each other on three cores
each, with the flow's hold margin at 20 ps. The RTL of both attempts is that
of the final tree but for comments. The first attempt kept the units of
release 1.1. The second also kept the record check ``lme_crc64`` (Kept units
above), with a new synthesis:

==================  =======  ========  =======  ========  =======  ===  ========  ============  =======
top (make pnr)      cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence   X check
==================  =======  ========  =======  ========  =======  ===  ========  ============  =======
equities, first     726,326  +114.73   +50.66   +1228.33  +0.59    0    0         54 of 55      pass
futures, first      807,899  +171.00   +36.03   +1272.11  +10.22   0    0         67 of 69      pass
equities, second    762,448  -23.03    +47.10   +1233.84  +3.37    0    0         61 of 61      pass
futures, second     837,471  +111.23   +30.12   +1233.61  +1.19    0    0         75 of 75      pass
==================  =======  ========  =======  ========  =======  ===  ========  ============  =======

The macro pins of this table are timed with their typical views at WC and BC
alike. The second futures layout meets every criterion. In the first attempt
the timing of both builds was met, every routed netlist was proved equal to its
synthesized one, and the proofs of ``lme_replay`` (both builds) and of
``lme_journal`` (futures) gave no answer in the 1,800 s budget. The equities
proof of ``lme_replay`` was run again alone on a quieter machine and again
gave no answer in 1,792 s. With the record checks kept, every unit of the
second attempt was proved, the slowest being the bucket hash units (up to
360 s). The second equities layout misses setup at WC on one end, the count
register of the journal's record buffer (``u_journal/u_buffer.ram_count_r[6]``,
-23.03 ps, TNS -23.03 ps), which the flow's own timing at its finish had met
with +115.81 ps. Keeping the checks apart costs 36,122 cells in the
equities build and 29,572 in the futures build, because synthesis no longer
shares the two checks' exclusive ors, and the layout estimate of the
synthesized netlists fell from +113 ps to +27 ps and from +88 ps to +10 ps.
The latest path of the first attempt in both builds was the ingress
timestamp window (``s1_ahead_limit_r``). The flows inserted 38,847 to
55,688 hold buffers at clock-tree synthesis and 6,101 to 9,724 at global
routing. These were the two attempts at the layouts of this tree, so the
equities miss stands in the Known issues document with both figures.

Stop orders
~~~~~~~~~~~

Stop orders change ingress, the sequencer and pre-trade (the trigger checks,
the trigger and the two-bit type in the hold-back entry, and the display
divider, which now also takes the trigger and is a module of its own), the
dispatcher, the journal tap and the replay reader (the trigger in the third
beat), the state hash (the 48-byte image of a stop and the last-price term),
the auction walk (the last price at an uncross) and most of the matching core
(the stop ladders in the level pool, the best triggers and the last price in
the header, and the lookup, level, trigger and seek steps). The journal tap and
the replay reader hold one check network each (Kept units above).

``make synth SYNTH_RUNS=lme_match_equities`` and ``lme_match_futures`` on the
tree with stop orders gave the figures below. The iceberg figures are those of
the same target run again on a copy of the tree with iceberg orders, which
repeated the cells and slacks of Iceberg orders above to the last digit:

======================  =======  =========  ======  ==========  ==========  ===========  =================================
run                     cells    registers  macros  area (um2)  slack (ps)  ideal clock  iceberg: cells, registers,
                                                                                         macros, slack, ideal clock
======================  =======  =========  ======  ==========  ==========  ===========  =================================
``lme_match_equities``  326,764  67,896     630     1,963,267   76          -371.03      265,262, 54,173, 536, 46, -291.78
``lme_match_futures``   394,074  83,330     428     1,278,148   58          -410.43      343,631, 71,650, 360, 81, -481.82
======================  =======  =========  ======  ==========  ==========  ===========  =================================

Both runs meet the layout estimate. At the equities sizes the macros are 560
fakeram7_2048x39 (464 before), 6 fakeram7_256x256 and 64 fakeram7_256x32 (72
before). At the futures sizes they are 360 fakeram7_2048x39 (320 before), 32
fakeram7_256x32 and 36 fakeram7_64x28 (8 before). The growth comes from the
order record, which is 463 bits wide where it was 367, and from the bitmaps,
which are twice as deep.

The latest path by the layout estimate at the equities sizes runs from the
order store's read register to the shown sum in the write data of the level
store (+75.54 ps). The iceberg tree had the same path, ending at the level
quantity, with 46 ps, and a run of the same target on an earlier state of the
core had it at +2 ps. The worst path with an ideal clock runs from a context's
clearing-walk direction through the bit scan, the bucket hash and the read
address select to an entry register of a level bucket way. This issue path was
also the iceberg tree's worst. At the futures sizes both the latest and the
worst path lie in the pro-rata lanes (the share product register at +57.96 ps
and the scan's peak register at -410.43 ps), which stop orders leave as they
were.

Layouts with stop orders
^^^^^^^^^^^^^^^^^^^^^^^^

``make pnr PNR_TOPS='equities futures lme_match' JOBS=6 SYNTH_THREADS=2
EQUIV_JOBS=2`` ran on the tree with stop orders, the three tops beside each
other on two cores each, with the flow's hold margin at 20 ps. This first
attempt meets every criterion in all three tops:

==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
top (make pnr)  cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======
equities        831,822  +223.95   +37.41   +1302.12  +6.18    0    0         63 of 63     pass
futures         905,509  +119.71   +43.29   +1261.51  +8.67    0    0         77 of 77     pass
``lme_match``   402,342  +269.65   +51.10   +1553.32  +12.73   0    0         28 of 28     pass
==============  =======  ========  =======  ========  =======  ===  ========  ===========  =======

The macro pins of this table are timed with their typical views at WC and BC
alike. The total negative slack is 0 for setup and hold at both corners. The
equivalence column counts the kept units proved equal to their RTL, the top
above them included, and every routed netlist was proved equal to its
synthesized one. The slowest unit proofs were the bucket hash units (1,345 s
in equities, 1,108 s in futures and 375 s in ``lme_match``), within the budget
of 1,800 s on a machine shared with other runs, where the layouts with iceberg
orders had taken up to 360 s. The X check ran the smoke test on each routed
netlist of a build (6 journal records, 4 reports and 3 market data records with
no model or testbench error) and the reset check on that of ``lme_match``. The
table is that of ``syn/pnr_summary.py`` over the three folders, the summary
step of ``make pnr``, run again once the equities layout had been completed.

The equities flow was stopped twice before its end, neither time by the
design.
The kernel's out-of-memory killer stopped its clock-tree step (8.2 GB) beside
another job's compile of 12 GB, and the layout ran again from the same
synthesized netlist under ``make pnr PNR_TOPS=equities PNR_KEEP_SYNTH=1
JOBS=2 EQUIV_JOBS=2``. That run filled the disk at the fill step, after
detailed routing had ended with no violation. The flow then went on from its
detailed-route result through its own stage targets (``do-5_3_fillcell
do-5_route do-5_route.sdc do-finish`` of OpenROAD-flow-scripts, with the
variables of the make step). Sign-off timing of the equities layout was run by
hand with the commands of the make step, the BC corner twice, because the
out-of-memory killer also stopped its first run. The unit proofs, the layout
step's proof and the X check of the equities build are those of the second
make call, which reached them after the flow had been completed. The GDS merge
of the equities layout was not run.

The synthesis step of ``make pnr`` gave 831,822 cells (198,712 registers,
184,640 um2, 150 macros) for equities and 905,509 cells (215,495 registers,
203,935 um2, 174 macros) for futures, against 762,448 and 837,471 cells in the
second layouts with iceberg orders. The layout estimate is +49 ps and +3 ps,
and the ideal clock -234.14 ps and -446.32 ps. The latest path by the estimate
runs in equities from the order store's read register to the shown sum of the
level store's write data, as in ``lme_match`` alone, and in futures through
the pro-rata scan to its peak register. ``lme_match`` at the reduced sizes has
98,286 registers and 20 macros, with +5 ps by the estimate on the level
quantity and -380.73 ps with an ideal clock, from the message quantity in the
execute stage's copy of a context to the shown sum of a joining order.

============================  ===============  ===============  ===============
figure                        equities         futures          ``lme_match``
============================  ===============  ===============  ===============
flow time, peak (two cores)   21 min, 10.4 GB  26 min, 11.2 GB  12 min, 5.4 GB
hold buffers (CTS, GRT)       36,902, 10,752   48,605, 16,079   31,890, 12,401
clock tree at WC (ps)         559.4 to 718.6   649.0 to 748.5   519.7 to 560.6
clock tree at BC (ps)         364.7 to 470.7   391.5 to 468.7   317.1 to 357.6
standard cells after routing  942,527          1,040,033        468,280
utilization                   42.7%            42.8%            43.3%
============================  ===============  ===============  ===============

The flow time is the sum of the flow's stages, and for equities that of the
runs that completed them. The standard cells leave out fill and taps. The
clock tree is the soonest and latest arrival at a register or macro after
clock-tree synthesis. Sign-off times the ports against the figures of
``syn/lme_top.sdc`` (728.2 and 485.2 ps for ``lme_top``, 580.0 and 349.1 ps
for ``lme_match``). The latest arrival of the futures tree at WC lies 20.3 ps
past its figure and that of ``lme_match`` at BC 8.5 ps past its own, while the
flow kept the port clock on the tree it built. The table was not changed.

The latest WC setup end of both builds is the ingress timestamp window
(``s1_ahead_limit_r``), as in the first layouts with iceberg orders. The count
register of the journal's record buffer, where the second equities layout
with iceberg orders missed WC setup by 23.03 ps, is not among the five latest
setup ends that sign-off lists at WC. The smallest hold slack of each build is at BC, on a context
register of the matching core in equities (+6.18 ps) and on a write data pin
of the payload ring's fakeregfile_32x46 in ``lme_pretrade`` in futures
(+8.67 ps), a macro pin whose hold at BC is therefore not known.

Full-size synthesis of both builds (``make synth SYNTH_RUNS=equities`` and
``make synth SYNTH_RUNS=futures``, four threads, one after the other) meets the
layout estimate. It ran on the tree with the one change made after the
layouts had started, which takes the core's last price of INSTR_REF,
INSTR_TICK and INSTR_ENABLE from the call price field and leaves the admin
command's own price to the journal (``lme_match_head``, ``lme_pretrade`` and
``lme_pretrade_table``). Every layout, the reduced synthesis included, and the
``lme_match`` runs above ran on the tree before that change. On the changed
tree the same ``lme_match`` runs gave 324,721 cells with +57 ps by the
estimate and -410.46 ps with an ideal clock at the equities sizes, and 397,942
cells with +59 ps and -598.16 ps at the futures sizes. The futures figure with
an ideal clock is a path from the level quantity of a context's walk queue to
the pro-rata unit's pick request register, which the layout estimate meets.

=========  =========  =========  ======  ============  ========  ===========  ==========  ========
build      cells      registers  macros  area (um2)    estimate  ideal clock  time        memory
=========  =========  =========  ======  ============  ========  ===========  ==========  ========
equities   1,344,134  337,558    1,370   3,120,070     +89 ps    -383.38 ps   6.2 min     8.8 GB
futures    2,172,723  562,868    1,434   2,383,154     +124 ps   -364.84 ps   4.9 min     14.0 GB
=========  =========  =========  ======  ============  ========  ===========  ==========  ========

Release 1.1 gave 1,186,242 cells and 1,199 macros (+79 ps, -336.80 ps) for
equities and 1,998,486 cells and 1,325 macros (+58 ps, -226.70 ps) for futures
(Final layouts below). The equities macros are 784 fakeram7_2048x39, 482
fakeram7_256x32, 38 fakeram7_256x256, 20 fakeram7_128x64, 26
fakeregfile_128x64, 14 fakeregfile_32x46, 4 fakeram7_64x28 and 2
fakeram7_64x256. The futures macros are 812 fakeram7_256x32, 472
fakeram7_2048x39, 64 fakeram7_256x256, 40 fakeram7_64x28, 26 fakeram7_128x64,
14 fakeregfile_32x46, 4 fakeregfile_128x64 and 2 fakeram7_64x256. The latest
path by the estimate runs in equities from the order store's read register to
a report register of the core (+88.88 ps), and in futures from the quantity
mirror of a pro-rata lane to its share product register. With an ideal clock
the worst path of equities is the issue path from a context's clearing-walk
direction to an entry register of a level bucket way, and that of futures runs
from the level quantity of a context's walk queue to the pro-rata unit's level
pick register.

Release 1.1
~~~~~~~~~~~

Release 1.1 closed the timing in the RTL. The matching core completes the
context fields that its next issue does not read (event index, acked and
the walk's counters, and in the price-time build the remaining quantity and
the walk queue's records) one cycle after the execute stage, and the
execute stage works on a copy of its context taken at issue (the Matching
core document). Every RAM wrapper drives each group of at most eight macros
from its own copy of the final address select, and the issue stage makes
one copy of its read address select per group (the Common blocks document).
The pro-rata unit splits its share multiply over two stages and uses a
carry-select divider stage. The sequencer compares the time input with a
head's release time in two halves side by side. No cycle figure changed
(ack latency 41 cycles, fills two cycles apart, the throughput, uncross and
walk figures of the README).

Final layouts
^^^^^^^^^^^^^

The final tree of release 1.1, before iceberg orders, keeps the bucket hash
of the issue stage in a unit of its
own and keeps the pro-rata scan and the dividers in the futures build's
synthesis (Kept units above). ``make pnr PNR_TOPS=equities``, ``futures``
and ``lme_match`` ran on it, one top a run, the three beside each other on
three or four cores each:

==================  =======  ========  =======  ========  =======  ===  ========  ===========  =======  ============
top (make pnr)      cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check  hold margin
==================  =======  ========  =======  ========  =======  ===  ========  ===========  =======  ============
equities            685,311  +183.26   +42.36   +1259.96  +6.17    0    0         55 of 55     pass     10 ps
futures, first      754,989  +262.47   +19.82   +1287.24  -1.06    0    0         68 of 68     pass     10 ps
futures, second     754,989  +184.87   +43.40   +1285.14  +2.47    0    0         68 of 68     pass     20 ps
``lme_match``       322,107  +290.28   +50.58   +1492.79  +12.13   0    0         28 of 28     pass     10 ps
==================  =======  ========  =======  ========  =======  ===  ========  ===========  =======  ============

The macro pins of this table are timed with their typical views at WC and BC
alike. The equivalence column counts the kept units proved equal to their
RTL, the top above them included, and every routed netlist was proved equal
to its synthesized one. The first futures layout missed hold at BC by 1.06 ps on
three ends (an execute copy bit of ``lme_match`` and two checkpoint read
registers of ``lme_hash``, -1.71 ps in all), with the flow's hold margin at
10 ps. The margin was raised to 20 ps (``syn/config.mk``), and the second
layout, made from the same synthesized netlist (``PNR_KEEP_SYNTH=1``),
meets every criterion. The equities and ``lme_match`` layouts ran with the
10 ps margin and were not run again with 20 ps. The unit proofs of the
second futures layout are those of the first, because the netlist is the
same file, and its sign-off, routed-netlist proof and X check were started
by hand with the commands of the make step, side by side. The slowest unit
proofs were ``lme_replay`` (743 s and 610 s) and the bucket hash units (399
to 613 s each), every one within the 1,800 s budget. The flow inserted
23,322 and 8,385 hold buffers in the equities build and 47,203 and 6,831 in
the second futures layout (at clock-tree synthesis and global routing). The
flows took 27 to 30 minutes each with a peak of about 8 GB. After these
layouts the bucket hash unit was rewritten from one continuous assignment a
RAM to one combinational block, so that line coverage counts it. The
function is the same, and the tree with that change was not laid out again.

Full-size synthesis of both builds on the final tree (``make synth
SYNTH_RUNS=equities`` and ``futures``) meets the layout estimate:

=========  =========  ======  ========  ===========  =========================================================
build      cells      macros  estimate  ideal clock  worst ideal-clock path
=========  =========  ======  ========  ===========  =========================================================
equities   1,186,242  1,199   +79 ps    -336.80 ps   a context register through the bitmap scan, the bucket
                                                     hash's carry chains and the read address select to a
                                                     bucket way's address register
futures    1,998,486  1,325   +58 ps    -226.70 ps   a context register to the pro-rata unit's request pick
                                                     register, then (-222.32 ps) the same bucket hash path
=========  =========  ======  ========  ===========  =========================================================

Both worst paths are in the issue stage, which the layout estimate times
with buffers and sizing and meets. With release 1.0's RTL the whole builds
were -1,723 ps and -1,891 ps with an ideal clock.

Earlier rounds
^^^^^^^^^^^^^^

The earlier layouts ran with the units kept in synthesis, the 20 ps hold
uncertainty from clock-tree synthesis on and the pass criteria above, but
with the bucket hash inside the issue stage. The
first round (lme_match, equities and futures) ran on the tree with the
completion stage, the address copies and the pro-rata changes, before the
renames of the review, the sequencer's split compare and the last
clean-ups. The second equities layout ran on the tree with the split
compare, which differs from the final tree in the reset term of two table
enables (lme_evgen and lme_mdtx, taken out and put back) and in names. The
sign-off steps, the unit proofs and the X check of these runs were started by
hand with the commands of the make steps, in parallel, and the X check ran
on the routed netlist, as the Makefile now does.

==================  =======  ========  =======  ========  =======  ===  ========  ==========================  =======
top (make pnr)      cells    setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence                 X check
==================  =======  ========  =======  ========  =======  ===  ========  ==========================  =======
``lme_match``       326,668  +365.90   +50.08   +1588.35  +11.29   0    0         23 of 24 units, the issue   pass
                                                                                  unit no answer; routed
                                                                                  equal to synthesized
equities, first     687,561  -5.01     +45.78   +1202.74  +6.21    0    0         50 of 51 units, the issue   pass
                                                                                  unit no answer; routed
                                                                                  equal to synthesized
futures, first      762,657  +83.40    +39.85   +1237.71  +4.61    0    0         47 units proved, the issue  pass
                                                                                  unit and one allocation
                                                                                  unit no answer, the rest
                                                                                  unfinished; routed equal
                                                                                  to synthesized
equities, second    690,597  +41.58    +22.72   +1205.62  +6.72    0    0         50 of 51 units, the issue   pass
                                                                                  unit no answer; routed
                                                                                  equal to synthesized
``lme_seq``         32,049   +326.65   +52.27   +1398.00  +11.59   0    0         equivalent                  pass
==================  =======  ========  =======  ========  =======  ===  ========  ==========================  =======

Cells are those of synthesis with the units kept, and the macro pins are
timed with their typical views at WC and BC alike. The total negative slack
of every passing corner is 0. The first equities layout missed setup at WC
by 5.01 ps on the sequencer's release compare (``u_seq.ripe_r[1]``), from
the time input's 625 ps budget through a 65-bit ripple compare of 2,390 ps.
The second, with the compare split in two halves, meets it, its worst setup
end now in the ingress lead check (``s1_ahead_limit_r``). ``lme_match``
alone, which missed setup at WC by 356.11 ps in the last layout of release
1.0, now meets it with 365.90 ps to spare, its worst end an output register
of the reports. The flow inserted 24,019 and 6,307 hold buffers in the first
equities layout (at clock-tree synthesis and global routing), against
250,584 and 15,130 with the 50 ps hold uncertainty. The flows took 30, 31
and 24 minutes (equities, futures, lme_match) on three or two cores with a
peak of 8.5 to 9.2 GB.

The unit proofs of the issue stage leave 14 bits of its plan output, the
bucket addresses made by the level hash (a product by a constant modulo
2\ :sup:`32`), undecided within 1,800 s in every netlist. An open-tool
proof of the same unit by Yosys and ABC (a miter of the RTL and the unit's
netlist with the cell functions of the Liberty files, decided by ``&cec``)
gave no answer in 1,775 s on the equities and futures netlists, and found a
planted fault in 0.2 s. In the futures build the proof of one of the two
pro-rata allocation units, whose share multiply is now two half products,
also gave no answer within 1,800 s, where the unit was proved before that
change. These earlier tops therefore did not meet the equivalence
criterion, which the final layouts above meet.

``make synth SYNTH_RUNS=lme_match_equities`` and ``lme_match_futures`` on
the final RTL of release 1.1 gave 245,670 cells (464 macros) with +66 ps by the layout
estimate and -309 ps with an ideal clock, and 321,891 cells (324 macros)
with +65 ps and -385 ps. Before the address copies the equities run was
-1,589 ps with an ideal clock, 2,287 ps of it one gate driving 64 macro
address pins. The whole builds at full size are given under Final
layouts above.

Earlier results
~~~~~~~~~~~~~~~

The results below were measured on the trees named in them, before release
1.1.

Synthesis
~~~~~~~~~

The runs of this part used two threads (``SYNTH_THREADS=2``) on a shared and
heavily loaded machine, so their run times are far above those of an idle
one. The peak memory is the largest resident size of the run as measured by
GNU time's ``-v``. The reduced builds are synthesized by the synthesis step
of ``make pnr``, run alone with the same command (``tools/synth.sh`` on
``lme_top`` with ``equities_PNR_PARAMS`` or ``futures_PNR_PARAMS``).

At full size, ``lme_match`` alone at the sizes of each build gave, on the
design before the changes below (before), with the changes and the split
walk hash that was later taken out (split), and on the final design (final):

==============================  =======  =========  ======  ==========  ==========  ===========  ========  ======
run                             cells    registers  macros  area (um2)  slack (ps)  ideal clock  time      memory
==============================  =======  =========  ======  ==========  ==========  ===========  ========  ======
``lme_match_equities``, before  204,379  43,572     464     1,368,955   105         -1,552       4.1 min   1.3 GB
``lme_match_equities``, split   227,213  43,572     464     1,371,395   60          -1,555       9.7 min   1.5 GB
``lme_match_equities``, final   224,920  43,572     464     1,371,220   84          -1,393       4.8 min   1.5 GB
``lme_match_futures``, split    302,051  62,476     324     1,007,898   77          -409         12.3 min  1.8 GB
``lme_match_futures``, final    301,808  62,476     324     1,007,757   -49         -395         4.0 min   1.8 GB
==============================  =======  =========  ======  ==========  ==========  ===========  ========  ======

Each row is ``make synth SYNTH_RUNS=<run>``. The run before the changes was
``make synth SYNTH_RUNS=lme_match`` on a copy of the tree, which has the
equities sizes as its defaults. The macros at the equities sizes are 392
fakeram7_2048x39 and 72 fakeram7_256x32, and at the futures sizes 284
fakeram7_2048x39, 32 fakeram7_256x32 and 8 fakeram7_64x28.

At the equities sizes the worst path with an ideal clock runs from the
execute context index through the ready mask, the arbiter and the selected
plan to the order store's read address, and then through one gate with no
buffers to 64 macro address pins. Before the changes the logic took
2,278 ps and the gate 2,300 ps. In the final run they took 2,112 ps and
2,306 ps. The issue plans leave the arbiter and the select on this path and
cost some 20,500 cells with eight contexts. The earlier runs of ``make synth
SYNTH_RUNS=lme_match`` had -1,196 ps on the same kind of path before the
auction unit and -1,362 ps with it, before the pro-rata and mass-cancel
changes. The latest path by the layout estimate is a read of a level bucket
way, from the execute stage's valid flag before the changes and from a
context register through the walk's hash after them, with 105 ps and 84 ps
to spare.

At the futures sizes the final run misses the layout estimate by 49 ps, on
a stage of the pro-rata allocation's divider (``u_alloc.u_div``, one quotient
bit a stage, a 49-bit compare and subtract), which none of the changes here
touched. The split run, which differs from it only in the walk hash, met the
estimate with 77 ps to spare, with its latest path from a context register
to the pro-rata unit's pick register. The synthesis tool calls such a miss
(1.6%) within the 3% by which layouts part from its estimate. A stage that
subtracts once and takes the compare from the borrow gave -48 ps (the same
target, 298,187 cells, 3.2 minutes) and was not kept. The worst path with an
ideal clock is in the pro-rata scan (``u_scan.peak_high_r``), in both runs.
The issue paths are not among the five worst ends there, so each is within
about 390 ps with an ideal clock.

Both shipped builds were then synthesized whole at full size on the final
design, each with three threads, the two side by side on a machine with no
other synthesis or layout (``make synth SYNTH_RUNS=equities`` and
``make synth SYNTH_RUNS=futures``). Both meet the layout estimate:

==========  =========  =========  ======  ==========  ==========  ===========  ========  =======
build       cells      registers  macros  area (um2)  slack (ps)  ideal clock  time      memory
==========  =========  =========  ======  ==========  ==========  ===========  ========  =======
equities    1,184,814  303,967    1,199   2,519,404   133         -1,723       11.1 min  7.5 GB
futures     1,980,021  523,950    1,325   2,099,819   75          -1,891       13.8 min  13.0 GB
==========  =========  =========  ======  ==========  ==========  ===========  ========  =======

The equities macros are 616 fakeram7_2048x39, 490 fakeram7_256x32, 32
fakeram7_256x256, 20 fakeram7_128x64, 2 fakeram7_64x256, 26
fakeregfile_128x64 and 13 fakeregfile_32x46. The futures macros are 396
fakeram7_2048x39, 812 fakeram7_256x32, 64 fakeram7_256x256, 26
fakeram7_128x64, 2 fakeram7_64x256, 8 fakeram7_64x28, 4 fakeregfile_128x64
and 13 fakeregfile_32x46. The latest path by the layout estimate runs in the
equities build from a context register of ``lme_match`` to the forwarding
register of a level bucket way, and in the futures build from the read
register of the order store to the pro-rata unit's part register. With an
ideal clock both builds miss by more than half the period. These runs did
not report where that worst path lies. In the runs of ``lme_match`` alone
above it is the order store's unbuffered read address, which the layout has
to buffer. An earlier attempt at the futures build, on a machine shared with
other jobs, was ended by the kernel's out-of-memory killer at 7.5 GB, so the
futures build needs about 13 GB free.

The reduced builds, with the changes below to the pre-trade table stage, the
divider and the issue plans, on their branch before the merge of the
four-level walk queue and the walker's overlapped starts, gave:

========  =======  =========  ======  ==========  ==========  ===========  ========  ======
build     cells    registers  macros  area (um2)  slack (ps)  ideal clock  time      memory
========  =======  =========  ======  ==========  ==========  ===========  ========  ======
equities  646,587  166,472    195     148,842     112         -190         22.6 min  3.7 GB
futures   718,790  183,994    219     168,871     11          -225         32.7 min  4.3 GB
========  =======  =========  ======  ==========  ==========  ===========  ========  ======

The macros are 104 fakeram7_256x32, 72 fakeram7_64x28, 6 fakeram7_64x256 and
13 fakeregfile_32x46 in the equities build, and 128 fakeram7_256x32 and the
same others in the futures build. Both now meet the layout estimate, where
equities missed by 73 ps and futures by 7 ps. The latest path of the
equities build by the layout estimate, and its worst with an ideal clock, is
the issue path of ``lme_match`` from a context register through the walk's
bit scan and bucket hash to the read register of a level bucket way (-441 ps
with an ideal clock before the issue plans). In the futures build the latest
path by the layout estimate runs from an order store bank's read flag to a
part register of the pro-rata allocation, and the worst with an ideal clock
is in the pro-rata scan (``u_scan.peak_low_r``), both outside the paths
changed here. The futures build has grown by 41,499 cells since its last
synthesis, most of it from the pro-rata and mass-cancel work merged in the
meantime.

Paths mended
   Pre-trade table stage. The equities miss was the price difference of the
   table stage (``check_r[0].diff``, from the stage 0 message register), one
   65-bit subtract that the synthesis tool built as a ripple chain. The lower
   32 bits are now subtracted beside both possible upper halves, and the
   lower half's borrow picks one. ``lme_pretrade`` alone at the reduced sizes
   (NUM_INSTRUMENTS 4, NUM_PARTICIPANTS 16, LADDER_TICKS 512, by
   ``tools/synth.sh``) had that path at +88 ps before the change.

   Divider. The futures miss was a stage of the lot-size divider, whose two
   quotient bits were two compare-and-subtract steps in a row. A stage of two
   bits now compares against one, two and three times the divisor side by
   side (the Common blocks document). The latency is unchanged.

   Issue plans. The issue path of ``lme_match`` ran from the execute context
   index through the ready mask, the arbiter and the context select, then the
   walk's bit scan and the bucket hash, to a bucket way's read address. The
   plan of every context is now worked out from that context's own registers
   and the grant selects one (the Matching core document), so the hash no
   longer follows the arbiter. The reduced equities build went from -441 ps
   to -190 ps with an ideal clock, its worst path now starting at a context
   register instead of the execute context index. The build has 12,482 more
   cells and 1,679 more registers than at its last synthesis, which came
   before the mass-cancel arbitration, so the cost of the plans alone was
   not measured. The new registers are mostly the dividers' copies of three
   times the divisor.

   Walk hash. The level hash is a product modulo 2^32, so the walk's key can
   be hashed as its word part, which is known beside the bit scan, plus the
   found bit times the multiplier, leaving one add after the scan. This
   second attempt made the reduced equities build slower (+14 ps on the
   layout estimate and -294 ps with an ideal clock, against +112 ps and
   -190 ps, 651,935 cells, 12.1 minutes, 3.6 GB), so it was taken out again.
   The split runs above have it.

No stage was added, so every cycle figure is unchanged. The tests of the
touched units and the top-level figures were run before the changes and on
the final design (the runs with the split hash gave the same figures):

=========================================  ===================  ===================
test (make target)                         before               after
=========================================  ===================  ===================
top_latency (``make test``)                41 cycles            41 cycles
top_latency_futures (``make test``)        41 cycles            41 cycles
top_fill_sweep (``make test``)             2.00 a fill          2.00 a fill
top_fill_sweep_futures (``make test``)     2.00 a fill          2.00 a fill
top_throughput, 20,000 messages            3.010 a message      3.010 a message
top_throughput_futures, 20,000 messages    3.137 a message      3.137 a message
pretrade_*, common_div* (``make test``)    8 passed             11 passed
match_* (``make test``)                    27 passed            27 passed
=========================================  ===================  ===================

The throughput rows are the test lines of ``make perf`` with
``+messages=20000``, run from a copy of the list (60,198 and 62,747 cycles in
both runs). The three new ``common_div`` lines test the two-bit stage at the
widths of the pre-trade dividers. A divider whose second-bit choice was
planted wrong, a price difference with the wrong upper half and a walk hash
with the wrong bit were each run on a copy, and each failed every test run on
it (``common_div_lot``, ``common_div_q14`` and ``pretrade_random``; the four
``pretrade`` tests; ``match_directed`` and ``match_random_1``, both on the
execute stage's assertion that a walk's bucket lookup hits).

Earlier, ``make synth SYNTH_RUNS=equities`` on the design with the auction
unit, pro-rata allocation and the mass-cancel arbitration, and before the
changes above, gave, with three threads:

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
figures. The units that iceberg orders changed are given again, on the
present tree and on that of release 1.1, under Iceberg orders above.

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

Cells are those of synthesis, before layout adds buffers, taps and fillers,
and the macro pins are timed with their typical views at WC and BC alike.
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

The macro pins of this table are timed with their typical views at WC and BC
alike. Hold now meets at both corners, where the last layout missed by
6.13 ps at BC. Setup misses at WC on the event index (``evidx``) of the context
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

The reduced builds' synthesis figures on the present tree are those of the
Synthesis part above.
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

The macro pins of this table are timed with their typical views at WC and BC
alike. The total negative slack is 0 for setup and hold at both corners. Each
corner's timing took 18 to 19 minutes at up to 8.5 GB. The worst setup end at
WC is the ripe flag of ``lme_seq`` (``u_seq.ripe_r``), and the worst hold end
at BC is a write data pin of the payload ring's fakeregfile_32x46 in
``lme_pretrade``, a macro pin whose hold at BC is therefore not known. The
routed netlist is equivalent to the synthesized one, register by register
with the 195 macros compared at their pins (3 minutes, 1.6 GB). The
synthesized netlist was not proved against the RTL, so the equivalence
criterion is not met and the build does not pass. The X check
ran the smoke test on the synthesized netlist and passed: 6 journal
records, 4 reports and 3 market data records with no model or testbench
error, and no control output unknown over the 64 cycles after reset (59
seconds, 1.3 GB).

The futures build at reduced size was not laid out. Before the changes of the
Synthesis part it synthesized to 677,291 cells and missed the layout estimate
by 7 ps.

The netlists of both reduced builds of the Synthesis part (before the walk's
split hash) ran the top-level smoke test from unknown values with the command
of the X check step (``pnr_xcheck`` of the Makefile, run by hand, since no
layout reached that step). Both passed: 6 journal records, 4 reports and 3
market data records judged by the model and scoreboard with no error, and no
control output unknown over the 64 cycles after reset. The two runs took 5.7
minutes together on the loaded machine, in at most 1.5 GB. The netlists of
the earlier runs had passed the same check.

Kept-unit runs
~~~~~~~~~~~~~~

The method of the kept units was tried on the present tree with the
synthesis step of ``make pnr`` run alone (``tools/synth.sh`` with the kept
units of ``syn/pnr.mk`` and three threads), against a flat run of the same
top and sizes made the same way with no unit kept. The first kept run of
each top was made before synthesis, with kept units, kept unread macros and
left out the rewrites that are hardest to prove (``tools/README.rst``), and
the final one with both. Times are wall-clock on the shared machine:

=====================  =======  =========  ======  ==========  ==========  ===========  ========  ======
run                    cells    registers  macros  area (um2)  slack (ps)  ideal clock  time      memory
=====================  =======  =========  ======  ==========  ==========  ===========  ========  ======
lme_match, flat        300,265  72,679     72      68,477      -150        -426         2.7 min   1.6 GB
lme_match, kept first  309,480  74,514     72      69,624      9           -234         1.2 min   2.2 GB
lme_match, kept        309,399  74,514     72      69,714      10          -423         2.6 min   2.1 GB
futures, flat          731,457  186,546    219     169,274     31          -314         8.4 min   4.1 GB
futures, kept first    760,718  188,980    219     172,200     104         -345         11.4 min  5.3 GB
futures, kept          767,937  188,986    220     173,039     56          -313         3.2 min   4.8 GB
equities, kept         686,560  171,060    196     152,661     27          -254         3.4 min   4.3 GB
=====================  =======  =========  ======  ==========  ==========  ===========  ========  ======

The kept borders cost 3 to 5% of cells and some 2,000 registers that are no
longer shared across units, and no time: every kept run meets the layout
estimate, and the ideal-clock slack of the final runs is that of the flat
ones within 3 ps. The flat ``lme_match`` misses the estimate by 150 ps on
the issue path from a context register to a level bucket way's read
register, where the kept run meets it. The extra macro of the final futures
run is the unread fakeregfile_32x46 of the payload ring in ``lme_pretrade``,
which the flat netlist leaves out. The equities build was synthesized with
its units kept only, after the two tops above, so it has no flat run on the
same tree to compare with.

The unit proofs of the earlier rounds, with the bucket hash still inside the
issue stage, ran three at a time (two for
equities) with a budget of 1,800 s each (``tools/equiv_units.py``, the
synthesis step of the equivalence of ``make pnr``):

=========  =====  ==========  =========  =========  ======  =================================
top        units  equivalent  no answer  wall time  memory  slowest units (s)
=========  =====  ==========  =========  =========  ======  =================================
lme_match  24     23          1          31 min     1.4 GB  ``lme_match_issue`` 1,790 (budget),
                                                            ``lme_auction_walk`` 133,
                                                            ``lme_match_exec`` 30
futures    58     57          1          33 min     1.2 GB  ``lme_match_issue`` 1,790 (budget),
                                                            ``lme_replay`` 479,
                                                            ``lme_auction_walk`` 154,
                                                            ``lme_pretrade`` 79
equities   51     50          1          39 min     1.3 GB  ``lme_match_issue`` 1,790 (budget),
                                                            ``lme_replay`` 534,
                                                            ``lme_auction_walk`` 195,
                                                            ``lme_pretrade`` 49
=========  =====  ==========  =========  =========  ======  =================================

The memory is the largest of one proof. Every unit of the block diagram, the
top above them, every RAM wrapper and every unit of ``lme_match`` but one is
equivalent to its RTL, each proved in its own run. ``lme_match_issue`` had
no answer within its budget in all three netlists, with 14 compare points
of its plan output undecided (``o_plan`` bits 320 to 333, which are the 13 bits of
the first bucket address and the lowest bit of the second). It had no
answer either in the first kept run of ``lme_match``, whose synthesis still
made the rewrites that are hardest to prove (15 points undecided after
1,800 s). The undecided part was one unit of 12,301 cells (in
``lme_match``) instead of the whole netlist, and the final tree keeps the
hash in a unit of its own, whose proofs end within the budget. The unit
computes the bucket hash, the upper bits of a 32-bit product by a constant, in each of three
cases of every context and selects among them afterwards, and the open
points are outputs of that hash. The same proof of the ``lme_match`` unit
with three threads and a budget of 3,600 s (60 minutes, 145 minutes of
processor time, 2.5 GB) left the same 14 points undecided, so a larger
budget alone is unlikely to close it.

The flat-path and kept-path flow was run end to end on two small tops with
the 20 ps hold uncertainty after clock-tree synthesis (``make pnr
PNR_TOPS=lme_freelist JOBS=2 PNR_JOBS=1`` and ``make pnr PNR_TOPS=lme_regs
JOBS=1 PNR_JOBS=1``). Both pass every criterion, and the summary reads every
step:

============  =====  ========  =======  ========  =======  ===  ========  ===========  =======  =================
unit          cells  setup WC  hold WC  setup BC  hold BC  DRC  unrouted  equivalence  X check  hold buffers
============  =====  ========  =======  ========  =======  ===  ========  ===========  =======  =================
lme_regs      5838   252.49    55.55    1376.21   14.27    0    0         equivalent   pass     1,720 and 40
lme_freelist  9551   1193.30   54.54    1588.55   13.76    0    0         equivalent   pass     2,618 and 20
============  =====  ========  =======  ========  =======  ===  ========  ===========  =======  =================

The macro pins of this table are timed with their typical views at WC and BC
alike. The hold buffers are those inserted after clock-tree synthesis and
after global routing. Under the 50 ps figure the same units took 2,681 and 54
(``lme_regs``) and 7,492 and 63 (``lme_freelist``), so the hold repair at
clock-tree synthesis now adds 64% and 35% of the buffers it added before. The BC hold
slack at sign-off grew from 9.67 and 9.97 ps to 14.27 and 13.76 ps, because
sign-off now times hold with 20 ps too. ``lme_freelist`` keeps its RAM
wrapper (two units, each equivalent in under 10 s), and its layout step
proved the flat routed netlist against the hierarchical synthesized one in
one run, register by register. ``lme_regs`` is synthesized flat and proved
as one unit with the stages as hints. The X check of the kept ``lme_match``
netlist, run by hand with the command of the make step, passed.

Known issues
~~~~~~~~~~~~

The misses and limits of the implementation, with their figures and reasons,
are listed in the Known issues document, section Implementation.

Not run
-------

* Any layout at full size.
* Full-size synthesis of the shipped builds with iceberg orders (``make
  synth SYNTH_RUNS='equities futures'``). The full-size figures under Stop
  orders are of the tree with stop orders, and the others of release 1.1.
* Layouts of the tree with stop orders after its one later change (the last
  price of three admin commands from the call price field, Full-size synthesis
  under Stop orders).
* The GDS merge of the equities layout with stop orders, which ran past a full
  disk by the flow's stage targets without it.
* The GDS merge of the second equities layout of the earlier rounds, which
  ended when the disk filled. The merges of the final layouts ran.
* No DRC or LVS beyond the router's own check was run, since the platform has
  no sign-off deck.
