Protocol models
===============

Two Murphi models are checked with rumur before the sequencer and the
participant chain unit are written in RTL. ``model/lme_msg.m`` covers the
message protocol from the gateways to the chain unit's free. ``model/lme_chain.m``
covers the chain unit's pipeline cycle by cycle. Both run outside CI. Each is
translated by rumur with the options in its ``.opts`` file beside it
(``--deadlock-detection stuck`` for the message model, ``off`` for the chain
unit model), and its C output is compiled with
``cc -O2 -mcx16 ... -lpthread``. Each model
contains the fixes listed below, so both pass as committed. The counterexamples
were found on copies that put back the behaviour of the plan.

Message model
-------------

The message model contains the gateways, the ingress ports with their hold-back
queues, the immediate queue, the merge, the handle allocator, the dispatcher's
take, one order queue per instrument, the order records, a one-price book per
instrument and side, the participant chains with their unlink queue and free,
and the mass-cancel walker with its request queue. Time is a counter that
advances by one unit per rule.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - size
   * - ports, each the home gateway of one participant
     - 2
   * - messages per port, marker not counted
     - 2
   * - instruments
     - 2 (new orders use instrument 0, instrument 1 holds a pre-reset order)
   * - order handles
     - 2 indexes, tag equal to the allocating sequence number
   * - time input
     - 0 to 3, gateways send up to time 1
   * - timestamps
     - 0 to 2, one time unit per rotation slot
   * - W, D, ingress lead bound
     - 1, 1, 1
   * - order quantity
     - 1 (every fill ends both orders)

Each port sends new orders, cancels with the last handle its gateway was
acknowledged (or the handle of the pre-reset order), participant mass cancels,
and port 1 disconnects at most once. The port's participant sets the side, so orders of
the two participants cross. The head key of each port is loaded by a separate
rule, so every delay between a message reaching its queue and its key reaching
the compare is explored.

Checks:

* every message not flagged late is released in (timestamp, rank) order
* the dispatcher takes sequence numbers without gap
* no message is sequenced twice, and at quiescence every message sent is
  sequenced (nothing lost)
* the free list matches the handle owners, every chain entry is owned by the
  order it names, and every resting order is owned and linked
* a cancel acts only on the order that owns the handle, no order record is
  written over a live order, no handle is freed twice or while live, no index
  is linked twice
* no walk cancels an order sequenced after its request, and at quiescence every
  order older than a completed mass cancel of its participant has ended
* no deadlock: rumur's stuck-state check, with a no-op rule enabled only once
  every queue is empty and time has run out

Result: no error, 6,957,701 states, 21,453,881 rules fired, 186 s with 8
threads on a shared machine (state size 77 bytes).

Left out of the message model:

* the replay claim of a journaled handle. The claim waits for its index to be
  freed, and that free comes from a core cycle earlier than the record's own
  take, so the wait ends only because replay repeats core cycles exactly. The
  model's core and walker run with free interleaving, which would report
  divergences that the core-cycle rule excludes. The claim needs a model of the
  core domain cycle by cycle.
* a disconnect of port 0, cut to keep the run under five minutes (with it the
  model reached 12 million states without finishing)
* home-gateway changes (fixed homes), reconnection after a disconnect, several
  participants per gateway, admin messages, replace, partial fills,
  self-trade prevention, the rate limit and ingress field checks
* tag aliasing. The model's tag is the whole allocating sequence number, while
  the design keeps only its low bits, so a stale handle is caught only within
  that tag's range.
* a port that blocks for a long time behind a far-future timestamp. Time is
  bounded in the model, so only the ingress lead rule is modelled.

Chain unit model
----------------

The chain unit model contains the participant RAM (head, tail, count), the
order link RAMs (previous, next, the walker's copy of next, owner participant
and sequence number), a two-stage pipeline, and the walker with its cursor.
Every clock cycle is one rule. Its inputs are at most one link, unlink or walk
start, and a stall of the walker's cancel output.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - size
   * - participants
     - 2
   * - order indexes
     - 3
   * - links and walk starts
     - 6 in all, at most 2 walk starts

A link takes any free index and any participant. An unlink may name any linked
index from the cycle after its link was accepted, ahead of the real core, so
every collision of a link, an unlink and the walker at one index or one
participant is explored. A freed index can be linked again from the next cycle.

Checks:

* every chain is well formed: followed from its head it visits exactly count
  orders, all linked and of that participant, in sequence order, with
  consistent previous links, ending at the tail, and with the walker's copy
  equal to next
