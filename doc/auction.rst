=============
Auction unit
=============

The auction unit uncrosses a call book inside the matching core. When the head
step of an INSTR_PHASE from PRE_OPEN to CONTINUOUS or from CLOSING to CLOSED
finds its command accepted, the context moves to the auction step and the
auction walk takes it over. The walk finds the best bid and ask, has the
reader feed the crossed range to the price search, publishes the auction
record, fills the executable orders at the auction price and writes the book
back. It then returns the context to its head step, which sends the phase
record and, for the closing uncross, starts the expiry of every resting order.
Messages of the instrument sequenced after the command wait in its queue at
the dispatcher, because the dispatcher starts the next message of an
instrument only after the context's done. Other instruments keep their
contexts and keep trading.

======================  ==================================================================
module                  contents
======================  ==================================================================
``lme_auction_walk``    the walk: its step sequence, best bid and ask, auction record and
                        the steps it hands the core
``lme_auction_fill``    the fill cursors: their scans, levels and orders, and the fill,
                        stop and level delete steps
``lme_auction_read``    the reader: both ends of the crossed range, one lookup and one
                        level read a step
``lme_auction``         the price search
======================  ==================================================================

One walk serves every instrument, one uncross at a time. A second context that
reaches the auction step waits there until the walk is free, and the lowest
such context is taken first.

Steps
=====

The walk issues its book accesses as steps of the core's step pipeline, like a
context. Each step is held in registers of the walk from before its issue to
the end of its execute cycle: the reads (``plan_t``), and the writes, reports,
market data record, unlinks and fill pulse that the execute stage passes on in
the auction step. The execute stage adds no logic of the walk to its path. A
context in the auction step is ready only while the walk asks for a step, and
the walk's step goes ahead of the round robin. The walk asks only while no
step of its own is out, so its context can always issue when asked for, and
the request masks the other contexts' requests without looking at them. Like
every context it issues at most every second cycle, so the other contexts keep
the cycles in between.

The walk's own steps are sequential. A step is prepared from the walk's state
and the data of the last step, the bucket addresses of a lookup are hashed in
the next cycle, and the step is then asked for, issued and executed. A walk
step therefore takes five cycles or more.

=================  =================================================================
work               steps
=================  =================================================================
best               one step reads the bitmap word of the best bid and of the best ask,
                   found from the header's summaries
search             the reader's steps, until the price search has its result
record             one step sends the auction record, and with volume above zero
                   writes the last price into the header
fill               per side: bitmap word, lookup, level record and order record reads
                   as a cursor needs them; one step per fill; one step per level that
                   the fills empty; one more step when both orders of a fill leave
                   their cursors
stop               one step per side that stops in a level it changed
end                one step hands the context back
=================  =================================================================

The buy cursor walks the buy levels from the best bid down to the auction
price and the sell cursor the sell levels from the best ask up to it, each in
time order within a level, until V(P) has traded. Each cursor holds the
available quantity of its order, called its chunk, which is the order's
remaining quantity except in the shown pass of the cut level, where it is the
shown quantity. A fill takes the smaller chunk at the auction price and sends
the buy order's fill report, then the sell order's, both without the aggressor
flag. Which chunk the fill uses up is compared when an order is read and kept
in a register, because a fill always leaves a cursor without its order, so
the last step before a fill reads one. The fill's quantity comes off the volume
left to trade in the cycle after the fill is prepared, which is never a
prepare cycle. The 32-bit compare and the 50-bit subtraction therefore lie in
cycles of their own.

A cursor that reads a level record compares the level's total with the volume
still to trade, which is exactly what its side has left to fill, because every
fill takes the same quantity from both sides. Both are 50-bit values, the
total as the level record holds it, so a level above 2\ :sup:`32` - 1 is
compared at its full size. A level of a full side, and a level of the cut side
ahead of its cut level, has a total at or below that volume and is filled
whole, with no refresh. The cut level is the one level whose total is above
it, and the cursor takes it in the two passes of the Interface specification
(Iceberg orders). The test needs neither the surplus side nor the auction
price, so it also finds a cut level priced better than the auction price,
which the specification allows when the cut side has no level at the price.

