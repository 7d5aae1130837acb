==========================
Lawsonite-ME test plan
==========================

The top-level testbench drives ``lme_top`` through its ports alone and checks
every output stream against a transaction-level reference model. The model
and the tests are written from the interface specification, and the
specification decides where the two disagree. The testbench is plain
SystemVerilog: classes in packages, a top module that builds them and runs one
named test, and no imitation of a methodology library.

Testbench
=========

==========================  =================================================================
component                   job
==========================  =================================================================
``gw_driver``               sends 8-beat messages on one gateway port with random valid gaps;
                            stamps the timestamp from the time input when it starts a message;
                            sends short and long messages for the LENGTH checks
``gw_monitor``              hands every accepted beat, with the time input of that cycle, and
                            every link change to the model
``report_sink``             takes execution reports with random ``tready``, checks ``tlast``,
                            drops a report cut by a link drop and flags a beat taken more
                            than six cycles into a link-down period
``md_sink``                 takes market data records with random ``tready``
``journal_sink``            the journal host: takes records with random ``tready`` and feeds
                            each to the model
``axil_driver``             register reads and writes, admin commands
``lme_traffic``             random orders built with ``$urandom`` at the moment of sending
``lme_model``               the reference model (``lme_ref_pkg``)
``lme_scoreboard``          compares reports and market data with the model
``lme_invariants``          replays the observed reports in cause order and checks the book
==========================  =================================================================

The time input advances by 3.125 ns a cycle as a whole number of nanoseconds,
floor(cycle * 25 / 8), from an offset of 10^9 ns. Every test has a cycle
watchdog (``+max_cycles``) and ends with ``TEST PASSED`` or ``TEST FAILED``.
``+trace`` prints every report and market data record as it is taken.

Reference model
===============

The model runs the ingress checks itself, from the beats it is handed, in the
order of the specification, with per-port rate windows, the last accepted
timestamp and the ingress copy of the home gateway. An accepted message goes
to the port's expected hold-back queue and a rejected one to the port's
expected immediate queue. Admin commands are queued when CMD is written.

A link drop queues a disconnect marker behind the port's messages. Its
arrival time lies between the time input of the first cycle the link is seen
low and 16 ns later, and its timestamp must be the larger of that arrival
time and the port's last accepted timestamp. When the journal shows a stamp
above the last accepted one, that stamp is taken as the arrival time.

The interleaving of the immediate queue with the merge, and the handle values,
depend on cycle timing, so the model takes the sequence order and the handles
from the journal and checks them against the rules:

* every record matches the head of its port's hold-back queue, the head of its
  port's reject queue, or the head of the admin queue, field by field;
