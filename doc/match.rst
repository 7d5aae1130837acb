==========================
Matching core (lme_match)
==========================

The matching core holds every instrument's book and carries out the book work of
the messages the dispatcher starts. It has NUM_CONTEXTS contexts. Each context
holds one message of one instrument from start to done, and performs it as a
sequence of steps. A shared two-stage step pipeline issues at most one step per
cycle, taken round robin from the contexts that are ready. A step reads each
book RAM at most once and writes each at most once.

The core is in the core domain. Every register update and every RAM access is
gated by ``i_core_en``, through the RAM wrappers' enables.

The price-time build is described first. The pro-rata build (ALLOC_MODE 1)
differs only in how a walk divides a level among its orders, as described in
the section on the pro-rata build. Stop and stop-limit orders rest in a second
book of each instrument, the stop book, and are described in their own
section.

Units
=====

==========================  ==============================================================
module                      contents
==========================  ==============================================================
``lme_match``               contexts, arbiter, step pipeline registers, completion of the
                            late context fields, output registers
``lme_match_book``          book RAM wrappers with their write selects, init sweep
``lme_match_issue``         issue stage: the reads of the next step of one context
``lme_match_bucket_hash``   the two bucket addresses of a level key, one per context
``lme_match_exec``          execute stage: the writes, outputs and next state of a step,
                            with the remove, in-place replace and finish steps
``lme_match_head``          execute stage of a head step: the crossing test and the
                            decision of what a message does
``lme_match_enter``         execute stage of an order coming to rest: the bucket lookup,
                            a new level or the join at a level's tail
``lme_match_walk``          execute stage of a walk step
``lme_match_stop``          execute stage of the lookup, level, trigger and seek steps of
                            stop orders
``lme_auction_walk``        auction walk of an uncrossing INSTR_PHASE, with its fill cursors
                            ``lme_auction_fill``, reader ``lme_auction_read`` and price
                            search ``lme_auction`` (see the auction unit document)
``lme_price_time_fill``     price-time allocation of one fill, self-trade decision
``lme_match_hash``          state hash updates of the execute stage, registered
``lme_match_prorata``       pro-rata build: the two allocation units, their owners, level
                            requests, entries for fill steps
``lme_match_top_order``     pro-rata build: whether a new level is the best of its side
``lme_alloc_prorata``       pro-rata allocation unit, request type in
                            ``lme_alloc_prorata_pkg`` (see its own document)
``lme_ostore``              order record store, two wrappers split by the top index bit
``lme_match_pkg``           record, context and step types of the core
==========================  ==============================================================

Ports
=====

==================  ===  ==========================  ==================================================
port                dir  type                        meaning
==================  ===  ==========================  ==================================================
i_core_en           in   1                           advance enable of the core domain
i_start_valid       in   1                           start a message on an idle context
i_start_ctx         in   CTX_W                       the context
i_start_msg         in   core_msg_t                  the message
o_done_valid        out  1                           a context has finished its message
o_done_ctx          out  CTX_W                       the context
o_done_gone         out  1                           with o_done_valid: the message was a walker cancel
                                                     whose order had already ended
o_unlink_valid      out  2                           an order has ended
o_unlink_index      out  2 x ORDER_W                 its index
o_rpt_valid         out  2                           execution reports, element 0 before element 1
o_rpt               out  2 x report_t
o_md_valid          out  1                           market data record
o_md                out  md_event_t
o_fill              out  1                           one pulse per fill
o_hash_valid        out  1                           a state hash update
o_hash_upd          out  hash_upd_t                  the update: instrument and two order images, or an
                                                     instrument image delta
o_init_done         out  1                           the init sweep has ended
==================  ===  ==========================  ==================================================

Every output is registered. An output is valid in a cycle with ``i_core_en``
high and holds its value while the enable is low. A start is taken only with
the enable high and must name an idle context. The dispatcher keeps one
instrument on at most one context, in sequence order.

Book RAMs
=========

Every large RAM is an ``lme_ram_pdp`` wrapper, or a pair of them. The wrappers
and the init sweep are placed in ``lme_match_book``, which takes the read
enables and address copies of the step at issue and the writes of the step in
execute, and returns the read data as one ``book_rd_t`` with the OR of the
wrappers' holds.

==============  ======================  ==========================================================
RAM             depth                   word
==============  ======================  ==========================================================
header          NUM_INSTRUMENTS         summary word per side of the book and of the stop book
                                        (one bit per bitmap word, by circular word index),
                                        base index, best trigger of each stop side, last
                                        price and its circular index
bitmap          2 x NUM_INSTRUMENTS x   64 bits, one per tick, by instrument, book and
                LADDER_TICKS/64, two    circular index; one wrapper per side, so a step can
                wrappers                read a word of each side
bucket ways     NUM_LEVELS/8, eight     valid bit and 31-bit level key; two bucket RAMs of
                wrappers                four ways, one wrapper per way
level           NUM_LEVELS              price, total and shown quantities, order count, head
                                        and tail order, top bit (pro-rata build)
order           NUM_ORDERS              order type, trigger, limit offset, protection,
                                        self-trade mode, live bit, handle, participant,
                                        instrument, side, self-trade group, client order ID,
                                        price, quantity, remaining and shown quantities,
                                        display quantity, level index, circular index
next link       NUM_ORDERS              next order of the level, towards the tail
previous link   NUM_ORDERS              previous order of the level, towards the head
==============  ======================  ==========================================================

Record fields are sized for the largest build (``lme_match_pkg``) and each build
uses the low bits. The iceberg fields of the two records:

==========  =========  ===========================================================
record      field      contents
==========  =========  ===========================================================
order       leaves     total remaining quantity, shown and hidden
order       shown      shown quantity, equal to ``leaves`` for a plain order
order       display    display quantity D, 0 for a plain order
level       qty        total of the orders' ``leaves``, LEVEL_QTY_W (50) bits
level       shown      total of the orders' ``shown``, the quantity market data
                       publishes, LEVEL_QTY_W bits
==========  =========  ===========================================================

The stop fields of the order record and the header:

==========  ================  ===========================================================
record      field             contents
==========  ================  ===========================================================
order       ord_type          0 for an order of the book, 2 stop, 3 stop limit
order       trigger           trigger price of a stop type, 0 otherwise
order       limit_offset      stop limit: limit position minus trigger position in
                              ticks, both taken from the base at entry (signed, 14 bits)
order       protect           protection in ticks from the stop's message, clipped to
                              LADDER_TICKS
order       stp_mode          self-trade mode from the stop's message
header      stop_summary      summary word of each side's stop ladder
header      best_valid,       lowest buy trigger and highest sell trigger, as circular
            best_trigger      indexes, valid while the side holds stops
header      last_price,       last price of the instrument and its circular index
            last_cidx
==========  ================  ===========================================================

While a stop type rests, its ``cidx`` is the circular index of its trigger and
``level`` its stop level. Its ``price`` is the limit price, 0 for a stop. The
stop fields widen the order record from 367 to 463 bits and the header from
269 to 630 bits, which takes the order store from ten read address copies to
twelve at the equities sizes and from five to six at the futures sizes.

Both level sums are exact. A level can hold NUM_ORDERS orders of 2\ :sup:`32` - 1
lots, which needs 50 bits at the largest build. The sums are updated by the
functions ``level_plus``, ``level_less`` and ``level_offset`` of
``lme_match_pkg``, which add the low 32 bits as a 32-bit quantity is added and
take the high 18 bits from candidates formed from the level alone (the level
plus one, minus one or minus two), chosen by the carry out of the low word. A
level update therefore costs one select more than the 32-bit add it had when
the record held 32-bit sums. A level index is {bucket
RAM, bucket, way}, so the bucket and way of a level follow from its index and a
level is removed by one way write, with no read of the bucket.

