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
#. equivalence of the routed netlist ``6_final.v`` against the RTL
   (``equiv/``),
#. a gate-level run of the synthesized netlist from unknown values, with the
   kit's cell models and their timing left out, through reset
   (``xcheck.log``).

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
=========================  ===============================================

Reduced sizes
~~~~~~~~~~~~~

The whole top is over 40,000 cells, so layout runs unit by unit. The units
and their sizes are:

================  ===========================================================
unit              sizes
================  ===========================================================
``lme_regs``      NUM_GATEWAYS 2, NUM_INSTRUMENTS 4, NUM_PARTICIPANTS 16
``lme_freelist``  NUM_ORDERS 1024
``lme_journal``   DEPTH 64 (its default, kept so that two fakeram7_64x256
                  macros are placed)
================  ===========================================================

When ``lme_top`` is laid out at reduced size, the sizes are NUM_GATEWAYS 2,
NUM_INSTRUMENTS 4, NUM_ORDERS 1024, NUM_LEVELS 1024, LADDER_TICKS 512,
NUM_PARTICIPANTS 16, NUM_CONTEXTS 4, HOLD_DEPTH 16, PENDING_DEPTH 16 and
REPORT_DEPTH 16. That run has not been made.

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
equivalence         the checker's exit 0 (a time-out or no answer fails)
X check             exit 0, ``TEST PASSED``, and every control output known
                    on each of 64 cycles after reset is released
==================  ==========================================================

``make pnr`` prints one line a top, a table of these figures, and the
closing count, and writes them to ``build/pnr/summary.txt``.

Reset check
~~~~~~~~~~~

The testbenches in ``dv/gate/`` (``tb_gate_<unit>.sv``) drive every input to
0, hold ``i_rst_n`` low for 8 cycles and then check that each control output
(valid, ready, room, done and interrupt flags) is neither X nor Z at each
falling edge over 64 cycles. The netlist starts with every register unknown. A
copy of the ``lme_regs`` testbench that never asserts the reset was seen to
fail.

Results
-------

The figures below were measured on the tree of the commit that added this
document, with the RTL of the working tree at that time.

``make synth`` on the shipped builds stopped in synthesis, for both
``equities`` and ``futures``: the context array ``ctx_r`` of ``lme_match``
(``rtl/lme_match.sv``, line 53) holds over 21,000 bits in registers, over the
limit of 4096 bits for an array that is not behind a RAM wrapper. No full-size
figure exists yet. The unit tops were then synthesized at their default sizes
(``make synth SYNTH_RUNS=...``, the list of ``SYNTH_TOPS`` and ``lme_match``
and ``lme_replay``):

==============  =======  ========  ======  ==========  ===========  ======
unit            cells    area um2  macros  slack (ps)  ideal clock  result
==============  =======  ========  ======  ==========  ===========  ======
lme_seq         109233   104519    32      -48         -283         FAIL
lme_pretrade    50922    16119     35      1           -411         pass
lme_freelist    13221    3998      8       87          136          pass
lme_journal     19738    5889      2       209         122          pass
lme_regs        6412     905       0       82          -160         pass
lme_evgen       116058   17676     0       266         725          pass
lme_mdtx        15892    7002      14      168         215          pass
lme_egress      16822    18967     48      197         -1580        pass
lme_ingress     41749    6178      0       13          -310         pass
lme_dispatch    44589    11881     16      542         805          pass
lme_match                                                           FAIL
lme_replay      6165     927       0       12          26           pass
==============  =======  ========  ======  ==========  ===========  ======

The slack is that of the layout estimate, which is judged. The ideal-clock
slack (ideal clock, wires by fan-out, before any repair) is recorded only.
``lme_seq`` misses the clock by 48 ps on the path from ``i_hold_w[0]`` to
``g_port[2].u_queue.u_in.out_data_r[0]``. ``lme_match`` stopped at the array
limit above. After its contexts were made separate registers,
``make synth SYNTH_RUNS=lme_match`` passed with 139,137 cells, 29,918
registers and 464 macros, and +54 ps on the layout estimate, but -2,020 ps with
an ideal clock, on a path from the execute stage's context select through the
step's writes to the order store's read address, 2,312 ps of which is one
unbuffered gate driving 64 macro address pins. No layout of the matching core
was made.

``make synth`` was run again on the shipped builds once the matching core's
contexts were separate registers. Both passed on the layout estimate:

========  =========  ==========  ======  ==========  ===========
build     cells      registers   macros  slack (ps)  ideal clock
========  =========  ==========  ======  ==========  ===========
equities  1,058,234  276,838     1,183   75          -1,899
futures   1,710,420  460,039     1,225   78          -1,796
========  =========  ==========  ======  ==========  ===========

The ideal-clock figure shows that the design does not yet meet 320 MHz once
wires are placed. The worst paths are in the matching core's execute stage,
as above.

``make pnr`` at the reduced sizes, run again after the journal tap's record
registers were given a reset, gave:

============  =====  ========  =======  ========  =======  =====  ========  ===========  =======
unit          cells  setup WC  hold WC  setup BC  hold BC  DRC    unrouted  equivalence  X check
============  =====  ========  =======  ========  =======  =====  ========  ===========  =======
lme_regs      5374   233.92    55.17    1380.45   16.69    0      0         equivalent   pass
lme_freelist  9382   1179.72   69.93    1536.60   22.21    0      0         equivalent   pass
lme_journal   32933  222.02    50.21    1384.01   17.76    0      0         equivalent   pass
============  =====  ========  =======  ========  =======  =====  ========  ===========  =======

Slacks are in picoseconds. Cells are those of synthesis, before layout adds
buffers, taps and fillers. ``lme_journal`` places its two fakeram7_64x256
macros. The equivalence of ``lme_regs`` holds with x of the reference free to
take any value, because reads past the end of five arrays give x there (SV-276
in the synthesis log). The equivalence check of ``lme_journal`` first found its
routed netlist different from the RTL, because 36 record register bits without
a reset were constants in synthesis but unknown in the RTL from power-up.
Those registers now have a reset, and the check passes.

Known issues
~~~~~~~~~~~~

* ``lme_seq`` at full size misses the clock by 48 ps in synthesis on its own,
  from the ``i_hold_w`` port with its input delay; inside ``lme_top`` the path
  starts at a register of the register file and was not timed separately.
* ``lme_match`` meets the layout estimate but not the ideal-clock figure; its
  execute stage drives the order store's address through one unbuffered gate.
* The shipped builds and the matching core were not laid out.

Not run
-------

* The shipped builds were not laid out, neither at full nor at reduced size.
  The reduced set for ``lme_top`` is given above.
* Only three units were laid out (``lme_regs``, ``lme_freelist`` and
  ``lme_journal``). The other units were synthesized at full size only.
* The synthesized netlist has not yet run a top-level test.
* No DRC or LVS beyond the router's own check was run, since the platform has
  no sign-off deck.
