===========================================
Pro-rata allocation unit (lme_alloc_prorata)
===========================================

The pro-rata allocation unit computes how an aggressor's quantity is divided
among the orders of one price level in the pro-rata build. The core hands it a
level (head order, order count, top-order bit) and the aggressor's quantity,
self-trade group and mode, and the unit returns one allocation entry for every
resting order that receives quantity or a self-trade cancel, in the time order
of the level. Orders whose fill is zero produce no entry, so the core spends
no step on them.

The unit keeps its own mirror of the order store: the remaining quantity and
self-trade group of every order, and its next link. The mirror is written with
the core's own order-record and next-link writes, so it always holds what the
core has written. It is read by the unit alone, at one order per cycle.

Units
=====

==============================  ==============================================================
module                          contents
==============================  ==============================================================
``lme_alloc_prorata``           mirror RAMs, multiply stage, share divider, level queue,
                                output queue, stall
``lme_alloc_prorata_scan``      level requests, the count pass and the decision, the reads of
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
i_flush            in   1              drop every request, pass and entry; the mirror is kept
i_ord_wr           in   1              order-record write of the core
i_ord_index        in   ORDER_W        its index
i_ord_leaves       in   32             the record's remaining quantity
i_ord_group        in   16             the record's self-trade group
i_next_wr          in   1              next-link write of the core
i_next_index       in   ORDER_W        the order whose link is written
i_next_link        in   ORDER_W        the new next order
o_hold             out  1              a mirror write buffer is filling; the core must stop issuing
i_req_valid        in   1              level request
o_req_ready        out  1              request taken
i_req_head         in   ORDER_W        head order of the level
i_req_count        in   ORDER_W+1      orders in the level, at least 1
i_req_top          in   1              the head is the level's top order
i_req_chain        in   1              the level follows the previous request of the same aggressor
i_req_qty          in   32             aggressor quantity Q, used when i_req_chain is low
i_req_group        in   16             aggressor self-trade group, 0 for none
i_req_mode         in   stp_mode_e     aggressor self-trade mode
i_req_min_alloc    in   32             minimum allocation of the instrument
i_req_tag          in   TAG_W          returned with every entry of the level
o_valid            out  1              allocation entry
i_ready            in   1              entry taken
o_rest_valid       out  1              the entry names a resting order
o_index            out  ORDER_W        the resting order
o_fill             out  32             quantity filled
o_leaves           out  32             the order's remaining quantity after the fill, 0 on a cancel
o_rest_cancel      out  1              the resting order is cancelled (SELF_TRADE)
o_agg_cancel       out  1              the aggressor's remainder is cancelled (SELF_TRADE) and it stops
o_agg_rem          out  32             aggressor quantity left after this entry
o_prev_valid       out  1              the order has an earlier order in the level
o_prev             out  ORDER_W        that order, after the removals of earlier entries
o_next_valid       out  1              the order is not the tail
o_next             out  ORDER_W        the next order
o_level_end        out  1              last entry of the level
o_tag              out  TAG_W          the request's tag
=================  ===  =============  ==============================================================

A request that has not been taken may be withdrawn or changed. The core does
so when its walk ends, and when the level at the head of its walk queue turns
out to be a level of one order that it fills itself.

An entry with ``o_rest_valid`` low and ``o_agg_cancel`` low is a void entry. It
is the only entry of a chained level that the aggressor never reaches, because
it ended in an earlier level. Every output comes from a register of the output
queue.