The next link of a level's tail and the previous link of its head are never
read, so they are not written. The level record and the order records need no
clearing, because a level record is read only through a valid way and an order
record only after its live bit is checked. A bitmap word is read only when its
summary bit is set, and it is written whole when that bit is set.

Initialization
==============

After reset the core writes zero to every header, every bucket way and every
order record, and then raises ``o_init_done``. The order store writes both of
its halves in each cycle, so the sweep takes max(NUM_ORDERS/2, NUM_LEVELS/8,
NUM_INSTRUMENTS) enabled cycles. No step issues before the sweep ends. A zero
header has empty stop ladders and last price 0.

Level hash
==========

A level key is {book, instrument (16 bits), side, circular index (13 bits)},
31 bits, with the book bit (1 for the stop book) in bit 30. The keys of the
book have book bit 0, so their hashes and buckets are those of a 30-bit key.
With
B = log2(NUM_LEVELS/8), the candidate bucket in bucket RAM 0 is the top B bits
of the low 32 bits of key x 0x9E3779B1, and in bucket RAM 1 of key x
0x85EBCA6B. A lookup reads both candidate buckets, all eight ways, in one step.
A new level goes to the candidate with fewer valid ways, bucket RAM 0 on a tie,
at its lowest free way. When both candidates have four valid ways, the level
cannot be created (LEVELS_FULL).

Ladder and best price
=====================

Positions are ordered by their offset (circular index - base index) mod
LADDER_TICKS, with the base index held in the header. The base moves in whole
words, so the offset of a word's bits keeps the order of the bits. The best
ask is the lowest offset with a resting sell, the best bid the highest offset
with a resting buy. It is found from the summary word of the header and one
bitmap word read.

An INSTR_REF command carries the move s in words (``core_msg_t.ref_shift``),
or the most negative value for a full purge. The core purges the orders whose
offset is below 64s (s > 0) or at or above LADDER_TICKS + 64s (s < 0), or every
order for a full purge, and then writes the new base index, base + 64s modulo
LADDER_TICKS (unchanged for a full purge). Resting orders keep their circular
index, so the bitmap and the level keys do not move. The stop ladders use the
same offsets, and a purge also takes the stops whose trigger leaves the
ladder.

Contexts and steps
==================

A context holds the message, the instrument's header, the order being entered
(side, self-trade group, handle, price, quantity and remaining quantity), the
walk state, the record of an order named by a cancel or replace and the state
of the stop steps. It is ready when it is busy and its previous step has left
the pipeline, so one context issues at most every second cycle. A context in
the auction step is ready only while the auction walk asks for a step, and it
then issues ahead of the round robin. A flag in the context marks an
INSTR_PHASE that has been uncrossed, so its head step runs a second time
without starting the walk.

The walk steps of an INSTR_CANCEL also go ahead of the round robin, after the
auction, but they share the steps with the other contexts. A count of such
steps issued ahead of the others saturates at two (``CLEAR_SHARE``). At two,
the next cycle in which the walk and another context are both ready issues the
other context and clears the count. Because a context issues at most every second cycle, an
instrument mass cancel beside busy contexts takes two steps in five, and alone
it takes one step every two cycles. The count changes only with issued steps,
so replay repeats the share.

=================  =============================================================================
step               reads, and what its execution does
=================  =============================================================================
head               header; for a cancel or replace also the order record and both links; for
                   a new order or a replace the bitmap word of each side at the new price,
                   and for a new order both buckets of its own level. Checks the handle and
                   whether the order crosses. A new order that does not cross is entered
                   here: it creates its level on a miss, or goes on to join on a hit. A new
                   stop reads its level and words in the stop book, at its trigger.
walk               order record and next link of the current resting order, level record of
                   the next indexed level, both buckets of the next crossing position, and a
                   bitmap word ahead. Fills or cancels one resting order.
insert             both buckets and the bitmap word of the order's own price. Creates the
                   level on a miss (way, level record, bitmap word, summary bit, order record).
join               level record. Puts the order at the tail (level, next link of the old tail,
                   previous link, order record).
remove             level record and bitmap word of the named order. Unlinks it from its level,
                   deleting the level when it was the last order.
in place           level record. Lowers the order's quantity without moving it, and its shown
                   quantity to min(shown, remaining).
finish             nothing. Sends the last reports of an order that does not rest, or of a
                   clearing walk.
auction            what the auction walk asks for. Passes on the writes and outputs that the
                   walk holds in registers for the step.
lookup             both buckets of the level of a side's best trigger. Keeps the level index.
level              that level record. Takes its head, the oldest stop at the trigger.
trigger            order record and next link of that stop, the level record again and the
                   stop bitmap word. Removes the stop, sends its TRIGGERED report and sets
                   the context up to run it as a new order.
seek               the stop bitmap word of the best occupied word of one stop ladder, found
                   from its summary word. Writes that side's best trigger.
=================  =============================================================================

==================================  ====================================================
message                             steps
==================================  ====================================================
new day order that does not cross,  head, and join if the level exists
or any new order in a call phase
new IOC order that does not cross   head, finish
other new order                     head, walk until the walk ends, then insert and
                                    join for a resting remainder, or finish
cancel, walker cancel               head, remove
replace, lower quantity, same       head, in place
price and display quantity
replace that does not cross         head, remove, insert, join if the level exists
other replace                       head, remove, then walk as a new order
INSTR_PHASE from PRE_OPEN to        head, auction steps, then head again and as below
CONTINUOUS or CLOSING to CLOSED
INSTR_CANCEL, INSTR_PHASE to        head, walk of the sell side, walk of the buy side,
CLOSED, INSTR_REF with a move       walk of the sell stops and of the buy stops where
                                    the stop book holds any, finish, and after a purge
                                    one seek per stop side left with stops
SNAPSHOT                            head, walk of the buy side, walk of the sell side,
                                    finish
other admin messages                head
new stop or stop limit              head, and join if the level exists
cancel or walker cancel of a stop   head, remove, and a seek when the stop's level was
                                    its side's best trigger and left its word empty
replace of a stop, same trigger     head, in place
and limit, lower quantity
other replace of a stop             head, remove, seek as for a cancel, insert, join if
                                    the level exists
a stop triggered at the end of a    lookup, level, trigger, a seek when the trigger's
message                             word empties, then the steps of a new order
==================================  ====================================================

A cancel needs two steps because the level record is addressed by the order
record, and the two cannot be read in one step.

Step pipeline
=============

In the issue stage the arbiter picks a ready context, and ``lme_match_issue``
computes that step's reads from the context state alone. It works out the
next step's reads of every context at once, each from that context's own
registers, and the grant selects one plan, so that the bucket hash and the
bitmap scan run beside the arbiter rather than after it. Each context selects
the key its step looks up (the new order's own level at the head step, the
next crossing level in a walk, the level an order joins at the insert step)
and hashes it in its own ``lme_match_bucket_hash``. The reads go to the
RAMs in the same cycle, and the read plan is registered. In the next enabled
cycle, the execute stage (``lme_match_exec``) takes the read data, writes the
RAMs, drives the outputs and the context's next state. It takes the head step
from ``lme_match_head``, a walk step from ``lme_match_walk`` and the entry of a
resting order from ``lme_match_enter``, which also serves a head step whose
order rests at once. The context can issue again in the cycle after that.

The execute stage writes the fields of the context that the issue reads. The
other fields that depend on the step's read data are written one cycle later,
from a completion register (``late_r``, type ``ctx_late_t``), so that the fill
arithmetic does not reach the context registers in the execute cycle. The next
execute of the same context comes two cycles later at the earliest, so it
reads them complete.

==============================  ==========================================================
late field                      build
==============================  ==========================================================
``evidx``, ``acked``,           both
``dry_sum``, ``dry_whole``,
``traded``, ``orders``,
``changed``, ``last``,
``hidden``
``remaining``, and ``rel``,     price-time only, because the pro-rata hook reads the
``word`` and ``rec`` of every   remaining quantity and the queued level records of every
walk queue slot                 context in every cycle
==============================  ==========================================================

