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
                            each to the model, and steps the model's sequencer windows with
                            the time input of every cycle
``axil_driver``             register reads and writes, admin commands
``lme_traffic``             random orders built with ``$urandom`` at the moment of sending
``lme_model``               the reference model (``lme_ref_pkg``)
``lme_scoreboard``          compares reports and market data with the model
``lme_invariants``          replays the observed reports in cause order and checks the book
``report_tap``, ``md_tap``  keep every whole report of a port and every market data record,
                            as they left the engine, for the replay comparison
``journal_tap``             keeps the journal of a live run, and counts journal beats offered
                            while the journal must be idle
``replay_driver``           drives stored records into the replay port with random gaps and
                            stalls, holds after each CHECKPOINT record, and can corrupt one
                            record
``replay_compare``          compares the streams of a replay with those of the live run
``level_traffic``           the random traffic with a share of small orders spread far over
                            the ladder, to fill level buckets
==========================  =================================================================

The time input advances by 3.125 ns a cycle as a whole number of nanoseconds,
floor(cycle * 25 / 8), from an offset of 10^9 ns. Every test has a cycle
watchdog (``+max_cycles``) and ends with ``TEST PASSED`` or ``TEST FAILED``.
``+trace`` prints every report and market data record as it is taken.

Tests that drive the register bus cycle by cycle set its pins through
``axil_driver`` too, never by nonblocking writes from the testbench module.
Verilator 5.052 commits two such writes to one signal in one time step in
the order of their lines, not the order in which they ran, so a ready
lowered at the end of one loop pass and raised at the start of the next
would stay low there. Writes made inside a class method keep their order.

Reference model
===============

The model runs the ingress checks itself, from the beats it is handed, in the
order of the specification, with per-port rate windows, the last accepted
timestamp and the ingress copy of the home gateway. An accepted message goes
to the port's expected hold-back queue and a rejected one to the port's
expected immediate queue. Admin commands are queued when CMD is written,
except one refused with SLVERR in replay.

A link drop queues a disconnect marker behind the port's messages. Its
arrival time lies between the time input of the first cycle the link is seen
low and 16 ns later, and its timestamp must be the larger of that arrival
time and the port's last accepted timestamp. When the journal shows a stamp
above the last accepted one, that stamp is taken as the arrival time. The
marker's timestamp becomes the port's last accepted timestamp, so a later
message stamped below it is expected as a TS_REGRESSION reject. Until the
marker's record is journaled the model knows its stamp only to within those
16 ns, and it flags a message stamped inside that range, whose check it
cannot decide, so the tests stamp clear of it. A gateway record that the
model expected as a TS_REGRESSION reject is flagged and then taken as
accepted, so that key order and the book still follow the engine.

The model steps the sequencer's windows once a cycle, from the HOLD_W writes
and the time input of that cycle, as the specification defines them: the late
window W_L, the release window W_R and the release horizon H. A HOLD_W write
reaches the engine a few cycles before the testbench sees its response, and
the engine's windows follow a cycle or two later, so the model judges a
record against the range of values that the windows took around the moments
that decide it.

The interleaving of the immediate queue with the merge, and the handle values,
depend on cycle timing, so the model takes the sequence order and the handles
from the journal and checks them against the rules:

* every record matches the head of its port's hold-back queue, the head of its
  port's reject queue, or the head of the admin queue, field by field;
* sequence numbers start at 1 and have no gap and no duplicate;
* a record flagged late must be late (arrival + SEQ_D_NS > timestamp + W)
  with the smallest W_L of the cycles from 6 before its arrival to 10 after
  it, and a record not flagged late must not be late with the largest, so
  the check is exact while W_L is steady (for a marker the range runs to 16
  cycles after the link is seen low, and its arrival may lie anywhere in its
  16 ns);
* a message that is not late, disconnect markers included, has its timestamp
  at most H at its release time (timestamp + release_delta), and a key
  (timestamp, rank) no smaller than that of the previous such message. The
  horizon check is exact while W_R is steady, and within 24 ns of a change of
  W_R it takes the largest H that the change, moved by up to 24 ns either
  way, would give. A saturated release_delta passes and a negative one is
  flagged;
* an admin record has port 0, clord_id 0 and timestamp 0;
* a new order's handle carries the low sequence bits above its index, and the
  index is not held by a live order;
* a new order without a handle is allowed only when at least NUM_ORDERS - 96
  orders are live, the slack covering allocations and frees in flight;
* the check field is the low 16 bits of CRC-64/XZ of bits [495:0], and the
  core cycle never decreases.

The model also keeps the port of the last late record, from which a test
works out which of two late heads must leave first under the round-robin
rule. The model self-test steps no time input, and there HOLD_W applies at
once and a record that is not late must have a release_delta of at least W.

In the replay_seq tests (Sequencing and STATUS.IDLE) every record that the
handle allocator takes in replay is handed to the model, which runs it as it
ran when journaled. Its sequence number must follow the one before, and live
sequencing continues with the number after the last such record.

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

Each side of a book is an associative array keyed by the price with its sign
bit inverted. Verilator 5.052 orders a signed 64-bit key as unsigned, so a
book keyed by the price itself put its negative prices above the positive ones
in Verilator and judged a book that spans zero wrongly there. With the
inverted key both simulators walk a book in price order. model_selftest holds
a book with asks at 23 and -3 and a buy at -3, which fails in Verilator
without the inverted key.

Pro-rata allocation
-------------------

With ALLOC_MODE 1 the model allocates within a level as the pro-rata build
does, and keeps everything else of the price-time walk. A level created at a
price better than the best of its side, or on an empty side, records the time
priority of the order that created it. The level has a top order while the
head of its queue still carries that priority. A replace that keeps its place
keeps the priority, and an order that leaves and comes back gets a new one,
so no other state is needed.

