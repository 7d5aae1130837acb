============================================
Pro-rata allocation unit (lme_alloc_prorata)
============================================

The pro-rata allocation unit divides an aggressor's quantity among the orders
of one price level in the pro-rata build, on their shown quantities. The core
sends it only a level whose shown pass is divided, because the aggressor's
quantity is below the level's shown aggregate, and that holds more than one
order. A shown pass taken whole, every hidden pass and a level of one order
are filled by the core in time order as in the price-time build (see the
matching core document). The core hands the unit the level (head order, order
count, top-order bit and exact shown aggregate) and the aggressor's quantity,
self-trade group and mode, and the unit returns one allocation entry for every resting order that
receives quantity or a self-trade cancel, in the time order of the level at
the aggressor's arrival. Orders whose fill is zero produce no entry, so the
core spends no step on them.

The unit keeps its own mirror of the order store: the shown quantity and
self-trade group of every order, a flag that the order has hidden quantity
(remaining above shown), and its next link. The mirror is written with the
core's own order-record and next-link writes, so it always holds what the core
has written. It is read by the unit alone, at one order per cycle.

The core holds two instances, so two aggressors of different instruments are
allocated at once, each with its own mirror.

Units
=====

==============================  ==============================================================
module                          contents
==============================  ==============================================================
``lme_alloc_prorata_pkg``       request, order kind and allocation entry types
``lme_alloc_prorata``           mirror RAMs, multiply stage, the two share dividers, level
                                queue, output queue, stall, flush
``lme_alloc_prorata_scan``      the request, the count pass, the decision, the reads of
                                every pass
``lme_alloc_prorata_emit``      sum of the shares, fills, self-trade cancels and neighbours of
                                every entry
==============================  ==============================================================

Ports
=====

=================  ===  =============  ==============================================================
port               dir  width          meaning
=================  ===  =============  ==============================================================
i_core_en          in   1              advance enable of the core domain
i_flush            in   1              drop the request, every pass and every entry; the mirror is
                                       kept
i_ord_wr           in   1              order-record write of the core
i_ord_index        in   ORDER_W        its index
i_ord_shown        in   32             the record's shown quantity
i_ord_hidden       in   1              the record's remaining quantity is above its shown quantity
i_ord_group        in   16             the record's self-trade group
i_next_wr          in   1              next-link write of the core
i_next_index       in   ORDER_W        the order whose link is written
i_next_link        in   ORDER_W        the new next order
o_hold             out  1              a mirror write buffer is filling; the core must stop issuing
i_req_valid        in   1              level request
o_req_ready        out  1              request taken
i_req              in   alloc_req_t    the level and the aggressor (below)
i_ready            in   1              entry taken
o_entry            out  alloc_entry_t  allocation entry (below), with its valid bit
=================  ===  =============  ==============================================================

=============  ======  ==============================================================
field          width   meaning
=============  ======  ==============================================================
head           18      head order of the level (the low ORDER_W bits are used)
count          19      orders in the level, at least 1
top            1       the head is the level's top order
shown          50      the level's shown aggregate S, exact
qty            32      aggressor quantity Q at the level, not 0, below S
group          16      aggressor self-trade group, 0 for none
mode           2       aggressor self-trade mode
min_alloc      32      minimum allocation of the instrument
=============  ======  ==============================================================

``alloc_entry_t`` is sized for the largest build, as ``alloc_req_t`` is, and a
unit leaves the order index bits above ``ORDER_W`` at zero. The matching core
uses the same type for the entry it takes (``alloc_t`` in ``lme_match_pkg``
names it).

=============  ======  ==============================================================
field          width   meaning
=============  ======  ==============================================================
valid          1       an entry is offered
rest_valid     1       the entry names a resting order
index          18      the resting order
fill           32      quantity filled, at most the order's shown quantity
leaves         32      the order's shown quantity after the fill, 0 on a cancel
rest_cancel    1       the resting order is cancelled (SELF_TRADE)
agg_cancel     1       the aggressor's remainder is cancelled (SELF_TRADE) and it stops
prev_valid     1       the order has an earlier order in the level
prev           18      that order, after the removals of earlier entries
next_valid     1       the order is not the tail
next           18      the next order (below)
level_end      1       last entry of the level
=============  ======  ==============================================================