The execute stage does not read the context registers. At issue, the granted
context is copied into ``ex_state_r``, together with the completion that is
still pending for it, and the execute stage works on that copy, so that no
context select stands ahead of the fill arithmetic. Nothing else writes a
context between its issue and its execute.

A start on a context takes priority over the completion of the message that
ended there. Reports, market data, unlinks, fills and dones still leave the
execute stage into the output registers, so the completion adds no cycle to
any output. Their event index is the context's ``evidx`` plus the report's
place in the step, which is known before the read data arrive. The assertions
``a_late_apart``, ``a_late_start_ended``, ``a_late_issue_apart`` and
``a_ex_copy`` check these hazards.

The read data of every book RAM reach the execute stage and the auction walk
as one ``book_rd_t`` record, with the fields ``hdr``, ``ord``, ``next``,
``prev``, ``lvl``, ``way`` and ``bmp``.

A RAM that spans more than eight macros takes its read address as one copy
per group of macros (the Common blocks document, Address copies). The issue
stage makes each copy from the addresses of the context registers and the
one-hot grant, and each copy of the order address takes the allocation
unit's order as the plan does. At the equities sizes the order store takes
ten copies, the level records three, and the header and the two link RAMs
two each. At the futures sizes the order store takes five, and the level
records and the header two each. The other RAMs take one. The iceberg fields
widened the order record from 303 to 367 bits and the level record from 166
to 198, which took the order store from eight copies to ten at the equities
sizes and from four to five at the futures sizes. The exact level sums widen
the level record from 198 to 233 bits, which still fits six macros of 39 bits
a bank, so the level store keeps its macros and its three and two copies.

A step issues only when ``i_core_en`` is high, the init sweep has ended and no
wrapper raises ``o_hold``. While a hold is up, the step already in the execute
stage completes, and the wrappers drain their write buffers because no reads
are issued. The hold is a function of core-domain state only, so replay makes
the same steps.

Hazards and forwarding
======================

A step writes the RAMs in its execute cycle, and the next step of any context
reads in that same cycle at the earliest. ``lme_ram_pdp`` forwards a write to a read of
the same address in the same cycle, and serves later reads from its write
buffer or its banks. Every read therefore sees every earlier step's writes.

The state that a context keeps across steps is private to its instrument:
header, level records read ahead, bitmap words read ahead and order records.
Only the bucket ways are shared between instruments. Every bucket read that
leads to a write happens in the step that writes, and a level index read ahead
stays valid because only the instrument's own context can delete that level.

A bitmap word read ahead is used to delete the levels of that word in walk
order. When a level is deleted, the word is written as the copy read ahead
with every bit up to and including that level cleared, which is exactly the
word's content at that point of the walk. The summary bit is cleared when that
value is zero.

Walk
====

An aggressor walks the opposite side from its best price. The walk keeps a
queue of four crossing levels, each empty, indexed (bucket lookup done) or
loaded (level record read), and a scan of the bitmap with the current word and
one word read ahead. Each walk step can fill the order at the head of the first
loaded level, read the level record of the first indexed level, look up the
buckets of the next crossing position and read the next occupied word. A
level therefore reaches the head of the queue loaded, and moving to the next
level costs no step. When the best opposite price lies in the word of the new
order's own price, the word read at the head step starts the scan. A new order
then has its first fill on its fourth step, and otherwise on its fifth. One
fill per step follows, so a single aggressor fills one resting order every two
cycles.

The crossing limit is the order's own position, or for a market order the best
opposite position at the first walk step plus (buy) or minus (sell) the
protection in ticks, clipped to the ladder. A market order that finds no
opposite order is rejected with NO_LIQUIDITY.

A fill-or-kill order first makes a dry walk that writes nothing. Without a
self-trade group it adds the level totals, one level per step. With a group
it reads order by order, skips same-group orders under cancel oldest, and stops
at the first same-group order under cancel newest or cancel both. Within a
level it keeps two sums, ``dry_sum`` with the shown quantities of the orders
read and ``dry_whole`` with their totals, and at the level's tail both become
the totals. A stop at a same-group order therefore counts only the shown
quantity ahead of it at its level. Both sums are LEVEL_QTY_W bits wide and
exact, because a whole side of the book fits that width. When ``dry_sum``
reaches the order's quantity, the order is acknowledged and the walk starts
again from the best price. Otherwise it is rejected with FOK_UNFILLABLE.

``lme_price_time_fill`` gives each fill: the quantity is the smaller of the
aggressor's remaining quantity and the resting order's shown quantity, or its
total remaining quantity in the hidden pass. A same-group resting order is not
filled. The aggressor is cancelled under cancel newest and cancel both, and the
resting order, with its whole remaining quantity, under cancel oldest and
cancel both. The unit also gives the order's remaining and shown quantities
after the step, the loss of the level's shown sum and whether the order
refreshes.

When the walk ends with a remainder, a day limit order rests through the insert
step. An IOC or market remainder is cancelled in the finish step.

Two passes
==========

When a level becomes the first loaded level of the walk queue, the walk takes
its head as the current order and keeps the level's tail at that moment in
``last``. Each fill step then works on the head of the level.

In the shown pass an order is filled up to its shown quantity. When a fill
leaves an iceberg's shown quantity at zero with quantity left, the order
refreshes in the same step: its shown quantity becomes min(D, remaining), the
top bit is cleared, and unless it is the level's tail it moves there. The move
writes the level record's head (its next order) and tail (itself), the next
link of the old tail and the order's own previous link, so the step still
makes one write to each of the order, level, next-link and previous-link RAMs.
The next link of the new tail and the previous link of the new head are left
stale, because neither is read. The walk goes on with the order's next link,
as after a fill that ends the order.

The step that meets ``last`` without ending the aggressor or emptying the
level sets ``hidden``. The level then holds only the orders that refreshed in
the shown pass, in the order of their refreshes, and the hidden pass fills
each of them up to its total remaining quantity, with no refresh and no move.
A hidden-pass fill takes hidden quantity first, so the order's shown quantity
becomes min(shown, remaining). The level is done when it is empty, as with
plain orders, so the queue and the trade record work as before. The trade
record counts an order filled in both passes once: a hidden-pass fill does not
add to ``orders``.

Each new fill and refresh path is one walk step, issued every second cycle:

==================================  =====  ==========================================
step                                fills  writes
==================================  =====  ==========================================
shown-pass fill with a refresh      1      order; next and previous link when the
and a move                                 order moves; level when the aggressor
                                           stops
refresh of the level's tail         1      order; level when the aggressor stops
hidden-pass fill                    1      order; level, way and bitmap as for a
                                           plain fill
==================================  =====  ==========================================

A lone iceberg of 1,000,000 with D = 1 against a buy of 1,000,000 is taken in
two fill steps: a fill of 1 with a refresh in place, then a hidden-pass fill
of 999,999.

The walk's context fields for the two passes, all written through the
completion register:

==============  ======  ==========================================================
field           width   contents
==============  ======  ==========================================================
``last``        18      the current level's tail when the walk reached it
``hidden``      1       the walk is in the hidden pass of the current level
``dry_whole``   32      FOK count with a group: the totals of the orders read,
                        where ``dry_sum`` has their shown quantities
==============  ======  ==========================================================

An order that comes to rest, new, after a walk or after a replace that loses
its place, takes shown = min(D, remaining), or its remaining quantity when D
is 0, and its level gains that in the shown sum.