When the aggressor reaches a level, the model marks the eligible orders and
the self-trade cancels from the participant's mode, fills the top order
first, and gives each other eligible order floor(Q' x q / T) in 128-bit
arithmetic, set to zero below the instrument's minimum allocation. The rest
goes out in time order. It then reports, in the time order of the resting
orders, each nonzero fill (aggressor's fill, then the resting order's) and
each self-trade cancel, followed by the trade record of the level and the
aggressor's self-trade cancel when it stops.

A level is taken whole when the aggressor's remaining quantity is at or
above the shown aggregate of all its orders, same-group orders included, which
is their total when every order is plain (see Icebergs). The model then
walks it with the price-time loop itself, with no shares, and divides only a
level taken in part. The specification says the allocation rules give the
same fills, cancels and report order on such a level, so the model also runs
them there and flags any fill, self-trade cancel or stop that differs. Every
futures test checks that claim in this way. The model counts the levels that
take each path for its self-test.

The allocation has its own test, ``model_prorata``, which needs no design. It
compares the fills, cancels and stop flag of 24 levels with values worked out
by hand: the top order, shares and rest, the minimum allocation, Q equal to T
and one below, each self-trade mode with the group at the head and between
other orders, and level totals above 2\ :sup:`32` - 1. It then lets the model
walk 14 hand-built books with an IOC aggressor and compares every report and
trade record, and the number of levels taken whole and divided, with a trace
worked out by hand:

* a level taken whole with Q equal to its total, and divided with Q one below,
  without and with a top order,
* a level of five orders with group orders second and fourth, taken whole by
  an aggressor without a group and by one of the group under cancel oldest,
  cancel newest and cancel both, under cancel oldest also with Q equal to the
  total, and with Q one below it (divided, with the same fills and cancels),
* that last level under cancel oldest followed by a level of two orders, which
  the aggressor reaches with what is left and divides,
* two levels taken whole, the second with a top order, then a level divided,
* a level total of 7 x 10\ :sup:`9` against Q = 2\ :sup:`32` - 1 (divided),
  and a total of exactly 2\ :sup:`32` - 1 (taken whole).

It passes in the simulator and in Verilator. With the test for taken whole
changed from "at or above" to "above", four of the walks fail on the path
count.

The call auctions are kept in a file of their own within the model. In PRE_OPEN
and CLOSING a market order rests as a day limit order at the reference position
plus or minus the protection, clipped to the ladder, and limit IOC and FOK
orders are refused with PHASE. At the opening and the closing uncross the model
computes B(p), S(p), V(p) and the imbalance at every occupied price of either
side from cumulative sums in one pass per side, and picks the price by the
four rules in their order. It then runs the two cursors, buys from the highest
price and sells from the lowest, oldest first, and pairs them until V(P) has
traded on each side. It publishes the auction record, a buy fill and a sell
fill per pair, one level record for each level a cursor leaves or stops in,
then the phase record and, at the close, the expiries. Each uncross is logged
with its sequence number, the core cycle of its journal record, the number of
occupied levels and the result, for the tests that time or inspect it.
The model computes the state hash of every instrument from its own book, by
the definition of the specification: the CRC-64/XZ of the 32-byte image of
every resting order, of the instrument image and of the instrument image at
reset, combined by XOR. An instrument whose image equals the one at reset and
that holds no order has hash 0. The hashes of all instruments are taken when
the model executes a CHECKPOINT record and are kept by epoch. This code is
in its own file, ``lme_ref_hash.svh``, included in the model class.

Participant mass cancels and disconnects are judged against the engine's own
placement, because the specification lets the walker's timing decide where
each walker cancel falls among the later messages of an instrument. When a
walk starts, the model lists its eligible orders in each instrument, in chain
order (the sequence number of the new order), as they stand at the walk's
place in that instrument's sequence. While an instrument has eligible orders
that the walker has not reached, the model holds the instrument's later
messages. The engine's next level change or delete record of the instrument
that carries the request's sequence number is a walker cancel. It must fit the
first live eligible order of its participant's chain (side, price, and the
level's quantity and order count after the cancel), and the model cancels that
order at that place. Any other record lets the next held message run. An
eligible order that has ended by the time the walker would reach it is skipped
and not counted, and the completion ack counts the cancels placed.

These are errors: a walker record that fits no eligible order, one that skips
a live order of its participant's chain, one of a later walk while an earlier
walk still has live orders in the instrument, a walker record before the
request in the instrument's order (it then fails the comparison), and an
eligible order still live at the end of the drain. A walk of scope 1 steps over
the participant's orders of other instruments without any output, which can
take far longer than any quiet time when the store is full. The drain at the
end of a test therefore waits until every open walk's closing ack has been
seen and the outputs have then been quiet for 400 cycles. A disconnect walk,
and a walk whose home link has gone down, are left to the quiet time alone,
because their closing ack can be discarded.

When a walker cancel is seen, the held messages of its instrument are run on
trial both ways in sequence order, each after the held messages ahead of it,
on a copy of the instrument's book. A message that publishes market data when
it runs ahead of the cancel must come after it. Any other message (a replace
rejected with REPLACE_FILLED, a FOK that cannot fill, an IOC stopped by
self-trade prevention, a replace that lowers only hidden quantity) is placed
by its own records after the walker's, or by its first report that differs
between the two orders. A message whose outputs the cancel does not change
leaves the decision to the next one. If a later message is placed ahead of
the cancel, the messages before it run first. Otherwise the cancel goes first
and they stay held for the walk's next cancel. A report that fits neither
order is an error. Messages of other instruments
run at once. Admin commands that reach across instruments (admin errors
among them) wait until no instrument is held, and so does every record after
them. A valid PART_CONFIG runs when its record is journaled. The model keeps
every setting of a participant with the sequence number that set it, so a
message held behind a walk sees the enable, self-trade mode and home of its
own place in sequence, and a disconnect walk sees the homes at its marker.
When the engine hands out the index of an order whose end the model still
holds back, the model keeps that order aside under its handle.

A test that knows the walker reaches one instrument only after that
instrument's next message may still set ``walk_late_instrument``, which turns
the placement off and runs the walk at its place in sequence order, with the
walk's orders in that instrument cancelled after that message.

A walker cancel of a stop publishes nothing, so the scoreboard places it among
its instrument's messages from later evidence: the reuse of the stop's index,
trial runs of the next held message and a later walker record. When nothing
decides, the cancel goes at the end of the run, ahead of the next message.
That choice can be wrong when the deciding report was discarded on a down
link, which the Known issues document lists.

The model has its own test, ``model_selftest``, which needs no design. It
plays the engine's part by journaling the heads of the model's queues, and
compares every report and record with values worked out by hand. It also
feeds records the model must flag (a wrong late flag, a larger key released
first, a marker stamped with the time input alone, an admin record with a
timestamp, a sequence gap) and counts the errors. A message sent after a link
drop and stamped below the marker but above the port's earlier last accepted
stamp must be a TS_REGRESSION reject. It also checks the model's
uncross against hand-worked opening and closing auctions: a unique volume, a
market order at its protection limit, the distance rule, an empty book and
the lower of two equally near prices. It passes in the simulator and in
Verilator.

Icebergs
--------

Every order of the model holds its display quantity D and, for an iceberg, its
shown quantity. Every level holds its total and its shown aggregate, and level,
trade and snapshot records carry the shown one. An order's quantities leave
the level's aggregates before any change and join them again after it. The
self-check of every level compares both aggregates with the sums of its orders
and requires 0 < shown <= min(D, leaves) of every resting iceberg.

At a level the model notes the tail at arrival and runs the shown pass: the
orders in time order, each filled up to its shown quantity, with self-trade
prevention at each order of the aggressor's group. An iceberg left with no
shown quantity and quantity left refreshes in the same fill. It shows min(D,
leaves), takes the cause's sequence number as its time priority and goes to
the tail. Once the pass has met the tail at arrival with quantity left, the
hidden pass fills the orders that are left, each once for min(aggressor
remaining, leaves), and cuts each shown quantity to the leaves. Every order the
hidden pass meets must have refreshed in that shown pass, and the model flags
any other. A trade record counts each resting order once.

In the pro-rata build a level whose shown aggregate the aggressor covers is
walked by these two passes, and the allocation rules, run on shown
quantities, must give the same fills in the shown pass. Any other level is
divided on shown quantities. Icebergs that the division empties refresh to
the tail in the order the level had at arrival, and a top order that
refreshes loses its top. A hidden pass follows a divided pass only under cancel
oldest, when the group's orders raise the shown aggregate above an aggressor
that covers the other orders.

The FOK count adds the totals of the crossing levels. Under cancel newest and
cancel both, the level of the first order of the aggressor's group adds only
the shown quantity of the orders ahead of that order. The uncross finds its
price and volume on totals. A side whose executable quantity equals the volume
is filled whole, and so is every level of the other side ahead of that side's
last executable level, the cut level. Only the cut level takes the two
passes, and the model flags a cut level whose better levels hold more than
the volume. The cursors pair each order's available quantity, which is its
shown quantity in the shown pass of the cut level and its remaining quantity
elsewhere. A replace keeps its place only at the same price with a lower total
and the same D. It then cuts the shown quantity to the new leaves and sends a
level record only when the shown aggregate changes.

Ingress rejects with FIELD a D that the message type does not allow, and
pre-trade rejects with LOT a D off the lot. The journal record of a gateway
new or replace with a nonzero D must have the display bit and a third beat
with D, and its check field must cover that beat. The journal sink takes a
third beat whenever the display bit is set. The state hash takes the order
image of an iceberg as 40 bytes, with D and the shown quantity after the 32
bytes of a plain order.

When any occur, a ``cover: icebergs`` line prints the refreshes (and those at
an uncross), the hidden-pass fills and the FOK counts cut at the group's
level, and after the last replayed report a cover line prints the refreshes
that the invariant replay found.

model_selftest runs the iceberg cases on a new model each, through ingress and
the journal, and compares every report and market-data record with a trace
worked out by hand from the interface specification:

* a sweep that refreshes two icebergs, fills the plain tail at arrival and
  ends in the hidden pass, then a buy that finds the level in refresh order and
  a cancel that takes shown and hidden quantity;
* a lone iceberg of 1,000,000 with D = 1 against a buy of 1,000,000, in
  exactly two fills;
* FOK over two levels of icebergs, refused one above shown plus hidden and
  filled exactly at it;
* the case of design review row L2 (an iceberg of 10 shown 2 ahead of an
  order of the FOK's group) under cancel newest, cancel both and cancel
  oldest, with an IOC that meets the group's order after the refresh;
* in the pro-rata build, a shown pass taken whole with three refreshes and the
  hidden pass, then a divided pass that gives the old top order no top, a
  divided pass that empties an iceberg's shown quantity and moves it behind a
  plain order, and under cancel oldest a divided pass that fills the other
  orders whole around the group's cancel and is followed by the hidden pass;
* an opening uncross whose price is 10 on totals and 12 on shown quantities,
  the buys full and the sells cut at 10 with two refreshes and a hidden fill,
  and a snapshot of the shown aggregate after it;
* an opening uncross of icebergs of equal D on both sides of one price, both
  sides full, in one fill and no refresh, and a closing uncross that
  refreshes a lone iceberg at the cut level before its expiry cancels the
  whole rest;
* replaces that keep the place (without and with a level record), that change
  D, raise the total or clear D, a replace with D at its quantity, each D
  reject of a new order and a cancel, and D on and off a lot of 2;
* the order image of a plain order and of an iceberg, laid out field by field
  from the specification's table;
* a journal record whose display beat lost D, which the model must flag twice;
* a level of 2\ :sup:`32` - 1 that grows to 2\ :sup:`33` - 2 and
  2\ :sup:`33` in the wide form, a snapshot, a trade that leaves
  2\ :sup:`33` - 3, and cancels back to the short form and a delete, with
  every word and the beat count of each record;
* the uncross of the top-level wide case, with its volume and imbalance past
  32 bits in words a, b, e and f;
* a pro-rata level whose shares need products past 2\ :sup:`63`.

Planted in a copy of the model, a FOK count of totals at the group's level
fails 5 of these checks and a walk with no hidden pass fails 11.

``model_random`` and ``model_random_futures`` run the model alone on 20,000
messages of the random traffic with 30% icebergs (``+iceberg_pct``), 3% bad
messages and 1% participant mass cancels, over four instruments (the last in
lots of 2) and sixteen participants in all three self-trade modes, with a
call phase and an opening uncross on one instrument every 2,500 messages
(``+phases``). The testbench plays the engine's part, and the model's own
reports go through the invariant replay. The run fails on any model error or
invariant violation, or when nothing refreshes. It checks the model against
the invariants, which are written apart from it, and against its own level
checks, and it needs no design. The refreshes that the replay finds must
equal the model's own, and in every seed run so far they have. Planted in a
copy of the model, a refresh that does not move the order to the tail and a
hidden pass that takes shown quantity first are each flagged by the replay
in the first 5,000 messages. Both run in the simulator and in Verilator.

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

The core's FIELD reject of a replace of the wrong type is in the take class
but leaves when the core runs the replace, so it may be matched at any place
among its gateway's take rejects, and it must follow every earlier report of
its instrument at that gateway except walker cancels. A take reject that
arrives before the model has run its cause waits for it while only such
rejects are ahead of it, or while it may be one itself.

Within one cause whose order among orders is not specified (purge, expiry,
mass cancel, instrument cancel), reports and records are matched in any order
and event_index is left out of the match. The reports and records of an
uncross are compared in their specified order, and only the expiries after a
closing uncross are matched in any order. The phase record of an INSTR_PHASE
must come before the expiries it starts, and a snapshot is compared in its
specified order (begin, bids from low to high price, asks from low to high,
end). Market data is compared per instrument in md_seq order, and md_seq is
checked for a gap on every record. The level records of a participant mass
cancel or a disconnect are compared at the place the model gave them from the
engine's stream, as above. Mass cancel acks of one gateway are matched in any
order, with every field compared. An ack whose cause the model has not yet
run (its journal record is late, or its walk is held) waits for it, and one
left over at the end is an error.
After a link goes down its gateway's reports are compared as a subsequence,
and the ones missing are counted as discarded.

A report goes to the home its participant has in the event generator when the
core produces it, which the ports do not show. The model routes each report
by the home at its cause's place in sequence order. When the journal shows a
PART_CONFIG that moves a participant, every report of that participant not yet
seen may also arrive at the new home, where it is matched in its class in the
same way, and so may every report that the model produces later for a cause
sequenced before that PART_CONFIG. The closing ``cover:`` line counts the reports that did.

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
* a fill with the aggressor flag clear that does not answer an aggressor fill
  is an uncross fill: it must be a buy, followed at the next event index by a
  sell's fill at the same price and quantity, and the price must lie within
  both orders' limits;
* no resting order fills while an order on its side with a better price, or the
  same price and an earlier resting sequence number, is live (the second part
  in the price-time build only, since pro-rata fills a level as a whole);
* leaves equals quantity minus filled minus cancelled on every report;
* no instrument is crossed after a cause while it is outside PRE_OPEN and
  CLOSING, as the phase commands in the journal set them, so every uncross
  must leave an uncrossed book.

An iceberg's place moves at each refresh, which sends no report, so the replay
follows each iceberg's shown quantity. No report carries D, so D is taken from
the model, as its ack or replaced report of that cause left it. The shown
quantity at the first resting fill is min(D, leaves before the fill). A fill
after a refresh of the same cause is the hidden pass and takes hidden quantity
first. Any other fill takes shown quantity, a fill above it is an error, and a
fill that uses it up with quantity left is a refresh. From then on the order's
time for the ranking check is (seq, event_index) of that fill rather than its
resting sequence number, and an order that rested or refreshed at or after a
fill's own (seq, event_index) is not ranked against it. At an uncross only the
orders at the cut level the model found take the passes, and every other
order is filled whole. Each order's quantity must still equal its fills, its
cancels and its leaves, with hidden quantity in all three.

A walker cancel sends no report, so the replay cannot tell when it ends an
order. From a participant's mass cancel ack on, that participant's older
orders (in the ack's instrument, when it names one other than 0) are left out
of the ranking and crossing checks.

Reports enter the replay as they arrive and are replayed once the model has
no report outstanding of an earlier cause: every journal record before them
has been run, no walk or held message of an earlier sequence number is still
open, and every expected report of an earlier cause has been matched. A
replayed report is dropped, and so is a shadow order whose store index is
handed to a new order, which also ends an order that a walker cancelled
without a report. The testbench therefore holds the live book and the
reports in flight rather than every report of the run.
The scoreboard keeps the list of every report seen only in the tests that
look back at it (link_cut, mass_reuse and the mass-cancel rate tests).

The replay stops in a test where a link goes down, because discarded reports
leave the shadow book incomplete, and the reports replayed before the drop
stay judged. It is left out of the throughput run, for its length. The model
comparison still runs in both.

Replay
======

A replay test has two runs of the engine. The live run is random traffic in
rounds, with CHECKPOINT commands between and during the rounds. The taps keep
every report of every gateway, the market data and the journal. The engine is
then reset, CTRL.REPLAY is set while STATUS.IDLE is set, and the journal is
driven into the replay port. The replay run uses other ``tready`` patterns
than the live run (35% on even ports and 100% on odd ones against 70%, and 45%
against 70% on market data), and the replay input has random gaps and stalls
of up to 100 cycles. The live run waits 100 cycles after initialization
before its first command, so that the replay's first record reaches the
dispatcher before the core cycle it was taken at, and it ends with an
INSTR_LIMITS command that changes nothing, so that the last CHECKPOINT is not
the journal's last record. Once the whole journal has been fed and the
outputs have been quiet for 2,000 cycles, CTRL.REPLAY is cleared, which lets
the core finish the work of the last record.

The checks of the replay run:

* every report stream is identical, report by report, to the live run's; a
  port whose link went down in the live run lost the reports the engine
  discarded, so its live stream must be a subsequence of the replay's;
* the market data stream is identical, record by record, with the same record
  lengths;
* after every CHECKPOINT record the replay input holds (``+pause_lead=1``
  holds one record later), and the hashes are read
  with the register procedure of the specification (HASH_INSTR written until
  HASH_EPOCH shows the epoch, then each instrument loaded and HASH_LO,
  HASH_HI and HASH_EPOCH read); every value equals the live run's, and an
  instrument read in the replay only must be 0;
* the gateway ports hold ``tready`` low and the journal output stays idle
  while CTRL.REPLAY is set;
* CTRL reads 1 in replay and 0 once cleared, and STATUS shows no replay error
  at the end.

In the live run the same register procedure reads the hashes after each
CHECKPOINT, and each value must equal the model's hash of that epoch. With
at most 128 instruments every instrument is read at every checkpoint. With
more, the instruments read are those with traffic, the next one and the last
one, and the replay reads every instrument at its last checkpoint when there
are at most 512. HASH_INSTR is also written with NUM_INSTRUMENTS, which must
load instrument 0. Each pass prints how many of its hashes are not zero. The counters
of both runs are printed and not compared, because the specification does not
say which of them count replayed records.

The model judges the live run only where it is exact. With ``+judge=0`` the
scoreboard and the model are left out, and the live run is judged by the
replay alone. This is needed for mass cancels and link drops inside the
traffic, where the model cannot foresee the walker, for the futures build,
whose pro-rata allocation the model does not have, for level buckets near
full, where the model's LEVELS_FULL is exact only while the buckets have
room, and for call phases, whose uncross the model does not have. The model
cancels a walk's orders in book order, while the walker takes them in chain
order, so even a participant mass cancel at a quiet point gives level
records the model does not match when the participant has two orders at one
level. The judged tests therefore run no mass cancel and no link drop.

Options of the replay tests:

===================  ========  ==============================================================
plusarg              default   effect
===================  ========  ==============================================================
``+messages``        2000      messages of the live run, spread over the rounds
``+rounds``          4         rounds of traffic
``+instruments``     8         instruments with traffic (at most NUM_INSTRUMENTS)
``+judge``           1         the model judges the live run
``+hash``            1         read the state hash at every checkpoint in both runs
``+mass``            0         percent of participant mass cancels inside the traffic
``+quiet_mass``      !judge    one participant mass cancel at a quiet point each round
``+disconnect``      !judge    a link drop inside the traffic in even rounds and one at a quiet
                               point in odd rounds
``+ref_moves``       1         a reference move after each round, by a quarter to a third of
                               the ladder (a partial purge), off the ladder in the last round
``+buckets``         0         percent of orders of one to five lots spread up to
                               min(LADDER_TICKS/2 - 80, 400) ticks from the reference
``+auction``         0         an opening call (HALTED, PRE_OPEN) or a closing call (CLOSING,
                               then CLOSED and PRE_OPEN) on one instrument during each round,
                               with the uncross at CONTINUOUS
``+bad``             3         percent of malformed messages (ingress rejects)
``+pause_lead``      0         records fed after a CHECKPOINT record before the input holds
``+fault``           check     replay_fault: frame_first, frame_last, check, gap, past_order
                               or past_core
``+walk_orders``     0         orders a participant rests before each round's traffic; its
                               mass cancel is sent 100 cycles into the traffic of even
                               rounds, with a checkpoint 400 cycles later, and its port's
                               link drops 100 cycles into odd rounds, ahead of the
                               mid-round checkpoint
===================  ========  ==============================================================

The pro-rata build runs through ALLOC_MODE 1, which also sets a minimum
allocation of 2 and a protection of 5 ticks on every traded instrument.

Replay faults. ``replay_fault`` runs a live run, then replays its journal
with one faulty record, placed at random in the middle third of the journal
(past_core: the first record). frame_first sets ``tlast`` on the record's
first beat, frame_last clears it on the second, check flips one random bit of
the record, gap changes the sequence number by one, past_order gives the
record the previous record's core cycle or one less, and past_core gives the
first record a core cycle of 1 to 20. The last three are sealed with a
correct check field. With IRQ_ENABLE bit 0 set, STATUS must show
REPLAY_ERROR and the code, and IRQ_STATUS bit 0 and ``o_irq`` must be set.
The driver goes on offering the next records as a host unaware of the fault
would. CTRL.REPLAY is then cleared, IRQ_STATUS bit 0 is written with 1 and
must read 0 with ``o_irq`` low, and the outputs are compared with the live
run's for the causes ahead of the faulty record: every class of every port
and the market data of every instrument in order, and nothing of a cause at
or after the faulty record.

A participant mass cancel or disconnect walk that is still running at the
fault meets later messages in the live run but not in the replay, so the
engine decides where its cancels fall. Each instrument's market data is
therefore compared exactly up to the live run's first record of a later
cause, and after that point the replay may only add level change or delete
records of such walks. Each must take one order of the walking participant
off a level it rested at, with that order's remaining quantity, in walk order
and with md_seq following on. The closing mass cancel ack of such a walk is
compared without its qty, which must equal the walker records the replay
shows.

A report goes to the home its participant has when the core produces it, so
in the live run a report of a cause ahead of the fault can follow a
PART_CONFIG sequenced after the fault, which the replay never takes. Before
the reports are compared, a live report of a cause ahead of the fault is
taken out of both runs' streams when it arrived at a home that such a
PART_CONFIG set for its participant and the replay sent the same report to
the participant's home at the fault. Each one is printed, with a count.
``replay_home_move`` provokes this case. A participant rests 2,000 orders
over eight instruments among the random traffic of the others, sends its
mass cancel, and, once the take ack is out, a PART_CONFIG moves its home
from port 0 to port 1 while the walk runs, with more traffic behind it. The
live run must send the closing ack to port 1. The journal is then replayed
with a check fault in the PART_CONFIG record, so the replay sends the ack to
port 0. Without the step that takes such reports out, the comparison finds
two differences in this run. Such a report is checked for legality only, and
not for leaving after the PART_CONFIG's take, because no output shows the take.

Reset in replay. ``replay_reset`` resets the engine while a replay is a
quarter to half way through the journal, at a random point of a record.
From the first cycle after reset a STATUS read is issued and the replay
driver offers the journal's first beat. No gateway, replay or register write
port may be ready before the read is taken, the read must wait for the
initialization sweep, and STATUS must show INIT_DONE and no replay state,
CTRL must read 0, and no replay beat may be taken before CTRL.REPLAY is set.
The whole journal is then replayed and compared with the live run as above.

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

=================  ==================================================  =======================
coverpoint         bins                                                sampled
=================  ==================================================  =======================
report_type        the eight report types                              every report taken
report_reason      reasons 1 to 9, 16 to 24, 33 to 38, 48, 49 and 52   every report taken
                   to 54
home_moved         a report matched at a home set after its cause      each such match
admin_cause        FIELD, PARTICIPANT, INSTRUMENT, PHASE and TICK      every ADMIN_ERROR read
                                                                       of top_admin_errors
iceberg_event      refresh_move, refresh_in_place, hidden_fill,        each such event of the
                   fok_shown_ahead, keep_no_md, shown_fill and         core's unit testbench
                   divided_shown
top_iceberg_event  the bins of iceberg_event                           each such event of a
                                                                       top-level run, from its
                                                                       reports
auction_cut        refresh_moved, refresh_alone, hidden_fill,          each such event of the
                   whole_iceberg, beyond_price, hidden_price,          auction walk's unit
                   refresh_other_ends, wide_price, wide_level and      testbench
                   wide_volume
stop_event         buy and sell trigger, stop, stop limit, cascade,    each such case of the
                   both sides, no liquidity, limit off the ladder,     core's unit testbench
                   STOP_PRICE at entry and on replace, type mismatch,  (the Matching core
                   keep and lose priority                              document)
=================  ==================================================  =======================

The iceberg points iceberg_event and auction_cut are sampled by the models of
the two unit testbenches, which the core and the walk match exactly. In the
core, the shown pass fills an iceberg (shown_fill), a divided shown pass
of the pro-rata build meets an iceberg (divided_shown), an iceberg refreshes to
the tail behind other orders (refresh_move) or alone at its level
(refresh_in_place), the hidden pass fills an iceberg (hidden_fill), a FOK counts only the shown quantity ahead of its
group's first order at that level (fok_shown_ahead), and a replace that keeps
its place cuts hidden quantity alone and publishes no level record
(keep_no_md). In the uncross, the cut level refreshes an iceberg behind
others (refresh_moved) or alone (refresh_alone), its hidden pass fills an
iceberg (hidden_fill), a level ahead of the cut level fills an iceberg with
hidden quantity whole (whole_iceberg), the cut level lies beyond the auction
price (beyond_price), the price on totals differs from the price on shown
quantities (hidden_price), and one fill ends the turn of both cursors' orders
while at least one of them refreshes (refresh_other_ends). Three bins of the
uncross concern levels above 2\ :sup:`32` - 1: a price that the levels' low 32
bits alone would have put elsewhere (wide_price), a cut level above
2\ :sup:`32` - 1 whose low 32 bits are at or below the volume left
(wide_level), and a volume and an imbalance both above 32 bits (wide_volume).
auction_walk_iceberg reaches all three through its directed books.

top_iceberg_event counts the cases of iceberg_event in a top-level run. It is
sampled from the reports as the invariant replay takes them in cause order,
with D, the self-trade group and the time in force of each order from the
journal, and the market data of each cause from the market-data port. The
scoreboard matches the same reports and records with the model, so a case
counts only in a run that passes. A refresh in a divided pass of the pro-rata
build counts as refresh_move or refresh_in_place. A refresh or FOK count at a
level where the walker may have ended an order is left undecided and counted
apart. The run prints the bins, the refreshes in a divided pass and the
undecided cases, and with them the resting icebergs that self-trade
prevention cancelled with hidden quantity, by the aggressor's mode.
top_iceberg_fok and top_iceberg_replace reach every bin but divided_shown,
which exists only in the pro-rata build, and their futures twins reach all
seven (``make test``, the counts printed at the end of each test).

Coverage
========

Line and branch coverage of ``rtl/`` is measured in Verilator by ``make
coverage``, on the tests named in ``dv/coverage_tests``. The target is 90% of
the lines and 90% of the branches, and every bin of the cover points above
must be hit. The testbench and the macro models are not counted.

Verilator compiles the testbench once for each parameter set, so the run
takes a subset of the test lists. It holds every unit testbench at its
default parameters, the parameter sets that elaborate other RTL (the SRAM
FIFO, the RAM wrappers at macro size, the 64-bit priority encoder and the
matching core in the pro-rata build), fourteen directed top-level tests at
the equities point that reach the report types, reasons and admin causes,
and top_store_full at its reduced order count, which is a compile of its own.
top_disconnect is the test that reaches TS_REGRESSION, top_marker_ts reaches
IOC_REMAINDER and top_store_full reaches STORE_FULL. The run also holds
seq_raise, seq_fall, seq_seqload and seq_fall_two (the fall at 2 gateways, a
compile of its own) for the sequencer's windows and live numbers after a
replay, top_seq_hold_bounce and top_idle at the equities point for the
windows at the top and the terms of STATUS.IDLE in the register file and the
host, and top_replay_cmd_empty for the register file's refusal of CMD writes
in replay. Left out are the other parameter sets of the unit testbenches, which
run the same RTL at other sizes, the model self-tests, which have no RTL, the
smallest and 16-gateway top-level points, top_reset_mid and the long random
and measurement runs.
top_reset_mid passes in Verilator and stays out for its 2,300 random
messages. The top-level binary alone takes several minutes to compile.

Icebergs are reached by the unit tests of the blocks they touch. The run holds
the core's iceberg tests in both allocation modes (match_iceberg,
match_iceberg_sweep, match_iceberg_random_1, match_prorata_iceberg,
match_prorata_iceberg_cases, match_prorata_iceberg_sweep and
match_prorata_iceberg_random_1), the core's uncross with icebergs
(auction_core_iceberg), the allocation unit's (prorata_iceberg and
prorata_iceberg_random), the auction walk's (auction_walk_iceberg,
auction_walk_plain and auction_walk_gaps, the last a compile of its own for
its enable gaps and resets) and the replay reader's framing fault on the
second beat of a three-beat record (replay_err_frame_second). The display
field's checks, the journal's third beat and the iceberg image of the hash
are reached by the unit tests that were in the run already (ingress_basic,
the pre-trade tests, replay_roundtrip and the hash tests).

The coverage script gives every top-level list to its top-level runner, so
that no two runners compile a build into one folder, and the run holds the
six directed iceberg tests of the equities build (top_iceberg_sweep,
top_iceberg_lone, top_iceberg_fok, top_iceberg_replace, top_iceberg_cancels
and top_iceberg_auction), for the display quantity's path through ingress,
pre-trade, the sequencer, the journal and the hash. top_iceberg_fok_futures
and top_iceberg_replace_futures, one compile of the futures point, add the
bin divided_shown of top_iceberg_event and its refreshes in a divided pass.

The lines that the table readout change added are reached by tests of the
run. pretrade_random and pretrade_stops take the reread branch of the
pre-trade RAM ports (84 and 72 cycles), where stage 0 is held while the
register file's read goes ahead, and pretrade_random, pretrade_hazard and
pretrade_stops take the out-of-range side of stage 0's two addresses.
top_replay_cmd_empty enters WR_TABLE five times and takes both sides of its
exit and of the new choice of the next state. The new continuous assignments
(the read grant, the hold terms and ``o_tbl_rd_valid``) carry no line or
branch point. pretrade_backpressure failed on the tree of these runs, before
its testbench took the readout rule, and wrote no coverage data. It passes
on this tree and was not run again with the coverage options. These counts
come from Verilator runs of those tests with the coverage options of
``make coverage``, made by hand through the test runner and not by a whole
``make coverage`` run. Of the tests outside the run, top_probe_flood_replay
takes the reread branch (10 cycles) and top_regbus_random does not take it.

The last ``.ci/run``, on this tree, measured 98.4% of lines (5,382 of 5,467)
and 98.4% of branches (1,627 of 1,654), with every bin of the eight cover
points hit and 156 checks passed (146 tests; CI and make perf). The table
below is that of the tree with iceberg orders, 98.0% of lines (4,856 of
4,954) and 97.6% of branches (1,484 of 1,520), and was not written again. Per
file:

