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
``report_sink``             takes execution reports with random ``tready``, checks ``tlast``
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

Reference model
===============

The model runs the ingress checks itself, from the beats it is handed, in the
order of the specification, with per-port rate windows, the last accepted
timestamp and the ingress copy of the home gateway. An accepted message goes
to the port's expected hold-back queue and a rejected one to the port's
expected immediate queue. Admin commands are queued when CMD is written.

The interleaving of the immediate queue with the merge, and the handle values,
depend on cycle timing, so the model takes the sequence order and the handles
from the journal and checks them against the rules:

* every record matches the head of its port's hold-back queue, the head of its
  port's reject queue, or the head of the admin queue, field by field;
* sequence numbers start at 1 and have no gap and no duplicate;
* the late flag equals arrival + SEQ_D_NS > timestamp + W, with W the value in
  force at arrival (a W written within six cycles of the arrival may give
  either value);
* a message that is not late has release_delta >= W and a key (timestamp,
  rank) no smaller than that of the previous such message, except where its
  own port's order forces a smaller key out later (a disconnect marker behind
  a message stamped ahead of the time input);
* a new order's handle carries the low sequence bits above its index, and the
  index is not held by a live order;
* a new order without a handle is allowed only when at least NUM_ORDERS - 96
  orders are live, the slack covering allocations and frees in flight;
* the check field is the low 16 bits of CRC-64/XZ of bits [495:0], and the
  core cycle never decreases.

The record is then executed in sequence order: pre-trade checks against the
tables as left by earlier records, then the book. The book models price-time
matching with IOC, FOK (with the self-trade group count), market orders with
the protection limit clipped to the ladder, the three self-trade modes,
replace with and without priority, cancel, mass cancel, disconnect, INSTR_REF
with partial and full purge, phase changes with expiry, INSTR_CANCEL,
SNAPSHOT, and LEVELS_FULL from the level hash with its two bucket RAMs of four
ways. Each event produces the report and market data byte images of the
specification.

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
mass cancel, instrument cancel, snapshot), reports and records are matched in
any order and event_index is left out of the match. Market data is compared per
instrument in md_seq order, and md_seq is checked for a gap on every record.
After a link goes down its gateway's reports are compared as a subsequence,
and the ones missing are counted as discarded.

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

The replay is skipped in a test where a link went down, because discarded
reports leave the shadow book incomplete; the model comparison still runs.

Cover points
============

The scoreboard prints the count of every report type and every reason code
seen (lines starting ``cover:``). The directed tests aim at every ingress,
pre-trade and core reason except LEVELS_FULL, which only the model self-test
reaches, and the reserved codes 50, 51 and 54.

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
disconnect               a link drop with resting orders of its participants
first_access             a register read and a gateway beat from the first cycle
                         after reset
reset_mid                reset in mid-traffic, then traffic again
random                   random traffic with gaps, backpressure and 3% bad messages
latency                  W = 0, idle engine, one non-crossing order
fill_sweep               one aggressor against 1,000 resting orders
throughput               one million messages on 64 instruments, 30% crossing
=======================  ===========================================================

Corner cases of the requirements:

=====================================================  =====================================
corner case                                            test
=====================================================  =====================================
cancel sequenced against an order already being       top_cancel_fill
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
The sweep reports cycles a fill at the aggressor's egress, where a report takes
six beats, so it bounds the core from above and cannot show the two-cycle
target.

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

Where the specification is silent
=================================

The model makes these choices. Each is a question on the specification.

* release_delta is the time input at release minus the timestamp.
* A HOLD_W write above 10,000 stores 10,000 from the whole 32-bit value.
* The rate window moves on every complete 8-beat message, accepted or not, and
  not on a LENGTH reject.
* The journal carries the low bits of fields wider than their journal field
  (msg_type, side, ord_type, tif) of an ingress reject.
* A disconnect marker's timestamp may lag the first low cycle of the link by
  up to 16 ns.
* An admin record has port 0, clord_id 0 and an unchecked timestamp.
* A reject report carries the allocated handle when the journal shows one,
  otherwise the message's handle, and leaves 0, except REPLACE_FILLED, whose
  leaves is the order's remaining quantity. Its done flag is set for a new
  order only.
* The late flag of every report is the late flag of its cause.
* The aggressor flag is set on the aggressor's fills only. The priority-kept
  flag is set on a replaced report that keeps its place.
* A cancelled report carries the order's client order ID, price and
  remaining quantity.
* A new limit day order that cannot fill and finds no level is rejected with
  LEVELS_FULL without an ack, and nothing changes. A replace in the same
  state gets its replaced report and then an unsolicited LEVELS_FULL cancel.
* Cancel both reports the resting order's cancel before the aggressor's.
* An IOC that fills nothing is acknowledged and then cancelled with
  IOC_REMAINDER.
* A mass cancel and PART_CANCEL report to the participant's home gateway. The
  two acks of a disconnect go to the marker's port with participant,
  instrument and client order ID 0. INSTR_CANCEL sends no report.
* A level that an order joins or leaves outside an aggression gets one record
  per order, also in a purge, an expiry or a mass cancel.
* INSTR_PHASE publishes the phase record, then expires orders. The snapshot
  sends begin, bids from low to high price, asks from low to high, then end,
  with zero words in begin and end.
* ADMIN_ERROR[7:0] reads 25 (ADMIN).