In the pro-rata build a shown pass taken whole, and every hidden pass, is
filled by these steps. An allocation entry of a divided shown pass lowers the
order's remaining and shown quantities and the level's sums by the fill. When
the entry uses up the shown quantity of an order with hidden quantity, the
order refreshes in the same step as above. Every order met before it in the
divided pass has then left its place, so it is the level's head, and it moves
behind the tail to the entry's next order, with the same writes as a refresh
of the shown pass. An entry without a next order is of an order alone at its
level, which stays. When the level's last entry leaves the aggressor with
quantity and the level still holds orders, they are refreshed icebergs, and
the walk takes the hidden pass over them from the head before the next level.

A clearing walk (expiry on INSTR_PHASE to CLOSED, INSTR_CANCEL and the purge of
INSTR_REF) is a walk in which every resting order is treated as a same-group
order under cancel oldest. A snapshot is a clearing walk that writes nothing:
like the count of a fill-or-kill order, it takes one level per step and sends
its snapshot level record. Expiry and instrument mass cancel clear the sell
side from the lowest price, then the buy side from the highest price. A purge
walks each side from the end of the ladder that leaves it up to the limit of
the purged range, so a context flag reverses the scan of one side.

Pro-rata build
==============

In the pro-rata build a level record carries a top bit. It is set when the
level is created at a price better than every level of its side, or on an
empty side, so the order that creates it is the top order. The insert and head
steps find this from the summary word and the bitmap word of the order's own
side, which they already read. The bit is cleared whenever the head of the
level leaves it, by a fill, a cancel or a replace that loses its place, and a
level created again starts with the value found at its creation.

The shown pass of a level is taken whole when the aggressor's remaining
quantity is at or above the level's shown sum, compared on the exact sum, so a
level whose shown sum has passed 32 bits is never taken whole. Such
a pass, the hidden pass after it and any level of one order are filled by the
core as in the price-time build, one order a step in time order, because the
pro-rata rules give the same fills, cancels and reports there. Only a level
of several orders whose shown pass is divided goes to one of the two
allocation units (``lme_alloc_prorata``) of ``lme_match_prorata``. The
decision is made when the level becomes the current one and kept through its
fills, because a refresh raises the shown sum again.

A context is given a unit for one level. Without a self-trade group, the
aggressor passes a level ahead of the divided one only when its quantity
covers that level's total, so the divided level's quantity is the remaining
quantity less those totals, and the request is sent as soon as the level is
loaded in the walk queue. The unit then scans it while the core
fills the levels ahead. With a group, the request waits until the level is
the current one. One request a cycle is picked by round robin and registered,
and the first free unit takes it if its context still holds the level. The
unit is released and flushed when its owner executes the level's last entry
or its walk ends.

A fill step on the level of its unit takes the unit's next entry at issue. The
head entry of each unit is its ``o_entry``, of type ``alloc_entry_t``
(Pro-rata allocation unit), which the core also uses as ``alloc_t``, and the
issue passes the entry it takes on as it is. The issue stage reads the order record that the entry names, and the entry travels
beside the read plan to the execute stage, which fills or cancels that order,
unlinks it with the neighbours that the entry gives when it leaves the level,
and writes the level record when the entry is the level's last. A context
whose level waits for an entry, or for a unit, can still issue steps that load
levels ahead, and is held back only when there is none to do. The units'
mirror write buffers join the hold of the core's own RAMs.

Fill-or-kill counts and clearing walks are the same as in the price-time
build.

Stop orders
===========

A stop (ord_type 2) or a stop limit (ord_type 3) rests in its instrument's
stop book, two more ladders per instrument (buy stops and sell stops) in the
same level pool, bucket RAMs and bitmap RAMs as the book. A stop level is a
level record like any other, found by a key with the book bit set, and its
stops queue in time order. An instrument's stop words follow its book's
words in each bitmap wrapper, and its stop summary words are in the header.
The header also keeps the best trigger of each side, the lowest buy trigger
and the highest sell trigger, so that the trigger check needs no read. No
step on the stop book sends market data.

Last price
----------

Every position is compared as an offset from the base, as on the book. The
last price is set in these steps, each of which writes the header:

================================  ==============  ===========================================
event                             step            value
================================  ==============  ===========================================
INSTR_REF, INSTR_TICK, accepted   head            the message's ``call_price``, at its
INSTR_ENABLE                                      position ``pos`` in the base after the
                                                  command
fill in continuous trading        walk            the level's price and position, in every
                                                  step that fills
uncross with volume above zero    auction record  the auction price and position
================================  ==============  ===========================================

Every step that changes the last price presents the change in its state hash
update (``last_change``), together with the order images of that step.

Entry, cancel and replace
-------------------------

The start of a new stop sets the context's side and position to the stop's
side and trigger and its book bit, so the head step reads the stop level's
buckets and the stop book's words at the trigger, in the place of those of the
order's price. A buy stop whose trigger is at or below the last price, or a
sell stop whose trigger is at or above it, is rejected there with STOP_PRICE
and unlinked, in every phase. Any other stop is acknowledged and entered like
an order that rests: a new level at the head step, or a join in a second step.
The record takes the stop's type, trigger, protection (clipped to the ladder)
and self-trade mode, and for a stop limit the offset of its limit from its
trigger. A new stop level that lies below the best buy trigger, or above the
best sell trigger, becomes the best.

The head step of a replace checks, after the handle, that the message's
``ord_type`` is the named order's type (FIELD), then for a stop type that the
new trigger is not already reached (STOP_PRICE), then the filled quantity.
A stop type keeps its place, in the in-place step, when the trigger and the
limit price are unchanged and the quantity goes down. Otherwise it is removed
and inserted at its new trigger, in the steps of a replace that does not
cross, and it never walks. The protection and self-trade mode of the replace
are written into the record in both cases.

A remove step on a stop level clears the bit and summary bit of the stop
book. When the level removed was its side's best trigger, the next best is the
next set bit of the same word in order (up for buy stops, down for sell
stops), read in the step. When the word has emptied and other words hold
stops, a seek step follows and reads the best occupied word.

Trigger
-------