At the cut level the cursor keeps the level's tail at arrival. An order whose
shown quantity runs out with hidden quantity left refreshes in the step of its
fill. Its record is written with shown quantity min(D, leaves), worked out when
the order was read, and unless it is the level's only order it moves behind
the tail, by a write of the old tail's next link and of its own previous link.
The cursor keeps the level's head, tail, total and shown aggregate and writes
the level record only where it stops, so a refresh writes the order, next-link
and previous-link RAMs once each. Only the cut side's cursor refreshes, so a
step refreshes at most one order. The shown pass ends with the order that was
the tail at arrival, and the cursor then reads the level's head again for the
hidden pass, in which the chunk is the remaining quantity.

An order leaves its cursor when its chunk is used, because it ends or because
it refreshes. One order record is written a step, the buy order's first, so a
fill after which both orders leave takes one more step for the sell order's
record. An order that ends is written with its live bit clear and unlinked, so
its handle returns to the allocator, and its unlink goes with the step that
writes its record, so the handle cannot come back before the write. The level
it leaves gets its next order as head and one order less. A level left without
orders is deleted by one step: the way is cleared, the bitmap word is written
as the copy read with every bit up to the level cleared, the summary bit is
cleared when the word becomes zero, and a level delete record is sent. A level
where a cursor stops is written back with its total, shown aggregate, count,
head and tail, with the partly filled order's record, and a level change record
with the shown aggregate and the count is sent. The partly filled order's shown
quantity becomes min(shown, leaves) there, because a hidden fill takes hidden
quantity first. Every level record and report carries the sequence number of
the INSTR_PHASE command, and the reports take event indexes from 0 in the order
they are sent. A step that writes an order record also reads that record, so
the record before the write is at hand in the same step.

The cursor keeps the level's total and shown aggregate at their full 50 bits
and takes each fill off both, so a level above 2\ :sup:`32` - 1 is written
back and published exactly. The level change record carries bits [31:0] of
the shown aggregate in word_a and the bits above them in word_c. A level
delete record has zero in every word.

For a book of plain orders every chunk is the remaining quantity and no order
refreshes, so the steps, fills and records are those of a book without the
iceberg fields.

Without a cross, or with an empty side, the search is started without feeds
and returns the reference price with zero volume. The auction record is sent
with it, and nothing else changes.

An uncross with volume above zero sets the instrument's last price to the
auction price in the step of the auction record. The header that the walk
holds takes the price and its circular index (the result's position plus the
base index) and is written back in that step, so the fill steps and the
context that gets the header back carry it. The core's state hash update of
that step has the change of the last price. An uncross without volume leaves
the last price as it was. The walk counts and fills only the book: the stop
ladders of the header and the bitmap are never read, and keys and bitmap
addresses of the walk have the book bit 0.

Reader
======

The reader holds a window of two bitmap words (both sides) for each cursor of
the search. The low cursor starts at the best ask and walks up to the best
bid, the high cursor starts at the best bid and walks down to the best ask.
Each cursor opens positions from its window, the one with fewer positions
open first, and a position with levels on both sides gives its sell level and
then its buy level. Each level passes through a key register and a hash
register, so that the bucket multiplies have a cycle of their own. Every step
of the reader carries the next lookup, the level read of an index found two
steps before, and a bitmap word read for a cursor whose next window is empty.
The index and the level data come back through registers, so no RAM output
reaches a RAM address in the same cycle. A finished position waits in a
buffer of its cursor until the price search takes it.

A cursor keeps at most six positions open, which covers the twelve cycles from
opening a position to its level data. Found indexes wait in a queue of four,
and a lookup is issued only while the queue has room for it. A word whose
summary bit is clear is taken as empty, because its RAM content is stale. The
reader stops asking for steps when the search has its result, and is idle once
its last step has come back.

Price search
============