==============================  =======  ============  ========  ============
module file                     lines    hit           branches  hit
==============================  =======  ============  ========  ============
``lme_alloc_prorata.sv``        100.0%   41 of 41      100.0%    16 of 16
``lme_alloc_prorata_emit.sv``   99.1%    111 of 112    100.0%    38 of 38
``lme_alloc_prorata_scan.sv``   97.7%    167 of 171    96.2%     50 of 52
``lme_auction.sv``              100.0%   131 of 131    100.0%    42 of 42
``lme_auction_fill.sv``         100.0%   314 of 314    100.0%    52 of 52
``lme_auction_read.sv``         100.0%   253 of 253    100.0%    62 of 62
``lme_auction_walk.sv``         100.0%   132 of 132    100.0%    28 of 28
``lme_core_ctl.sv``             100.0%   8 of 8        100.0%    4 of 4
``lme_crc64.sv``                45.5%    5 of 11       100.0%    2 of 2
``lme_dispatch.sv``             100.0%   167 of 167    100.0%    58 of 58
``lme_dispatch_instr.sv``       100.0%   17 of 17      100.0%    12 of 12
``lme_dispatch_ring.sv``        100.0%   33 of 33      100.0%    14 of 14
``lme_div.sv``                  100.0%   53 of 53      100.0%    20 of 20
``lme_egress.sv``               100.0%   51 of 51      100.0%    12 of 12
``lme_evgen.sv``                100.0%   42 of 42      100.0%    16 of 16
``lme_evgen_queue.sv``          100.0%   20 of 20      100.0%    8 of 8
``lme_fifo.sv``                 100.0%   49 of 49      100.0%    14 of 14
``lme_fifo_sram.sv``            100.0%   26 of 26      100.0%    10 of 10
``lme_freelist.sv``             100.0%   104 of 104    100.0%    46 of 46
``lme_hash.sv``                 98.9%    87 of 88      98.1%     53 of 54
``lme_host.sv``                 100.0%   15 of 15      100.0%    4 of 4
``lme_ingress.sv``              100.0%   272 of 272    99.1%     115 of 116
``lme_ingress_slot.sv``         74.3%    26 of 35      100.0%    4 of 4
``lme_journal.sv``              100.0%   93 of 93      100.0%    24 of 24
``lme_match.sv``                100.0%   132 of 132    100.0%    40 of 40
``lme_match_bucket_hash.sv``    100.0%   3 of 3        100.0%    0 of 0
``lme_match_enter.sv``          91.1%    123 of 135    100.0%    12 of 12
``lme_match_exec.sv``           99.2%    243 of 245    100.0%    34 of 34
``lme_match_hash.sv``           100.0%   37 of 37      100.0%    8 of 8
``lme_match_head.sv``           100.0%   143 of 143    100.0%    20 of 20
``lme_match_issue.sv``          92.9%    157 of 169    95.7%     44 of 46
``lme_match_prorata.sv``        100.0%   130 of 130    100.0%    22 of 22
``lme_match_top_order.sv``      100.0%   12 of 12      100.0%    10 of 10
``lme_match_walk.sv``           100.0%   283 of 283    99.0%     101 of 102
``lme_mcancel.sv``              100.0%   170 of 170    100.0%    72 of 72
``lme_mdtx.sv``                 100.0%   55 of 55      100.0%    20 of 20
``lme_ostore.sv``               100.0%   7 of 7        100.0%    6 of 6
``lme_pchain.sv``               98.9%    89 of 90      97.8%     45 of 46
``lme_pretrade.sv``             100.0%   202 of 202    98.4%     63 of 64
``lme_pretrade_payload.sv``     100.0%   13 of 13      100.0%    6 of 6
``lme_pretrade_ref.sv``         100.0%   88 of 88      100.0%    30 of 30
``lme_pretrade_table.sv``       99.1%    114 of 115    95.0%     19 of 20
``lme_price_time_fill.sv``      100.0%   60 of 60      100.0%    8 of 8
``lme_prio_enc.sv``             100.0%   5 of 5        100.0%    2 of 2
``lme_ram_1r1w.sv``             100.0%   20 of 20      100.0%    16 of 16
``lme_ram_pdp.sv``              100.0%   93 of 93      100.0%    40 of 40
``lme_ram_sp.sv``               100.0%   19 of 19      100.0%    14 of 14
``lme_regs.sv``                 79.6%    179 of 225    75.0%     63 of 84
``lme_replay.sv``               100.0%   90 of 90      100.0%    40 of 40
``lme_rr_arb.sv``               100.0%   14 of 14      100.0%    10 of 10
``lme_seq.sv``                  99.1%    111 of 112    95.0%     19 of 20
``lme_seq_merge.sv``            94.9%    37 of 39      83.3%     10 of 12
``lme_sweep.sv``                100.0%   8 of 8        100.0%    4 of 4
``lme_top.sv``                  100.0%   2 of 2        50.0%     2 of 4
==============================  =======  ============  ========  ============

What that run did not reach:

* In ``lme_crc64`` and ``lme_ingress_slot`` the lines missed are constant
  functions, which run during elaboration. Verilator folds them and never
  counts them. They are not excluded.
* ``lme_regs`` (79.6% of lines, 75.0% of branches): register accesses that the
  directed top-level tests do not make, among them replay mode in CTRL, a
  HOLD_W above its maximum, IRQ_ENABLE, the table readout (TBL_INDEX,
  TBL_SELECT and TBL_DATA) and reads of the rate and argument registers.
* ``lme_top`` (75.0% of branches): the replay side of the front-end select,
  because no test of the run drives replay at the top level.

Of the lines that iceberg orders added, one line and its branch stay unhit in
that run. In ``lme_hash`` (line 141, the branch at line 140) the plain image's path of the function that places
an image for its CRC runs in every hash test, whose plain images depend on it,
but Verilator 5.052 does not count a branch that ends in an early ``return``
inside a function. A module of a few lines, whose function returns early on
even inputs, gave a count of 0 for that branch while its results showed it
taken. The refresh to less than D in a divided pass of the pro-rata build
(``lme_match_walk``, lines 169 to 171) is reached by a case of
match_prorata_iceberg.

``dv/coverage_exclusions`` leaves out one range of lines:

==============================  ==============================================================
exclusion                       reason
==============================  ==============================================================
from ``// assertions`` to       the assertion section at the end of every module, with the
``endmodule``, every file       reference state behind its assertions (the allocator's
                                reference bitmaps), is a simulation check and is not taped out
==============================  ==============================================================

Formal proofs
=============

``make formal`` runs five proofs and two cover checks in SymbiYosys. Each
proof drives one unit with free inputs at a small size. Where the table names
an assertion, the unit also asserts the property as concurrent SVA at the end
of its module, so the tests run the same check in the simulator.

======================  =====================================  ====================  ==================  ===================
proof                   property                               size                  result              assertion and tests
======================  =====================================  ====================  ==================  ===================
lme_seq                 a message that is not late leaves the  2 gateways,           bounded, depth 24   ``a_merge_order``,
                        merge from a head, with the smallest   HOLD_DEPTH 2, times   (smtbmc with        ``a_release_window_covers``,
                        key of every head and its timestamp    below 4,096 ns        bitwuzla)           ``a_horizon_rises``,
                        at most H, while no queue holds a key                                            ``a_late_window_bound``,
                        the compare tree has not seen. W_R is                                            seq_* tests
                        never below W_L, H never falls, and
                        W_L is never above the HOLD_W of the
                        cycle before
lme_seq_unbounded       the same                               4 gateways,           unbounded           the same
                                                               HOLD_DEPTH 4, full    (k-induction,
                                                               64-bit times          depth 8, smtbmc
                                                                                     with bitwuzla)
lme_freelist            no handle is delivered while it is     32 orders in 4-bit    unbounded           ``a_handle_unique``,
                        out, that is delivered and not freed   words                 (abc pdr)           freelist_* tests
                        since
lme_alloc_prorata_head  an entry that fills out the shown      2 orders, shown       bounded, depth 26   ``a_refresh_at_head``,
                        quantity of an order with hidden       quantities, groups    (abc bmc3)          prorata_iceberg
                        quantity left, and so refreshes it,    and minimum                               tests
                        names no previous order, at the        allocations below 8,
                        unit's output and at the emitter       Q below 16
lme_regs                while CTRL.REPLAY is set, a write is   2 gateways,           unbounded           ``a_replay_answer``,
                        answered within 5 cycles of its        1 counter             (abc pdr)           ``a_replay_command_answer``,
                        second handshake and a CMD write                                                 ``a_ready_after_response``,
                        within 3. awready and wready are high                                            ``a_refused_command_quiet``,
                        the cycle after the response. A CMD                                              ``a_queued_command_taken``,
                        write answered SLVERR raises neither                                             ``a_command_refused``,
                        o_admin_valid nor o_home_wr_valid,                                               ``a_command_accepted``,
                        and one answered OKAY had its command                                            ``a_replay_by_ctrl``,
                        taken first. A CMD write is answered                                             ``a_replay_set``,
                        SLVERR exactly when its fire cycle                                               ``a_replay_set_from_idle``,
                        finds CTRL.REPLAY set and no room in                                             ``a_replay_cleared``,
                        the immediate queue. CTRL.REPLAY                                                 ``a_bvalid_stable``,
                        changes only by a CTRL write, which                                              ``a_response_after_address``,
                        sets it only from IDLE (or while set)                                            ``a_response_after_data``,
                        and clears it at any time. bvalid and                                            ``a_table_request_source``,
                        bresp hold while bready is low, and                                              ``a_table_load_before_answer``,
                        there is no response without a taken                                             ``a_table_answer_after_load``,
                        write. A TBL_INDEX write raises                                                  ``a_table_request_entry``,
                        exactly one table read request and                                               ``a_table_request_stable``,
                        gets one done, both after its fire                                               ``a_table_data_loaded``,
                        cycle, and is answered after the done                                            ``a_table_data_held``,
                        with the request closed, and no other                                            ``a_table_answer``,
                        write raises a request. The request                                              top-level tests
                        holds until its done and names the
                        written index and the TBL_SELECT in
                        force. A TBL_DATA read from the
                        response up to the next TBL_INDEX
                        write returns the entry of that done.
                        A TBL_INDEX write is answered within
                        5 cycles of its second handshake,
                        live and in replay
======================  =====================================  ====================  ==================  ===================

Both sequencer proofs read the same wrapper (``formal/lme_seq_env.sv``). Its
assumptions are the interface's rules: reset in the first cycle, a time input
that never decreases, and slots below NUM_GATEWAYS. HOLD_W, CTRL.REPLAY and
the replay takes are free in every cycle. The bounded proof also keeps every
time below 4,096 ns. The unbounded proof needs no invariant beyond the
design's own logic, because every register that the merge order reads
(the merge tree, the settling flags, the due and late flags) is rebuilt from
the inputs of the last few cycles, and a head register holds while it is
valid and not taken, so induction closes at a small depth. At 8 gateways and
HOLD_DEPTH 8 the induction step closes, but the base case did not reach depth
8 within about two minutes, so that size is not run.

``lme_seq_cover`` checks that the property is not vacuous: from reset, at the
size of the unbounded proof, a held message that is not late leaves the
merge. It is reached at depth 5 and fails if it is not reached by depth 12.

The pro-rata proof (``formal/lme_alloc_prorata_head_env.sv``) drives the
allocation unit at 2 orders as the matching core does: reset in the first
cycle, one request between flushes, a request that names a chain of written
orders with nonzero shown quantities and carries their exact shown
aggregate, no mirror write to an order of the level before its entry is
taken (the tail's next link excepted), and none while the mirror holds. The
enable and the core's ready are held high, because nothing moves while the
enable is low and the output queue's stall stops the scan, the dividers and
the emitter together. The mirrors are the RAM wrappers as they are. Both
dividers are replaced by a model (``formal/lme_alloc_prorata_head_div.sv``)
with the valid and tag pipeline of ``lme_div`` and a free quotient, which is
kept below the entry's shown quantity q where Q' < T and q <= T, and at 0
where Q' = 0, as the real floor(Q' x q / T) is. The multiplies are left free,
because they only decide whether every share is zero.

The pro-rata proof is bounded. At full speed the last entry of a divided
pass reaches the emitter at step 21 for a level without a self-trade group
and at step 24 for one with a group (a cover run by hand, not part of ``make
formal``), and the output one cycle later, so depth 26 covers a divided pass
of either kind at full speed, and one slowed by mirror holds only where it
still fits. Depth 28 took 162 to 208 s of process time, more than the proof
may take in CI, against 122 s at depth 26. abc pdr did not
close at 2 orders within five minutes, and at 4 orders the bounded run
reached depth 16 in about a minute, so levels of three or more orders are
not covered. A copy of the emitter that does not take the extra quantity out
of the rest fails the proof.

The register file proof (``formal/lme_regs_env.sv``) drives the write
channel under the AXI4-Lite rules: a valid is held until its ready, and the
address, data and strobes do not change while it is held. Reset comes in the
first cycle and is free afterwards, and i_init_done falls only at a reset.
The hash readout answers exactly two cycles after its request. i_admin_ready
is high only while o_admin_valid and i_admin_room are. While CTRL.REPLAY is
set, i_admin_room falls only in the cycle after a command is taken, and a
command that finds room is taken at once, because the register file is then
the only source of the immediate queue. The register file's
``a_replay_command_queued`` checks this last rule in the top-level tests.
Outside replay i_admin_room and the take are free, so a CMD write may wait
there without limit, as the Register map allows. i_idle, the read channel and
the status inputs are free in every cycle.

The table read answers as pre-trade does. Its done comes one or two cycles
after the request rises, in a cycle whose previous cycle had the request
high, exactly once for each request, and never without a request. The entry
it returns is free. The done is tied to the request of the cycle before
because pre-trade reads in that cycle, so a request that falls early cannot
make the assumption block a trace. In the top-level tests
``a_table_answered`` and ``a_table_requested`` check this rule at the
register file's inputs, and pre-trade's ``a_tbl_rd_prompt`` and its unit
testbench check the one cycle that a read may wait (the Handle allocator and
pre-trade document, Tables). The register read mux gives x past the end of
its arrays, which the read decode never selects. Both scripts leave those
bits free, because the proof compares read data.

The bounds follow from the write sequencing. A write fires in the cycle after
its second handshake and is answered in the next cycle. A CMD write that is
queued is answered one cycle later, because during replay its command is
taken in the first cycle of o_admin_valid, and a HASH_INSTR write three
cycles later, when the hash readout has answered. After the response
handshake neither half of a write is held, so awready and wready are high in
the next cycle. A TBL_INDEX write raises its request in the cycle after its
fire cycle and is answered in the cycle after the done, 4 or 5 cycles after
its second handshake. Only the answer bound of the other writes is limited to
replay. The ready rule, the response rules, the rules for CMD writes and the
table readout rules hold at all times, and the answer bounds hold whatever
bready does.

``lme_regs_cover`` checks from reset that, during replay, a CMD write is
refused (step 6), a queued CMD write is answered at its bound of 3 cycles
(step 7) and a HASH_INSTR write at the bound of 5 (step 9), so both bounds
are exact. It also reaches a TBL_INDEX write answered at its bound of 5
cycles in live operation (step 6) and during replay (step 9), and a TBL_DATA
read checked at the response of a TBL_INDEX write (step 6). It fails if any
of them is not reached by depth 12.

A copy of the register file that holds every CMD write until its command is
taken, as the design did before refusing commands during replay, fails the
answer bound. With i_admin_room low when CTRL.REPLAY is set, a CMD write is
never answered and the bound fails at step 7. With the immediate queue
modelled as four entries that nothing leaves during replay, four CMD writes
are answered OKAY, the fifth is taken and never answered, and the bound
fails at step 27. These runs, and the proof at 16 gateways and 8 counters,
which also passes, were made by hand and are not part of ``make formal``.
Copies of the register file that refuse every CMD write during replay, or
also refuse one in live operation, or clear CTRL.REPLAY only while IDLE is
set, set it whatever IDLE reads, or write CTRL without its byte strobe, each
fail the proof (by hand, not part of ``make formal``).

Copies of the register file with one planted fault in the table readout each
(deliberate test bugs, run by hand with the proof's script and not part of
``make formal``) fail the proof:

============================================  ==================================  ====
fault                                         property that fails                 step
============================================  ==================================  ====
the register file as it was before a          one request and one done, and a     3
TBL_INDEX write waited for its load,          request only while a TBL_INDEX
answered at once with a pending flag set      write waits
until pre-trade's done
WR_TABLE left without waiting for the done    one request and one done            4
the request held through the response         a request only while a TBL_INDEX    3
                                              write waits
the request naming the instrument table       the request names the written       6
whatever TBL_SELECT holds                     entry
TBL_DATA never loaded                         a TBL_DATA read returns the entry   6
                                              of the done
WR_TABLE left only on a done that comes       the TBL_INDEX answer within 5       6
while IDLE is set                             cycles
============================================  ==================================  ====

The proof also passes at 16 gateways and 8 counters with the table readout
properties (by hand, not part of ``make formal``). On this tree
``make formal`` passed all seven checks, and the lme_regs proof took 12 s
(11 s of process time) and lme_regs_cover 42 s (42 s). The same two sby
commands run alone by hand took 12 s and 34 s.

The assertions of the table's lme_regs row state the proof's properties in
the module's own signals. Verilator takes no local variable across
``until`` and no ``until`` inside a larger property, so the rule of the
refusal is two assertions (refused, accepted), and the rule of a response
without a write two (address, data). The ``until`` forms are weak: a write
never answered fails only the answer bounds, which hold in replay. Their
checks of CTRL.REPLAY read the write data as the module holds it, so a fault
in the capture of the data is outside them. Faults planted by hand in
copies of ``lme_regs.sv`` (deliberate test bugs, not rows of the mutant
table) showed each assertion firing in a top-level test: the refusal tied
off, the CMD state left only after the admin valid fell, a late HASH_INSTR
answer, awready low after a response, a write fired on one handshake (each
half), a refused command that still raises the admin valid, a queued
command answered before its take, a refused command answered OKAY, every
CMD write in replay refused, CTRL written without its strobe, REPLAY set
only while IDLE is clear, cleared only while IDLE is set, and set without
IDLE (``a_replay_set_from_idle``, in top_probe_flood_live). A replay error
that clears REPLAY at a write's fire cycle tripped no test.

Faults planted by hand in copies of ``lme_regs.sv`` on this tree (deliberate
test bugs, not rows of the mutant table) showed the table readout assertions
firing in top_table_stall_flip:

==============================================  ===============================
fault                                           assertion that fails
==============================================  ===============================
WR_TABLE left without waiting for the done      ``a_table_requested``
the request held through the response           ``a_table_request_source``
the request naming the instrument table         ``a_table_request_entry``
whatever TBL_SELECT holds
TBL_DATA never loaded                           ``a_table_data_loaded``
TBL_DATA loaded in every cycle                  ``a_table_data_held``
WR_TABLE left only on a done that comes while   ``a_table_answer_after_load``
IDLE is set
==============================================  ===============================

Each run stops at its first failing assertion. No run failed first on
``a_table_answered``, ``a_table_load_before_answer``,
``a_table_request_stable`` or ``a_table_answer``, so these four have not
been seen firing.

The proofs run one after the other in CI, each under ``FORMAL_TIMEOUT``, and
one that ends undecided fails. In the final ``.ci/run``, before the sequencer
proofs checked the windows, they took:

==================  ===============  ==============
check               wall-clock time  process time
==================  ===============  ==============
lme_freelist        99 s             98 s
lme_seq             56 s             56 s
lme_seq_cover       10 s             10 s
lme_seq_unbounded   14 s             18 s
==================  ===============  ==============

Mutants
=======

``dv/mutants.tsv`` holds deliberate test bugs: one-line faults that ``make
mutants`` applies to a copy of ``rtl/`` and runs against the test named in
the row. The build and verification flow document describes the table, the
runner and its outcomes. The mutant survivors document describes each row
whose fault the first runs did not catch and what closes it. A row counts as
passed when its test fails on the copy, the cycle watchdog included, or when
its equivalence proof (``formal/eqy/``) passes. A build error, a wall-clock
time-out, a moved line that cannot be found and an undecided proof count as
failed. At most two rows may be waived, each with its reason in the table.

The table holds 120 rows, the 75 of release 1.1, 23 of iceberg orders, 18 of
stop orders and 4 of the refusal of CMD writes during replay. Five are closed
by proof (M013, M020, M038, M064 and M116), two are waived (M007 and M018)
and 113 run against a test. Among the rows of release 1.1, M075 to M077 lie
on the walker's next-participant stage and home-table scan and M078 and M079
on the four-level walk queue. The proof of M064 rests on the rule that no
order read from a chain carries the number of the mass cancel being walked,
which the system keeps but the walker's ports do not. Neither waived row is
proved, because the two designs hold different register or RAM contents.

Of the iceberg rows, M080 to M086 were chosen by hand on the core's lines and
M087 to M102 drawn by the script on the lines that iceberg orders added in
eleven files (seed 12). The script could draw no row on the new lines of the
sequencer and of the core's hash image builder, which are struct fields and
field copies that none of its faults applies to. M014, a row of release 1.1,
survived a first run of the tree with icebergs, because the pre-trade test's
random stream no longer reached the instrument table's bound. The test now
sends a quarter of its out-of-range instruments to the first index past the
table, and kills it.