A buy stop is triggered when its trigger's offset is at or below the last
price's, a sell stop when it is at or above it. The core checks in the execute
cycle of every step that would end a message in continuous trading (the
message's ``phase``), from the header that the step leaves. When a side's best
trigger has been reached, the context goes on to the lookup step instead of
ending, with the buy side first, so a message that triggers nothing takes no
more steps. The
check is made at the end of every message, which covers the cases of the
Interface specification, because no stop is left triggered in continuous
trading between messages. In a walk step the check selects one of two results
worked out from the context alone, one with the last price before the step and
one with the price of the step's level, by whether the step filled.

The triggered stop is found in three steps: the lookup of its level in the
buckets, the level record for its head, and the trigger step, which reads the
stop's record and next link, the level record again and the bitmap word. The
trigger step removes the stop from its level as a remove step does, clears
its live bit and sends the TRIGGERED report (the trigger price, the order
quantity and the remaining quantity). It then writes a new message into the
context, a gateway new order with the stop's handle, participant, client order
ID, side, self-trade group, remaining quantity, protection and self-trade mode,
and goes to the head step:

==============  ==================================================================
type            runs as
==============  ==================================================================
stop            market order, IOC, position 0. The walk takes its limit from the
                best opposite position at its first step plus (buy) or minus
                (sell) the protection. Without an opposite order the finish
                step sends an unsolicited cancel with NO_LIQUIDITY.
stop limit      day limit order at its limit price, at the circular index of the
                trigger plus the limit offset. It crosses or rests as a new order.
==============  ==================================================================

A context flag marks the order as triggered, so the head step keeps it
acknowledged and the walk, the entry and the finish step send unsolicited
cancels where a new order would be rejected. The sequence number, late flag,
port and instrument of the context's message are kept, so every report of the
cascade carries those of the message that started it, and the event index
goes on counting. When the trigger offset plus the limit offset of a stop
limit lies outside the ladder, the trigger step sends an unsolicited cancel
with PURGE after the TRIGGERED report, with the stop's unlink, and the message
ends there, with the check again. Every message that ends after a triggered order
checks again, so the cascade runs to its end before the dispatcher starts the
instrument's next message.

Clearing walks
--------------

Expiry, INSTR_CANCEL and the purge of INSTR_REF walk the stop book after the
book: the sell stops from the lowest trigger, then the buy stops from the
highest, with the first and second passes' limits of the book's walk, each
stop given an unsolicited cancel and an unlink and no market data. A pass
whose stop ladder is empty is left out, so a book without stops takes the
steps it took before. The finish step clears the best triggers. After a purge
it is followed by one seek step for each side that still holds stops, in the
new base, and the message then ends with the trigger check. The snapshot and
the auction walk read only the book.

Steps and figures
-----------------

Step counts per message kind from ``match_stop_random_1`` (``make test``),
random traffic with stops in 20 percent of the new orders:

=====================================  ====================
operation                              mean (most)
=====================================  ====================
new stop, new level or reject          1.00 (1)
new stop, existing level               2.00 (2)
cancel or walker cancel of a stop      2.05 (3)
replace of a stop                      2.52 (4)
message that triggers stops            16.09 (43)
=====================================  ====================

In ``match_stop_steps`` (``make test``) a buy across two levels, a sell filled
at one level, a market buy, INSTR_ENABLE, INSTR_REF without a move, a halt and
the move from halted to continuous take the same steps with stops resting but
not triggered as without stops. A triggered stop takes three steps of its own
(lookup, level and trigger) ahead of the steps of its order.

The stop steps carry these assertions:

=========================  ==============================================================
assertion                  checks
=========================  ==============================================================
``a_trigger_continuous``   a lookup, level or trigger step runs only in continuous
                           trading (``lme_match_exec`` and ``lme_match_stop``)
``a_trigger_best``         the check goes to the best trigger of its side, whose
                           summary bit is set
``a_best_at_end``          at the end of a message a side's best trigger is valid
                           exactly when its stop ladder holds stops, and its summary
                           bit is set
``a_best_in_summary``,     the trigger step takes the best trigger, which is live, a
``a_triggered_is_stop``    stop type, of that side and at that position
``a_lookup_hits``,         the lookup finds the level, the level holds stops and the
``a_level_holds_stops``,   seek finds a word
``a_seek_finds``
``a_stop_book_cleared``,   a walk reaches the stop book only to clear it, and never fills
``a_stop_never_fills``     a stop
=========================  ==============================================================

Not done
--------

The triggered order of a stop runs with the minimum allocation that pre-trade
attached to the message that started the cascade, the instrument's value at
that message, because the order record does not keep one. The last price is
kept for stops only. The
volatility range, quotes and implied matching of the later work, which also
use it, are not built. The step cost of a trigger and the synthesis figures
are given under Limits. No layout has been made with stops.

Walker cancels
==============

A cancel from the mass-cancel walker arrives as a gateway cancel with scope
8'hFF. It takes the steps of a cancel and gives the level record and the
unlink, but no report. When its order has already ended (not live, or another
handle, participant or instrument), it changes nothing, sends nothing and
finishes at the head step with ``o_done_gone`` high.

Unlinks
=======

Every order that ends gives one unlink: a resting order filled out, cancelled,
cancelled by self-trade prevention, expired or purged, and an aggressor that
is filled, cancelled by self-trade prevention, rejected (LEVELS_FULL,
FOK_UNFILLABLE, NO_LIQUIDITY) or has its IOC or market remainder cancelled. A
replace keeps the order's handle and gives no unlink unless the order ends.
A stop gives its unlink when it is rejected with STOP_PRICE or LEVELS_FULL,
cancelled, expired or purged, or when its triggered order ends. A stop limit
that is triggered and rests keeps its handle.

Reports and market data
=======================

Reports carry the cause's sequence number, instrument, port and late flag, an
event index counted from 0 per cause, and route_by_port 0. Field values that
the specification leaves to the core:

=========================  ============================================================
report                     fields
=========================  ============================================================
ack                        order price (0 for a market order), qty the order quantity,
                           leaves the remaining quantity
fill                       fill price, fill quantity, leaves after the fill, done when
                           that is zero; the aggressor's has the aggressor flag
reject of a new order      order price and quantity, leaves 0, done
reject of a cancel or      the message's participant, handle, client order ID, price
replace                    and quantity; done 0; REPLACE_FILLED carries the order's
                           side and remaining quantity; none for a walker cancel;
                           FIELD and STOP_PRICE carry the message's side and leaves 0
cancelled                  the order's client order ID and price, qty the quantity
                           cancelled, done
replaced                   the message's client order ID, new price, qty the new total,
                           leaves the new remaining quantity; priority kept when in place
triggered                  the stop's client order ID and handle, price the trigger
                           price, qty the order quantity, leaves the remaining quantity,
                           done 0
reject of a new stop       STOP_PRICE as for any reject of a new order: the limit price
                           (0 for a stop) and quantity, leaves 0, done
unsolicited cancel         qty the quantity cancelled, done; under cancel both the
                           resting order's report comes first; one per order expired
                           (EXPIRY), purged (PURGE) or cancelled by INSTR_CANCEL
                           (INSTR_CANCEL), and INSTR_CANCEL sends no ack
=========================  ============================================================

A day order that crossed and then cannot get a level record gets an
unsolicited cancel with LEVELS_FULL, because it has already been acknowledged,
even when self-trade prevention left it unfilled. An order that was not
acknowledged is rejected.

Every level quantity in market data is the level's shown sum, and a cancel of
any kind removes an order's whole remaining quantity. Level records are made
by ``make_level_md`` and trade records by ``make_trade_md`` of
``lme_match_pkg``, which the auction unit uses too:

=================  ==============  ==============  ================  ===========  ================
record             word_a          word_b          word_c            word_d       word_e
=================  ==============  ==============  ================  ===========  ================
level add          shown [31:0]    order count 1   shown [49:32]
level change,      shown [31:0]    order count     shown [49:32]
snapshot level
level delete       0               0               0
trade              traded          orders filled   shown after       count after  shown after
                                                   [31:0]                         [49:32]
=================  ==============  ==============  ================  ===========  ================

Every other word, and word_f of every record, is zero. A level add carries one
order's shown quantity, so its word_c is zero too, and it is sent with two
beats like a level delete. An in-place replace sends
no level change when the order's shown quantity stays the same, because only
its hidden quantity went down. Market data records are level add, change and
delete for a level that an order joins or leaves outside a walk, one trade
record per aggressor and level (or a level change or delete when only
self-trade cancels happened there), a level change or delete per order removed
by a clearing walk, and a phase record at the head step of every INSTR_PHASE,
ahead of any expiry. A snapshot sends its begin record at the head step, a
level record per walk step and its end record at the finish step.

Admin messages
==============

Admin messages without book work end at the head step without a book change
and without output, apart from the state hash update of INSTR_REF, INSTR_TICK,
INSTR_PHASE and INSTR_ENABLE (see the state hash unit). INSTR_REF, INSTR_TICK
and an accepted INSTR_ENABLE write the last price into the header at their
head step, and in continuous trading the trigger check follows.

Verification
============

The testbench ``tb_lme_match`` drives the ports as the dispatcher would and
checks every report, market data record, unlink and fill against its own book
model, per instrument in order, with random gaps in ``i_core_en`` and a cycle
watchdog. Its tests are listed in ``dv/tests.d/match.list``. The fill spacing
is measured by ``match_sweep`` (``make test``): an IOC buy across 200
single-order levels on adjacent ticks and across 6 levels 64 ticks apart, and
an IOC sell across 150 adjacent levels and across 5 levels 65 ticks apart, fill
two cycles apart after the first fill. In ``match_even_hold`` every resting
order has an even index, the write buffers fill, and the hold stretches the
spacing of one aggressor's fills to up to four cycles. In ``match_reset`` a
reset falls between orders and the cancels and replaces that name them, which
are rejected with UNKNOWN_HANDLE. The random tests mix in walker cancels of
live and ended orders, checking ``o_done_gone`` at every done, and snapshots.
``match_directed`` also sends market orders whose protection limit is clipped
at the bottom or the top of the ladder, or spans the whole ladder.
In ``match_clear`` and ``match_clear_gaps`` an INSTR_CANCEL of 600 resting
orders runs beside random traffic on seven other instruments, and the
testbench checks every issued step against the share of the clearing walk,
with its own count. With no enable gaps the walk took 605 steps and yielded
301 to other contexts while it was ready, in 1,766 cycles. The auction tests
begin with an opening call whose orders do not cross, so that every run has
an uncross without fills.

The testbench's model keeps each order's display and shown quantities and takes
a level in the two passes. ``match_iceberg`` runs directed cases: a level of
icebergs and a plain order swept through both passes, an aggressor that ends on
a refresh and one that ends in the hidden pass, a lone iceberg of 1,000,000
with D = 1 against a buy of 1,000,000, an iceberg that crosses and rests, FOK
orders one short of and exactly equal to shown plus hidden across two levels,
the case of design review row L2 under cancel newest, cancel both and cancel
oldest, FOK counts past 32 bits with and without a group, replaces that keep
priority with and without a change of the shown quantity, replaces that change
D, clear it or raise the quantity, a replace that crosses, and a cancel, walker
cancel, snapshot, instrument mass cancel, full purge, purge by a move, expiry
and self-trade cancels of icebergs. It fails unless some refresh moved an
order, some refreshed in place and some hidden-pass fill happened.
``match_iceberg_sweep`` sweeps a buy across a level of 8 icebergs (20 each, D =
4) and four plain levels, a sell across 5 icebergs and four levels, and a buy
of 1,000,000 against a lone iceberg with D = 1. The sweeps make 20 and 14 fills
and the lone iceberg 2, each two cycles after the one before (``make test``).
``match_iceberg_random_1`` and ``_2`` add icebergs to 30 and 50 percent of the
random day limit orders and random display quantities to the replaces. The
auction tests draw icebergs only in ``auction_core_iceberg`` and
``auction_core_iceberg_deep``, into the call books of the price-time build
(the Auction unit document). The pro-rata build's iceberg tests are given in
the Pro-rata allocation unit document.

``match_level_wide`` and ``match_prorata_level_wide`` build levels whose total
and shown aggregate pass 32 bits, from plain orders of two to four billion lots
and an iceberg, and take them through joins, snapshots of both sides, an IOC
that fills part of a level, a cancel, a replace in place, FOK orders of
2\ :sup:`32` - 1 counted across such levels without a group and with a group
under cancel newest (rejected) and cancel oldest, an instrument mass cancel and
an expiry. The model keeps exact level sums and compares every word of every
record, and each test fails unless it has seen level change, snapshot level
and trade records whose level quantity passes 32 bits.
``match_level_wide_auction`` and ``match_prorata_level_wide_auction`` uncross
call books of such levels and fail unless an auction record carries volume
bits above bit 31.

The model also keeps each instrument's stop book and last price. ``match_stop``
(and ``match_prorata_stop`` in the pro-rata build) runs directed stop cases:
entry and STOP_PRICE, triggers of both sides, stops and stop limits run as
orders, cascades, NO_LIQUIDITY, a stop limit whose limit has left the ladder,
the FIELD and STOP_PRICE checks of a replace, replaces that keep or lose their
place, cancels, expiry, instrument mass cancel and purges with stops. It
counts cover points for each of these. ``match_stop_steps`` counts the steps
of operations with stops resting and not triggered against the same
operations without stops, and of a trigger. ``match_stop_prorata`` triggers
stops whose orders meet levels taken in part, ``match_stop_buckets`` fills
the buckets with stop levels, and ``match_stop_random_1``, ``_2`` and
``match_prorata_stop_random`` add stops to 20, 40 and 30 percent of the random
new orders. The first column of the table below is the same with and without
the stop change.

The same testbench runs the pro-rata build with ``-GALLOC_MODE=1``. Its
model then allocates each level from the rules of the pro-rata build,
including the top order, the minimum allocation and the three self-trade
modes, and random messages carry random minimum allocations. In
``match_prorata_random_1`` to ``_3`` the model divided 52, 62 and 58 levels of
several orders by shares.
``match_prorata_shares`` (``make test``) sweeps one level of 100 orders with a
buy and one of 60 orders with a sell, 10 each, with an aggressor one short of
the level, so that every order receives a share. Each fill beyond the first
comes two cycles after the one before it at the core output.
``match_prorata_sweep``
repeats ``match_sweep`` in the pro-rata build, also at two cycles a fill.
``match_prorata_whole`` sweeps an IOC buy across 16 adjacent levels of 16
orders of one lot and an IOC sell across 8 levels of 5, each level taken
whole. Both fill two cycles apart after the first fill (2.00 cycles a fill
beyond the first, largest gap 2). ``match_prorata_mixed`` sweeps four levels
taken whole and then one taken in part, once where every share of the last
level is zero and once where every order gets a share. With levels of 40
orders ahead (``match_prorata_mixed_deep``) both sweeps fill at 2.00 cycles a
fill beyond the first, and with levels of 8 orders ahead they do too (2.00
and 2.00, largest gap 2). The level taken in part is requested when three
levels remain ahead of it, and without a self-trade group the allocation unit
skips its count pass and divides in 17 or 9 cycles, so its entries arrive
before the walk reaches it (Pro-rata allocation unit). ``match_prorata_two_books`` starts two aggressors
back to back on two instruments whose levels of 40 orders need shares, and
checks that the second's fills start before the first's end (they run one
cycle apart).

Every test counts the steps each message takes, by kind of operation, from
the issues of its context. In ``match_random_1`` and, with icebergs in 30
percent of the day limit orders, ``match_iceberg_random_1`` (``make test``):

=================================  ==============  ==============
operation                          match_random_1  with icebergs
                                   mean (most)     mean (most)
=================================  ==============  ==============
new order, new level               1.00 (1)        1.00 (1)
new order, existing level          2.00 (2)        2.00 (2)
new order that crosses             6.19 (16)       6.51 (21)
new order that does not rest       3.18 (6)        3.05 (7)
cancel                             2.00 (2)        2.00 (2)
walker cancel                      1.84 (2)        1.84 (2)
replace                            2.73 (8)        3.04 (9)
=================================  ==============  ==============

The two runs draw different messages, so their columns are not a comparison
of the same traffic. The first column is the same with and without the
iceberg change, because a run without icebergs draws the same messages.

Stop orders in the core testbench
---------------------------------

The book model of ``tb_lme_match`` keeps a stop book per instrument and side,
with the stops of each trigger in time order, and the instrument's last price
with its circular index. The last price is set by INSTR_REF, INSTR_TICK and
INSTR_ENABLE, by the last fill of every operation in continuous trading, and
by an uncross whose volume is above zero. The driver fills the admin fields
as pre-trade does: each of the three carries the reference price after it in
``call_price``, INSTR_ENABLE the reference position and the base index,
INSTR_TICK LADDER_TICKS/2, and INSTR_REF the new reference price also in
``price``, the new reference position and the base index before the move. A stop type carries its
trigger, trigger position and circular index. Every test of the testbench
now sends these fields, and every test without stops leaves the trigger
fields zero.

At the end of each operation that may trigger (a new order or replace that
filled, INSTR_REF, INSTR_ENABLE and INSTR_PHASE to CONTINUOUS, each in
continuous trading) the model releases one triggered stop at a time, the
buy side first, the best trigger first and then in time order, and checks
again after each one. A released stop gets its TRIGGERED report and runs
through the model's own new-order path with its handle, client order ID,
self-trade group, protection and self-trade mode, and without an ack, so
the walk, the pro-rata allocation, NO_LIQUIDITY, MARKET_REMAINDER,
LEVELS_FULL and a resting remainder come from the same code as for any new
order. A stop limit whose limit price lies outside the ladder is cancelled
with PURGE after its TRIGGERED report. The cascade keeps the starting
message's sequence number, late flag and port, and its event index. Cancels,
walker cancels, replaces, INSTR_CANCEL, expiry and purges of stops follow the
Stop orders section of the interface specification, and the level hash keys
of stop levels carry the book bit.

The state hash check adds the 48-byte image of every resting stop, decided by
``old_stop`` and ``new_stop``, and the share of the last price in the
40-byte instrument image. Each update's ``last_change`` is added as the CRC
term of an image that holds only that change (the CRC of that image XOR the
CRC of the all-zero image), so the sum of the updates must equal the model's
last price at every check.

Stop tests
~~~~~~~~~~

==============================  ==============================================================
test                            contents
==============================  ==============================================================
``match_stop``                  directed cases: a buy stop, a buy stop limit, a sell stop limit
                                and a sell stop triggered by fills, a cascade of three, time
                                order at one trigger behind a better trigger, buy stops before
                                sell stops, a buy stop whose fill triggers a sell stop,
                                STOP_PRICE at entry (also in a call phase) and on replace,
                                replaces that keep and lose priority, both type mismatches of
                                design review row L5, the protection and self-trade mode of a
                                replace, protection clipped at both ends of the ladder,
                                NO_LIQUIDITY, MARKET_REMAINDER, a limit off the ladder after a
                                move, purges by moves up and down, a full purge, cancels,
                                walker cancels, a snapshot, INSTR_CANCEL, expiry, stops of a
                                call book triggered after the opening uncross, after an uncross
                                without volume and after HALTED to CONTINUOUS; fails unless
                                every stop cover bin was hit
``match_prorata_stop``          the same cases in the pro-rata build
``match_stop_prorata``          pro-rata build: triggered stops and stop limits that divide
                                levels taken in part, with a self-trade group under cancel
                                oldest
``match_stop_buckets``          LEVELS_FULL of a new stop, of a replace that moves a stop and
                                of a triggered stop limit that comes to rest
``match_stop_steps``            step counts of operations with and without stops, and of
                                triggered stops
``match_stop_random_1``, _2     random traffic with stops in 20 and 40 percent of the new
                                orders and enable gaps of 25 and 40 percent
``match_stop_random_3``         60 percent stops on two instruments and two contexts
``match_prorata_stop_random``   30 percent stops in the pro-rata build
``match_stop_iceberg_random``   30 percent stops beside icebergs in 30 percent of the day
                                limit orders
``match_stop_random_wide``      30 percent stops with a ladder of 2,048 ticks and six
                                instruments
==============================  ==============================================================

The random stops sit within eight ticks of the last price, and one in ten
has a trigger already reached. Half are stop limits, with the limit near the
trigger or, one in twenty, 150 to 220 ticks behind it. Replaces of stops
keep, move or change them, and one in twenty carries the wrong type, as does
one replace of a limit order in thirty. The random traffic also sends
INSTR_ENABLE, halts, call phases and their uncrosses. A random run fails
unless some stop triggered and some operation released two or more.

=============================  ========  ========  ========  =======  =======  =====
figure (``make test``)         random_1  random_2  random_3  prorata  iceberg  wide
=============================  ========  ========  ========  =======  =======  =====
stops entered                  395       823       995       608      641      637
stops triggered                57        169       177       108      161      147
operations that triggered      36        76        51        61       91       85
longest cascade                6         7         15        7        7        10
STOP_PRICE reports             71        103       137       71       63       70
=============================  ========  ========  ========  =======  =======  =====

The columns are ``match_stop_random_1`` to ``_3``, ``match_prorata_stop_random``,
``match_stop_iceberg_random`` and ``match_stop_random_wide``. Besides the
listed seeds, further seeds were run outside the list: 30 each of the
configurations of random_1, random_2, random_3 and prorata, and 12 each of 80
percent stops, icebergs with stops in the pro-rata build, three instruments
on three contexts, and a ladder of 2,048 ticks on five instruments. All of
them pass. Such a run found one fault of the testbench's own stimulus, a
replace whose price a reference move had brought off the ladder, which
pre-trade would refuse; the random replaces are now kept on the ladder.
The cover point ``stop_event`` has the bins buy trigger, sell trigger, stop,
stop limit, cascade (two or more released by one operation), both sides, no
liquidity, limit off the ladder, STOP_PRICE at entry, STOP_PRICE on replace,
type mismatch, keep priority and lose priority. The model samples them where
it queues the outputs of each case, and keeps its own count for the check of
``match_stop``. The random runs do not reach the limit off the ladder, and
reach both sides in at most two operations a run.

Stop steps
~~~~~~~~~~

``match_stop_steps`` sends the same message to two instruments with the same
book, one of them also holding stops that the message does not reach. Every
pair must take the same number of steps, and does:

==================================  ===============  =============
operation                           without stops    with stops
==================================  ===============  =============
IOC buy across two levels           5                5
IOC sell filled at one level        4                4
market buy                          6                6
INSTR_ENABLE                        1                1
INSTR_REF without a move            1                1
INSTR_PHASE to HALTED               1                1
INSTR_PHASE HALTED to CONTINUOUS    1                1
INSTR_PHASE HALTED to PRE_OPEN      1                1
opening uncross                     5                5
==================================  ===============  =============

A triggered stop is measured against the operation alone and the same order
sent alone on a twin instrument:

===========  ============  =========  ===========  ==============
stop type    with trigger  without    order alone  the trigger
===========  ============  =========  ===========  ==============
stop         13            4          6            3
stop limit   13            5          5            3
===========  ============  =========  ===========  ==============

The architecture's budget for a triggered stop is a remove step and then the
steps of a new order. The core takes three steps beyond those, where the
budget allows one (its lookup, level and trigger steps), so the budget is
not met. These counts are printed and not judged.

Deliberate test bugs, planted one at a time in a copy of the model outside
the repository, each made ``match_stop`` fail: sell stops released before buy
stops, the newest stop of a trigger first, the worst buy trigger first,
protection and self-trade mode kept from the entry instead of the replace, no
last price at an uncross, no check after INSTR_ENABLE, a kept place on a
changed limit price, buy stops cleared before sell stops, a check while
halted, STOP_PRICE only past the last price, and an ack for a triggered stop.

Stop findings
~~~~~~~~~~~~~

=====  ======================================================  ==========================
case   fault                                                   state
=====  ======================================================  ==========================
1      A clearing walk (INSTR_CANCEL, expiry, purge) sent a    fixed, every stop test
       level delete record for every stop level it emptied,    passes
       with the price of the level's first stop, where stops
       have no market data.
2      With NUM_INSTRUMENTS not a power of two (3, 5 and 6     fixed,
       were run), stops of the upper instruments gave          ``match_stop_random_wide``
       TRIGGERED reports for stops that were not reached,      and runs with 3, 5, 6 and
       the core's trigger lookup assertions failed, and at     7 instruments pass
       LADDER_TICKS 2,048 the bitmap wrappers' address range
       assertions failed. 1, 2, 4 and 8 instruments passed.
=====  ======================================================  ==========================

The specification gives a triggered order in the pro-rata build the minimum
allocation of the message that started the cascade. The model takes it so,
and the core agrees on every run. The random stimulus draws a
minimum allocation per message, so the choice shows: a copy of the model
that took the stop's own message's value disagreed with the core on three
seeds of ``match_prorata_stop_random``. It does not say either which
port a TRIGGERED report carries in its port field. The model gives it the
port of the message that started the cascade, as for the reports of resting
orders, and the core agrees.

Limits
======

The execute stage is one combinational path from the RAM read data, through
the allocation and the queue update, to the RAM write data, the output
registers, the completion register and the context fields that the issue
reads. The issue stage holds the two hash multiplies of each context (in
its bucket hash units) and the summary rotation.

With the completion stage and the execute copy, the synthesis step of ``make
pnr PNR_TOPS=lme_match`` (reduced sizes) estimates the clock missed by 256 ps
once wires and buffers are placed, against 150 ps on the design before them
and 83 ps with the completion stage alone. All three misses are on the issue
path, from a context register through the bucket hash to the bucket
wrappers. The same step, run with added path reports to the context
registers, gives these slacks with the synthesis tool's wire estimate:

=======================================  ==========  ==========
context register ends                    before      after
=======================================  ==========  ==========
latest end                               206 ps      199 ps
event index (``evidx``)                  234 ps      above 340 ps
remaining quantity, queue records,       206 to      above 340 ps
words and positions                      249 ps      (late fields)
prefetched scan word (``scan.pf_bits``)  260 ps      199 ps
=======================================  ==========  ==========

The late fields have left the list of the 400 latest ends. With the
completion stage alone, without the execute copy, the latest end had 30 ps,
on paths from the context select of the execute stage, and the completion
register missed by 140 ps. The latest end is now the scan's prefetched word,
which the issue reads. By its cells, its path runs from the order store's
forwarding register through the self-trade group compare and the
fill-or-kill count of the walk step to the select of the 64-bit word, which
the walk's restart clears. The latest ends of the execute stage are now the
report output register (92 ps) and the level wrapper's forwarding data
(111 ps). Synthesis leaves ripple adders on paths with slack, so these
figures are rough: the latest path to the report output register, whose fill
arithmetic did not change, went from 264 ps to 92 ps. No layout has been made
of this design.

``make synth SYNTH_RUNS=lme_match_equities`` estimates the clock met with
29 ps to spare, on the level wrapper's write path (83 ps before the changes,
68 ps with the completion stage alone). Its worst path with an ideal clock,
-1,658 ps, runs from the auction walk's state through the order store's read
address to 64 macro address pins. Before the changes it was -1,589 ps, from a
context register to the same pins. The copy holds 3,080 register bits and
the completion register about 1,130 in the price-time build. At the equities
sizes the core has 49,360 registers against 45,628 before.
These figures are from before the iceberg fields, which take a context from
3,080 to 3,355 bits and the completion record from 1,134 to 1,313 bits (the
widths of ``ctx_t`` and ``ctx_late_t``).