The search takes the occupied positions of the crossed range from its two
cursors and reads each of them once. The cursors meet exactly where the
imbalance B(p) - S(p) changes sign, and the price follows from the positions
at the meeting point and the positions nearest to them. Levels outside the
crossed range are not read, because their executable volume is zero and a
crossed book always has a price with volume above zero. With the reader's
steps, the unit therefore makes one pass over the levels of the crossed range.

Let c(1) < ... < c(n) be the occupied positions of the crossed range, with
buy quantity b and sell quantity s at each (either may be zero). The reader
gives the level records' totals at their full 50 bits (``level_qty_t`` in
``auc_level_t``), so b and s are exact and count hidden quantity, and the
price, volume and imbalance are those of total quantities. B is
nonincreasing and S nondecreasing along them, so the imbalance I = B - S is
nonincreasing. Let k be the first position with I <= 0. Below k the volume
is S and grows towards k, from k on it is B and falls. The largest volume is
therefore found in one of two runs: the positions ending at k-1 with the
same B and S as k-1, and the positions starting at k with the same B and S as
k. Within a run the volume and the imbalance are equal, so only the distance
to the reference price separates its positions.

The cursors keep S_low, the sells at or below the low cursor, and B_high, the
buys at or above the high cursor, and their difference D = B_high - S_low.
With the next positions l (low) and h (high) and at least one position
between them still untaken, I(l) >= D + b(l) + b(h) - s(l) and I(h) <= D +
b(h) - s(l) - s(h). When the first bound is above zero, I(l) > 0 and the low
cursor takes l. Otherwise the second bound is at most zero, so I(h) <= 0 and
the high cursor takes h. When l and h are the same position, the last one, its
imbalance D + b - s is exact. Every position below the meeting point therefore
has I > 0 and every position above it I <= 0, so the meeting point is k.

Two neighbouring positions taken by the low cursor are in the same run when the
lower one has no buys and the upper one no sells. The high cursor uses the
same test the other way round. Each cursor keeps the position nearest to the
reference price in its current run, the lower one on a tie. After the meeting,
the volumes are S_low and B_high, and the imbalances are D + b of the last low
position and s of the last high position less D. The unit picks the larger
volume, then the smaller imbalance, then the nearer position, then the lower
one. A run is empty when its cursor took nothing, and the other run wins.

Positions are ladder offsets from the base, and the reference price lies on
the ladder at the reference position, so the distance in positions orders the
candidates as the distance in price does. Pre-trade gives the INSTR_PHASE
command the reference position in ``cidx`` and the reference price in
``call_price``.

A market order entered in PRE_OPEN or CLOSING reaches the core with the
position and price of its protection limit (``pos``, ``cidx`` and
``call_price``), and the head step enters it as a day limit order at that
price. From then on it is an ordinary resting order, also in the uncross.

Level quantities are LEVEL_QTY_W = 50 bits and volumes VOL_W = 50 bits
(``lme_pkg``), enough for 262,144 orders of 2\ :sup:`32` - 1 each, so no
level, no sum of the largest book and no imbalance wraps. D is held in
VOL_W + 1 bits, because it can take either sign. The decision adds D and
three level quantities and needs VOL_W + 3 bits for the range of the four
terms. The imbalances of the two runs (D plus the last low buy quantity, and
the last high sell quantity less D) are at most one side's total, so they fit
VOL_W bits.

Each cursor of the search has a head register, and a feed transfers into an
empty head. A decision needs both heads and takes one cycle: one four-input
add of D and three of the heads' quantities, and its sign. D, S_low and B_high are
updated with one add each, in parallel with the decision. A head refills in
the cycle after it is taken, so the search takes at most one position every
second cycle. After the meeting it spends two cycles on the imbalances and the
choice, and its result is valid in the cycle after that.

==============  ===  ============  ====================================================
port            dir  type          meaning
==============  ===  ============  ====================================================
i_clk           in   1             clock
i_rst_n         in   1             synchronous reset, active low
i_en            in   1             advance enable of the core domain
i_start         in   1             start a search, only while ``o_busy`` is low
i_cross         in   1             with ``i_start``: the best bid is at or above the
                                   best ask, so the cursors are fed