The stop rows, M103 and M105 to M121, were drawn by the script (seed 14) on
the lines that stop orders added, file by file ahead of the core and rule by
rule in it, and 12 of them are in control logic. M104 left the table when the
line it was drawn on was rewritten. Their first runs killed 15. M113 is
killed by top_stop_liquidity, M121 by match_stop_every_word, a core test added
for it, and M116 (the journal's third-beat register at reset) is proved
equivalent. Rows of earlier releases whose lines the stop changes moved or
rewrote were pointed at the lines that now hold their logic (M021, M029, M050,
M053, M057 to M059, M084, M087 to M091 and M099). The split of the table
access out of ``lme_pretrade`` moved M012 into ``lme_pretrade_access.sv`` and
the lines of M013 and M014, with their text unchanged. The split of the book
RAMs out of ``lme_match`` moved the lines of M068 and M069, which stay in
``lme_match.sv``, and ``lme_match_book.sv`` has no row. The pro-rata unit's
skipped count pass and radix-4 dividers moved the lines of M035, M072, M073,
M074 and M098, with their text unchanged, and M074 is killed by two edge
cases added to ``prorata_edges`` for it.

M122 to M125 were drawn by the script (seed 15) on the four lines of
``lme_regs.sv`` that refuse a CMD write during replay: the refusal itself,
the choice of the write response, the next state after the write and the
gate of the admin valid register. M123 and M124 take the class ``control``
in place of their operator's. All four name top_replay_cmd_full and were
killed in their first ``make mutants`` run. The four rows were committed
together with the statuses of that run, not before it as the table's rule
asks, so no commit holds them untried. M124 sends a refused write to
wait for the sequencer and is caught by the register file's assertion that
a CMD write held during replay finds the sequencer ready. No row could be
drawn on the sequencer's new room output, a plain copy of the queue's ready
that none of the faults applies to. In a run against top_replay_seq_command,
top_admin_errors and top_smoke in place of the new test, M122 and M124
survived all three. M122 also answers a write to an unmapped address OKAY,
which top_regbus_random checks, added after this run, so that half of its
fault was caught by no test of the run. The lines added for the refusal moved M007, M008,
M009 and M108 in ``lme_seq.sv`` and M027 and M062 in ``lme_regs.sv``, which
now point at their lines with their text unchanged. The text of M062 occurs
twice in its file, so the runner cannot find it by text alone.

M126 to M140 were drawn by the script (seed 16) on the lines that the table
readout change added or rewrote, in one draw for each of
``lme_pretrade.sv``, ``lme_pretrade_access.sv`` and ``lme_regs.sv``. Each
draw had ``LINES`` set to the file's added lines and ``COUNT`` to the number
of those lines that a fault of the list applies to, so each such line has one
row. The pre-trade rows lie on the grant of the table read, the reread
register, the hold of stage 0 and the reread branch of the RAM ports, and
name pretrade_random. The register file rows lie on the choice of WR_TABLE,
its exit and the readout request, and name top_regbus_random, which checks
TBL_DATA as soon as a TBL_INDEX write is answered. M126 and M127 drop the
``!`` of the read grant and of the reread register's hold term, so their
class was corrected by hand to ``control``. The rows were committed before
their first ``make mutants`` run, which killed all fifteen. The change moved
the lines of M012, M013, M027 and M125 with their text unchanged, and they
now point at their new lines. In the same run M012, M014, M027, M062 and M122
to M125 were killed and the proof of M013 passed.

In that run M126 and M138 were caught only by assertions of the design.
M126 never grants the table read, and pretrade_random failed on
``a_tbl_rd_prompt`` alone. Run by hand with the simulator's assertions
dropped, the test then passed with no table read answered, because its
testbench counted the reads but required none. M128 and M130 failed on
``a_one_port_user`` and were also caught by the testbench's own checks with
the assertions dropped. The pre-trade testbench now requires every read to
be done within two cycles of its request. On this tree, with M126 applied
and ``a_tbl_rd_prompt`` dropped in a copy (by hand), pretrade_random and
pretrade_readout fail on the testbench's own checks.

M138 leaves WR_TABLE in its first cycle, so the write is answered before
pre-trade returns the entry, and in that run ``a_table_requested`` alone
failed. The answer comes one cycle early, which no read after it can see.
The fault loses the readout only when an admin command leaves stage 0, or
the tables are still being initialized, in the one cycle of WR_TABLE. On
this tree, with M138 applied and the register file's table assertions
dropped in a copy (by hand), top_regbus_random and its futures twin fail on
pre-trade's ``a_tbl_rd_prompt``, so that case does occur in them. With that
assertion dropped as well both pass, so their TBL_DATA checks did not see
the lost load. top_tbl_index_pair, top_table_stall_admin and
top_table_stall_flip_cmd pass with the register file's table assertions
dropped and pre-trade's kept, so the case did not occur in them. In the
tests that were tried, only assertions catch M138.

In the final ``.ci/run`` of release 1.1 every one of the 69 was killed and the
four proofs passed, 73 passed and none failed. In the last ``.ci/run``, on
this tree, 128 rows were killed and 5 proved, 133 passed and none failed,
and 2 rows kept their waivers (CI and make perf).

Test lists
==========

``make test`` runs the lists of ``dv/tests.d`` and ``make perf`` those of
``dv/perf.d`` (see CI and make perf). Each line names a test, its testbench,
file list and seed, and the plusargs and parameters of the run. The build
and verification flow document gives the pass rule.

============================  ==================================  ======================================================================
list                          testbench                           checks
============================  ==================================  ======================================================================
``front.list``                ``tb_lme_seq``, ``tb_lme_ingress``  the sequencer's latency, bursts, rank rotation, edge cases, W changes,
                                                                  the windows after a raise and a fall, live numbers after a replay
                                                                  and backpressure at 2, 8 and 16 gateways, and ingress at ports 0 and
                                                                  13 with the largest tables, a marker's stamp and the busy output
``alloc.list``                ``tb_lme_freelist``,                the handle allocator full, exhausted, random, in replay, through reset
                              ``tb_lme_pretrade``                 and from a random start state, and pre-trade checks with their table
                                                                  hazards, backpressure, a wide ladder and table reads that go ahead
                                                                  of a held stage 0
``common.list``               one testbench a block               FIFOs, RAM wrappers, divider, CRC-64, priority encoder, round-robin
                                                                  arbiter and clock gate, at several sizes, the divider also at the
                                                                  pro-rata unit's two shapes and with a 50-bit divisor
``core.list``                 ``tb_lme_pchain``,                  the chain unit against a model, the dispatcher's live run against a
                              ``tb_lme_dispatch``,                model and the replay of its journal event by event, and the walker
                              ``tb_lme_walker``                   against a stand-in for the matching core, with its rates, overlap,
                                                                  share, resets and replay
``match.list``                ``tb_lme_match``                    the matching core's directed cases, level buckets, fill sweeps and
                                                                  random traffic in both allocation modes, levels past 32 bits, the
                                                                  uncross of call books and the instrument mass cancel beside traffic
``prorata.list``              ``tb_lme_alloc_prorata``            the allocation unit's edge cases, random levels against the
                                                                  testbench's own shares, scan cost and the enable at the clock edge
``auction.list``              ``tb_lme_auction``,                 the price search on random books against the four rules, ties, deep
                              ``tb_lme_auction_walk``             books, enable gaps and its rate, and the auction walk against a model
                                                                  of the book RAMs on iceberg books, with enable gaps and resets, both
                                                                  also on books whose levels pass 32 bits
``hash.list``                 ``tb_lme_hash``                     the state hash against a model, with checkpoints and readouts, at the
                                                                  builds' sizes and the largest
``out.list``                  ``tb_lme_out``                      event generator, egress and market data, with link drops, resets and
                                                                  their rates
``replay.list``               ``tb_lme_replay``                   the replay reader, each error code, drops, resets and round trips with
                                                                  the journal
``top.list``                  ``tb_lme_top``                      model_selftest, the directed, reset, random and measured tests of the
                                                                  equities point, the random test over all self-trade modes, and the
                                                                  smallest and 16-gateway points
``top_futures.list``          ``tb_lme_top``                      model_prorata and the futures build at its own parameters, the
                                                                  smallest and the largest legal set, and the random test over all
                                                                  self-trade modes
``top_auction.list``          ``tb_lme_top``                      the call auction tests at the equities, smallest and futures points
``top_mass.list``             ``tb_lme_top``                      index reuse, the mass-cancel and INSTR_CANCEL rates (the latter also
                                                                  with the orders of one gateway on an idle engine) and the full-store
                                                                  chain walk at the smallest point
``top_replay.list``           ``tb_lme_top``                      the replay tests (see Replay), and live numbering after a replay and
                                                                  CMD writes during replay (see Sequencing and STATUS.IDLE)
``top_sequencing.list``       ``tb_lme_top``                      a marker's stamp and HOLD_W raises and falls under traffic, at the
                                                                  equities, futures and both smallest points
``top_idle.list``             ``tb_lme_top``                      STATUS.IDLE after a message, a link drop and a CMD write, at the
                                                                  equities, smallest and futures points
``top_regbus.list``           ``tb_lme_top``                      random register bus timing and operations in live operation and
                                                                  replay, at the equities and futures points
``top_replay_probe.list``     ``tb_lme_top``                      the register bus where an access can wait for the engine: replay
                                                                  input held, a record waiting for its core cycle, split channels, a
                                                                  replay error, the allocator waiting, and every output held in
                                                                  replay and live, at the equities and futures points
``top_table.list``            ``tb_lme_top``                      two TBL_INDEX writes in a row under crossing traffic, with TBL_DATA
                                                                  read right after the second answer, at the equities and futures
                                                                  points (see Table readout)
``top_table_stall.list``      ``tb_lme_top``                      the TBL_INDEX answer bound and the entry read right after it where
                                                                  pre-trade cannot advance, live and in replay, with admin commands in
                                                                  flight and with TBL_SELECT flipped between two writes, at the
                                                                  equities and futures points (see Table readout)
``top_large.list``            ``tb_lme_top``                      the smoke test at the equities build's largest point
``top_iceberg.list``          ``tb_lme_top``                      the iceberg cases at the equities, smallest and sixteen-gateway points
                                                                  and at the three futures points
``top_iceberg_edge.list``     ``tb_lme_top``                      the iceberg corner cases at the default and smallest points of
                                                                  both builds
``top_iceberg_seeds.list``    ``tb_lme_top``                      the random iceberg case at chosen seeds and mixes
``top_stop.list``             ``tb_lme_top``                      the stop cases at the equities, smallest and sixteen-gateway points and
                                                                  at the three futures points (all in one run at the largest)
``top_wide.list``             ``tb_lme_top``                      the cases of levels past 32 bits at the equities, smallest and futures
                                                                  points, and the pro-rata case and the replay at the smallest futures
                                                                  point (see Levels past 32 bits)
============================  ==================================  ======================================================================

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
disconnect               a link drop with resting orders of its participants, then,
                         once the link is back, an order on that port and one
                         stamped 300 ns before the drop, a TS_REGRESSION reject
first_access             a register read and a gateway beat from the first cycle
                         after reset
reset_mid                reset in mid-traffic, then traffic again
marker_ts                a message stamped 3,000 ns ahead of the time input, then a
                         link drop: the marker must carry that stamp and leave after
                         the message, with messages of other ports stamped below and
                         above it, four rounds
marker_stamp             a message stamped below a marker's stamp after the link
                         returns (see Sequencing and STATUS.IDLE)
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
hold_raise               a HOLD_W raise under traffic (see Sequencing and
                         STATUS.IDLE)
hold_fall                HOLD_W falls under traffic on every port
hold_bounce              HOLD_W raised and lowered again within a few cycles under
                         traffic on every port
idle_status              STATUS.IDLE read 0 to 3 cycles after a message's last beat,
                         a link drop and a CMD write
admin_book               snapshots of a book with shared levels, CHECKPOINT, market
                         orders under protection (IOC and FOK), INSTR_CANCEL, then
                         HALTED, PRE_OPEN with orders resting uncrossed, CLOSED and
                         CONTINUOUS again (``+no_snapshot`` leaves out the snapshots)
part_cancel              PART_CANCEL of one participant in one instrument, then in
                         all instruments, with another participant's orders at the
                         same levels
hash_regs                the state hash registers before any load, then after three
                         CHECKPOINT commands (instrument enabled, an order resting,
                         the order partly filled), read through HASH_INSTR in and out
                         of range and compared with images worked out in the
                         testbench
admin_errors             each admin error cause (unknown op, instrument and
                         participant out of range, refused phase step, INSTR_TICK
                         outside CLOSED, zero tick or lot, reference off the tick),
                         with ADMIN_ERROR and IRQ_STATUS read after each
random                   random traffic with gaps, backpressure, 3% bad messages and
                         1% participant mass cancels (``+mass=0`` leaves them out,
                         ``+mass=3`` raises them); 3,000 messages in the short lines,
                         20,000 in top_random_long_s1 to _s3 and one million in
                         top_random_million (both ``make perf``). ``+iceberg_pct=N``
                         (0 by default) makes N% of new orders icebergs of a few lots
                         shown or large day, IOC and FOK aggressors, with one in eight
                         breaking a D rule, and makes replaces keep, change or clear D;
                         the last instrument then trades in lots of 2. At 0 the
                         traffic draws exactly the random values it drew before.
                         ``+stp_modes`` draws every participant's self-trade mode
                         at set-up and redraws one participant's mode every 40 to
                         120 cycles until the traffic is sent, its home unchanged.
                         ``+stp_group_pct=N`` puts N% of new limit orders and
                         icebergs in self-trade group 1 or 2 (a quarter at 0, the
                         default). top_random_modes and top_random_modes_futures
                         run 3,000 messages with both, at ``+iceberg_pct=20`` and
                         ``+stp_group_pct=50``, so that every mode meets hidden
                         quantity of its group
mass_reuse               orders of one participant ended each way (pre-trade reject,
                         IOC, FOK kill, full fill, cancel, crossing replace,
                         self-trade cancel of both, market order on an empty book),
                         each followed by another participant's new order, which
                         takes the freed index, then a mass cancel of each
                         participant
mass_walk                5,000 resting orders of one participant on 64 instruments,
                         then its mass cancel once 4,000 messages of the throughput
                         mix of the other participants have been journaled
mass_alone               5,000 resting orders of one participant on 64 instruments,
                         then its mass cancel on an otherwise idle engine
disconnect_alone         5,000 resting orders of the four participants homed on port 1,
                         then a link drop of 64 cycles that ends before the marker is
                         taken (W = 1,000 ns), on an otherwise idle engine
mass_chain               random traffic on two instruments, then the store filled with
                         one participant's orders on instrument 0 and eight more on
                         instrument 1 at the end of its chain, and its scope-1 mass
                         cancel of instrument 1, which is silent until the walker
                         has stepped over the rest of the chain
mass_instr               5,000 resting orders on one instrument from participants of
                         every port, then its INSTR_CANCEL once 8,000 messages of the
                         throughput mix on the other 63 instruments have been
                         journaled
latency                  W = 0, idle engine, one non-crossing order
fill_sweep               one aggressor against 1,000 resting orders of one lot each,
                         rotated over the ports other than the aggressor's
throughput               one million messages on 64 instruments, 30% crossing
auction_rules            five rounds, each decided by one rule of the price choice
                         against the rules below it (volume, imbalance, distance to
                         the reference, the lower price, and distance to a moved
                         reference), each as an opening and as a closing uncross
auction_one_side         every buy at the auction price with the sells cut in time
                         order at the marginal level, then the mirror image
auction_market           market orders in a call at a protection of 3 ticks and at
                         one past the ladder (clipped to both ends), limit IOC and
                         FOK refused; the market buy's remainder then trades as a
                         limit order
auction_levels           an opening on a book of ``+levels`` occupied levels crossed
                         over three prices, then a closing on one of the same size
                         with every level in the crossed range, both timed
auction_cancel           cancels and a replace of orders the uncross fills, cuts and
                         leaves alone, sent right behind the phase command of a
                         300-level book, and a crossing order after them
auction_busy             the opening uncross of a 300-level book while random
                         traffic with no gaps runs on the other instruments, timed
auction_close            a closing uncross with a market order and a resting
                         continuous book, the expiry of the rest, a cancel and an
                         order refused in CLOSED, then an opening
auction_empty            volume 0 at the reference price on an empty book, a book
                         with one side and a book that does not cross, at a
                         reference of 0 and of 64
auction_reset            reset at a random point of the uncross of a 400-level book
                         crossed over 200 prices,
                         a register read and a gateway beat from the first cycle
                         after it, then a normal auction
random ``+phases=1``     the random traffic while instruments step through HALTED,
                         PRE_OPEN, CLOSING and CLOSED with their uncrosses, at a
                         protection of 2 ticks
replay                   a live run replayed from reset and compared (see Replay)
replay_fault             a replay stopped by one faulty record
replay_home_move         a replay stopped by a fault in a PART_CONFIG that moved a
                         participant's home while its mass cancel walked (see Replay)
replay_reset             reset in mid-replay, then the whole journal again
replay_seq               live numbering after a replay, after a replay stopped by a
                         fault, and with a CMD written in replay
=======================  ===========================================================

The pro-rata tests run as ``+test=prorata +case=NAME``. Resting orders come
from one port, so their time priority is the order they are sent in. A level
without a top order is made behind a better guard order, which is then
cancelled.

===============  ===============================================================
case             stimulus
===============  ===============================================================
top_order        a top order filled first, then shares of the rest; a top order
                 larger than the aggressor; a sweep through a top level, a level
                 that lost its top order and one that never had one
no_top           a level created behind the best, then shares with a rest of
                 one, on both sides
min_alloc        minimum allocation 4 with every share below it, then with some
                 shares above it; minimum 1,000 behind a top order
q_equal_t        Q equal to T and one below it, without and behind a top order
self_trade       each mode against a level with group orders between the
                 others, an aggressor filled within the orders ahead of the
                 group, and a top order of the group
fok              FOK one above and exactly equal to the quantity of three
                 levels, one on an empty book, one ending inside a level
ioc              IOC within a level, then one that empties it and is cancelled
market           market orders under a protection of two ticks (IOC across two
                 levels, IOC past the protection, FOK within one level)
cancel_race      a cancel and a replace (keeping and losing its place) stamped
                 one or two nanoseconds behind, or ahead of, the aggressor that
                 allocates their level, four rounds
top_leaves       the top order cancelled, replaced smaller, replaced larger and
                 filled, then an aggressor; the level deleted and created again
many             aggressors with one timestamp on four instruments, each with a
                 level of its own, three rounds
wide             a level total above 2\ :sup:`32` - 1, without and with a top
                 order, aggressors up to 2\ :sup:`32` - 1
sweep            one aggressor against 1,000 orders that each receive a share
scan             an aggressor whose shares are all zero against 100 and 1,000
                 orders
zero_shares      1,001 orders of one lot against an aggressor of 1,000, so
                 every share is zero and the fills all come from the rest
mixed            four levels of 200 orders of 10 taken whole, then a level of
                 200 divided, each level with a top order
first_fill       an aggressor on a level of 100 orders of 10 without a top
                 order that needs shares of 5, then on the same level taken
                 whole, at W = 0
books            levels of 1,000 orders of 10 on instruments 0 and 1 (and 2
                 with ``+books=3``), and aggressors of 5,000 on each entered
                 back to back from ports of their own, while the next port
                 sends orders of the next instrument one at a time, at W = 0
arith_min        shares of 70, 11, 10 and 9 of 101 over a level of 1,000 under
                 minimum allocations of 0, 9, 10 and 11, then a minimum of
                 2\ :sup:`32` - 1 with 999 given in time order, and behind a
                 top order
arith_rest       a minimum of 25 that leaves a rest of 39, 40 and 41 for a
                 first order with a share of 40 and a room of 40 (an iceberg
                 that refreshes at 40), the same behind a top order filled
                 whole, and Q' = T - 1, where each order but the last takes 1
arith_range      orders and an aggressor of 2\ :sup:`31` under a maximum
                 quantity of 2\ :sup:`31` (one lot above it refused), then
                 2\ :sup:`32` - 1 against a level of 2\ :sup:`32`, a top iceberg
                 and icebergs of 2\ :sup:`32` - 1, cancel oldest taking two
                 orders out of T, and a rest of 2\ :sup:`32` - 2 under a minimum
                 of 2\ :sup:`32` - 1
arith_div        Q' of 65,535, 65,536 and 65,537 against T = 65,538, the same
                 limit crossed by a top order of 1 ahead of orders of
                 2\ :sup:`32` - 1, and after a level of 6,000 taken whole
                 through both passes of its iceberg
===============  ===============================================================

The ``arith`` cases also check every resting fill against figures worked out
by hand from the interface specification. Two edges of the rest cannot be
reached. A share never equals its order's shown quantity in a divided pass,
because Q' is below T, and the rest never fills the last order exactly,
because that would need Q' = T.

The iceberg tests run as ``+test=iceberg +case=NAME``, each at the equities,
smallest and sixteen-gateway points and at the three futures points. Every
report and record is compared with the model, and each case also checks the
fills, cancels, prices and cycle figures worked out by hand from the interface
specification, each failing with ``$error``. Every resting order of a case
carries a client order ID of its own, so that a check names the order that must
fill in each pass and the quantity of each fill.

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
sweep      500 sell orders over two prices, every fifth plain and the rest
           icebergs of 50 shown 5, rotated over the ports other than the
           aggressor's, and a buy of all but 20 of them. Their time order is
           the sequence order of their acks, which the merge of the ports
           decides. Each level must give its shown pass in time order and then
           its hidden pass of 45 to each iceberg, the last iceberg must keep
           20 with a trade record of 5 in one order, and the fill cost at the resting orders' egress must be
           at most two cycles a fill beyond the first. The price-time build
           first takes six icebergs of 20 shown 4 with a buy of 10, which
           stops in the shown pass after two refreshes, and then with a buy
           of 30, which meets the refreshed orders behind the others and ends
           in the hidden pass
lone       row L1: a sell iceberg of 1,000,000 shown 1 against a buy of
           1,000,000 must give exactly two fills, of 1 and 999,999, and the
           same with a plain sell one fill. Beside each, 40 orders of
           instrument 1 are sent back to back at W = 0 once the buy is in.
           Every ack must come within 64 cycles of its last ingress beat, and
           beside the iceberg each ack, the k-th against the k-th, and the
           slowest must come no later than beside the plain sell. At least one
           order of instrument 1 must enter before the last fill, or the
           comparison measures nothing. At the two smallest points, with one
           instrument, only the fills are checked
uncross    an opening book of 300 levels (100 at the smallest points), half on
           each side and crossed, with icebergs at every third level of both
           sides and 32 icebergs of total 100 at the cut level, D = 4 with the
           buys cut and D = 1 with the sells cut, then the same book plain.
           The uncross is timed from the take of the phase command to the
           auction record against 200 cycles plus two per occupied level, and
           the auction price, volume, imbalance side, refresh count and each
           cut order's fill and rest are worked out by hand
fok        a FOK of 29 against 29 of shown and hidden quantity over three
           levels, filled in eight fills in the order of both passes, one of 30
           refused and one of 28 filled one short at the last level. Row L2
           under cancel newest and cancel both, with iceberg A (10 shown 2)
           ahead of S (5) of the FOK's group: 6 refused, 2 filled by A, 1
           refused with S at the head, and with a second level of 10 shown 2
           ahead of them, 11 refused and 10 filled in both passes. Under cancel
           oldest, 11 refused on A's total and 6 filled 2 and 4 around S's
           cancel. Every FOK must end filled exactly or refused with no fill
prorata    the futures build only: a shown pass of 20 divided over 8 icebergs
           shown 5 (5 and 3 by the rest in time order, 2 to each other, the
           first refreshing), then 100 taken whole in time order with the
           refreshed order last and the hidden pass after it; row L3 (8
           icebergs of 50 shown 5 and a buy of 60: eight fills of 5 and one of
           20); a top order that refreshes in a divided pass and loses its top;
           and a sweep of 500 icebergs through both passes with its fill cost,
           as in sweep
auction    row L4: an opening whose price is 9 on shown quantities and 11 on
           totals, with the buy iceberg of the full side filled whole and the
           sell iceberg of the cut level filled 5 and 45. Then icebergs of
           equal display on both sides of one price, the sell side full and
           the two buy icebergs taken in both passes. A sell after each
           uncross meets the icebergs left in their new order. The model's
           auction price, volume and imbalance must equal the figures worked
           out by hand
replace    replaces that keep priority (same price and display, a lower total,
           then one below the shown quantity) and that lose it (a higher
           total, a new display, to a plain order and from a plain order),
           each followed by a buy that shows the order of the level; FIELD for
           a display on a market, IOC, FOK, cancel and mass cancel message and
           for one at or above qty on a new order and a replace; LOT for a
           display off a lot of 10 on a new order and a replace. In the futures
           build the buy is divided wherever the level shows more than it, and
           the test works out those shares
cancels    a cancel message after fills in both passes; self-trade cancels of
           an iceberg under each mode, under cancel oldest between the other
           iceberg's two fills; INSTR_CANCEL, participant mass cancel, expiry
           and purge of four icebergs, one of them filled in both passes, each
           cancel with the whole remaining quantity; last, a disconnect of the
           port of three icebergs, after which an IOC finds none of them
=========  ======================================================================

Two cases of ``make perf`` measure the journal's share with icebergs.
``throughput`` runs the throughput test's mix with quantities ten times larger
and every day limit order and replace given a display quantity of whole lots,
at most a fifth of its quantity, and ``+plain`` runs the same mix with no
display quantity. Each prints its cycles a message and checks that every
message reaches the journal, that the records with the display bit are the
icebergs sent and that the journal beats are two a record plus one a display
record. The mix differs from the requirements' mix, so the figure is not
judged against its target. Over 100,000 messages (top_iceberg_throughput and
top_iceberg_throughput_futures) they gave 3.122 and 3.129 cycles a message,
against 3.004 and 3.432 for the same mix with no display quantity (their
``_plain`` twins). The
journal then carries 0.88 beats a cycle, and the ports are held off in bursts
after runs of journal beats. Because the mix is offered at the ports' full
rate, the ports are held off in almost every cycle of both runs, and the
testbench cannot tell the journal's share. Why the futures build is faster
with icebergs than without was not traced.

Two more cases run whole tests with icebergs in the random mix, at
``+iceberg_pct=20``, where a fifth of the new orders come from the model's
iceberg stimulus: icebergs with a display of a few lots, large aggressors that
reach hidden quantity, and the display rules broken one time in eight. The
last traded instrument has a lot of 2, so that some display quantities fail
the LOT check.

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
random     the random test with the iceberg stimulus, judged by the model, and
           failed when no message carried a display quantity
replay     a live run that opens with a sweep of twelve icebergs through both
           passes, then rounds of random traffic with icebergs, reference
           moves and checkpoints, replayed from reset as in Replay: every
           report stream, the market data and the state hash of every
           checkpoint must be identical to the live run's, and the model
           judges the live run
=========  ======================================================================

At the smallest points the resting fill reports of the sweeps share one port,
six beats each, so the fill cost there is printed with a note and not judged,
as in the pro-rata sweeps. There is no second instrument at the smallest points
either, so lone checks only the fills there.

The corner cases of icebergs run as ``+test=iceberg_edge +case=NAME`` at the
equities and futures points and at the smallest point of each build
(``top_iceberg_edge.list``, prorata at the futures points alone). They reuse
the scoreboard and the checks of the iceberg cases, and add checks of level
records, of a trade record's quantity and order count, of snapshot levels and
of a state hash worked out by hand from the order image.

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
aggressor  an iceberg buy that fills a plain sell and both passes of a lone
           iceberg, then rests with shown min(D, remaining), publishing only the
           shown quantity; its later refresh in place and hidden pass; an
           iceberg with D above what is left rests fully shown
alone      a lone iceberg refreshed in place and filled again, by exactly the
           shown quantity, by part of it, by a refresh and the whole hidden
           rest, and by a refresh below D
order      three icebergs refreshed in one sweep, the hidden pass in refresh
           order and later aggressors meeting them in that order; an aggressor
           stopped in the shown pass (divided in the pro-rata build)
exact      aggressors that end exactly at a refresh, with an order filled out in
           the hidden pass, and at the tail's refresh
replace    a replace below the shown quantity left (shown becomes min(shown,
           new remaining), place kept), REPLACE_FILLED on an iceberg, a replace
           to a crossing price, to another price with a new D, and a lone
           iceberg raised at its own price
ioc        IOC across the hidden passes of two levels, market FOK at and one
           above the quantity within protection, market IOC with
           MARKET_REMAINDER, an IOC sell that ends in a hidden pass
stp        an own-group iceberg between two icebergs under cancel newest, both
           and oldest (divided in the pro-rata build), FOK under cancel oldest,
           a level of the group's iceberg alone, and an iceberg aggressor of the
           group
snapshot   level records and snapshot levels with shown aggregates, and the
           state hash at three checkpoints against the model and the image
           worked out by hand, after refreshes, hidden fills and replaces
           between plain and iceberg
close      a closing uncross with two icebergs at the cut level, a replace in
           the call phase and the expiry of every iceberg with its whole rest;
           a second closing uncross that leaves nothing for the cut level
open       an opening uncross whose cut side has no level at the auction price,
           so the cut level is priced better than it, and expiry from
           continuous trading and from the call phase
wide       FOK counts past 32 bits of shown quantity ahead of the group's order
           and of a level total, and a divided shown aggregate past 32 bits
burst      aggressors back to back and interleaved over four instruments, and
           on one port an aggressor, a replace in place right after a refresh,
           a hidden pass and a cancel
mirror     a hidden fill and a replace in place that lower shown quantity, each
           followed at once by a divided pass on every instrument
walk       a participant mass cancel of 24 icebergs while six sweeps run from
           another port, placed by the walk ledger
prorata    divided passes with a top iceberg that refreshes, the minimum
           allocation, a shown pass taken whole at exactly S, a top iceberg cut
           in place that stays top, and two refreshes in one divided pass
=========  ======================================================================

``top_iceberg_seeds.list`` keeps the random case at seeds and mixes that
pushed hardest in a campaign of 745 random and replay runs with icebergs
(display quantities at 20, 60 and 90% of new orders, crossing shares up to
100%, mass cancels, call phases and a second instrument on a lot of 2): 60%
icebergs over two instruments, 60% at the smallest futures point and 90%
through the call phases at the smallest equities point, and three seeds that
once failed on the testbench (closing expiries in the futures build, a
priority-kept replace and a self-trade cancel placed against a walk).

The throughput runs keep the requirements' mix. In top_throughput,
top_throughput_futures, top_mass_rate, top_mass_walk and top_mass_instr the
testbench fails the run if any message it sends carries a display quantity or
is a stop or stop limit.

Levels past 32 bits
-------------------

The cases of levels past 32 bits run as ``+test=wide +case=NAME``, in the
thirteen tests of ``top_wide.list``. The uncross, records and fok cases run at
the equities, smallest and futures points (top_wide_fok, top_wide_fok_small and
top_wide_fok_futures, for example), and the prorata case at the futures point
and the smallest futures point. The replay runs at the two smallest points
alone (top_wide_replay_small and top_wide_replay_futures_small), to keep its
two initializations short. Orders of up to 2\ :sup:`32` - 1 lots make levels
whose totals pass 32 bits. The model keeps exact level sums and sends the wide
level change and snapshot level exactly when a level passes 2\ :sup:`32` - 1.
The scoreboard compares every report and record with the model, checks the
beats of every record against its own table and against the package's beat
count, and requires a nonzero high word in a wide form. Each case also checks
the fills and the records worked out by hand, in the layout of the interface
specification (Market data).

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
uncross    buys of 3,000,000,000 and 2\ :sup:`32` - 1 at 20 and
           2\ :sup:`32` - 1 at 21 against sells of 2,000,000,000 and
           2\ :sup:`32` - 1 at 20 and 2,000,000,000 at 21. B(20) =
           11,589,934,590 and S(20) = 6,294,967,295 give the most volume, where
           levels cut to 32 bits would pick 21. The sells fill whole and the buys
           are cut at 20, where the first buy takes the 2,000,000,000 left, and a
           sell of 1 then trades against the buys left there
records    a level of 2\ :sup:`32` - 1 that grows to 2\ :sup:`33` - 2 and
           2\ :sup:`33`, a snapshot, trades that leave 2\ :sup:`33` - 3 and then
           exactly 2\ :sup:`32`, a join, a replace that keeps its place and
           cancels down to a level delete, two icebergs of 2\ :sup:`32` - 1 shown
           1,000,000 that publish only their shown aggregate, and an
           INSTR_CANCEL of a level of 2\ :sup:`33` - 2, each level add, change,
           trade, delete and snapshot record checked word by word
fok        a FOK of 2\ :sup:`32` - 1 filled against a level of exactly
           2\ :sup:`32`, which counted on 32 bits would count nothing. Under
           cancel oldest and then cancel newest, FOK orders of the group one lot
           above and exactly at a count of 2\ :sup:`32` - 2, across levels of
           8,294,967,294 and 12,589,934,590, are refused and filled whole
prorata    the futures build only: a level of T = 7,000,000,000 without a top
           order divided for Q = 1,000,000,000 (shares 428,571,428, 428,571,428
           and 142,857,142, and the rest of 2 in time order), a top order of 1
           ahead of two orders of 2\ :sup:`32` - 1, whose shares need a product
           past 2\ :sup:`63`, and icebergs of 2\ :sup:`32` - 1 shown 1,000,000
           and 3,000,000, divided on their shown quantities and then taken whole
           through both passes
replay     the records case, a checkpoint, the uncross case and a second
           checkpoint, replayed from reset. Every report stream, the market data
           and the hashes must equal the live run's
=========  ======================================================================

The unit testbenches reach the same sizes in each block:

==================================  ==============================================================
test                                stimulus
==================================  ==============================================================
match_level_wide,                   levels whose total and shown aggregate pass 32 bits, built
match_prorata_level_wide            from plain orders of two to four billion lots and an iceberg,
                                    through joins, snapshots, fills, a cancel, a replace in place,
                                    FOK counts with and without a group, an instrument mass
                                    cancel and an expiry, in both builds
match_level_wide_auction,           the uncross of call books of such levels, failed unless an
match_prorata_level_wide_auction    auction record carries volume above bit 31
auction_wide                        the price search with 40% of the draws above 2\ :sup:`32` - 1
auction_walk_wide                   the auction walk on 800 books of up to 6 orders a level, 45% of
                                    the draws near 2\ :sup:`32` - 1
common_div_share,                   the divider at the pro-rata unit's two shapes, two quotient
common_div_share_half               bits a stage (64 by 47 bits to 32, and 48 by 47 bits to 16)
common_div_share_large              the same with a 50-bit divisor, the width of an exact level
                                    total
common_div_select_share,            the same three shapes with carry-select stages, as the
common_div_select_half,             pro-rata unit builds its dividers
common_div_select_large
common_div_select_radix4            carry-select stages of two quotient bits and a last stage of
                                    one (20 by 12 bits to 9)
==================================  ==============================================================

Stop orders
-----------

The stop tests run as ``+test=stop +case=NAME`` at the equities, smallest and
sixteen-gateway points and at the three futures points (``top_stop.list``).
At the largest futures point ``+case=all`` runs every directed case but levels
in one simulation, hash first and cancels last, because there the
initialization sweep costs more than a case.
The scoreboard compares every report and record with the model, and each case
also checks, from the outputs at the ports, the releases, fills and cancels
worked out by hand from the interface specification, each failing with
``$error``. A release is checked by the triggered reports of the stops it
names: exactly one each, all under the cause of the message that started it,
after that message's own reports, in the worked-out order, each with its
trigger as price, its whole quantity as qty and leaves, reason 0 and done
clear. The fills of a triggered stop must follow its triggered report under
the same cause. Stops come from participants of port 1 unless a case spreads
them over the ports, and a trade between two participants of port 0 sets the
last price where a case needs it. Every level of the book holds one order, so
the fills are the same in both builds. A case starts each round from an empty
book and stop book with the last price at 0 (INSTR_CANCEL, then INSTR_REF to
0).

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
trigger    a buy stop of 15 triggered by a fill at its trigger, entered at a
           protection of 2 ticks that is then set to 0, must take 10 at 5 and
           5 at 6 with the protection of its entry; a buy stop limit of 15 with
           limit 5 takes 10 and rests 5, which a later sell fills; the mirror
           images on the sell side; a stop beyond the last fill is not released;
           a buy stop of a self-trade group entered under cancel oldest, its
           participant then set to cancel newest, must cancel the group's
           resting order and go on, as the mode of its entry says
cascade    buy stops at 3, 1, 2, 2 and 7 from six ports against one-lot asks
           from 3 to 8, released by a buy at 3 in the order 1, 2, 2 (time
           order of their acks), 3 and then 7, which the fill at 7 triggers,
           each filled one tick above the last; a stop at 9 stays. Then sell
           stops at 6, 7 and 5 released as 7, 6, 5 by a sell at 6
order      two stops a port (eight at least) at one trigger on each side, sent
           over every port, released in the sequence order of their acks
entry      STOP_PRICE for a buy stop at and below the last price and a sell stop
           at and above it, for both stop types; replaces of each to a reached
           trigger refused with STOP_PRICE, after which each is released as
           entered; STOP_PRICE against the last fill after the price moved;
           FIELD for a stop type with tif IOC, a price on a stop, a display
           quantity, a trigger on a limit, market or cancel message, ord_type 1
           on a replace, a price or display on a stop-type replace; LADDER for
           a trigger or a stop limit's limit off the ladder; BAND for a stop
           limit's limit and none for a trigger beyond the band; TICK for a
           trigger and for a limit off a tick of 2
call       a stop refused while halted; in PRE_OPEN a buy stop accepted, one at
           the last price refused, an INSTR_REF to 8 that triggers nothing, and
           sell stops at 6 and 5 (one at 8 refused); the opening uncross trades
           4 at 5, and the phase step to CONTINUOUS then releases the buy at 3
           first, whose fill at 6 leaves only the sell at 6 triggered, whose
           fill at 3 releases the sell at 5
liquidity  a buy and a sell stop released against an empty side (NO_LIQUIDITY
           for the whole quantity), a buy stop of 10 that fills 6 within its
           protection (MARKET_REMAINDER 4), a sell stop whose limit two ticks
           below the foot of the ladder is clipped to it, and a buy and a sell
           stop limit whose limit an INSTR_REF of 130 or -130 moved off the
           ladder, each released by the move's trigger check and cancelled
           with PURGE, with a buy stop released behind the first into
           NO_LIQUIDITY
replace    a lower quantity at the same trigger keeps priority and a higher one
           loses it, for stops and stop limits, and a new limit price loses it
           even with a lower quantity; a new trigger moves the order, which is
           not released at its old trigger; the sell side keeps priority too.
           Row L5: a limit-type replace with D = 10 naming a stop limit, a
           stop-limit-type replace naming a limit order, and a stop-type replace
           naming a stop limit or a limit order and a limit-type replace naming
           a stop, each refused with FIELD, after which all three orders trade
           exactly as entered. A released stop limit that rests is refused a
           stop-limit-type replace and takes a limit-type one with priority
           kept
cancels    cancel messages of a stop and a stop limit of each side (cancelled
           reports with the limit price, 0 for a stop); a participant's mass
           cancel message with four stop types and a resting order, and
           PART_CANCEL of another participant with two stop types, written
           right after it, which must count 5 and 2; INSTR_CANCEL and expiry at
           close (with a stop entered in CLOSING) of a book with two levels a
           side and eight stop types, cancelled in the order of the
           specification; INSTR_REF 130 purging a resting order and a sell stop
           near the foot of the ladder and leaving the other stops, then a
           full purge with the sell stops ahead of the buy stops; a link drop
           of port 1 with three stop types of its participants resting, none
           released by later trades at their triggers
levels     the smallest points only, where the store can fill the level
           buckets: one order a level over the ladder and both stop ladders
           but for reserved keys, about seven eighths of the ways, in an order
           whose bucket placement the test works out from the level hash of
           the interface specification. A buy stop whose two candidate buckets
           are then full is refused with LEVELS_FULL, a sell stop replaced to
           such a trigger gets its replaced report and an unsolicited
           LEVELS_FULL, and a buy stop limit released by an INSTR_REF is
           cancelled with LEVELS_FULL when its rest meets a full pair. The case
           fails when the point leaves no such key
hash       the state hash of instrument 0 at three checkpoints, against the
           model and against the images worked out here: a buy stop and a sell
           stop limit of group 2 resting (48-byte images, instrument image with
           last price 0), after a trade at 2 (last price 2), and after a
           replace of the stop and a stop limit released at 3 that rests at 1
           with the 32-byte image of a plain order
=========  ======================================================================

Two more cases run whole tests with stops in the random mix. ``+stop_pct=N``
gives the share of new orders that the traffic makes stop types, 0 by default,
and ``+gap=N`` and ``+ready=N`` set the random test's share of idle cycles at
the ports and of ready cycles at the outputs, 20 and 70 by default.

=========  ======================================================================
case       stimulus and checks
=========  ======================================================================
random     the random test at ``+stop_pct=20 +iceberg_pct=20``, judged by the
           model, failed when no stop type was sent or none was triggered. It
           prints its cycles a message, which the gaps of 20% and the ready of
           70% set, so the figure is not judged
replay     a live run that opens with a cascade of six buy stops on instrument
           0, then rounds of random traffic with stops (20%) and icebergs
           (10%), each round in a call phase whose end releases stops (an
           opening, then a closing with its expiry), with reference moves and
           checkpoints, replayed from reset as in Replay. Every report stream,
           the market data and the hashes of every checkpoint must be identical
           to the live run's, the model judges the live run, and the live run
           must hold a cascade (a cause with two triggered reports or more).
           The invariant replay is off, as in the replay tests with call phases
=========  ======================================================================

``make perf`` runs the random and replay cases at the largest futures point, a
replay of 20,000 messages in eight rounds at the futures point, a random run of
20,000 messages at the equities point, and the same mix with no gaps and every
output ready at the equities and futures points for its cycles a message
(``stop.list``).

On the tree with stop orders, ``make test TESTS='top_stop_*'`` passed all 58
tests of ``top_stop.list`` in 7.4 minutes of processor time. The directed
tests took 0.3 to 1.2 minutes of processor time a point (top_stop_all_futures_large
0.8), and the random and replay tests 0.2 to 0.9. An earlier tree failed 33 of
the tests then listed on two faults, both since mended. The engine published a
LEVEL_DELETE for each stop-book level that INSTR_CANCEL, expiry or a purge
cleared, and the model's walk ledger could not place a walk that cancels only
stops, which have no market data. The checks worked out by hand held in both.

``make perf TESTS='top_stop_*'`` passed the six runs of ``stop.list`` in 8.1
minutes of processor time, on the tree whose scoreboard lets a take reject
wait for its journal record (Comparison). Before that change
top_stop_replay_long_futures failed on the model alone, with three errors and
no difference between the replay and the live run: an ingress reject reached
its port before its journal record reached the model, at a moment when the
only report expected on that port's take stream was a floating FIELD reject of
the core, and was judged against it. Earlier runs of the same list also found
the model taking the new head of a pro-rata level for its top order after the
top order had left, since mended.

The random runs give these figures, printed and not judged, because the mix is
not the requirements' mix:

==============================  ========  =============  ==========  ==========  =========
test                            messages  gaps, ready    cycles a    stop types  triggered
                                          (%)            message     sent
==============================  ========  =============  ==========  ==========  =========
top_stop_random                 3,000     20, 70         3.034       511         143
top_stop_random_small           2,000     20, 70         9.277       343         129
top_stop_random_16gw            3,000     20, 70         2.999       572         181
top_stop_random_futures         3,000     20, 70         3.014       524         186
top_stop_random_futures_small   2,000     20, 70         12.793      332         114
top_stop_random_futures_large   3,000     20, 70         3.024       559         219
top_stop_random_long            20,000    20, 70         3.076       3,338       1,408
top_stop_random_rate            20,000    0, 100         3.036       3,361       1,230
top_stop_random_rate_futures    20,000    0, 100         3.818       3,585       1,478
==============================  ========  =============  ==========  ==========  =========

The first five come from ``make test`` and the rest from ``make perf``. At the
smallest points all the traffic is on one instrument from two ports. The
longest cascades were 24 releases (top_stop_random_rate) and 37
(top_stop_random_rate_futures).

The nine directed cases at the equities point also passed in Verilator
(``make test-verilator`` with their names, 25.8 minutes of processor time,
20.4 of them the compile). The other points and the random and replay cases
were not run in Verilator, and neither was the levels case, written after
that run.

Each auction test checks the auction price, volume and imbalance that the model
works out against figures worked out by hand in the test, and the scoreboard
compares every report and record of the engine with the model.

The walk_busy and walk_unlink tests and the marker_ts and reset_handle tests
come from the counterexamples of the protocol models. walk_fill is the
walker cancel against a fill of the same order, from the table of requests
that meet.

Corner cases of the requirements:

=====================================================  ===========================================
corner case                                            test
=====================================================  ===========================================
cancel sequenced against an order already being        top_cancel_fill, top_prorata_cancel_race
filled
replace that crosses the book                          top_replace_cross
FOK exactly equal to the quantity across several       top_fok_exact, top_fok_exact_futures,
levels                                                 top_prorata_fok, top_iceberg_fok and its twins
order store full while a slot frees in the same        top_store_full, top_store_full_small
cycle
all 16 ports carrying the same timestamp               top_same_ts_16gw
reference price moving so resting orders fall          top_ref_purge, top_ref_purge_small
outside the ladder
=====================================================  ===========================================

The store-full case cannot force a free and an allocation into one cycle
from the ports. The test sends cancels and new orders close together many
times while the store is full, so the two meet in some cycles, and the model
checks that no live index is handed out twice.

Sequencing and STATUS.IDLE
--------------------------

The sequencing tests of ``top_sequencing.list`` run at the equities, futures,
smallest and futures-smallest points, top_idle at the equities, smallest and
futures points (``top_idle.list``), top_replay_seq and top_replay_cmd_full
with their ``_small`` and ``_fut`` twins, top_replay_cmd_empty and
top_replay_cmd_live with their ``_fut`` twins, top_replay_cmd_probe with its
``_small`` and ``_fut`` twins and top_cmd_live_hold with its ``_fut`` twin
(``top_replay.list``), top_regbus_random with its ``_fut`` twin
(``top_regbus.list``), and the probes of ``top_replay_probe.list``. Every report and record is compared
with the model, whose windows judge the late flags and releases (see
Reference model), and each case adds the checks named in the table.

=================  ==============================================================
case               stimulus and checks
=================  ==============================================================
marker_stamp       W = 5,000. Port 0 sends an order, its link drops about 312 ns
                   later for 20 cycles, and once it is back port 0 sends an
                   order stamped 1 ns above the first, below the marker's stamp,
                   and another port sends one stamped 50 ns above the first,
                   two rounds. The model expects the order below the marker as
                   a TS_REGRESSION reject and the marker in key order
hold_raise         W = 100. Another port sends an order stamped T + 300, HOLD_W
                   is written to 5,000 at T + 410, and at T + 512 port 0 sends
                   an order stamped T + 250. W_L has then grown only by the time
                   passed since the write, so that order must be journaled late.
                   HOLD_W goes back to 100 between the two rounds
hold_fall          after W = 5,000 has settled, every port sends ten orders,
                   stamped from 400 ns more than the new value behind the time
                   input to 900 ns ahead, from 30 cycles before a fall of HOLD_W
                   to 100 (first round) and to 0 (second round). Each round
                   must give both late and not-late records
hold_bounce        the same burst around a raise followed within a few cycles by
                   a fall: from 100 to 5,000 and then to 300, which W_L keeps
                   growing to, from 1,000 to 5,000 and then to 200, and from
                   500 to 10,000 and then to 0, the last two below W_L while it
                   grows
idle_status        W = 0 and every output ready. STATUS is read so that its read
                   address is accepted d = 0 to 3 cycles after a message's last
                   beat is accepted on port 1, after port 0 registers a link
                   drop (the cycle found from the marker's stamp) and after a
                   CMD write of INSTR_LIMITS is taken. IDLE must read 0. A read
                   that finds it set fails, and the host then acts on it: it
                   sets CTRL.REPLAY for 500 cycles, in which no journal record,
                   report or market data may be valid. IDLE must read 1 again
                   within 5,000 cycles and on the drained engine
replay_seq         a live run of seven admin commands and twenty resting bids of
                   participant 1 (27 records), replayed from reset with
                   CTRL.REPLAY set while IDLE reads 1 and no gaps on the replay
                   input. The model runs every record the allocator takes, and
                   the scoreboard matches their reports. Then
                   a PART_CONFIG and participant 1's mass cancel must be
                   journaled with the two numbers after the last record taken,
                   the mass cancel must close with the count of the bids
                   replayed, and the replayed and live records together must
                   replay from reset again without a fault. ``+fault=14`` puts a
                   check fault in record 15, so 14 records are taken and STATUS
                   must show the check error. ``+command=1`` writes the
                   PART_CONFIG to CMD right after CTRL.REPLAY is set, and its
                   write response must come within 300 cycles
replay_cmd_full    during replay with records fed, six or more CMD writes. The
                   first four must be answered OKAY and every later one SLVERR
                   within 100 cycles, and CTRL = 0 must then be taken. The
                   four are sequenced in order after the replayed records, and
                   no refused command is journaled or takes effect.
                   ``+no_records=1`` (the top_replay_cmd_empty lines) feeds no
                   record
replay_cmd_live    from a live engine whose configuration is journaled,
                   CTRL = 1 with no record fed, four CHECKPOINT writes answered
                   OKAY and a fifth SLVERR at once, with STATUS reading
                   0x00000005 after the fourth and the fifth, then CTRL = 0
                   taken. The four must be journaled with the numbers after the
                   live records, HASH_EPOCH must read 4, and two live orders
                   then follow them
replay_cmd_probe   replay with nothing fed, four CMD writes queued, then twelve
                   refused beside link falls on ports 0 and 1, and one with W
                   five cycles ahead of AW beside a STATUS read held by
                   rready. Every refused write must be answered SLVERR within
                   100 cycles and the held read data must not change. After
                   CTRL = 0 a CMD write is live and answered OKAY, and the
                   journal must hold the five commands and the markers,
                   numbered from 1 without a gap
cmd_live_hold      live CMD writes with the journal output held until one is
                   not answered within 300 cycles. STATUS must then read
                   CMD_BUSY, awready and wready must stay low, and the write
                   must be answered OKAY once the journal output runs
probe_*            (``top_replay_probe.list``) in each state named by the
                   list, every register read, the plain ones written and read
                   back, table entries loaded and read right after each
                   TBL_INDEX answer, the state hash read, six CMD writes (four
                   queued, two refused) and CTRL = 0, each within a bound,
                   then the numbers and effect of the queued commands
regbus_random      random AXI4-Lite channel timing and register operations in
                   live operation and in replay. Every access must be answered
                   within a bound, and its response and read-back must be as
                   the specification says
=================  ==============================================================

The tests of the cases marker_stamp to replay_seq each failed on the fault
they target on the tree before the ingress, sequencer and register file
followed the present rules of the interface specification, except
top_seq_hold_fall and its twins, which pass on both trees. Every line of the
cases replay_cmd_full (the top_replay_cmd_empty lines included),
replay_cmd_live and regbus_random, in their present form, fails on the RTL of
the tree before the register file refused CMD writes in replay, run with this
testbench: the fifth CMD write of a replay is taken and not answered within
the tests' bound of 2,000 cycles.

The sequencer's unit testbench has four cases for the same rules
(``front.list``):

=================  ==============================================================
test               stimulus and checks
=================  ==============================================================
seq_raise          W = 100. A message of port 1 stamped 300 ns ahead, HOLD_W
                   raised to 5,000 before it is due (first round) or after its
                   release (second round), and then a message of port 0 stamped
                   50 ns earlier. In the first round the earlier one must leave
                   first
seq_fall           W = 5,000 with messages waiting on every port, then HOLD_W
                   written to 100 while six more messages are presented from two
                   cycles before the write to three after it. Nothing may leave
                   in the SEQ_W_FALL_CYCLES cycles after the fall, every held
                   message must leave within 400 cycles, and the testbench's
                   model checks the order. seq_fall_two runs it at 2 gateways
seq_seqload        each record the allocator takes in replay sets the next live
                   number: 27 records from reset, a replay that stops after
                   three, and one that takes none. In each an admin command
                   presented in replay must wait (no output, idle clear) and
                   leave with the next number once replay is cleared, the last
                   take falling in the cycle before
=================  ==============================================================

ingress_basic checks the port's busy output against the testbench's model in
every cycle. After one link drop, and after two drops in a row, it sends
messages stamped below the last marker's stamp, which must be TS_REGRESSION
rejects, and one at or just above it, which must be accepted.

Table readout
-------------

The table readout tests run in both shipped builds (``top_table.list`` and
``top_table_stall.list``). Every TBL_INDEX write must be answered OKAY within
five cycles of its later handshake, and TBL_DATA is read right after the
answer. Each run is then judged by the model.

==================  ==============================================================
case                stimulus and checks
==================  ==============================================================
tbl_index_pair      participants homed on their own gateways and instruments 0 to
                    3 at reference prices 5,000 to 8,000. Each of 120 rounds
                    offers a burst of 24 crossing limit orders on instrument 3
                    and, 20 to 80 cycles later, writes TBL_INDEX with one of
                    entries 0 to 2 and, once it is answered, with another.
                    TBL_DATA3 read right after the second answer must hold the
                    second entry's reference price. After a wrong read it is
                    read until it holds the entry and once more with the engine
                    idle, which tells a late load from a lost one
table_stall_live    crossing traffic with every output held (``_core``: reports
                    and market data alone, so that the core stops) until the
                    engine stands still, then entries of both tables, indexes
                    out of range among them, with the channels of each write
                    given together or up to 12 cycles apart, judged whole
                    against the model's tables
table_stall_admin   INSTR_LIMITS, INSTR_PROTECT, INSTR_REF and PART_CONFIG
                    written as the held outputs stop the engine (``_core``: as
                    the core stops, ``_late``: once it stands still), with
                    orders that depend on them behind. An entry read while its
                    command is in flight may show it or not, and must show it
                    once the outputs are released. The dependent orders must
                    meet the new settings
table_stall_replay  a replay whose first record after a long idle waits at the
                    dispatcher for its core cycle with the pipeline full behind
                    it (``_held``: every output held until the core stops).
                    The entries are read, CTRL = 0 must then be taken, and the
                    records taken and live orders after them are judged
table_stall_flip    pairs of TBL_INDEX writes under crossing traffic with the
                    outputs held now and then. The second write follows the
                    first answer at once, under the same TBL_SELECT or a
                    flipped one, or after a read of one word, or after a flip
                    and a read of the whole entry, which the TBL_SELECT write
                    alone must leave as it was. ``_cmd`` writes an INSTR_LIMITS,
                    INSTR_PROTECT or PART_CONFIG ahead of some pairs, and
                    ``_cmd_mass`` adds participant mass cancels to the traffic
==================  ==============================================================

Run with this testbench on the RTL of the tree before a TBL_INDEX write
waited for its load, both tbl_index_pair lines fail. The read right after the
second answer returned another entry in 118 of 120 pairs (equities) and 113
of 120 (futures), and the second entry was never loaded in 4 and 5 pairs.
Every line of ``top_table_stall.list`` fails there too, on an entry read
right after its answer. On the present tree every TBL_INDEX write of these
lines was answered 4 cycles after its later handshake, so none of them
reaches the answer of 5 cycles, in which pre-trade's read waits one cycle for
the admin write of a command leaving stage 0. The pre-trade unit tests reach
that wait (pretrade_readout had 3,262 reads done after two cycles), and so
does the register file's cover run (see Formal proofs).

top_table_stall_flip_cmd_mass and its futures twin fail in the reference
model, not in the engine, and are listed known issues (see Known issues).

Parameter points
================

==============  ==========================================================================
point           parameters
==============  ==========================================================================
equities        the defaults of ``lme_top`` (8 gateways, 512 instruments, 65,536 orders)
smallest        2 gateways, 1 instrument, 1,024 orders, 1,024 levels, 512 ticks, 16
                participants, 4 contexts, HOLD_DEPTH 16, PENDING_DEPTH 16, REPORT_DEPTH 64
sixteen         16 gateways, the rest as equities
largest         16 gateways, 4,096 instruments, 262,144 orders, 65,536 levels, 8,192 ticks,
                1,024 participants, 16 contexts, PENDING_DEPTH 1,024, HOLD_DEPTH 512,
                REPORT_DEPTH 1,024
futures         ALLOC_MODE 1, 16 gateways, 128 instruments, 32,768 orders, 8,192 levels,
                the rest as equities
futures_small   ALLOC_MODE 1 with the smallest set
futures_large   ALLOC_MODE 1 and the largest legal set: 16 gateways, 4,096 instruments,
                262,144 orders, 65,536 levels, 8,192 ticks, 1,024 participants, 16
                contexts, HOLD_DEPTH 512, PENDING_DEPTH 1,024, REPORT_DEPTH 1,024
==============  ==========================================================================

The futures build's tests are in ``dv/tests.d/top_futures.list``. At the
futures point they repeat every directed, reset, random and measured test of
the equities point, with the store-full test at 1,024 orders as there, and
add the pro-rata cases. The smallest point repeats the tests the equities
list runs there, with fourteen pro-rata cases. The largest legal set is the
third point. ``make test`` runs smoke, first access, two pro-rata cases and
random start state there, and ``make perf`` runs reset in mid-traffic and
random traffic with and without mass cancels. The store-full test is left out
there, because it would send 262,208 orders.

The auction tests of ``dv/tests.d/top_auction.list`` run at the equities point,
at the smallest point where they need one instrument, and at the futures point.
The marginal level of an uncross is cut by time in both builds, so the same
expected values hold in both.

At the equities build's largest point ``make test`` runs smoke, and ``make
perf`` runs random traffic and reset in mid-traffic. Its initialization sweep
takes 262,208 cycles, which keeps the random run short.

Lint and elaboration (``make lint``, ``make elab``) also check ``lme_top`` at
four corners of the parameter range, set in ``rtl/builds.mk``:

==============  ==========================================================================
corner          parameters
==============  ==========================================================================
range_small     price-time, 2 gateways, 1 instrument, 1,024 orders, 1,024 levels, 512
                ticks, 16 participants, 4 contexts, every depth 16
range_large     pro-rata, 16 gateways, 4,096 instruments, 262,144 orders, 65,536 levels,
                8,192 ticks, 1,024 participants, 16 contexts, PENDING_DEPTH 1,024
range_mixed_a   price-time, 16 gateways, 1 instrument, 262,144 orders, 1,024 levels,
                8,192 ticks
range_mixed_b   pro-rata, 2 gateways, 4,096 instruments, 1,024 orders, 65,536 levels,
                512 ticks, 1,024 participants, 16 contexts
==============  ==========================================================================

Measured targets
================

Every target below is the requirements' figure, and each test fails above it
unless the row says that it only prints its figure. Every figure was measured
on the final design: those of ``make test`` in its last ``.ci/run``, and those
of ``make perf`` by runs of the same design. The rows of icebergs were
measured on the iceberg tree by ``make test`` and ``make perf`` runs of the
tests named, before its last ``.ci/run``.

====================================  ==================================  =============  ========================================  =======
target                                test                                make target    measured                                  tree
====================================  ==================================  =============  ========================================  =======
ack within 64 cycles, W = 0, idle     top_latency, top_latency_futures    ``make test``  41 cycles in both builds, met             present
engine
one message every four cycles         top_throughput                      ``make perf``  3.002 cycles a message (3,001,797 cycles  present
                                                                                         for 1,000,000 messages), no model error,
                                                                                         met
the same, futures build               top_throughput_futures              ``make perf``  3.010 cycles a message (3,009,539         present
                                                                                         cycles), no model error, met
each fill beyond the first, in the    top_throughput,                     ``make perf``  alone: 2.31 (equities, 4,077 fills) and   present
throughput mix, at the resting        top_throughput_futures                             2.33 (futures, 2,988 fills) cycles a
orders' egress                                                                           fill; all reports 5.61 and 11.14;
                                                                                         printed and not judged (see below)
each fill beyond the first at most    top_fill_sweep                      ``make test``  2.00 cycles a fill at the resting         present
two cycles                                                                               orders' egress, 6.00 at the aggressor's
                                                                                         (1,000 fills), printed and not judged
the same, futures build, levels       top_fill_sweep_futures              ``make test``  2.00, printed and not judged              present
taken whole
the same, every order with a share    top_prorata_sweep                   ``make test``  2.00, met                                 present
the same, every share zero            top_prorata_zero_shares             ``make test``  2.00, met                                 present
the same, four levels of 200 orders   top_prorata_mixed                   ``make test``  2.00, met                                 present
taken whole and one divided
the same, at the core output          match_sweep                         ``make test``  largest gap 2 cycles, met                 present
the same, pro-rata levels taken       match_prorata_whole                 ``make test``  2.00, met                                 present
whole, at the core output
the same, levels of 40 orders taken   match_prorata_mixed_deep            ``make test``  2.00 with every share zero and with       present
whole, then one divided                                                                  every order a share, met
the same, levels of 8 orders taken    match_prorata_mixed                 ``make test``  2.00 with every share zero (71 fills      present
whole, then one divided                                                                  over 140 cycles) and with every order a
                                                                                         share (62 fills over 122 cycles),
                                                                                         largest gap 2, met (2.07 and 2.97 on
                                                                                         the tree before the skipped count pass
                                                                                         and the radix-4 dividers)
a second aggressor on another         top_prorata_two_books               ``make test``  first fill 2,090 cycles after its last    present
instrument allocated without waiting                                                     ingress beat, as the first aggressor's,
for the first                                                                            met
uncross within 200 cycles plus two    top_auction_levels_max,             ``make perf``  8,247 cycles for 4,096 levels (limit      present
per occupied level                    top_auction_levels_max_futures                     8,392) in both builds, met
the same                              the other top_auction_* tests       ``make test``  see Uncross times                         both
participant mass cancel of 5,000      top_mass_alone,                     ``make test``  2.000 cycles an order (9,998 cycles from  present
orders, idle engine, at most 2.00     top_mass_alone_futures                             the first walker record to the 5,000th)
cycles an order                                                                          in both builds, met; latency 10,011
                                                                                         cycles between the acks, reported
disconnect walk of 5,000 orders of    top_disconnect_alone                ``make test``  2.000 cycles an order (9,998 cycles),     present
four participants, idle engine, at                                                       met; latency 10,011 cycles, reported
most 2.00 cycles an order
the same, futures build               top_disconnect_alone_futures        ``make perf``  2.000 cycles an order (9,998 cycles),     present
                                                                                         met; latency 10,011 cycles, reported
mass cancel beside the throughput     top_mass_walk                       ``make test``  walker 3.56 cycles an order, other        present
mix, at most 4.00 cycles an order,                                                       messages 6.08 cycles a message, met
other messages at most 8.00 cycles a
message
the same, counted inside the engine   top_mass_rate                       ``make perf``  walker 3.39, other messages 5.92, met     present
INSTR_CANCEL of 5,000 orders beside   top_mass_instr                      ``make test``  3.27 cycles an order, other messages      present
the mix on other instruments, the                                                        5.08 cycles a message, met
same limits
the same, orders of one gateway       top_mass_instr_one                  ``make perf``  5.414 cycles an order, other messages     present
                                                                                         9.685 cycles a message, missed
the same, futures build               top_mass_instr_one_futures          ``make perf``  5.157 and 9.803, missed                   present
INSTR_CANCEL of 5,000 orders on an    top_mass_instr_one_idle             ``make test``  4.763 cycles an order, missed             present
idle engine, orders of one gateway,
at most 2.00 cycles an order
the same, futures build               top_mass_instr_one_idle_futures     ``make perf``  4.763, missed                             present
the same, orders spread over every    top_mass_instr_idle                 ``make perf``  2.001 (10,004 cycles), missed             present
gateway
the same, futures build               top_mass_instr_idle_futures         ``make perf``  2.001 (10,004 cycles), missed             present
each fill beyond the first at most    top_iceberg_sweep,                  ``make test``  2.00 cycles a fill (1,798 cycles over     present
two cycles, levels of icebergs        top_iceberg_sweep_16gw,                            900 fills) at the equities, sixteen,
through both passes                   top_iceberg_sweep_futures and                      futures and largest futures points, met
                                      its largest twin
the same, pro-rata, shown pass taken  top_iceberg_prorata_futures and     ``make test``  2.00 (1,998 cycles over 1,000 fills) at   present
whole, then the hidden pass           its largest twin                                   the futures and largest futures
                                                                                         points, met
ack within 64 cycles on another       top_iceberg_lone and its twins      ``make test``  41 cycles beside the iceberg and beside   present
instrument beside a lone iceberg                                                         the plain sell, each of 40 acks the
shown 1 (row L1), and no later than                                                      same, at the equities, sixteen, futures
beside a plain order                                                                     and largest futures points, met
auction uncross within 200 cycles     top_iceberg_uncross and its         ``make test``  671 cycles for 300 levels (limit 800)     present
plus two per occupied level, with     twins                                              at the equities, sixteen and futures
32 icebergs at the cut level                                                             points, 263 and 267 for 100 levels
                                                                                         (limit 400) at the smallest, met
the same, 4,096 levels                top_iceberg_uncross_futures_large   ``make perf``  8,263 cycles (limit 8,392), met           present
one message every four cycles, mix    top_iceberg_throughput,             ``make perf``  3.122 and 3.129 cycles a message over     present
with every day limit order an         top_iceberg_throughput_futures                     100,000 messages, against 3.004 and
iceberg (printed, not judged)                                                            3.432 for the same mix with no display
                                                                                         quantity
====================================  ==================================  =============  ========================================  =======

The uncross is timed from the take of the INSTR_PHASE command to the first
beat of its auction record on the market-data port. The take is seen only as
the core-cycle field of the command's journal record, so the test ties core
cycles to clock cycles through counter 6. It reads counter 6 before the
command, noting the cycle of the address handshake, and the first beat of the
auction record is taken from the port. The take's clock cycle is at least the
handshake cycle plus the difference between the take's core cycle and the
value read, because the core never advances faster than the clock and the
counter is sampled at the handshake or later. The figure printed is therefore
an upper bound, exact to within the read's sampling delay when the core
advanced in every cycle. The test reads counter 6 again after the record and
says when the core was held in between (every output is ready in every
cycle, so it is held only under load). The occupied levels are those of both
sides of the instrument when the command is taken, as the model counts them.
The test fails above 200 cycles plus two per level. Books of 1 and 100 levels
and of every ladder position of both sides (4,096 levels, 800 at the smallest
point) are timed, each crossed narrowly at the opening and over all its levels
at the closing, and top_auction_busy times a 300-level uncross while the other
instruments trade.

The mass-cancel rates are taken from the ports. A walker cancel sends no
report, so on an idle engine the walk is seen as its level change and delete
records on the market-data port, one for each order cancelled, carrying the
request's sequence number. The walk-alone tests keep every level record from
just before the request to the end of the drain, and take the rate from the
walk's first record to its last, over the 4,999 intervals between the 5,000
records. They fail above 2.00 cycles an order, compared without rounding, and
also when the records are not exactly one per order cancelled (the closing
ack's qty) or when a record of another cause appears. Beside the rate they
print the latency, from the cycle the take ack (done 0) is seen at the port to
the cycle the closing ack (done 1) is seen there, with the cycles from the
take ack to the first record and from the last record to the closing ack. The
latency is reported and not judged. A participant mass cancel's acks go to the
participant's home port. A disconnect's acks go to the marker's port, whose
link is down while the marker waits, so top_disconnect_alone brings the link
back 64 cycles after the drop, well before the marker is released (W = 1,000
ns). The engine registers the drop, queues the marker and sends both acks to
the port once it is up again. Every tready is held at 100%.

On the present tree every walk-alone test measures 9,998 cycles from the first
record to the last, 2.000 cycles an order, and 10,011 cycles between the acks
(2.002 cycles an order). The first record leaves 8 cycles after the take ack
is seen and the closing ack 5 cycles after the last record. The ack-to-ack
figure was judged against the limit before and missed it by those 13 cycles,
which come from the pipeline at the two ends of the walk and not from its rate.

top_mass_walk and top_mass_rate rest 5,000 orders of one participant over 64
instruments, start the throughput mix of the other participants and then send
that participant's mass cancel. top_mass_walk times the walk between its two
acks at the participant's home port, and the rate is that span over the
orders cancelled, the closing ack's qty. The other messages' rate is the same
cycles over the records journaled meanwhile. It also prints the spacing of the
walk's level records. It fails if the mix runs out before the walk ends, and
its outputs are compared with the model like any other test. top_mass_rate
counts the walker's cancels inside the engine, from the first to the closing
acknowledgement, and the messages taken over the same cycles. Both fail above
4.00 cycles an order or 8.00 cycles a message.

INSTR_CANCEL sends no ack. top_mass_instr marks its take by the last beat of
the command's journal record and its end by the last level record that
carries the command's sequence number. The rate is that span over the 5,000
level records, and the other messages' rate is the same span over the records
journaled until the last level record. The journal record leaves a few
cycles after the take, so the span is short of the specified one by that
delay. The test also counts the 5,000 unsolicited cancels and prints when
the last one arrived. The resting orders
belong to participants of every port, because each gateway sends one report
every six cycles. With ``+one_gateway=1`` they all belong to one participant
homed on port 1, whose report stream then carries every unsolicited cancel,
and with ``+idle=1`` the mix is left out and the walk is judged as a
participant walk alone is, from its first level record to its last.

The fill cost is specified at the core output, which the ports do not show.
The sweep prints two figures. At the aggressor's egress every fill costs a
six-beat report, so that figure is bound by the egress. The resting orders'
fills go to the other ports in rotation, one every seven fills on each, so
their reports leave at the pace the core makes them. The mean spacing of
their last beats bounds the core's fill cost from above. The test prints both
and does not fail on them.

The throughput runs print the fill cost of the random mix beside the
throughput, also at the resting orders' egress, and do not fail on it. Every
resting fill report (a fill without the aggressor flag) is kept with the
sequence number of its aggressor, its event index, the cycle of its last beat
and whether its port had been idle for the three cycles before its first
beat. Three figures are printed, each over the aggressors with two or more
fills of its kind:

* the span of all of an aggressor's resting fill reports over its fills
  beyond the first, which the six-beat reports and the queues of the ports
  stretch;
* the span between the first and last unqueued reports (those that started
  on an idle port) over the fills between them, counted by event index,
  which still holds the steps the core gives other instruments between the
  aggressor's fills and, in the futures build, any wait for the allocation of
  a level taken in part;
* the same over the spans in which no report or market data record of
  another cause left, printed once more for the spans whose first and last
  fill are at one price.

Only the third comes near the core's own cost, and it is an estimate: a step
of another instrument whose output leaves later is not seen, and the event
generator's latency is taken as fixed. The lines of
``dv/perf.d/perf.list`` were run with ``+messages=20000`` by the test runner
on a scratch list (not a make target), with these figures in cycles a fill
(throughput 3.009 and 3.156 cycles a message):

========  =====  ======================  ==============================  ================
build     all    unqueued                unqueued, alone                 alone, one price
========  =====  ======================  ==============================  ================
equities  6.03   4.07 (largest 8.00)     2.29 (58 fills, largest 4.00)   2.35 (26 fills)
futures   14.54  14.15 (largest 410.00)  2.38 (149 fills, largest 5.00)  2.33 (116 fills)
========  =====  ======================  ==============================  ================

The million-message runs (``make perf``, top_throughput and
top_throughput_futures, on the final tree of release 1.1, with the same
figures as on the tree before the last renames) gave, in cycles a fill:

========  =====  =========================  ================================  ==================
build     all    unqueued                   unqueued, alone                   alone, one price
========  =====  =========================  ================================  ==================
equities  5.61   3.37 (30,301 fills)        2.31 (4,077 fills, largest 6.00)  2.24 (2,077 fills)
futures   11.14  10.25 (167,616 fills,      2.33 (2,988 fills, largest 6.00)  2.30 (2,391 fills)
                 largest 415.00)
========  =====  =========================  ================================  ==================

In the futures mix one aggressor's unqueued fills were up to 415 cycles a
fill apart. That fits a level taken in part waiting for the allocation unit's
passes or for a free unit, but it was not traced.

top_prorata_sweep measures the same spacing on one pro-rata level of 1,000
orders of 10 lots, made without a top order, against an aggressor of 5,000,
so that every order receives a share of exactly 5. The resting orders'
reports rotate over the 15 ports other than the aggressor's. It fails above
two cycles a fill.

top_prorata_zero_shares and top_prorata_mixed measure the same spacing,
rotated the same way, on a level whose shares are all zero, so that 1,000
orders are filled from the rest in time order, and on a sweep of 1,000 fills
over four levels taken whole and one divided. The mixed test also prints the
span of each level and the cycles between the last fill of a level and the
first of the next. Both fail above two cycles a fill. At the smallest point
(``_small``) one port carries every resting report, six beats each, so the
spacing is bound by that port. There the tests print the figure and a note
that it is not judged, and are kept for the comparison with the model.

top_prorata_first_fill takes an aggressor of 500 against 100 orders of 10, so
that each gets a share of 5, and prints the cycles from the aggressor's last
ingress beat and from the first beat of its ack to the first beat of the
first fill report at any port. It prints the same for the level taken whole
(an aggressor of 1,000). There is no limit.

top_prorata_two_books and top_prorata_three_books send each aggressor once
the last beat of the one before is taken. They fail when the first fill of
the second aggressor's resting orders leaves after the last fill of the
first aggressor's, because two aggressors of different instruments divide
levels at once. A third may wait for either of them to finish its level,
so its wait is printed and not judged.
They print, from each aggressor's last ingress beat, the span of its resting
fills, and the ack latency of the orders of the other instrument, each from
its last ingress beat to the first beat of its ack, with how many were
entered before the last fill. Every report and record of these tests is
compared with the model.

top_prorata_scan reports the scan cost of a level where every share is zero.
An aggressor of 20 meets a level of 10-lot orders without a top order, so
two orders fill by time. The test counts cycles from the first beat of the
aggressor's ack to the last beat of any report or market data record, for a
level of 100 orders and for one of 1,000, and prints the difference divided
by 900. There is no target for it.

The throughput run counts cycles from the start of traffic to the last journal
record and fails above four cycles a message. It also prints the cycles in
which a port was held off and the journal and market data beats, to show
where the engine waits. ``+messages`` shortens it. While more than a quarter
of NUM_ORDERS orders are live, every message that finds a live order of its
participant cancels it. Without that cap the store fills within the run, and
most new orders then become STORE_FULL rejects, which cost the engine less
than an order and flatter the figure.

Uncross times
-------------

The cycles run from the take of the phase command to the first beat of the
auction record, measured as described above. The limit is 200 cycles plus
two per occupied level.

==================================  ======  ==============  ==========================================  =======
book                                levels  cycles (limit)  test                                        tree
==================================  ======  ==============  ==========================================  =======
one bid                             1       18 (202)        top_auction_levels_1, all three points      present
three prices crossed                100     63 (400)        top_auction_levels_100, all three points    present
every level crossed                 100     253 (400)       top_auction_levels_100                      present
every ladder position, all crossed  4,096   8,247 (8,392)   top_auction_levels_max, equities and        present
                                                            futures (``make perf``)
three prices crossed                800     1,209 (1,800)   top_auction_levels_max_small                present
every level crossed                 800     1,655 (1,800)   top_auction_levels_max_small                present
three prices, traffic beside        283     26 (766)        top_auction_busy                            present
three prices, traffic beside        282     65 (764)        top_auction_busy_futures                    present
==================================  ======  ==============  ==========================================  =======

Unit measurements
-----------------

These figures were measured on the present tree. The matching core's
testbench times the uncross of random books against the same limit:

====================  ======================================================================
test                  measured
====================  ======================================================================
match_auction_deep    118 levels in 274 cycles, at most 58 cycles above two a level (limit
                      200)
match_auction_time    at most 52 cycles above two a level (limit 200)
match_auction_full    960 levels in 1,962 cycles (limit 2,120)
====================  ======================================================================

The walker's testbench times a participant's walk against a stand-in for the
matching core that finishes a message in one cycle:

==========================================  ============================================================
test                                        measured
==========================================  ============================================================
walker_rate_alone, walker_rate_alone_gaps   1.9992 and 1.9996 core cycles an order
walker_rate, walker_rate_gaps               2.613 and 2.644 core cycles an order (limit 3.0 in the test)
walker_overlap                              mass cancel 7,208 cycles, disconnect of four participants
                                            7,211 cycles, cancels exactly 2.000 core cycles apart across
                                            the four participants
==========================================  ============================================================

Printed figures
---------------

These pro-rata tests print figures that have no target of their own:

========================  ============================================================================  =======
test                      printed                                                                       tree
========================  ============================================================================  =======
top_prorata_scan          1.00 cycle an order of the scan of a level where every share is zero          present
top_prorata_first_fill    290 cycles from the last ingress beat and 247 from the ack to the first fill  present
                          on a level of 100 orders that needs shares, 47 and 4 on the same level taken
                          whole
top_prorata_two_books     both aggressors' resting fills from about 2,090 to 4,155 cycles after their   present
                          last ingress beats, and the acks of instrument 2 meanwhile 43.3 cycles
                          after the last ingress beat on average and 45 at most
top_prorata_three_books   the third aggressor's first fill 6,178 cycles after its last ingress beat,    present
                          as it waits for one of the two allocation units
========================  ============================================================================  =======

What the model leaves out
=========================

* Replay. A replay run is compared with its own live run, and the model
  judges only the live run, and only where it is exact (see Replay). The
  replay_seq tests are the exception: there the model runs the records taken
  in replay and judges the live run after them.
* The cycle of a HOLD_W write. The testbench sees the write response a few
  cycles after the engine takes the value, so a late flag is judged against
  a range of W_L and a release within 24 ns of a change of W_R against the
  largest horizon the change allows (see Reference model).
* LEVELS_FULL across instruments processed at once: the model frees and takes
  bucket ways in sequence order, which matches the engine only while the
  buckets are not near full.
* Counter 5 (reports discarded) and counter 6 (core cycles) are not compared.
* A second link drop while the first marker still waits to be queued. The
  model adds a marker for every drop after the link was seen up again.
* Which reports a returning link receives. A gateway that went down is compared
  as a subsequence, so a report buffered before the drop and delivered after
  it is not caught.
* The walker's order across instruments. The placement is judged within each
  instrument, because the outputs of two instruments interleave by core
  timing. Within a disconnect walk the order among participants is not
  checked.
* Bucket ways while an instrument is held. The model takes and frees level
  bucket ways in the order it runs messages, so a LEVELS_FULL decision near
  full buckets may differ from the engine's while a walk holds an instrument.
* The trial runs assume that a held message whose outputs a walker cancel
  does not change also leaves the book as it would on the other side of the
  cancel. When the search reaches the end of the held messages with none
  changed, the cancel goes first, so a message journaled later that the
  engine ran before that cancel would be misjudged.

Where the specification is silent
=================================

The model makes these choices. Each is a question on the specification.

* An admin command that fails more than one check gives the first cause in
  this order: FIELD, PARTICIPANT, INSTRUMENT, then PHASE before TICK for an
  INSTR_TICK.
* Rejects of a cancel or replace other than REPLACE_FILLED carry the message's
  side field, which is 0.
* The level records of INSTR_CANCEL are compared in sequence order, as the
  core's own work, not as the walker's.
* A level record or trade record whose level quantity is above
  2\ :sup:`32` - 1 carries its low 32 bits.
* A report sink may see a beat of a report in the first six cycles of a link
  drop, while the engine registers the drop. Such a beat is dropped with the
  cut report.
* An uncross of a book with no order at all sends the auction record with
  volume 0 at the reference price, as a book with one side does.
* A market order entered in a call phase gets no band check, as the band
  applies to limit orders. The auction tests keep the band at 0.
* The occupied levels of the uncross target are those of both sides when the
  command is taken.
* A participant's chain is in the order of its new orders' sequence numbers,
  and a replace leaves an order's place in the chain, so the walker still
  cancels an order replaced after the request.

Verilator
=========

``make test-verilator`` runs the top-level tests that ``dv/verilator_tests``
selects in Verilator, outside CI: the four model self-tests, every directed
test of the equities and futures builds at the build's own parameters, the
store-full tests at their reduced order count, top_mass_reuse and
top_mass_walk. The directed iceberg cases are among them, six at the equities
point and seven at the futures point (top_iceberg_prorata_futures with the
pro-rata passes). Random traffic, replay and the smallest, 16-gateway and
largest points are left to the simulator, because every parameter set is a
Verilator compile of its own. The walk-alone tests, top_mass_instr and the
pro-rata cases zero_shares, mixed, first_fill, two_books and three_books are
not selected either. The target selects from ``dv/tests.d`` only, so the
uncross of every ladder position (top_auction_levels_max, ``make perf``) is
not run in Verilator, and the list no longer names it. ``make test
SIM=verilator`` runs any list in Verilator. In CI, Verilator runs only in lint
and in the coverage run.

The three patterns ``top_iceberg_edge_*_futures``, ``top_iceberg_edge_*[!lwe]``
and ``top_iceberg_edge_*[!g]e`` take the corner cases of icebergs at the
equities and futures builds' own points and leave out names ending in
``_small``, ``_16gw`` and ``_large``. An equities edge case whose own name
ends in l, w or ge would be left out with them, so such a case must be named
in the list by hand. Every name and pattern of the list matches a test of
``dv/tests.d``.

On the tree with iceberg orders, before the scoreboard's match by whole
cause, the walk ledger's change and the core testbench's new cover bins, the
list selects 136 tests, and ``make test-verilator
JOBS=3 HEAVY_JOBS=2 COMPILE_TIMEOUT=3600`` passed 134 and failed 2, with
168.7 minutes of processor time, 58.1 of them its seven compiles
(top_store_full_futures 912 s, top_mass_walk 440 s). The compile limit was
raised from 900 s because the machine was shared with layouts, proofs and a
CI run. The two failures were top_iceberg_edge_wide and its futures twin,
whose quantities past 31 bits were unsized literals that Verilator takes as
negative 32-bit numbers, so the expected FOK quantity was wrong while the
engine's fills were right. The literals are now sized, and the two tests then
passed in Verilator (``make test-verilator
TESTS=top_iceberg_edge_wide,top_iceberg_edge_wide_futures``) and in the
simulator. The last whole run
before icebergs, on the final tree of release 1.1, passed all 92 tests of the
list then in 82.4 minutes of processor time.

The thirteen directed iceberg tests print the same result lines in Verilator
and in the simulator (``make test-verilator`` and ``make test`` with the same
names, the logs compared from the initialization note to the verdict): fills,
fill costs, ack latencies, cover counts and summaries. Two things differ, and
both follow the random gaps of the gateway driver, whose stream is not the same
in the two simulators. The disconnect marker of top_iceberg_cancels and
top_iceberg_cancels_futures is stamped 31 ns apart. In the sweep of
top_iceberg_prorata_futures, whose icebergs are sent over several ports, the
fifteen orders of one level arrive in another order, so they are filled in
another time order in both passes, with the same quantities. The model judged
each run against its own journal, and both passed.

The auction testbench's closing check asks for auctions with volume above
32 bits. With 95% of the levels at one to four lots, auction_small_ties used
to get such a book from the random stream alone, which differs between the two
simulators for the same seed, so it failed in Verilator. Sixteen books built
for the check now follow the eight directed ones, each with two to six levels
near 2\ :sup:`32` - 1 on either side of one position, so the volume at that
position passes 32 bits whatever the stream gives. The test fails unless all
sixteen do. auction_small_ties passes with this check in the simulator and in
Verilator (``make test SIM=verilator TESTS=auction_small_ties``), and it is
back in the coverage run.

Testbench memory
================

The scoreboard drops a report once it has been replayed, the shadow book
drops an order whose store index is handed to a new order (see Invariants),
and the report, market-data and journal taps keep their records only in the
replay tests, which read them. Peak resident memory, from the system's ``time
-v`` over ``make perf``:

==========================  =============  ===========
run                         messages       peak
==========================  =============  ===========
top_random_long_s1          20,000         802 MB
top_random_100k             100,000        908 MB
top_random_million, cut     300,000        1.62 GB
top_random_million          1,000,000      1.04 GB
==========================  =============  ===========

The cut run of top_random_million (``+messages=300000``, seed 61) still kept
every tap record, and the full run did not. What grows with the length of a run is the live book,
because the random traffic has no cap on live orders, and the orders that
the walk placement puts aside when the engine reuses their index. The rest of
the growth between 20,000 and 100,000 messages was not traced.

CI and make perf
================

CI runs ``make ci`` (``.ci/run``): lint, test, elab, mutants, coverage and
formal, with one closing count. It must finish within 120 minutes on a
machine of two cores, so it is kept to about 200 minutes of processor time,
the user and system time of the whole run. The test runner prints each
test's processor time and the ten costliest tests. A Verilator compile is
counted in the first test of its build, and the runner prints that share
beside the test and the compiles' sum at the end.

Most of a short top-level run in the simulator is its compile of the engine,
so runs of ``tb_lme_top`` take the simulator's compile cache (``SIM_CACHE``),
kept in the runner's output folder and emptied at the start and end of every
run. The cache tells compiles apart by the path of the file list as well as
by the sources and parameters, so these runs read a file list named by its
contents. The first test of each parameter set that several tests share runs
ahead of the rest, so that the others find its compile, and a parameter set
of one test runs without the cache. The cache holds about 3.4 GB in the
middle of a whole ``make test``. The unit testbenches compile in a fraction
of their run and go without it.

In the coverage run the compiles take most of the processor time. The runner
builds Verilator's run-time objects once a run and copies them into every
later compile folder. Verilator inlines the testbench's tasks at every call
(15,362 copies, 3,124 of them of ``reg_write``), and a Verilator control file
cannot keep a task out of line (``no_inline`` for tasks is unsupported). The
top testbench keeps its compile within the limit by running each test and case
in a process of its own under Verilator, so that each becomes a C++ function
of its own instead of part of one coroutine for the whole initial process. In
the other simulator each test stays a plain call, so its scheduling and random
stimulus are unchanged. The coverage compile of ``tb_lme_top`` then took 305 s
of processor time, 87 s of wall-clock time and 1.9 GB at eight compile jobs,
measured by hand with the coverage options and not by a ``make coverage`` run.
Sharing one build between top_store_full and the other top-level tests would
put them all at 1,024 orders, and the run keeps the equities build instead.

The final ``.ci/run`` of release 1.1, on a clean clone with an empty home
folder, ran with ``JOBS=4 HEAVY_JOBS=2`` on 8 cores beside other test runs.
It passed 591 checks with none failed in 34.5 minutes and used 128.1 minutes
of processor time (117.7 min user and 10.4 min system, from the shell's
``time``), so a two-core machine needs about 64 minutes. The processor time
of each step was not recorded in that run. Its steps:

==================================  =====================================================
step                                checks
==================================  =====================================================
lint                                30 passed, 0 failed
test                                340 passed, 0 failed, 1 known issue run
elab                                30 passed, 0 failed
mutants                             73 passed, 0 failed (69 killed, 4 proved, 2 waived)
coverage                            114 passed, 0 failed
formal                              4 passed, 0 failed
whole ``.ci/run``                   591 passed, 0 failed
==================================  =====================================================

The last ``.ci/run``, on a clean clone of this tree with the layout flow
mends (the commit before the documents that give its layouts), ran with the
defaults (eight jobs) on 8 cores, as root with an empty home folder. For its
first 28 minutes the equivalence proofs and X checks of both reduced builds
of ``make pnr`` ran on the same machine. It passed 1,038 checks with none
failed in 59.4 minutes and used 284.5 minutes of processor time (266.7 user
and 17.8 system, from the shell's ``time``), against 183.3 minutes for the
run before, of which the test step took 159.9 by the runner's count: lint
31, test 680 with 3 known issues run (the INSTR_CANCEL miss and
top_table_stall_flip_cmd_mass with its futures twin), elab 31, mutants 133,
coverage 156 (98.5% of lines, 5,426 of 5,511, and 98.4% of branches, 1,651
of 1,678, every bin of the eight cover points hit) and formal 7. It was not
run again alone, so the processor time of this tree's ``.ci/run`` without
other load is not known (Known issues).

The ``.ci/run`` before it, on a clean clone of the tree with the table readout
mend, ran with the defaults (eight jobs) on 8 cores, as root with an empty
home folder, while ``make perf`` ran the throughput and long register bus
runs on the same machine. It passed 1,026 checks with none failed in 42.8
minutes and used 183.3 minutes of processor time (170.3 user and 13.1
system, from the shell's ``time``): lint 31, test 668 with 3 known issues
run (the INSTR_CANCEL miss and top_table_stall_flip_cmd_mass with its
futures twin), elab 31, mutants 133 (128 killed, 5 proved, 2 waived),
coverage 156 (98.4% of lines, 5,382 of 5,467, and 98.4% of branches, 1,627
of 1,654, every bin of the eight cover points hit) and formal 7.

The ``.ci/run`` before it, on a clean clone of the tree with the register
file's assertions, the register bus probes and the shared testbench steps,
passed 988 checks with none failed in 33.7 minutes and 154.9 minutes of
processor time: lint 31, test 645 with 3 known issues run, elab 31, mutants
118 (113 killed, 5 proved, 2 waived), coverage 156 and formal 7.

The ``.ci/run`` before it, on a clean clone of the tree with the refusal of CMD
writes in replay at its first landing, ran with the defaults
(eight jobs) on 8 cores with no other run on the machine, as root with an
empty home folder. It passed 963 checks with none failed in 28.9 minutes and
used 139.2 minutes of processor time (128.4 user and 10.8 system, from the
shell's ``time``). Its steps:

==================================  =====================================================
step                                checks
==================================  =====================================================
lint                                31 passed, 0 failed
test                                620 passed, 0 failed, 1 known issue run
elab                                31 passed, 0 failed
mutants                             118 passed, 0 failed (113 killed, 5 proved, 2 waived)
coverage                            156 passed, 0 failed
formal                              7 passed, 0 failed
whole ``.ci/run``                   963 passed, 0 failed
==================================  =====================================================

The coverage step measured 98.4% of lines (5,378 of 5,463) and 98.2% of
branches (1,623 of 1,652), with every bin of the eight cover points hit,
top_idle and top_replay_cmd_empty included.

The ``.ci/run`` before it, on a clean clone of the tree with the sequencing and
idle mends, ran with ``JOBS=4 HEAVY_JOBS=2`` on 8 cores beside the layouts and
synthesis runs of that tree, in 71.4 minutes with 246.9 minutes of processor
time (229.9 user and 17.1 system), which the other runs on the machine
lengthen. It closed with 916 passed and 36 failed. Lint (31), test (613, the
listed INSTR_CANCEL miss run as its known issue), elab (31), mutants (114) and
formal (5) passed. The coverage step failed: Verilator refused two testbench
constructs that the simulator of ``make test`` takes (a cast to a two-word
type in the model, and nonblocking writes through an element of an array of
interface handles inside a loop), so the 28 top-level coverage runs did not
build and four top-level cover points had no data. Both were mended, and
``make coverage`` then ran alone on the tree: 154 passed and 1 failed, with
98.0% of lines (5,354 of 5,462), 97.5% of branches (1,611 of 1,652) and every
bin of the eight cover points hit. The failure was top_idle under Verilator,
which was then listed as a known issue and passes in the ``.ci/run`` above.

The ``.ci/run`` before it, on a clean clone of the tree with exact level
totals at its last RTL change, passed every check, in 45.7 minutes with 185 minutes of
processor time. It ran beside a layout on the same machine, which lengthens
both figures (its test step took 87.6 minutes of processor time there, against
66.8 minutes for the same ``make test`` run alone on an earlier state of the
tree). Its steps:

==================================  =====================================================
step                                checks
==================================  =====================================================
lint                                31 passed, 0 failed
test                                581 passed, 0 failed
elab                                31 passed, 0 failed
mutants                             114 passed, 0 failed
coverage                            149 passed, 0 failed
formal                              5 passed, 0 failed
whole ``.ci/run``                   911 passed, 0 failed
==================================  =====================================================

The coverage step measured 98.0% of lines (5,329 of 5,435) and 97.5% of
branches (1,593 of 1,634), with every bin of the eight cover points hit. The
run before it, on the tree with stop orders, had closed with 846 passed and 39
failed: eight mutant rows whose lines the stop changes had moved, and the
top-level Verilator compile of the coverage step past the runner's compile
limit of 900 s, which made its 23 top-level tests build errors. Both are
mended (the rows point at their lines, and each test runs in a process of its
own under Verilator).

``make perf`` runs the lists of ``dv/perf.d``, which CI leaves out for their
length:

=================  ==========================================================================
list               tests
=================  ==========================================================================
``perf.list``      the one-million-message throughput runs (top_throughput,
                   top_throughput_futures) and top_mass_rate
``mass.list``      top_random_million, the 20,000-message random runs with mass cancels
                   (top_random_long_s1 to _s3), top_random_100k, top_mass_chain (a
                   scope-one mass cancel over a chain of 65,299 orders with the store
                   full), top_disconnect_alone_futures, and the INSTR_CANCEL runs with
                   the orders of one gateway beside the mix (top_mass_instr_one and its
                   futures twin), on an idle engine (top_mass_instr_one_idle_futures)
                   and with the orders spread over every gateway on an idle engine
                   (top_mass_instr_idle and its futures twin)
``auction.list``   the uncross of every ladder position (top_auction_levels_max,
                   top_auction_levels_max_futures)
``large.list``     the random, mid-traffic reset and replay runs at the largest point of
                   both builds (top_random_large, top_reset_mid_large,
                   top_reset_mid_futures_large, top_random_futures_large,
                   top_random_nomass_futures_large, top_replay_large, top_replay_fut_large)
``random.list``    the random runs without mass cancels beyond one seed a build
                   (top_random_nomass_s2, _s3, top_random_small_nomass,
                   top_random_16gw_nomass, top_random_nomass_futures_s2, _s3, _small)
``replay.list``    the futures replays with walks, near-full level buckets, call phases and
                   a reset in mid-replay (top_replay_walks_fut, top_replay_fut_buckets,
                   top_replay_fut_auction, top_replay_reset_fut)
``iceberg.list``   the random and replay runs with icebergs at the futures build's largest
                   point (top_iceberg_random_futures_large, top_iceberg_replay_futures_large)
``stop.list``      the random and replay runs with stops at the futures build's largest point
                   (top_stop_random_futures_large, top_stop_replay_futures_large), a long
                   replay (top_stop_replay_long_futures), a long random run
                   (top_stop_random_long) and the random mix with stops and icebergs
                   without gaps, for its cycles a message (top_stop_random_rate,
                   top_stop_random_rate_futures)
``regbus.list``    the register bus test with 20,000 accesses and up to ten fed replays
                   in both builds (top_regbus_long, top_regbus_long_fut)
=================  ==========================================================================

CI keeps a shorter or sibling run of each: the random runs with mass cancels
at every point but the largest, top_random_nomass_s1 and
top_random_nomass_futures_s1, the uncross of 1 and 100 levels at every point
and of 800 levels at the smallest, the directed tests at the largest points,
top_mass_chain_small, the replays at the other points, top_replay_fut,
top_replay_fut_small and top_replay_err_fut_check beside the equities twins
of the futures replays, top_disconnect_alone with top_mass_alone_futures
beside top_disconnect_alone_futures, top_mass_instr_one_idle beside the
INSTR_CANCEL runs of ``mass.list``, the iceberg and stop random and
replay runs at the other five points, and top_regbus_random and its futures
twin beside the long register bus runs. ``make test-verilator`` (above), ``make
model`` (the protocol models), ``make synth`` and ``make pnr`` also run
outside CI.

On the present tree ``make perf TESTS='top_regbus_long top_regbus_long_fut'``
passed both runs: 20,125 accesses (10,266 writes, 890 answered SLVERR) in the
equities build and 20,039 (10,358 writes, 916 SLVERR) in the futures build,
with 118 and 117 replays, of which 7 and 10 had a journal fed, and 365 and
391 CMD writes queued and 218 and 257 refused in replay, no model or
testbench error. ``make perf TESTS='top_throughput top_throughput_futures'``
gave 3,001,796 and 3,003,439 cycles for the million messages, as on the two
trees before.

Known issues
============

``dv/known_issues.list`` names each failing test with its reason. A listed
test is still run and reported, and does not fail CI. On the present tree it
holds the six INSTR_CANCEL runs whose rates miss their targets (see Measured
targets): top_mass_instr_one_idle in ``make test`` and its futures twin,
top_mass_instr_one, top_mass_instr_idle and their futures twins in
``make perf``. It also holds top_table_stall_flip_cmd_mass and its futures
twin (``make test``), which fail in the reference model and not in the
engine. The model holds an INSTR_LIMITS or INSTR_PROTECT written during a
participant mass cancel's walk, and so reports as still live an order index
that the engine has already freed and handed out again. The same lines
without mass cancels pass. top_probe_flood_replay and its futures twin,
listed before for the table readout, pass. match_prorata_mixed, listed
before, passes (2.00 cycles a fill beyond the first in both of its sweeps,
``make test``). Every known issue of the design and its verification is
listed, one line and a reason each, in the Known issues document.

The walk-alone tests (top_mass_alone, top_mass_alone_futures,
top_disconnect_alone and top_disconnect_alone_futures) left the known issues
when their rate was taken from the walk's first level record to its last
(see Measured targets). Every walker cancel takes two core steps and a
two-beat level record, so the records leave exactly two cycles apart. The
latency between the two acks stays 13 cycles above two cycles an order: the
cycles from the take to the first cancel and from the last cancel to its done,
in whose cycle the closing ack is taken. The ack cannot leave sooner, because
its count leaves out cancels whose order was already gone, which the core
reports only with the done.

top_random_million (``make perf``) runs to its end with the drain that waits
for every open walk's closing ack: 1,000,048 journal records, 1,641,009
reports, 1,191,580 market-data records and 7,917 walks with 357,784 walker
cancels placed, no model or testbench error, in 32 minutes on one core of a
shared machine, on the final tree of release 1.1 (the same counts as on the
tree before the last renames). Its log does not show whether the store filled.
top_mass_chain (``make perf``) and top_mass_chain_small (``make test``) fill
the store and end with a scope-one walk that is silent for 130,588 and 1,807
cycles after its take ack, the case on which the drain of 400 quiet cycles
used to end a run too early.
