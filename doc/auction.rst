==================================
Auction price search (lme_auction)
==================================

``lme_auction`` finds the auction price of a call book. It is handed the
occupied positions of the crossed range, from the best ask up to the best bid,
and reads each of them once. Two cursors take them from the two ends. The low
cursor starts at the best ask and moves up, the high cursor starts at the best
bid and moves down, and the unit decides in each step which cursor takes its
next position. The cursors meet exactly where the imbalance B(p) - S(p) changes
sign, and the price follows from the two positions at the meeting point and
the positions nearest to them. The unit makes one pass over the levels of the
crossed range. Levels outside it are not read, because their executable volume
is zero and a crossed book always has a price with volume above zero.

The unit is in the core domain and changes state only in a cycle with
``i_en`` high.

Price rule
==========

Let c(1) < ... < c(n) be the occupied positions of the crossed range, with
buy quantity b and sell quantity s at each (either may be zero). B is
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
candidates as the distance in price does.

Ports
=====

==============  ===  ============  ====================================================
port            dir  type          meaning
==============  ===  ============  ====================================================
i_en            in   1             advance enable of the core domain
i_start         in   1             start an auction, only while ``o_busy`` is low
i_cross         in   1             with ``i_start``: the best bid is at or above the
                                   best ask, so the cursors are fed
i_ref_pos       in   POS_W         reference position
i_ref_price     in   price_t       reference price
i_low_valid     in   1             next position from the best ask upwards
o_low_ready     out  1
i_low           in   auc_level_t   position, level price, buy and sell quantity, last
                                   (the best bid)
i_high_*        in   as above      next position from the best bid downwards, last at the
                                   best ask
o_busy          out  1             an auction is running
o_done          out  1             one cycle, ``o_result`` holds the price
o_result        out  auc_result_t  position, price, volume, absolute imbalance, surplus
                                   side
==============  ===  ============  ====================================================

A feed carries every occupied position of the crossed range in its order. A
position with levels on both sides comes as one item with both quantities.
The unit stops taking items at the meeting point, so the feeds are dropped
when ``o_done`` rises. Without a cross the result is the reference position
and price with volume, imbalance and side zero.

Volumes are VOL_W = 50 bits (``lme_pkg``), enough for 262,144 orders of
2\ :sup:`32` - 1 each, so no sum of the largest book wraps.

Timing
======

Each cursor has a head register, and a feed transfers into an empty head. A
decision needs both heads and takes one cycle: one three-input add of D and the
two heads' quantities, and its sign. D, S_low and B_high are updated with one
add each, in parallel with the decision. A head refills in the cycle after it
is taken, so the unit takes at most one position every second cycle, the rate
at which the core can read one level per step. After the meeting it spends two cycles on the imbalances and the choice, and
``o_done`` rises in the cycle after that.

Verification
============

``dv/unit/auction/tb_lme_auction.sv`` builds random books of buy and sell
quantities over the ladder, some crossed and some not, some with an empty
side, with quantities from 1 to 4 (to make ties), up to 1,000, or near
2\ :sup:`32` - 1 (to make volumes wider than 32 bits). It feeds the two
cursors as the core would, with random gaps and enable gaps, holding each item
until it is taken. The expected result is computed from the specification
alone: B(p) and S(p) at every occupied position of the whole book, then the
four rules in order. The testbench counts which rule decided each auction and
fails unless every rule and the no-volume case were reached. Eight directed
books reach each rule, a book that does not cross, a one-sided book and an
empty book. A reset falls in the middle of some auctions.

===================  ==========================================================
test                 content
===================  ==========================================================
auction_random       2,000 books, random start state
auction_small_ties   small quantities and few levels, so most prices tie
auction_deep         2,048-tick ladder, up to 600 levels a side
auction_gaps         feed gaps in 70 % and enable gaps in 60 % of cycles
auction_rate         feeds at one level every two cycles, search time checked
===================  ==========================================================

They run with ``make test GROUPS=auction``. In ``auction_rate`` the feeds
stand in for the core's reader and deliver one level every two cycles between
them, a position with both sides costing two levels. The longest search, a book
of 758 occupied levels, took 1,524 cycles from ``i_start`` to ``o_done``, and
the smallest margin to 200 cycles plus two per occupied level was 188 cycles.
These figures are the unit's alone.

The mutant table holds six rows of the unit (M034 to M039). Five were killed by
``auction_random``. M034 sets the reset value of the high cursor's end flag to
one. The flag is cleared in every enabled cycle in which the unit is idle, so
it is always zero when an auction starts, and the fault cannot be seen at the
ports. It survives, and no equivalence proof has been written for it.

Not built
=========

The unit is not connected to the core, so INSTR_PHASE still changes the phase
without an uncross. The parts still to build are:

* the reader, which finds the best bid and ask from the header and bitmap
  words, scans the crossed range from both ends and reads each level through
  the step pipeline (bucket lookup, then level record) to feed the cursors;
* the fills at the auction price with the two cursors over resting orders,
  their reports, level records and unlinks, the auction and phase records, and
  the expiry after the closing uncross;
* the uncrossing context's issue priority, and the reference position and
  price on the INSTR_PHASE command at the core, which ``core_msg_t`` does not
  carry yet;
* call-phase market orders, which pre-trade still refuses with PHASE.

Level records hold a 32-bit quantity, so a level whose orders add up to more
than 2\ :sup:`32` - 1 would hand the unit a wrapped quantity. The testbench
keeps each level within 32 bits.