i_ref_pos       in   POS_W         reference position
i_ref_price     in   price_t       reference price
i_low_valid     in   1             next position from the best ask upwards
o_low_ready     out  1             the low cursor's head register is empty
i_low           in   auc_level_t   position, level price, buy and sell quantity, last
                                   (the best bid)
i_high_*        in   as above      next position from the best bid downwards, last at the
                                   best ask
o_busy          out  1             a search is running
o_done          out  1             one enabled cycle, ``o_result`` then holds the
                                   result until the next search
o_result        out  auc_result_t  position, price, volume, absolute imbalance, surplus
                                   side
==============  ===  ============  ====================================================

Verification
============

``dv/unit/auction/tb_lme_auction.sv`` tests the price search alone. It builds
random books of buy and sell quantities over the ladder, some crossed and some
not, some with an empty side, with quantities from 1 to 4 (to make ties), up
to 1,000, near 2\ :sup:`32` - 1, or above 2\ :sup:`32` - 1 up to
2\ :sup:`44` (5% of the draws, plusarg ``wide_pct``). Draws at one position
add up, so many levels pass 32 bits. A book is cut back to at most 262,144
times 2\ :sup:`32` - 1 lots on both sides together, the largest book the
specification allows. The testbench feeds the two cursors as the reader
would, with random gaps and enable gaps, holding each item until it is taken.
The expected result is computed from the specification alone: B(p) and S(p)
at every occupied position of the whole book, then the four rules in order.
The testbench counts which rule decided each auction and fails unless every
rule and the no-volume case were reached. It also works out the price with
every level cut to its low 32 bits, counts the books in which a level above
2\ :sup:`32` - 1 decides the price, and fails unless there was one and an
imbalance passed 32 bits.

Thirteen directed books come first. Eight reach each rule, a book that does
not cross, a one-sided book and an empty book. Two have a buy level and a sell
level above 2\ :sup:`32` - 1 that decide the price, and fail if the levels
cut to 32 bits give the same price. One has a volume and an imbalance above
32 bits from levels above 32 bits, and two hold the largest book, once nearly
all of it on the buy side (an imbalance of 50 bits) and once split evenly (a
volume of 49 bits). Sixteen books with two to six levels near
2\ :sup:`32` - 1 on each side of one position follow them in every test but
auction_rate, so every run meets volumes wider than 32 bits whatever the
random stream gives. A reset falls in the middle of some auctions.

===================  ==========================================================
test                 content
===================  ==========================================================
auction_random       2,000 books, random start state
auction_small_ties   small quantities and few levels, so most prices tie
auction_deep         2,048-tick ladder, up to 600 levels a side
auction_gaps         feed gaps in 70 % and enable gaps in 60 % of cycles
auction_rate         feeds at one level every two cycles, search time checked
auction_wide         40% of the draws above 2\ :sup:`32` - 1
===================  ==========================================================

They run with ``make test GROUPS=auction``. In ``auction_rate`` the feeds give
one level every two cycles between them, a position with both sides costing
two levels. The largest book, 761 occupied levels, took 1,352 cycles from
``i_start`` to ``o_done`` (``make test TESTS=auction_rate``).

``dv/unit/auction/tb_lme_auction_walk.sv`` tests the walk with its reader,
price search and fill cursors against a model of the book RAMs. The testbench
writes each book into the model's order, link, level, bucket and bitmap RAMs
with the core's hashing and layout, leaves stale bits in words whose summary
bit is clear and stale links at every head and tail, and gives the data of any
other address at random. It issues each step the walk asks for after a random
delay, executes it in the next enabled cycle with the data of its reads, and
applies its writes. Its model uncrosses from the specification: the four rules
on total quantities, then the two cursors with the cut level in its two
passes. Every fill report, market data record and unlink is compared in order,
and after the walk the testbench checks the whole book in the RAMs: every level
left with its total, shown aggregate, count, head and tail, its orders by their
links with their remaining and shown quantities, and every deleted level gone
from the buckets, the bitmap and the summary.