* no freed index is in a chain or in the walker's cursor
* every cancel the walker issues names a linked order of the walked
  participant, sequenced before the request
* when a walk ends, every older order of the participant has had a cancel
  issued or an unlink requested
* the walker, when not stalled, never goes three cycles without a step, a
  cursor move or its end

Deadlock detection is off, because an idle cycle is always enabled. The
progress bound above stands in for it.

Result: no error, 242,122 states, 1,616,428 rules fired, 37 s with 2 threads
(state size 17 bytes).

Left out of the chain unit model: the walker's request queue (one walk at a time,
the queue is in the message model), instruments and the core (unlinks arrive
at any time), the arbitration between the take and the core's unlinks, and
sequence number wrap.

Rules the models fix
--------------------

Sequencer:

#. A message is late when its arrival time plus D is greater than its
   timestamp plus W. The message must be in its port's queue, where it blocks
   the merge, before the time input reaches its arrival time plus D.
#. The merge releases nothing while a non-empty port has no head key loaded.
   A late head is released first, lowest port first, without waiting for time.
   Otherwise the head with the smallest (timestamp, rank) is released once the
   time input is at or past its timestamp plus W. The immediate queue is not
   held by unloaded head keys. W is constant in the model, where the release
   horizon H of the interface specification is the time input minus W.
#. A disconnect marker is stamped with the larger of the time input and the
   port's last accepted timestamp, and its stamp becomes the port's last
   accepted timestamp, so a message sent after the link returns and stamped
   below it is rejected for TS_REGRESSION. The message model has no
   reconnection and cannot reach that second part. The testbench's reference
   model applies it, and top_seq_marker_stamp and ingress_basic test it.
#. Ingress rejects a timestamp that is ahead of the time input by more than a
   stated bound, with its own reason code, and leaves the port's last accepted
   timestamp unchanged.

Orders and handles:

#. Every order record has a live bit. The init sweep clears it, and so does the
   end of the order. A cancel acts only on a live record whose tag and
   instrument match. Otherwise a gateway cancel is rejected as unknown and a
   walker cancel is dropped and counted.
#. Every order that ends is unlinked, and its index is freed only after the
   unlink has been written.

Mass cancel and the walker:

#. Each chain entry holds the order's sequence number, instrument and tag. A
   walk ends at the first order sequenced after its request, or at the end of
   the chain. It replaces the end mark, which cannot be held for a request
   taken while the walker is busy, nor for every participant of a disconnect.
#. A request taken while the walker is idle starts the walk at the take. Other
   requests wait in sequence order and start when the walker is free.

Chain unit pipeline:

#. The pipeline has two stages. In the read stage a link reads its
   participant's tail and count, an unlink reads the order's owner, previous
   and next links and its participant's count, and a walk start reads the
   participant's head. One cycle later the write stage writes the participant
   entry, the neighbours' links, the walker's copy of next with next, and for an
   unlink issues the free. One operation is accepted per cycle.
#. Every write of the write stage is forwarded to a read in the same cycle at
   the same address, for the participant RAM and all link RAMs.
#. The walker reads the copy of next and the sequence number of its cursor in
   one cycle and issues the cancel and advances in the next, so one cancel
   every two cycles. Its reads are not forwarded.
#. When the write stage unlinks an index, it replaces with that order's next
   link every walker register that holds the index: the cursor at the start of
   the cycle (the walker then reads again), the cursor the walker advances to
   in that cycle, and the next link the walker holds or reads in that cycle.

Counterexamples
---------------

Each case is shortened from the trace rumur printed, on a copy of the
committed model with its fix taken out: the marker stamped with the time input
alone, the pre-reset record left live, a walk bounded by the tail read when it
starts, and the unlink moving only the cursor held at the start of the cycle.
Each case should become a directed top-level test.