* sequence numbers start at 1 and have no gap and no duplicate;
* the late flag equals arrival + SEQ_D_NS > timestamp + W, with W the value in
  force at arrival (a W written within six cycles of the arrival may give
  either value, and a marker's arrival may lie anywhere in its 16 ns);
* a message that is not late, disconnect markers included, has release_delta
  >= W and a key (timestamp, rank) no smaller than that of the previous such
  message;
* an admin record has port 0, clord_id 0 and timestamp 0;
* a new order's handle carries the low sequence bits above its index, and the
  index is not held by a live order;
* a new order without a handle is allowed only when at least NUM_ORDERS - 96
  orders are live, the slack covering allocations and frees in flight;
* the check field is the low 16 bits of CRC-64/XZ of bits [495:0], and the
  core cycle never decreases.

The model also keeps the port of the last late record, from which a test
works out which of two late heads must leave first under the round-robin
rule.

The record is then executed in sequence order: pre-trade checks against the
tables as left by earlier records, then the book. The book models price-time
matching with IOC, FOK (with the self-trade group count), market orders with
the protection limit clipped to the ladder, the three self-trade modes,
replace with and without priority, cancel, mass cancel, disconnect, INSTR_REF
with partial and full purge, phase changes with expiry, INSTR_CANCEL with an
unsolicited cancel per order, SNAPSHOT, admin errors with their cause in
ADMIN_ERROR, and LEVELS_FULL from the level hash with its two bucket RAMs of
four ways. Each event produces the report and market data byte images of the
specification.

A participant mass cancel or a disconnect runs whole at its place in sequence
order. A test that knows the walker reaches one instrument only after that
instrument's next message sets ``walk_late_instrument``. The walk's orders in
that instrument are then cancelled after that message, those already gone are
skipped and not counted, and the completion ack follows.

The model has its own test, ``model_selftest``, which needs no design. It
plays the engine's part by journaling the heads of the model's queues, and
compares every report and record with values worked out by hand. It also
feeds records the model must flag (a wrong late flag, a larger key released
first, a marker stamped with the time input alone, an admin record with a
timestamp, a sequence gap) and counts the errors. It passes in the simulator
and in Verilator.

Comparison
==========

Reports of different instruments interleave by core timing, so reports are
compared per gateway and per class, in order within a class:

==============  =============================================================
class           reports
==============  =============================================================
take            rejects with a reason below 32 (ingress and pre-trade), in
                sequence order
mass            mass cancel acknowledgements, in any order
instrument i    every other report of instrument i, in sequence order
==============  =============================================================

Within one cause whose order among orders is not specified (purge, expiry,
mass cancel, instrument cancel), reports and records are matched in any order
and event_index is left out of the match. The phase record of an INSTR_PHASE
must come before the expiries it starts, and a snapshot is compared in its
specified order (begin, bids from low to high price, asks from low to high,
end). Market data is compared per instrument in md_seq order, and md_seq is
checked for a gap on every record. The level records of a participant mass
cancel or a disconnect come from the walker, which reaches an instrument while
its later messages run, so records of later causes may pass them. Mass cancel
acks of one gateway are matched in any order, with every field compared.
After a link goes down its gateway's reports are compared as a subsequence,
and the ones missing are counted as discarded.

A report goes to the home its participant has in the event generator when the
core produces it, which the ports do not show. The model routes each report
by the home at its cause's place in sequence order. When the journal shows a
PART_CONFIG that moves a participant, every report of that participant not yet
seen may also arrive at the new home, where it is matched in its class in the
same way. The closing ``cover:`` line counts the reports that did.

At the end the testbench reads counters 0 to 4 and 7, ADMIN_ERROR, ID and
BUILD and compares them with the model. Every expected report and record must
have been seen and nothing else.

Invariants
==========

The observed reports of a test are replayed in (seq, event_index) order, apart
from the model:

* every fill of a resting order follows the aggressor's fill at the same price
  and quantity, on the opposite side;
* the aggressor's fill price is within its limit and a resting order fills at
  its own price;
* no resting order fills while an order on its side with a better price, or the
  same price and an earlier resting sequence number, is live;
* leaves equals quantity minus filled minus cancelled on every report;
* no instrument is crossed after a cause, unless a call phase was used.

A walker cancel sends no report, so the replay cannot tell when it ends an
order. From a participant's mass cancel ack on, that participant's older
orders (in the ack's instrument, when it names one other than 0) are left out
of the ranking and crossing checks.

The replay is skipped in a test where a link went down, because discarded
reports leave the shadow book incomplete, and in the throughput run, for its
length; the model comparison still runs in both.

Cover points
============

The scoreboard prints the count of every report type and every reason code
seen (lines starting ``cover:``). The directed tests aim at every ingress,
pre-trade and core reason except LEVELS_FULL, which only the model self-test
reaches, and the reserved codes 50 and 51. ADMIN (25) belongs to an admin
command, which has no gateway, so it is seen in ADMIN_ERROR and never in a
report. Every admin error cause is read from ADMIN_ERROR by top_admin_errors.

The same points are covergroups of the testbench, which the coverage run
counts (``dv/coverage_points``):

===============  ==================================================  =======================
coverpoint       bins                                                sampled
===============  ==================================================  =======================
report_type      the seven report types                              every report taken
report_reason    reasons 1 to 9, 16 to 24, 33 to 37, 48, 49 and 52   every report taken
                 to 54
home_moved       a report matched at a home set after its cause      each such match
admin_cause      FIELD, PARTICIPANT, INSTRUMENT, PHASE and TICK      every ADMIN_ERROR read
                                                                     of top_admin_errors
===============  ==================================================  =======================

Coverage
========

Line and branch coverage of ``rtl/`` is measured in Verilator by ``make
coverage``, on the tests named in ``dv/coverage_tests``. The target is 90% of
the lines and 90% of the branches. The testbench and the macro models are not
counted.

Verilator compiles the testbench once for each parameter set, so the run
takes a subset of the test lists. It holds every unit testbench at its
default parameters, the parameter sets that elaborate other RTL (the SRAM
FIFO, the RAM wrappers at macro size, the priority encoder from the top bit
and the matching core in the pro-rata build), and twelve directed top-level
tests at the equities point that reach the report types, reasons and admin
causes. Left out are the other parameter sets of the unit testbenches, which
run the same RTL at other sizes, model_selftest, which has no RTL, the
smallest and 16-gateway top-level points, top_store_full and the long random
and measurement runs of the top list. The top-level binary alone takes
several minutes to compile. top_disconnect and top_reset_mid are left out
because they fail in Verilator and pass in the simulator. In both the engine
reports a trade where the model expects a new level: in top_disconnect at seq
30 (a trade of 2 at -3 where the model expects a level of 5), after a link
drop, and in top_reset_mid at seq 59, after the reset in mid-traffic, where
the model then also flags handle index 17 as handed out while live. The cause
was not found.

``make coverage`` was run at JOBS=3 on this machine while other jobs shared
it, and took 32 minutes of wall-clock time (40 minutes of processor time).
That run still held top_disconnect and top_reset_mid, which failed, so the
step reported 108 checks passed and 3 failed. Lines and branches met the
target:

==============================  =======  ============  ========  ============
module file                     lines    hit           branches  hit
==============================  =======  ============  ========  ============
``lme_alloc_fifo.sv``           100.0%   2 of 2        100.0%    6 of 6
``lme_alloc_prorata.sv``        100.0%   37 of 37      100.0%    18 of 18
``lme_alloc_prorata_emit.sv``   100.0%   92 of 92      100.0%    36 of 36
``lme_alloc_prorata_scan.sv``   98.9%    182 of 184    95.2%     59 of 62
``lme_clock_gate.sv``           100.0%   3 of 3        100.0%    2 of 2
``lme_core_ctl.sv``             100.0%   8 of 8        100.0%    4 of 4
``lme_crc64.sv``                23.8%    5 of 21       100.0%    2 of 2
``lme_dispatch.sv``             100.0%   159 of 159    100.0%    54 of 54
``lme_dispatch_instr.sv``       100.0%   17 of 17      100.0%    12 of 12
``lme_dispatch_ring.sv``        100.0%   33 of 33      100.0%    14 of 14
``lme_div.sv``                  100.0%   37 of 37      100.0%    12 of 12
``lme_egress.sv``               100.0%   51 of 51      100.0%    12 of 12
``lme_evgen.sv``                100.0%   50 of 50      100.0%    20 of 20
``lme_evgen_queue.sv``          100.0%   20 of 20      100.0%    8 of 8
``lme_fifo.sv``                 100.0%   43 of 43      100.0%    12 of 12
``lme_fifo_sram.sv``            100.0%   26 of 26      100.0%    10 of 10
``lme_freelist.sv``             100.0%   109 of 109    100.0%    48 of 48
``lme_hash.sv``                 100.0%   75 of 75      100.0%    38 of 38
``lme_ingress.sv``              100.0%   265 of 265    99.1%     109 of 110
``lme_ingress_slot.sv``         74.3%    26 of 35      100.0%    4 of 4
``lme_journal.sv``              100.0%   69 of 69      100.0%    16 of 16
``lme_match.sv``                100.0%   70 of 70      100.0%    20 of 20
``lme_match_exec.sv``           96.8%    451 of 466    100.0%    56 of 56
``lme_match_issue.sv``          100.0%   149 of 149    97.6%     41 of 42
``lme_match_prorata.sv``        100.0%   63 of 63      100.0%    8 of 8
``lme_match_top_order.sv``      100.0%   12 of 12      100.0%    10 of 10
``lme_match_walk.sv``           97.4%    228 of 234    97.3%     72 of 74
``lme_mcancel.sv``              100.0%   144 of 144    100.0%    54 of 54
``lme_mdtx.sv``                 100.0%   60 of 60      100.0%    22 of 22
``lme_ostore.sv``               100.0%   7 of 7        100.0%    6 of 6
``lme_pchain.sv``               98.9%    91 of 92      98.0%     49 of 50
``lme_pretrade.sv``             100.0%   187 of 187    98.1%     53 of 54
``lme_pretrade_payload.sv``     100.0%   13 of 13      100.0%    6 of 6
``lme_pretrade_ref.sv``         100.0%   68 of 68      100.0%    26 of 26
``lme_pretrade_table.sv``       99.0%    101 of 102    100.0%    12 of 12
``lme_prio_enc.sv``             100.0%   10 of 10      100.0%    6 of 6
``lme_ram_1r1w.sv``             53.3%    16 of 30      85.7%     12 of 14
``lme_ram_pdp.sv``              100.0%   98 of 98      100.0%    32 of 32
``lme_ram_sp.sv``               57.6%    19 of 33      87.5%     14 of 16
``lme_regs.sv``                 83.8%    165 of 197    78.4%     58 of 74
``lme_replay.sv``               100.0%   83 of 83      100.0%    28 of 28
``lme_rr_arb.sv``               100.0%   14 of 14      100.0%    10 of 10
``lme_seq.sv``                  98.3%    58 of 59      95.0%     19 of 20
``lme_seq_merge.sv``            94.9%    37 of 39      83.3%     10 of 12
``lme_skid.sv``                 100.0%   25 of 25      100.0%    8 of 8
``lme_sweep.sv``                100.0%   8 of 8        100.0%    4 of 4
``lme_top.sv``                  100.0%   21 of 21      75.0%     6 of 8
total                           96.9%    3507 of 3620  97.1%     1138 of 1172
==============================  =======  ============  ========  ============

Without the counts of the two failing tests the totals and every file's
figures are the same. What was not reached:

* Three bins of report_reason: TS_REGRESSION, which only top_disconnect
  reached in the run, STORE_FULL, which the store-full tests are written to
  reach (both outside the run), and IOC_REMAINDER, which none of the
  top-level tests of the run produced. The cover point check fails on them
  until tests that reach them join the run.
* In ``lme_crc64``, ``lme_ingress_slot``, ``lme_ram_sp`` and
  ``lme_ram_1r1w`` the lines missed are constant functions, which run during
  elaboration. Verilator folds them and never counts them. They are not
  excluded.
* ``lme_regs`` (84% of lines, 78% of branches): register accesses that the
  twelve top-level tests do not make, among them replay mode in CTRL, a
  HOLD_W above its maximum, IRQ_ENABLE, the table readout (TBL_INDEX,
  TBL_SELECT and TBL_DATA) and reads of the rate and argument registers.
* ``lme_top``: the replay side of the front-end select, because no test of
  the run drives replay at the top level.

==============================  ==============================================================
exclusion                       reason
==============================  ==============================================================
from ``// assertions`` to       the assertion section at the end of every module, with the
``endmodule``, every file       reference state behind its assertions (the allocator's
                                reference bitmaps), is a simulation check and is not taped out
==============================  ==============================================================

Formal proofs
=============

``make formal`` runs two proofs in SymbiYosys. Each drives one unit with free
inputs at a small size and checks one property, which the unit also asserts
as concurrent SVA at the end of its module, so the unit tests run the same
check in the simulator.

============  =========================================  =======================  ==================  ===================
proof         property                                   size                     result              assertion and tests
============  =========================================  =======================  ==================  ===================
lme_seq       a message that is not late leaves the      2 gateways,              bounded, depth 24   ``a_merge_order``,
              merge from a head, with the smallest key   HOLD_DEPTH 2, times      (smtbmc with        seq_* tests
              of every head, once due, and while no      below 4,096 ns           bitwuzla)
              queue holds a key the compare tree has
              not seen
lme_freelist  no handle is delivered while it is out,    32 orders in 4-bit       unbounded           ``a_handle_unique``,
              that is delivered and not freed since      words                    (abc pdr)           freelist_* tests
============  =========================================  =======================  ==================  ===================

The sequencer's proof starts from reset and holds for the first 24 cycles of
every input sequence, so a failure that needs a longer run is not excluded.
Both proofs passed with ``make formal``. On this machine, while other jobs
shared it, lme_seq took 339 s of wall-clock time (82 s of process time) and
lme_freelist 369 s (149 s). They run one after the other in CI.

Tests
=====

=======================  ===========================================================
test                     stimulus
=======================  ===========================================================
smoke                    one instrument, one resting order, one crossing order
ingress_rejects          each ingress reason, short, one-beat and 13-beat messages,
                         the rate window
pretrade_rejects         each pre-trade reason, phases HALTED, CLOSING and CLOSED,
                         admin errors
cancel_fill              a cancel sequenced right behind an aggressor that fills
                         all or part of the order
replace_cross            replace with priority kept, then one that crosses
fok_exact                FOK equal to the quantity over three levels, one above it,
                         one with a self-trade group
store_full               the store filled past NUM_ORDERS, then frees and
                         allocations close together
same_ts                  every port with the same timestamp, eight rounds
ref_purge                reference moves that purge the low and high ends, then a
                         move off the ladder
disconnect               a link drop with resting orders of its participants, then a
                         message on that port stamped below the marker and above the
                         last accepted stamp, which must be accepted
first_access             a register read and a gateway beat from the first cycle
                         after reset
reset_mid                reset in mid-traffic, then traffic again
marker_ts                a message stamped 3,000 ns ahead of the time input, then a
                         link drop: the marker must carry that stamp and leave after
                         the message, with messages of other ports stamped below and
                         above it, four rounds
reset_handle             four resting orders, reset, then cancels and a replace with
                         the old handles (UNKNOWN_HANDLE), then a new order that takes
                         index 0 again and is filled and cancelled normally
walk_busy                mass cancels of two participants with one timestamp, port 0
                         first, then a new order of the second participant right behind
                         its mass cancel, which must survive
walk_unlink              a participant's orders on two instruments, an aggressor that
                         sweeps 121 levels of the second instrument and fills that
                         participant's order last, and the participant's mass cancel
                         sequenced right after it, four rounds
walk_fill                150 orders of a participant on one instrument, then three on
                         another; its mass cancel and, right behind it, an IOC of
                         another participant that fills the first of the three and
                         part of the second before the walker gets there; the walker
                         must skip the filled order, cancel the rest and count 152,
                         three rounds
home_move                a PART_CONFIG moving a participant taken right after an
                         aggressor sweeps 150 of its orders, then orders from the new
                         home
link_cut                 a link drop in the middle of a report while 50 more fill
                         reports of one sweep wait at 30% ``tready``; a report must be
                         cut, none of the sweep's may arrive after the link returns,
                         and a new order's reports must then arrive whole
late_order               two ports send a late message each with their last beats in
                         one cycle; the first port at or after the one following the
                         last late port taken must be journaled first, eight pairs of
                         ports
admin_book               snapshots of a book with shared levels, CHECKPOINT, market
                         orders under protection (IOC and FOK), INSTR_CANCEL, then
                         HALTED, PRE_OPEN with orders resting uncrossed, CLOSED and
                         CONTINUOUS again (``+no_snapshot`` leaves out the snapshots)
part_cancel              PART_CANCEL of one participant in one instrument, then in
                         all instruments, with another participant's orders at the
                         same levels
admin_errors             each admin error cause (unknown op, instrument and
                         participant out of range, refused phase step, INSTR_TICK
                         outside CLOSED, zero tick or lot, reference off the tick),
                         with ADMIN_ERROR and IRQ_STATUS read after each
random                   random traffic with gaps, backpressure, 3% bad messages and
                         1% participant mass cancels (``+mass=0`` leaves them out)
latency                  W = 0, idle engine, one non-crossing order
fill_sweep               one aggressor against 1,000 resting orders of one lot each,
                         rotated over the ports other than the aggressor's
throughput               one million messages on 64 instruments, 30% crossing
=======================  ===========================================================

The walk_busy and walk_unlink tests and the marker_ts and reset_handle tests
come from the counterexamples of the protocol models. walk_fill is the
walker cancel against a fill of the same order, from the table of requests
that meet.

Corner cases of the requirements:

=====================================================  =====================================
corner case                                            test
=====================================================  =====================================
cancel sequenced against an order already being        top_cancel_fill
filled
replace that crosses the book                          top_replace_cross
FOK exactly equal to the quantity across several       top_fok_exact
levels
order store full while a slot frees in the same        top_store_full, top_store_full_small
cycle
all 16 ports carrying the same timestamp               top_same_ts_16gw
reference price moving so resting orders fall          top_ref_purge, top_ref_purge_small
outside the ladder
=====================================================  =====================================

The store-full case cannot force a free and an allocation into one cycle
from the ports. The test sends cancels and new orders close together many
times while the store is full, so the two meet in some cycles, and the model
checks that no live index is handed out twice.

Parameter points
================

==========  =============================================================================
point       parameters
==========  =============================================================================
equities    the defaults of ``lme_top`` (8 gateways, 512 instruments, 65,536 orders)
smallest    2 gateways, 1 instrument, 1,024 orders, 1,024 levels, 512 ticks, 16
            participants, 4 contexts, HOLD_DEPTH 16, PENDING_DEPTH 16, REPORT_DEPTH 64
sixteen     16 gateways, the rest as equities
==========  =============================================================================

Measured targets
================

==========================================  ==================  ====================
target                                      test                make target
==========================================  ==================  ====================
ack within 64 cycles, W = 0, idle engine    top_latency         ``make test``
one message every four cycles               top_throughput      ``make perf``
each fill beyond the first at most two      top_fill_sweep      ``make test``
cycles
==========================================  ==================  ====================

The fill cost is specified at the core output, which the ports do not show.
The sweep prints two figures. At the aggressor's egress every fill costs a
six-beat report, so that figure is bound by the egress. The resting orders'
fills go to the other ports in rotation, one every seven fills on each, so
their reports leave at the pace the core makes them. The mean spacing of
their last beats bounds the core's fill cost from above. The test prints both
and does not fail on them.

The throughput run counts cycles from the start of traffic to the last journal
record and fails above four cycles a message. It also prints the cycles in
which a port was held off and the journal and market data beats, to show
where the engine waits. ``+messages`` shortens it. While more than a quarter
of NUM_ORDERS orders are live, every message that finds a live order of its
participant cancels it. Without that cap the store fills within the run, and
most new orders then become STORE_FULL rejects, which cost the engine less
than an order and flatter the figure.

What the model leaves out
=========================

* The pro-rata build. The futures point is not run.
* The opening and closing uncross. A phase change out of PRE_OPEN or CLOSING
  with a crossed book is flagged as not modelled.
* Replay. The replay input is held idle.
* LEVELS_FULL across instruments processed at once: the model frees and takes
  bucket ways in sequence order, which matches the engine only while the
  buckets are not near full.
* Counter 5 (reports discarded) and counter 6 (core cycles) are not compared.
* A second link drop while the first marker still waits to be queued. The
  model adds a marker for every drop after the link was seen up again.
* Which reports a returning link receives. A gateway that went down is compared
  as a subsequence, so a report buffered before the drop and delivered after
  it is not caught.
* The timing of walker cancels against later messages. The model runs a mass
  cancel or disconnect whole at its place in sequence order. Its level records
  may be passed by those of later causes, but a later message that fills,
  cancels or joins the level of an order the walker has not yet reached gives
  outputs the model cannot foresee. top_walk_fill tells the model where the
  walk lands, and the other directed walker tests avoid the race. The random
  traffic does not, and five random tests with mass cancels fail on it (see
  Status).

Where the specification is silent
=================================

The model makes these choices. Each is a question on the specification.

* release_delta is checked only against W (at least W, or saturated).
* An admin command that fails more than one check gives the first cause in
  this order: FIELD, PARTICIPANT, INSTRUMENT, then PHASE before TICK for an
  INSTR_TICK.
* Rejects of a cancel or replace other than REPLACE_FILLED carry the message's
  side field, which is 0.
* The level records of INSTR_CANCEL are compared in sequence order, as the
  core's own work, not as the walker's.
* A report sink may see a beat of a report in the first six cycles of a link
  drop, while the engine registers the drop. Such a beat is dropped with the
  cut report.

Status
======

The top group was run against the committed design with ``make test
GROUPS=top``, on a copy of the committed ``rtl/``. 42 tests passed and 4
failed, all listed in ``dv/known_issues.list``. The throughput run was made
with one million messages (``make perf``) and passed. model_selftest also
passes in Verilator.

=========================  ===========================================================
test                       failure
=========================  ===========================================================
top_random_s1, _s2, _s3,   a later message joins or fills at the level of an order
top_random_small           before the walker reaches it, which the model cannot
                           foresee (a limit of the testbench); the first mismatch of
                           each run is of this kind, and the rest was not judged
=========================  ===========================================================

In top_random_s2 (seed 22) participant 11's mass cancel in instrument 6 is seq
468 and an aggressor of seq 470 fills that participant's order at -3 before
the walker gets there. The walker leaves the order alone and its completion
ack counts 1, as the specification allows, where the model cancelled the
order at seq 468 and counts 2. The +mass=0 variants of these tests pass, and
so do top_random_16gw, top_randinit and top_reset_mid with mass cancels.

==========================================  =================================  ==================
target                                      measured                           test
==========================================  =================================  ==================
ack within 64 cycles, W = 0, idle engine    41 cycles                          top_latency
each fill beyond the first at most two      2.00 cycles a fill at the resting  top_fill_sweep
cycles                                      ports, 6.00 at the aggressor's
                                            egress (1,000 fills)
one message every four cycles               3.00 cycles a message over one     top_throughput
                                            million messages
==========================================  =================================  ==================

In the million-message run a port was held off in all but 0.3% of the
cycles, while the journal carried a beat in 67% and market data in 73%.
Every report and record of that run matched the model.

Not run: the futures parameter point, replay, the auction and pro-rata. The
coverage figures are under Coverage.