Thirteen directed books come first. Two have icebergs on both sides whose
hidden quantity moves the auction price, a full side with an iceberg filled
whole and the other side's level at the price taken through both passes, once
with buys and once with sells in surplus. The others are a book with no
imbalance whose icebergs of equal display are all filled whole, a refresh in
the fill that ends the other side's order, an iceberg alone at the cut level,
a cut level priced better than the auction price, a hidden fill that leaves an
order less than its refreshed shown quantity, and a book of plain orders. The
last five hold levels above 2\ :sup:`32` - 1: a buy level and a sell level
that decide the price, a buy and a sell cut level whose low 32 bits are at or
below the volume left, so that only the full total sends the cursor into the
two passes, and a book whose volume and imbalance pass 32 bits. The first two
fail if their levels cut to 32 bits give the same price, and the others fail
if the low 32 bits of a cut level above 2\ :sup:`32` - 1 pass the volume left.
Random books of up to 6 levels of 1 to 5 orders a side follow, 40% of them
icebergs, with quantities from 1 to 6, up to 300 or near 2\ :sup:`32` - 1 (8%
of the draws, plusarg ``wide_pct``), so a level of two or more such orders
passes 32 bits. The covergroup ``auction_cut`` counts a refresh that moves an
order and one that leaves it in place, a hidden fill, an iceberg filled whole,
a cut level beyond the price, a price that shown quantities alone would have
put elsewhere, a refresh in a fill that ends both chunks, a price that the
levels' low 32 bits alone would have put elsewhere (``wide_price``), a cut
level above 2\ :sup:`32` - 1 whose low 32 bits are at or below the volume left
(``wide_level``), and a volume and an imbalance both above 32 bits
(``wide_volume``). The testbench fails unless each was reached. The run of
plain orders fails unless it crossed books, met a cut level priced better than
the auction price, a price decided by a level above 32 bits and a wide cut
level.

========================  ==========================================================
test                      content
========================  ==========================================================
auction_walk_iceberg      2,000 random books, random start state
auction_walk_gaps         600 books of up to 14 levels of 9 orders, 70% icebergs,
                          enable gaps in 50% and issue delays in 70% of cycles,
                          a reset in mid-walk in 10% of the books
auction_walk_ladder_2048  400 books on a 2,048-tick ladder with 16 instruments
auction_walk_plain        1,000 books of plain orders only, without the directed
                          books
auction_walk_wide         800 books of up to 6 orders a level, 45% of the draws
                          near 2\ :sup:`32` - 1
========================  ==========================================================

``auction_walk_iceberg`` and ``auction_walk_plain`` are also coverage tests.

The uncross in the core is tested by ``tb_lme_match`` (``make test
GROUPS=match``), whose book model uncrosses from the specification: B(p) and
S(p) over every occupied position on total quantities, the four rules, then
the two cursors over the executable orders in price-time order, with the cut
side's last executable level in its shown and hidden passes. Every report,
record, unlink and fill of the uncross is compared with it, and the state hash
with the book. The model also gives the INSTR_PHASE
command the phase before it and a random reference position, as pre-trade
does.

=====================  ==========================================================
test                   content
=====================  ==========================================================
match_directed         a crossed PRE_OPEN book opened among the directed cases
match_auction          60 call books on one instrument, opened or closed, with
                       cancels, market orders and traffic on another instrument,
                       then random traffic that moves every instrument through
                       the call phases
match_auction_2        the same on eight instruments and contexts, enable gaps in
                       40 % of cycles
match_auction_time     no enable gaps, the uncross time measured
match_auction_deep     books of up to 400 orders over 200 ticks
match_auction_full     a book with buys and sells at each of 480 positions
match_prorata_auction  as match_auction in the pro-rata build, whose allocation
                       unit takes no part in the uncross
=====================  ==========================================================

``auction_core_ladder_8192``, in the auction group, runs the same testbench on
the largest ladder (8,192 ticks, 128 words a side) with 16 contexts on eight
instruments. ``auction_core_iceberg`` and ``auction_core_iceberg_deep``, also in
the auction group, run ``match_auction`` and ``match_auction_deep`` with 40%
and 50% of the call books' orders entered as icebergs of display 1 to 6. They
gave 44 and 55 refreshes, 18 and 27 of them moved to the tail, and 33 and 40
hidden-pass fills (``make test TESTS=auction_core_*``).