.. list-table::
   :header-rows: 1

   * - case
     - steps
     - violated property
     - decision
   * - marker below the port's last timestamp
     - W = 1. At time 0 gateway 1 sends a new order with timestamp 1 (not
       late), then its link drops and the marker is stamped 0 behind it. At
       time 2 the order is released, then the marker.
     - release order (key of timestamp 0 after key of timestamp 1)
     - marker stamped with the larger of the time input and the last accepted
       timestamp
   * - cancel with a pre-reset handle
     - Before reset, order index 0 rests on instrument 1. After reset gateway 0
       cancels it with the old handle (timestamp 0). Record 0 still holds the
       order and its tag, so at time 1 the cancel is released and confirmed,
       and the chain unit unlinks and frees an index that no order owns. A new
       order that holds index 0 but waits behind a busy instrument would lose
       its index the same way.
     - a cancel acts only on the order that owns the handle
     - live bit, cleared by the init sweep
   * - mass cancel taken while the walker is busy
     - At time 0 gateway 0 sends a mass cancel and gateway 1 a mass cancel and
       then a new order, all with timestamp 0. Gateway 0's request is released
       first and starts a walk of its empty chain. Gateway 1's request is taken
       while the walker is busy and waits, then its new order is taken and
       linked. Gateway 1's walk starts, reads the current tail (the new order)
       as its end mark and cancels the new order.
     - no walk cancels an order sequenced after its request
     - sequence number per chain entry, walk ends at the first newer order
   * - unlink of the walker's next order
     - Participant 0 has orders A and B, linked in that order, and a walk starts
       with its cursor on A. In one cycle the walker reads next of A (B) while
       the unlink of B enters the read stage. In the next cycle the unlink
       writes and frees B, while the walker issues the cancel of A and advances
       its cursor to B.
     - no freed index in the walker's cursor
     - the unlink replaces the walker's held next link and newly advanced
       cursor, not only the cursor at the start of the cycle

Reference model: stop orders
============================

This section describes how the transaction-level reference model of the
testbench (``lme_model`` in ``dv/tb``) keeps stop and stop-limit orders. The
rest of the reference model is described in the test plan, in Reference model
and the sections after it.

Every order of the model holds its stop type (2 or 3 while it rests in the
stop book, 0 otherwise), its trigger, and the protection in ticks and the
self-trade mode that pre-trade attached to its new message or its last
replace. Every instrument holds its last price and two stop ladders, buy stops
and sell stops, keyed by trigger. A stop level queues its stops in time order,
and it takes a way in one of the same two candidate buckets as a level of the
book, with the book bit set in the level key, so a stop that finds both
buckets full is refused with LEVELS_FULL. A stop in the stop book holds its
handle index and is in the model's order table, but in neither side of the
book, so it appears in no level, trade or snapshot record.

Last price
----------

The last price is 0 after reset. The model sets it to the reference price at
every accepted INSTR_REF, INSTR_TICK and INSTR_ENABLE, to the price of each
level an aggressor trades at in continuous trading (so the last such level
leaves its price), and to the auction price at an uncross with volume. Triggers
are compared with it as prices. This orders them as their ladder positions
would, because the last price and every resting trigger lie on the ladder: a
trigger is checked for LADDER at entry and purged when a reference move takes
it off, and the last price is always a fill price, an auction price or the
reference price.

Entry, trigger and cascade
--------------------------

A new stop type is refused with STOP_PRICE when its trigger is already
reached (a buy trigger at or below the last price, a sell trigger at or above
it), in every phase, then with LEVELS_FULL when its stop level cannot be had.
Otherwise it is acknowledged with its limit price (0 for a stop) and joins the
tail of its trigger's level.

The trigger check runs where the specification places it: after a new order
or a replace in continuous trading that filled, after INSTR_REF and
INSTR_ENABLE, and after the phase record of an INSTR_PHASE. It does nothing
outside continuous trading. Each round takes the first stop of the lowest buy
level when that trigger is reached, else the first stop of the highest sell
level when that one is reached, and releases it. The rounds go on until
nothing is reached, inside the cause of the message that started them, so the
sequence number, the late flag and the running event index carry on.

A released stop leaves its level and gets a TRIGGERED report (price the
trigger, qty the order quantity, leaves the remaining quantity). It then walks
the book as an aggressor with no ack:

==============  ==============================================================
type            run
==============  ==============================================================
stop            market order, IOC, its limit the best opposite price at that
                moment plus or minus its kept protection, clipped to the
                ladder. No opposite order gives an unsolicited cancel
                NO_LIQUIDITY, and a remainder one with MARKET_REMAINDER.
stop limit      limit day order at its limit price. A limit off the ladder
                gives an unsolicited cancel PURGE right after the TRIGGERED
                report. A remainder rests at the tail of its level, or gets
                an unsolicited cancel LEVELS_FULL.
==============  ==============================================================

The walk uses the mode kept with the order, not the participant's mode at the
cause, and is the same walk as that of any aggressor, so the pro-rata build
divides a level for a released stop as it does for a new order. A stop limit
that rests is a limit order from then on, and its stop type is 0.