The neighbours let the core unlink an order from the middle of its level
without reading its links. An order that is filled out or cancelled leaves the
level, so the previous order of a later entry is the last earlier order that
stays. The core writes the next link of ``o_prev`` (or the level's head) and
the previous link of ``o_next`` (or the level's tail).

Passes
======

Each pass starts at the head and follows the next links, reading the mirror at
one order per cycle. A read returns in the next cycle and its next link is the
following read address.

================  =============================================================================
pass              what it does
================  =============================================================================
count             Adds the remaining quantities of the eligible orders other than the top order
                  (T), takes the top order's quantity, counts the orders of the aggressor's
                  group under cancel oldest, and under cancel newest or cancel both stops at
                  the first order of the group.
sum               Runs every eligible order through the divider and adds the shares after the
                  minimum allocation. It is skipped when Q' is at least T.
emit              Runs the same orders through the divider again and gives each its fill: the
                  top order min(Q, q), every other order its share plus its part of the rest,
                  taken in time order. Emits an entry for every nonzero fill and every
                  self-trade cancel.
================  =============================================================================

Between the count pass and the next pass the unit takes one decision cycle.
It forms Q' = Q - min(Q, q_top), decides whether Q' covers T, and works out the
aggressor's quantity after the level, Q' - T when Q' covers T and 0 otherwise.
A chained request uses that value as its Q, so the next level's count pass can
start before the emit pass of this level has left the divider. The level's
parameters wait in a four-entry level queue for the emitter.

The emit pass ends early, at the entry that leaves the aggressor with nothing
and no group order still to cancel. The emitter then drops the rest of the
level's entries still in the pipeline, and the scan stops feeding that level one
cycle later. Every entry and level carries a 6-bit level number for this. At
two cycles a level, the number does not wrap while an entry of a level is
still in the divider.

A level of one order needs no count pass. Its order takes min(Q, q), which is
also its share plus the rest, or its group's action, so the scan reads it once
and pushes the level's parameters with the entry. The scan takes the next
request in the cycle its last pass ends, so single-order levels pass at one
every two cycles.

Entries of a level that Q' covers, single-order levels included, bypass the
divider and go from the multiply stage straight to the emitter. Only a level
that needs shares uses the divider, and such a level uses up the aggressor, so
no later level of the same aggressor can overtake it. A divider entry that
meets a bypass entry is a dropped entry of an earlier level, and the bypass
entry goes first.

Arithmetic
==========

The total T is ORDER_W + 32 bits wide (50 bits at 256K orders), so a level
total above 2\ :sup:`32` - 1 is exact. The product Q' x q is 64 bits, made in
one registered multiply stage. The share floor(Q' x q / T) comes from an
``lme_div`` instance with a 64-bit dividend, a divisor of T's width, a 32-bit
quotient and one quotient bit per stage, so it accepts one division per cycle
and answers 33 cycles later. Q' < T whenever the divider's result is used, so
the share is below q and the quotient cannot overflow.

Flow control
============

The scan, the multiply stage, the divider and the emitter advance together
under one enable. The enable drops when ``i_core_en`` is low and when the
output queue (eight entries) holds six or more, so an entry already in the
emitter always finds room. The scan issues no mirror read while ``o_hold`` is
high. Both mirrors are ``lme_ram_pdp`` wrappers, whose write buffers take the
core's writes while the scan reads.

Latency and cost
================

Measured by ``prorata_cost`` (``make test``) on a level of 200 orders with the
enable always high:

======================================  ==================================================
case                                    cycles
======================================  ==================================================
request to first entry, shares needed   440 (count 200, sum 200, decision and pipeline 40)
request to last entry, full level       405 (count and emit, no sum pass, no divider)
entries of one level, once started      one per cycle
level where most shares are zero        2.20 per order, request to last entry
======================================  ==================================================

The scan costs one cycle per order and pass: two for a level that Q' covers,
and two to three for a level that needs shares, depending on how far into the
level the last nonzero fill lies. The unit emits one entry per cycle, so the
core's step rate decides the spacing of the fills.

Verification
============

The testbench ``tb_lme_alloc_prorata`` acts as the core. It keeps a book of six
levels, writes the mirror as the core would, sends chains of one to three
levels per aggressor and applies every entry it takes to its book and to the
mirror, so later levels see the fills of earlier ones. It computes the
expected entries of every level itself from the rules of the pro-rata build,
in 64-bit arithmetic, and checks every field of every entry, the neighbours
against its own linked list included. It draws random enable and ready gaps.
The tests are listed in ``dv/tests.d/prorata.list``.

===================  ==================================================================
test                 contents
===================  ==================================================================
prorata_edges        every share zero, every share below the minimum, Q equal to T and
                     one below it, a single order, totals past 32 bits, each self-trade
                     mode with the group at the head, inside the level and absent, an
                     aggressor that ends or stops before a chained level
prorata_random_1..3  random levels of 1 to 24 orders, one in eight of 40 to 100 so that
                     an early end stops the scan within a pass, quantities from 1 to near
                     2\ :sup:`32`, random groups, modes and minimum allocations; one at
                     4,096 orders and one from a random initial state
prorata_cost         the latency and cost figures above
===================  ==================================================================

In ``prorata_random_2`` and ``prorata_random_3`` one aggressor in seven or ten
is cut short after a random number of entries, its later requests are
withdrawn, and the unit is flushed. No entry may appear after the flush, and
the next aggressor is checked against the book as the entries taken so far
left it. Every test also checks that a request is taken in the first enabled
cycle after reset.

Limits
======

Synthesis of the unit alone at its default size of 32,768 orders
(``make synth SYNTH_RUNS=lme_alloc_prorata``) gives 36,589 cells, 9,675
registers and 48 memory macros for the two mirrors, and meets the 320 MHz
clock on the layout estimate with 0 ps to spare. With an ideal clock the worst
path is 406 ps short. It runs from the emitter's sum of the shares through the
entry's fill and the end-of-level decision to the pop of the level queue.
No layout of the unit was made.

The unit serves one level request at a time, and the core must send the levels
of one aggressor in order with nothing between them, because a chained request
takes its Q from the previous request. The core therefore gives the unit to one
aggressor at a time and flushes it when that aggressor's walk ends.

The count pass runs for every level of more than one order, because the
core's level record holds a 32-bit quantity that cannot give T for a level
above 2\ :sup:`32` - 1. Such a level of N orders therefore costs at least 2N
cycles of scan even when the aggressor takes only its top order.