The uncross time is counted from the core cycle in which the INSTR_PHASE
starts at the core to the auction record at the core's output, for the
directed books, one uncross at a time and without enable gaps. In
``match_auction_deep`` the deepest book, 118 occupied levels, took 274 cycles,
and no book took more than 58 cycles above two cycles per occupied level. In
``match_auction_time`` no book took more than 52 cycles above two per level,
and in ``match_auction_full`` the book of 960 levels, crossed at every
position, took 1,962 cycles (``make test TESTS=match_auction_*``). The take
at the dispatcher, three cycles before the start, and the path from the core's
output to the market data port are not in these figures.

At the top, the tests of ``dv/tests.d/top_auction.list`` count from the take
of the phase command to the first beat of the auction record on the market
data port. ``top_auction_levels_100`` took 253 cycles for 100 occupied levels
against its limit of 400 (``make test TESTS=top_auction_levels_100``).

Limits
======

The walk serves one uncross at a time. When several instruments uncross
together, each waits for the walks ahead of it, so its uncross time grows by
theirs.

The fills run at five cycles or more per step, with a step for each order read
and each fill, so an uncross with many fills holds its instrument for several
times longer than its search. Other instruments are not held, because they
issue in the cycles between the walk's steps.

``make synth SYNTH_RUNS=lme_match`` of the core with the auction unit, before the
pro-rata changes were merged, gave
199,067 cells and 464 macros, and +61 ps on the layout estimate. With an ideal
clock the worst path, -1,362 ps, runs from the execute stage's context index
through the issue stage to the order store's read address, where one
unbuffered gate drives 64 macro address pins. A run one change earlier, before
the walk read the order records it writes, had its ideal-clock worst path
(-1,360 ps) starting at the reader's request instead. The shipped builds were
not synthesized again.

``make synth SYNTH_RUNS=lme_auction_walk`` synthesizes the walk with its reader,
search and fill cursors alone. Before the cut level's two passes it gave 38,207
cells and +3 ps on the layout estimate, with the worst ideal-clock path
(-130 ps) from a cursor's quantities through the fill's compare to the volume
left to trade. With them it gave 41,199 cells and +3 ps, and the five worst
ideal-clock paths (-178 ps) lay in the price search, which the change did not
touch, so the fill's paths were not among them. Between runs of unchanged
search logic its worst ideal-clock path moved between -113 ps and -178 ps.

With exact level quantities it gives 47,633 cells and +16 ps on the layout
estimate. The price search's level terms are 50 bits where they were 32: the
decision's four-term add (53 bits), the adds of S_low and B_high (50 bits), of
D (51 bits) and of the two imbalances (51 bits), and the zero tests of the
same-run check. The fill cursors compare a 50-bit level total with the volume
left, and take fills off the 50-bit total and shown aggregate with the level
sums of the matching core (``level_less`` and ``level_offset``), which add
the low 32 bits and choose the high bits among candidates formed from the
level alone, so a fill's level update stays one select behind a 32-bit add.
The worst path on the estimate (+16 ps) and the five worst ideal-clock paths
(-93 ps) start at D in the price search and pass through the decision. A run with plain 50-bit subtractions in the fill cursors instead put
its worst path (+10 ps) from the fill's chunk register through the cut
level's shown aggregate.

The mutant table holds six rows of the price search (M038 to M043, test
``auction_random``), four of the fill cursors and the reader (M044 to M047,
test ``match_auction``) and two of the fill cursors' refresh (M099 and M100,
test ``auction_walk_iceberg``). All but M038 were killed. M038 sets the reset
value of the high cursor's end flag to one. The flag is cleared in every
enabled cycle in which the search is idle, so it is always zero when a search
starts, and the fault cannot be seen at the ports. It survives its test and is
proved equivalent from reset, as the mutant survivors document describes.