Every order that rests or refreshes takes a time priority that names its cause
and its turn in the cause: 0 for the message and one more for each released
stop. Several orders can come to rest in one cascade, so the pro-rata top order
and the refreshes of a hidden pass are told apart by the turn as well.

The self-check of the model flags a stop level whose quantity differs from
the sum of its stops, a stop that sits at another trigger or side or has a
fill, and a stop that is still reached in continuous trading once a cause has
ended.

Cancel, replace and the end of a stop
-------------------------------------

A cancel of a stop type reports its limit price (0 for a stop) and its
quantity, and takes it out of its stop level without a market-data record.
A replace is refused with FIELD (raised by the core, after the handle check)
when its ord_type is not the named order's type, which is 0 for a limit order
and for a triggered stop limit that rests. A replace of a stop type is then
refused with STOP_PRICE when its new trigger is already reached. Otherwise it
takes the client order ID, the protection and the self-trade mode of the
replace, and it keeps its place when the trigger and the limit price stay and
the quantity goes down. Any other replace moves it to the tail of its new
trigger, or ends it with LEVELS_FULL after the replaced report. It never
trades and never triggers.

Expiry and INSTR_CANCEL end the book's orders as before, then the sell stops
from the lowest trigger and the buy stops from the highest, each level in time
order, with one unsolicited cancel each and no record. An INSTR_REF purges the
book's orders and then the stops whose trigger position leaves the ladder,
sell side first, all of them in a full purge. It then sets the last price and
runs the trigger check. Purge reports stay unordered within their cause, and
the cascade after them is ordered. A participant mass cancel and a disconnect
collect the stops of their participants with the book's orders.

Ingress, pre-trade and the journal
----------------------------------

The ingress FIELD rules of the model take the trigger: it must be zero on a
limit or market order, a cancel and a mass cancel. A stop type must be a day
order without D, and a stop must have price zero. A replace carries ord_type
0, 2 or 3, and is checked as that type. Pre-trade's phase row of a stop type
is that of a limit day order. LADDER and TICK take the limit price of a limit
order or a stop limit and the trigger of a stop type, in that order, and BAND
takes the limit price alone. A journal record keeps ord_type in bits 9 and
15, and a gateway new or replace with a nonzero D or of a stop type sets the
extended bit and carries D and the trigger in the third beat.

State hash
----------

The order term of a stop in the stop book is the CRC of 48 bytes: the 32 bytes
of a plain order with the limit price, then ord_type in byte 32 and the
trigger in bytes 40 to 47. The instrument image is 40 bytes, with the last
price in bytes 32 to 39, in the image at reset as well (where it is 0).

Walker cancels of stops
-----------------------

A walker cancel of a book order is placed among its instrument's messages by
the level record it publishes. A walker cancel of a stop publishes nothing, so
the walk ledger places it by other means. A stop of a walk that has only stops
ahead of it among the entries of its participant in the instrument may have
been cancelled at any point from then on, together with those stops. Against
the first message held behind the walk, the ledger decides as follows:

* when the engine handed out the stop's index again at the take of an earlier
  message, the stop ended before the held message,
* otherwise the message runs on trial twice, with the stops resting and with
  them cancelled first. When the two runs give the same reports and records,
  the message runs and the stops stay pending. When they differ, the first
  differing report that the engine has sent decides, or else the first
  differing market-data record, because an instrument's records come in
  order. The ledger waits while the engine has sent neither.

A walker record that falls ahead of the held messages also places the stops
of its chain ahead of its order, and every stop left by earlier walks, because
the walker takes one request at a time. A stop that two walks hold is
cancelled by the older one, and the younger one finds it gone. The records of
the walker are left out when the ledger counts the records of a held message.
Once the engine is quiet the stops still pending are cancelled. A trial saves and restores the stop
ladders, the order fields a release changes, the instrument's table fields
with the last price, the uncross and phase lists, and every bucket way when
the instrument holds stops.

Scoreboard and invariants
-------------------------

The core's FIELD reject of a replace has a reason below 32, so the scoreboard
looks for it on the take stream of its port. The core sends it after the take
rejects of later messages, so it is matched at any place in that stream, and
other reports may pass it.

The mass cancel acks of a port are matched in any order, and an ack whose
cause the model still holds behind a walk no longer keeps the acks behind it
from being matched. Without that, a walk that waits on the outputs of a later
request's messages would hold its own closing ack back until the run's time
limit.