The neighbours let the core unlink an order from the middle of its level
without reading its links. An order that is filled out or cancelled leaves the
level, so the previous order of a later entry is the last earlier order that
stays. The core writes the next link of ``prev`` (or the level's head) and
the previous link of ``next`` (or the level's tail). Every field comes from a
register of the output queue. The entry carries no remaining quantity of the
aggressor, which the core keeps itself, and no total of the resting order,
which the core reads from the order record.

A fill that uses the whole shown quantity of an order with the hidden flag set
is a refresh: the core gives the order min(D, remaining) as its new shown
quantity and moves it behind the level's tail. Every order met before it has
then left its place, so a refreshing order is always the head and its entry
has no ``prev``. The orders that refresh follow the tail at arrival in the
order of their refreshes, so the entry of that tail names the first of them
as ``next`` when there is one. The unit keeps that order for the level in the
emitter. When the tail at arrival refreshes with no earlier refresh, its entry
has no ``next``, and the order stays where it is, alone at the level.

Passes
======

Each pass starts at the head and follows the next links, reading the mirror at
one order per cycle. A read returns in the next cycle and its next link is the
following read address. The mirror's data arrive late in the cycle, so the
scan registers them before any sum or product: the entry it sends on goes
through an entry register ahead of the multiply, the count pass adds a
quantity to its sums a cycle after the read, and the head's read of a level
without a group only registers the top order's quantity. Every pass ends at
the tail at arrival, from the order count of the request, so the orders that
refresh behind it while the emit pass runs are never read again. Every
quantity q below is a shown quantity.

================  =============================================================================
pass              what it does
================  =============================================================================
count             Only for an aggressor with a self-trade group. Adds the shown quantities of
                  the eligible orders other than the top order (T), keeps the largest of them,
                  takes the top order's quantity, counts the orders of the aggressor's group
                  under cancel oldest, and under cancel newest or cancel both stops at the
                  first order of the group.
sum               Runs every eligible order other than the top order through a divider and
                  adds the shares after the minimum allocation. It is skipped when Q' is at
                  least T and when every share is zero.
emit              Gives each order its fill: the top order min(Q, q), every other order its
                  share plus its part of the rest, taken in time order. Emits an entry for
                  every nonzero fill and every self-trade cancel, and notes the first
                  refresh of the level.
================  =============================================================================

An aggressor without a self-trade group makes every order eligible, so T is
the shown aggregate S of the request less the head's shown quantity when the
head is the top order. Such a level has no count pass. Its sum pass starts at
the head as soon as the request is taken, and the decision runs beside it. The
cycle after the head's read forms Q' = Q - min(Q, q_top) and T, and bounds the
largest quantity of the other orders by T less one lot for each of them but
one. Two cycles later the unit pushes the level's parameters to the level
queue and decides. When Q' covers T, or when Q' times the bound is below T so
that every share is zero, the sum pass is dropped and an emit pass starts at
the head. The divider entries of the dropped pass are then stale. The bound
catches a level of one-lot orders and an aggressor that the top order fills.
For other levels whose shares are all zero, the sum pass runs and gives zero
shares.

With a group, the count pass comes first, and three decision cycles follow
once its last quantity is added. The first forms Q' and decides whether Q'
covers T. The second multiplies Q' by the largest quantity q_max of the count
pass, and the third compares the product with T. When Q' x q_max < T, every
share is zero, so the emit pass follows at once and gives Q' in time order.
Otherwise the sum pass runs. In both cases the level's parameters then wait in
the level queue for the emitter.

The emit pass after a sum pass reads the head in the cycle in which the sum
pass's last read returns, and runs every order through the divider again,
right behind the sum pass, so the emitter has every share of the sum before it takes the first
emit entry. A sum pass does not send the top order into the pipeline, since
the top order takes no share.

The emit pass ends early, at the entry that leaves the aggressor with nothing
and no group order still to cancel. The emitter then drops the rest of the
level's entries still in the pipeline, and the scan stops feeding that level
one cycle later. Every entry and level carries a 6-bit level number for this,
which the scan moves on when it takes a request.

A level of one order needs no count pass. Its order takes min(Q, q), which is
also its share plus the rest, or its group's action, so the scan reads it once
and pushes the level's parameters with the entry.

Entries of a level that Q' covers, or whose shares are all zero, bypass the
divider and go from the multiply stage straight to the emitter. A divider
entry that meets a bypass entry is stale and the bypass entry goes first. It
is either a dropped entry of an earlier level that ended early, or an entry of
a sum pass that the decision of a level without a group dropped.

A request is taken once the scan is idle and the emitter has finished every
earlier level, so a request that follows an early end is taken a cycle after
the scan stops. The wait for the emitter keeps the entries of a level that
skip the divider from overtaking those of an earlier level that are still in
it, and it keeps the level queue empty when a request is taken, so the level
of an aggressor without a group is always pushed at once. A request taken
while the scan is idle has its head read in the same cycle. A request is only
taken whole: it cannot be withdrawn once ``o_req_ready`` has been seen with
``i_req_valid``.

Arithmetic
==========

The total T is ORDER_W + 32 bits wide (47 bits at 32,768 orders), so it holds
the shown quantities of every order of the build exactly. From the request it
is the low bits of the 50-bit S, whose upper bits are then zero (assertion
``a_shown_fits``). The product Q' x q is 64 bits. The multiply stage takes q
from the entry register and Q' and T from the scan's registers, and registers
the two 48-bit products of Q' with the lower and upper halves of q. The
divider's input stage adds them. Q' and T are read at the multiply rather than
kept in the entry register because a level without a group sets them in the
cycle after the head's read, in which the next order's entry leaves the scan.
The narrow flag (Q' below 2\ :sup:`16`) is formed there as well.

The share floor(Q' x q / T) comes from one of two ``lme_div`` instances, both
with a divisor of T's width and two quotient bits per stage, each stage
comparing the partial remainder with T, 2T and 3T side by side. Each compare
is split into carry-select halves (``CARRY_SELECT``), so the longest carry
chain of a stage spans about half the trial. The share is
below Q', so a level whose Q' is below 2\ :sup:`16` uses the narrow divider,
with a 48-bit dividend and a 16-bit quotient, which answers 9 cycles after
its input. Every other level uses the wide divider, with a 64-bit dividend and
a 32-bit quotient, which answers after 17 cycles. Both accept one division per
cycle. All entries of a level go through the same divider, because Q' is fixed
for the level. An entry of the wide divider that meets one of the narrow
divider is a stale entry of an earlier level, since the next level is only
taken once the emitter has finished, and the narrow entry goes first. Q' < T
whenever a divider's result is used, so the share is below q and the quotient
cannot overflow. The dividers' overflow flags are left unconnected.

The zero-share check forms Q' x q_max (or Q' times the bound) the same way,
from half products registered a cycle ahead, and takes the sign of the
three-term sum Q'q_low + Q'q_high x 2\ :sup:`16` - T.

Flow control
============

The scan, the multiply stage, the dividers and the emitter advance together
under one enable. The enable drops when ``i_core_en`` is low and when the
output queue (eight entries) holds six or more, so an entry already in the
emitter always finds room. The level queue holds two levels, one more than
the wait for the emitter lets in. The scan issues no mirror read while ``o_hold`` is
high. Both mirrors are ``lme_ram_pdp`` wrappers, whose write buffers take the
core's writes while the scan reads.

A flush is taken at an enabled edge with ``i_flush`` high. It empties the
scan, the multiply stage, the dividers, the emitter and both queues through
their own clear inputs, at that edge, while the reset tree carries
``i_rst_n`` alone. No request is taken in the flush cycle, and the unit takes
one in the next enabled cycle.

Use in the core
===============

``lme_match_prorata`` holds the two units and gives each to one aggressor for
one level. A walk's levels reach its queue of three slots loaded (level record
read) ahead of its fills. The level whose shown pass is divided is the first
loaded level whose shown aggregate exceeds what the levels ahead of it leave
of the aggressor's quantity. The compares of the quantity with a level's
shown aggregate and total are exact, on the 50-bit sums of the level record,
and the request carries the record's shown aggregate. An aggressor without a
self-trade group passes a level ahead of it only when its quantity covers that level's total, in both
passes, so the quantity for the request is its remaining quantity less those
totals, and the request is sent as soon as the level is loaded. A level ahead
whose total the quantity does not cover ends the aggressor in its hidden pass,
and no level after it is requested. The scan then runs beside the core's
fills of the levels ahead. With a group, self-trade cancels make that quantity
unknown until the level is the current one, and the request waits for that.

One request a cycle is picked by round robin among the contexts that have
one and own no unit, and registered. In the next cycle the first free unit
takes it, if its context still holds the level in its queue. A unit is
released, and flushed, when its owner executes the level's last entry or its
walk ends. A unit that takes a request in the cycle in which its context
leaves the walk is flushed at once. The number of units is the local
parameter ``LANES`` of ``lme_match_prorata``, and the lane logic and its
assertions follow it. Each unit's ``o_entry`` goes to the issue stage as it
is, with ``valid`` set by the issue that takes it.

Whether the current level's shown pass is divided is decided by the step that
makes it the current level, from the level record and the remaining quantity
at that moment, and registered per context, so the quantity compare stays off
the issue stage's path. The decision is kept through the level's fills,
because a refresh raises the shown aggregate again, and is cleared by the
level's last entry. The unit's decision, made ahead from the quantity that the
levels before it leave, agrees with it (assertion ``a_unit_level_divided``).

A divided shown pass normally ends the aggressor at the level. Under cancel
oldest, the orders of the aggressor's group can bring the shown aggregate
above Q while Q' still covers T. The unit then gives every eligible order its shown
quantity in time order, which are the fills of a shown pass taken whole, and
the aggressor keeps quantity after the last entry. If the level then still
holds orders, they are the icebergs that refreshed, and the core takes the
hidden pass over them itself before the next level. Releasing the unit at the
last entry keeps the two fills of such an order on separate paths. The core
also clears the level's top-order bit when the top order refreshes, as when it
leaves.

The level record's total and shown aggregate are exact (50 bits), so a level
is taken whole exactly when Q covers S, whatever its size. A level whose shown
aggregate is above 2\ :sup:`32` - 1 is always divided, because Q has 32 bits.
The count pass of an aggressor with a group, and the request's S for one
without, give the unit the same exact T.

Latency and cost
================

The figures below were measured with ``make test`` on the tree before the
exact totals, the skipped count pass and the faster dividers (before), on the
tree with them (after), and with the entry register and the registered head
and count data added to them (now). ``prorata_cost`` runs a level of 200
orders with the enable always high and no self-trade group. The sparse level
has orders of 1 to 1,000 lots against 20, so every share is zero but the bound
from T does not show it.

====================================================  ===========  ===========  ===========
case                                                  before       after        now
====================================================  ===========  ===========  ===========
``prorata_cost``, request to first entry, shares      442          221          221
``prorata_cost``, request to last entry, shares       641          420          420
``prorata_cost``, request to last entry, Q' covers T  406          207          208
``prorata_cost``, sparse level, cycles an order       1.04         1.06         1.06
``match_prorata_shares``, first fill, 100 orders      252          123          123
``match_prorata_shares``, first fill, 60 orders       172          83           83
``match_prorata_mixed``, every share zero             2.07 (7)     2.00 (2)     2.00 (2)
``match_prorata_mixed``, every order a share          2.97 (61)    2.00 (2)     2.00 (2)
``match_prorata_mixed_deep``, every share zero        2.00 (2)     2.00 (2)     2.00 (2)
``match_prorata_mixed_deep``, every order a share     2.00 (2)     2.00 (2)     2.00 (2)
====================================================  ===========  ===========  ===========

The entry register adds a cycle to every entry, and the head read in the
cycle that takes a request gives it back when the scan was idle. A level that
Q' covers, without a group, also waits a cycle more for its decision, because
Q' and T are formed a cycle after the head's read.

The first fill of ``match_prorata_shares`` is counted from the aggressor's
start at the core, whose head step issues in the next cycle. The figures of
``match_prorata_mixed`` are cycles a fill beyond the first, with the largest
gap in parentheses, over four levels of 8 orders (40 in the deep test) taken
whole and then a level taken in part, of 40 one-lot orders against 39 lots or
30 orders of 10 lots against 299. The target is 2 cycles a fill. Entries of a
level come out at one a cycle once started, and the core takes one every two
cycles.

On a level of N orders that needs shares and whose aggressor has no group,
the first entry comes about N + 21 cycles after the request on the wide
divider (``prorata_cost``), and 8 cycles sooner on the narrow one, whose
latency is 9 cycles against 17. The core sees that less what the sum pass
overlapped with the fills of the levels ahead. With a
group the count pass comes first, which adds N and the three decision cycles.
The sparse level costs a few cycles more than before, because its sum pass
must end before the emit pass, where the count pass's own zero check used to
skip the sum pass. At the top level (``top_prorata_first_fill`` and
``top_prorata_first_fill_small``, ``make test``), the first fill report of a
level of 100 orders that needs shares leaves 118 cycles after the aggressor's
ack in both builds, against 4 on the same level taken whole. Before these
changes the reduced build gave 247. With the entry register the reduced build
gives 118 again, and ``top_prorata_first_fill`` was not run with it.

With icebergs, a shown pass taken whole and the hidden pass after it are the
core's own fills, one every two cycles. On a level of 8 icebergs of shown 5
and total 50, a buy of 60 makes 9 fills over 16 cycles and a buy of 500 makes
16 fills over 30 cycles, 2.00 cycles a fill beyond the first in both, and a
divided shown pass of the same level fills at 2.00 once its first entry is
out (``match_prorata_iceberg``, ``make test``). The same test sweeps a level
of four icebergs passed in both passes into a divided level of 10 orders: 18
fills over 44 cycles, with a gap of 12 cycles where the divided level starts
(83 cycles and a gap of 51 before). That gap is printed and not judged,
because the level ahead holds only four orders, whose fills are shorter than
the divided level's sum pass and divider.

Verification
============

The testbench ``tb_lme_alloc_prorata`` acts as the core. It keeps a book of six
levels, writes the mirror as the core would, sends one level per aggressor
and applies every entry it takes to its book and to the mirror, so later
requests see the fills of earlier ones. It computes the expected entries of
every level itself from the rules of the pro-rata build, in 64-bit arithmetic,
and checks every field of every entry, the neighbours against its own linked
list included. Its book holds icebergs as well: it refreshes an order whose
shown quantity an entry uses up, moves it to the tail with the link write the
core would make, and clears the top bit when the head refreshes, so the
neighbours it checks are those of the book after the refreshes. It draws
random enable and ready gaps. Every request carries the shown aggregate of its
level in the book. The testbench counts the divided levels without a group,
those among them whose shares the bound from T shows zero and those with Q'
below 2\ :sup:`16`, and ``prorata_edges`` fails unless it has seen two levels
zero by the bound and levels on both dividers. The tests are listed in
``dv/tests.d/prorata.list``.

======================  ==================================================================
test                    contents
======================  ==================================================================
prorata_edges           every share zero, by the bound from T (one-lot orders, an aggressor
                        within the top order) and not, Q' x q equal to T for the largest
                        order and one below, with and without a group, Q' at 2\ :sup:`16`
                        and above, every share below the minimum, Q equal to T and
                        one below it, a single order, totals past 32 bits, each self-trade
                        mode with the group at the head, inside the level and absent, an
                        aggressor that ends inside the level followed at once by the next
                        request, and a group order under cancel oldest that leaves
                        quantity after the level
prorata_random_1..3     random levels of 1 to 24 orders, one in eight of 40 to 100 so that
                        an early end stops the scan within a pass, quantities from 1 to near
                        2\ :sup:`32`, random groups, modes and minimum allocations; one at
                        4,096 orders and one from a random initial state
prorata_cost            the latency and cost figures above
prorata_en_edge         as ``prorata_random_2``, with the enable changed at the rising edge
                        as the core controller's register drives it, and a flush after
                        two aggressors in five
prorata_iceberg         8 icebergs of shown 5 and total 50 divided by a buy of 37 (five
                        refresh to the tail) and again by 11 and 3; the top order
                        refreshing, after which the next request carries no top bit as
                        the core clears it, and a top order filled in part; the tail at
                        arrival after refreshes, whose next is the
                        first order moved; the same 8 icebergs against 60 and against 500,
                        where the unit gives every order its shown quantity and all eight
                        refresh; under cancel oldest a group order at the tail cancelled
                        after a refresh and an iceberg left alone refreshing in place;
                        cancel both behind an iceberg; 200 random levels of up to 30
                        orders, 60% icebergs, each against a quantity below its shown
                        aggregate and then against a random one
prorata_iceberg_random  random levels as above with 40% of their orders icebergs, with
                        enable and ready gaps and a flush after one aggressor in ten
======================  ==================================================================

The matching core's testbench ``tb_lme_match`` runs the pro-rata build with
icebergs as well. Its model divides a shown pass on shown quantities when the
aggressor's quantity is below the level's shown aggregate, takes it whole in
time order otherwise, refreshes icebergs behind the tail, clears the top bit
on a refresh and follows a pass that leaves quantity with the hidden pass, and
it checks every report, market data record and unlink of the core.

Its pro-rata iceberg tests are in ``dv/tests.d/match.list``:

==============================  ============================================================
test                            contents
==============================  ============================================================
match_prorata_iceberg           the cases and figures above, the top order refreshed in a
                                divided pass, and in a shown pass taken whole followed by a
                                divided pass with no top order, and cancel oldest leaving
                                quantity after a divided pass, which the hidden pass takes
match_prorata_iceberg_cases     the price-time build's directed iceberg cases in this build
match_prorata_iceberg_sweep     the price-time build's iceberg sweep and lone iceberg of
                                1,000,000 with D = 1 (two fills, two cycles apart)
match_prorata_iceberg_random_1  random traffic with 30% of new orders icebergs, 60 levels
                                divided by shares
match_prorata_iceberg_random_2  the same with 50% and eight contexts, 36 levels divided
==============================  ============================================================

In ``prorata_random_2`` and ``prorata_random_3`` one aggressor in seven or ten
is cut short after a random number of entries and the unit is flushed. No
entry may appear after the flush, and the next aggressor is checked against
the book as the entries taken so far left it. Every test also checks that a
request is taken in the first enabled cycle after reset.

Limits
======

Synthesis of the unit alone at its default size of 32,768 orders (``make synth
SYNTH_RUNS=lme_alloc_prorata``) gives 39,447 cells, 7,381 registers and 48
memory macros for its quantity and link mirrors, in 166,820 um2, and meets the
320 MHz clock on the layout estimate with 29 ps to spare. With an ideal
clock, before the synthesis tool's repair, the worst path is 310 ps short,
from the scan's remaining quantity into the half product of Q' x q. The tool
trades spare time for area, so the unit's paths come out within a few tens of
picoseconds of each other whatever their depth, and this figure does not rank
the stages.

The emitter forms an order's fill from one compare, whether the rest is below
the order's room, beside the sums of both outcomes, and does so for the share
and for a zero share, so that the minimum allocation only selects. Alone at a
1,600 ps clock, the stage met the estimate with 4 ps to spare, where the
earlier form of five carry chains in a row missed it by 257 ps (a synthesis
run by hand, not a make target). The tree before this form gave 39,653 cells
and 113 ps to spare on the unit.

The mirror's macros deliver their data late in the cycle, which matters most
in a full build. Without the entry register, the reduced futures build of
``make pnr`` missed the clock by 345 ps on the layout estimate of its
synthesis, on a path from the quantity mirror's read through the scan into
the half product of Q' x q. The read data now reach a register through at
most a select, with two exceptions: the compare of the order's self-trade
group with the aggressor's, which sets the order's kind and can stop the
count pass, and the next link, which is the following read address. ``make
pnr`` was not run again with the entry register.

The tree before the carry-select divider stages gave 35,078 cells, 7,359
registers, 166,367 um2, 75 ps to spare and 350 ps short with an ideal clock.
Its latest paths were the half product of Q' x q_max and the radix-4 stages of
both dividers, all within 4 ps of each other, and a stage's longest path ran
through 45 to 46 full adders in a row. The split adds 4,575 cells and 435 um2. The
RTL holds the same registers in both trees, and the 22 more register cells
are bits of the dividers that synthesis merged with others or removed as
constant in the earlier tree.

The tree before the entry register gave 35,418 cells, 7,280 registers,
166,391 um2 and 76 ps to spare, and 264 ps short with an ideal clock, from
the scan's peak register. The tree before the radix-4 dividers gave 38,167
cells, 9,319 registers, 166,861 um2, 5 ps to spare and 275 ps short with an
ideal clock, on the emitter's sum of the shares. A radix-4 stage on the
47-bit T was judged by that run: its three compares with T, 2T and 3T are
side by side, each one carry chain of 49 bits, and the stage ends in a
three-way select of the remainder, which keeps it below the multiply paths
that already met the clock. The radix-4 dividers carry fewer pipeline
registers than the 33 stages of the radix-2 divider, which is where the
registers went.

``lme_match`` at the futures sizes (``make synth
SYNTH_RUNS=lme_match_futures``) gives 405,269 cells and 428 macros, meets the
clock with 25 ps to spare on the layout estimate and is 479 ps short with an
ideal clock. Its latest path runs from the order store's read into the lane
logic of ``lme_match_prorata``, and no path of the allocation unit is among
the latest. Before the skipped count pass and the radix-4 dividers it gave
343,631 cells, +81 ps and -481.82 ps. The core holds two instances, so the
pro-rata build carries twice the unit's figures. No layout of the unit was
made.

The walk queue holds four levels, so a level taken in part is requested once
three levels remain ahead of it, and its sum pass and divider overlap at most
their fills. The request of an aggressor with a self-trade group is sent only
when the level is the current one, so its count pass and sum pass overlap
nothing of its own.

Each unit serves one level at a time. A third aggressor that reaches a level
taken in part waits until a unit is released.

Both units keep a full mirror, so the pro-rata build carries two copies of the
shown quantities, groups, hidden flags and next links.