A cancel takes two steps, and a new order that joins an existing level two.
The plan's budget of about 1.3 steps per message is not met. The message rate
of the core alone has not been measured.

The hold of the RAM wrappers is the only guard against a write buffer that
fills. When all the orders a step reads and writes sit in one bank, as in
``match_even_hold``, the hold stops issue for a share of the cycles and one
aggressor's fills come up to four cycles apart, against the target of two.

In the pro-rata build two aggressors at most allocate levels taken in part at
once, and a third waits for a unit. The fill step's allocation adds a two-way
select, from the registered entry or the price-time allocation, to the execute
stage's fill path, and the issue stage selects the order address from the
entry. The request pick of ``lme_match_prorata`` compares the remaining
quantity with the totals of up to three queued levels for every context, and
its result is registered before a unit takes it. The runs of
``lme_match_futures`` in the Implementation document include these changes.

The iceberg change adds to the fill step's compares and selects. Each case of
the level's shown sum is a sum formed beside the compares, kept apart in
synthesis, and the compares select one. The FOK count with a group keeps
two-term sums. With icebergs, ``make synth SYNTH_RUNS=lme_match_equities``
gives 265,262 cells, +46 ps by the layout estimate and -291.78 ps with an
ideal clock, and ``lme_match_futures`` 343,631 cells, +81 ps and -481.82 ps.
Release 1.1 gave 245,670 cells, +66 ps and -309 ps, and 321,891 cells, +65 ps
and -385 ps, on the same targets (the Implementation document).