The invariant replay takes the stop type of each ack and replaced report from
the model, as it takes D. A stop is left out of the crossing and ranking
checks until its TRIGGERED report, and a fill of a stop before that report is
a violation. A TRIGGERED report must come for a stop, with done 0, qty equal
to the order quantity and leaves equal to quantity minus filled minus
cancelled. From that report on the order is ranked by its (seq, event_index).
The stops of a cascade share the sequence number of the message that started
it, so a hidden-pass fill is recognised by the refresh of the same cause and
the same aggressor.

Random traffic
--------------

``+stop_pct=N`` (default 0) makes N percent of the new orders of the random
traffic stops or stop limits, half each. A buy stop's trigger is 1 to 6 ticks
above the model's last price and a sell stop's as far below it, and one in
eight is already reached. A stop limit's limit is at the trigger or up to three
ticks past it. A replace of a stop carries its own type and moves the trigger
by up to two ticks, and one in twelve carries another type. With N above zero,
one replace in twenty of a limit order names it as a stop, and some bad
messages carry a trigger on a limit order or a stop with tif IOC. At 0 the
traffic draws exactly the values it drew before stops. A test sends a directed
stop through a driver with ``lme_traffic::stop_item``.

Self-tests
----------

model_selftest runs these stop cases on a new model each, through ingress and
the journal, against traces worked out by hand from the interface
specification, and checks the sequence number, late flag, event index and port
of every report:

* a buy stop and a sell stop limit triggered by fills, each walking two levels;
* STOP_PRICE at entry at and past the last price, on both sides;
* two buy stops reached by one fill, released lowest trigger first, the stop
  limit resting because its limit does not cross, then replaced as a limit
  order and refused as a stop limit;
* a cascade of four, two of them at one trigger in time order, and a stop at a
  better trigger released ahead of an older one;
* both sides reached by reference moves in PRE_OPEN, with a snapshot and an
  uncross without volume that leave the stops alone, and at CONTINUOUS the buy
  stop first and the sell stop filling against it;
* two stops that keep the protection and the self-trade mode of their entry
  after INSTR_PROTECT and PART_CONFIG have changed both;
* a triggered stop with no liquidity, and one whose remainder passes its
  protection;
* a purge of the book and of a buy stop, then a stop limit triggered with its
  limit off the ladder;
* replaces that keep and lose priority, the three type mismatches and a new
  trigger already reached, then the release order they leave;
* expiry and INSTR_CANCEL in the specified order, a participant mass cancel
  and a disconnect that count the stops they cancel;
* each ingress FIELD rule of the stop types, LADDER before TICK on limit and
  trigger, BAND on the limit alone, LOT, and the phase row in HALTED, PRE_OPEN
  and CLOSED;
* in the pro-rata build, a stop limit resting behind the top order that its own
  cascade created, the division of that level once the top order has left, and
  a released stop that divides a level without a top order;
* the third journal beat of a stop limit, and the order term of a resting stop
  limit and the hash with the last price of a fill, against a bit-serial CRC of
  each image laid out by hand from the specification's tables.

Planted in a copy of the model, a released stop that takes the self-trade mode
and the protection in force at the trigger fails 2 of these checks, and a time
priority without the turn fails 1.

``model_walk_stops`` judges the walk ledger on its own. A second model plays
the engine: it runs a participant mass cancel at once, or with the walker
after the instrument's next message, and its reports and records reach the
scoreboard as the engine's. The model under test must place every walker
cancel of a stop from them, with the scoreboard left with nothing unmatched,
the same orders, stops and state hash as the engine, and the expected count of
stops cancelled by the walker. The cases are a chain of two stops ahead of a
bid, with the walker first (placed by the bid's record) and after a buy that
triggers one of the stops, the same with stops alone and two mass cancels
that hold the same stops, and a stop that nothing shows, which the settle
cancels. In a last case the engine's TRIGGERED report is lost on the way, and
the ledger must still follow the engine from its NO_LIQUIDITY cancel while the
scoreboard flags the lost report. A copy of the ledger that always places the
walker first fails the walker-late case with 6 model and scoreboard errors.

``model_random_stops`` and ``model_random_stops_futures`` run the random
traffic of ``model_random`` with ``+stop_pct=25`` against the model itself,
with the invariant replay. One step every 600 messages moves the reference of
one instrument to 200, 0, -150 and 0 in turn, and the next instrument takes
over every 3,000 messages. They fail when no stop triggers or when the replay
counts other TRIGGERED reports than the model released.