A triggered stop takes three steps of its own (lookup, level and trigger)
and a seek when its word empties, where the architecture's budget allows a
remove step. The level of the best trigger is not kept in the header, so it is
found by a lookup, and its head by the level record, before the stop's record
can be read. Keeping the level index and head of each side's best trigger in
the header would save two steps a trigger, at the cost of a lookup and a level
read whenever the best trigger moves to another level.

The stop change adds to the execute stage the header write of every fill step
(the last price, from the walk queue's level in the context) and the trigger
check at the end of a message. The check of a walk step selects between two
results formed from the context alone, by whether the step filled, and the
selection then gates the done, busy and step of the context, so the fill
path gains a select and a gate after its done. The issue stage selects the
summary that the walk and the seek scan among the book's and the stop book's
of either side, a 128-bit select ahead of the rotation. The head step's
bucket key is now the insert step's, from the context's side and position,
which the start sets, so the key select has one input less. A context holds
3,928 bits, against 3,355 before, mostly for the wider header, and the
completion record is unchanged at 1,313 bits.

With stops, ``make synth SYNTH_RUNS=lme_match_equities`` gives 326,764 cells,
67,896 registers and 630 macros, +76 ps by the layout estimate and -371.03 ps
with an ideal clock, and ``lme_match_futures`` 394,074 cells, 83,330
registers and 428 macros, +58 ps and -410.43 ps. The equities run's latest
path by the layout estimate runs from the order store's read data to the level
wrapper's forwarding data, the fill path of a walk step. A first version of
the change, in which the walk step's outputs went through the same step
select as the new steps' outputs, gave +2 ps there. The execute stage now
takes the walk step's outputs after every other step's, in one select. The
worst equities path with an ideal clock is still on the issue path, from a
context register (``reverse``) through the walk's bit scan and the bucket hash
to a bucket wrapper, and the futures run's worst are the pro-rata lanes' as
before. The ideal-clock figures moved by up to 80 ps between runs of nearly
the same design (-289.95 ps for equities with the bitmap address in another
bit order), so they rank paths rather than measure the change. No layout has
been made of this design with stops.

The exact level sums add 35 bits to the level record and 176 to a context,
which now holds 4,104 bits. ``make synth SYNTH_RUNS=lme_match_equities`` gives
338,604 cells, 70,705 registers and 630 macros, +13 ps by the layout estimate
and -455.66 ps with an ideal clock. The design before the change, synthesized
again for the comparison, gave 324,721 cells, 67,896 registers, +57 ps and
-410.46 ps. The latest path by the estimate is still the fill step's, from the
order store's read data to the report output register, whose arithmetic did
not change. The level wrapper's forwarding data, where the high bits of the
level total follow the borrow of the low word through one select, has +41 ps
(+77 ps before). ``lme_match_futures`` gives 409,782 cells, +66 ps and
-364.97 ps (397,942 cells, +59 ps and -598.16 ps before), with its latest path
from the order store's read data through the walk's level update to the
pro-rata unit's record of the level taken in part. The futures run used the
allocation unit of the design before the change. The synthesis step of ``make
pnr PNR_TOPS=lme_match`` (reduced sizes), run by itself with the same
arguments, gives +29 ps against +8 ps before. Its latest path is now in the
auction unit, and the level wrapper's paths, the latest before, are no longer
among the four latest. The paths into the third word of the market data
register, which carries the high bits of a level quantity, have +60 ps. No
layout has been made of this design.

Context registers hold the whole message and three level records, about 2,750
bits per context, kept in flops (21,992 bits for eight contexts, as counted by
synthesis before the pro-rata changes).
Records are sized for the largest build, so the order and level RAMs carry
unused bits in smaller builds.
