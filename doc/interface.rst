=====================================
Lawsonite-ME interface specification
=====================================

Lawsonite-ME is an exchange matching engine with one clock and one synchronous
active-low reset. Normalized order messages enter on one 64-bit AXI4-Stream per
gateway. Every message is sequenced, journaled, checked against the instrument
and participant tables, and then processed in sequence order per instrument by
the matching core. Execution reports leave on one 64-bit AXI4-Stream per
gateway, market data on one 128-bit stream, and every sequenced input on a
256-bit journal stream. A 32-bit AXI4-Lite register file configures the block.

This document specifies what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests. Where the RTL and this
document disagree, the document decides which is fixed.

.. contents::
   :depth: 2

Parameters and builds
=====================

The block has one top, ``lme_top``. The two builds are two parameter sets of it.

==================  ==================================================  ========  ========
parameter           range                                               equities  futures
==================  ==================================================  ========  ========
ALLOC_MODE          0 (price-time) or 1 (pro-rata)                      0         1
NUM_GATEWAYS        2 to 16                                             8         16
NUM_INSTRUMENTS     1 to 4,096                                          512       128
NUM_ORDERS          1,024 to 262,144, power of two                      65,536    32,768
NUM_LEVELS          1,024 to 65,536, power of two                       16,384    8,192
LADDER_TICKS        512 to 8,192, power of two                          2,048     2,048
NUM_PARTICIPANTS    16 to 1,024, power of two                           256       256
NUM_CONTEXTS        4 to 16                                             8         8
HOLD_DEPTH          hold-back queue entries per port, 16 to 512         512       512
PENDING_DEPTH       dispatcher pending buffer entries, 16 to 1,024      256       256
REPORT_DEPTH        report buffer entries per gateway, 16 to 1,024      1,024     1,024
==================  ==================================================  ========  ========

Fixed constants of the design (``lme_pkg``):

=====================  ============  ==========================================================
name                   value         meaning
=====================  ============  ==========================================================
SEQ_D_NS               64            arrival-to-compare allowance D of the late rule
SEQ_W_FALL_CYCLES      8             cycles for which the release window holds after a fall
HOLD_W_MAX_NS          10,000        largest hold-back window W
ROTATE_NS              1,000         rank rotation period
TS_AHEAD_MAX_NS        1,000,000     largest lead of a timestamp over the time input
WORD_TICKS             64            ticks per bitmap word, the unit of ladder moves
=====================  ============  ==========================================================

Ports
=====

All ports are synchronous to ``i_clk``. Every AXI4-Stream port follows the
AXI4-Stream rules: a beat transfers in a cycle with valid and ready both high,
and valid, data and last are held stable while valid is high and ready is low.
Per-gateway signals are packed arrays indexed by gateway.

===================  =====  ==================  ================================================
port                 dir    width               meaning
===================  =====  ==================  ================================================
i_clk                in     1                   clock, 320 MHz target
i_rst_n              in     1                   synchronous reset, active low
i_time               in     64                  time input in nanoseconds (PTP), never decreases,
                                                step limit in Sequencing
i_gw_rx_tvalid       in     NUM_GATEWAYS        gateway order stream, valid
o_gw_rx_tready       out    NUM_GATEWAYS        ready
i_gw_rx_tdata        in     NUM_GATEWAYS x 64   data, message byte 8b+k in bits [8k+7:8k] of beat b
i_gw_rx_tlast        in     NUM_GATEWAYS        last beat of a message
i_gw_link_up         in     NUM_GATEWAYS        gateway link state
o_gw_tx_tvalid       out    NUM_GATEWAYS        execution report stream, valid
i_gw_tx_tready       in     NUM_GATEWAYS        ready
o_gw_tx_tdata        out    NUM_GATEWAYS x 64   data, same byte order
o_gw_tx_tlast        out    NUM_GATEWAYS        last beat of a report (beat 6)
o_md_tvalid          out    1                   market data stream, valid
i_md_tready          in     1                   ready
o_md_tdata           out    128                 data, record byte 16b+k in bits [8k+7:8k] of beat b
o_md_tlast           out    1                   last beat of a record
o_jnl_tvalid         out    1                   journal stream, valid
i_jnl_tready         in     1                   ready
o_jnl_tdata          out    256                 data, record bits [255:0] in beat 0
o_jnl_tlast          out    1                   last beat of a record
i_rpl_tvalid         in     1                   replay stream, valid
o_rpl_tready         out    1                   ready
i_rpl_tdata          in     256                 data, same layout as the journal
i_rpl_tlast          in     1                   last beat of a record
i_axil_awvalid       in     1                   AXI4-Lite write address
o_axil_awready       out    1
i_axil_awaddr        in     16                  byte address, bits [1:0] ignored
i_axil_wvalid        in     1                   AXI4-Lite write data
o_axil_wready        out    1
i_axil_wdata         in     32
i_axil_wstrb         in     4                   byte strobes, see register map
o_axil_bvalid        out    1                   AXI4-Lite write response
i_axil_bready        in     1
o_axil_bresp         out    2                   OKAY, or SLVERR for an unmapped address or a refused command
i_axil_arvalid       in     1                   AXI4-Lite read address
o_axil_arready       out    1
i_axil_araddr        in     16
o_axil_rvalid        out    1                   AXI4-Lite read data
i_axil_rready        in     1
o_axil_rdata         out    32
o_axil_rresp         out    2                   OKAY, or SLVERR for an unmapped address
o_irq                out    1                   interrupt, level, see IRQ_STATUS
===================  =====  ==================  ================================================

Reset and initialization
========================

``i_rst_n`` low for one or more cycles resets the whole block. There is one
clock domain, so there is no partial reset. After ``i_rst_n`` rises, every unit
runs an initialization sweep that clears its tables: instrument and participant
tables to their defaults, book headers, level bucket valid bits, order record
live bits, the free list, participant chain heads, the pending buffer's queue
heads, rate counters and all counters. While the sweep runs, every ``tready``
output, ``o_axil_awready``, ``o_axil_wready`` and ``o_axil_arready`` are low, so
no port accepts a transfer before the logic behind it is ready. STATUS.INIT_DONE
rises when the sweep ends. The sweep takes at most max(NUM_ORDERS,
NUM_LEVELS/8, NUM_INSTRUMENTS, NUM_PARTICIPANTS) + 64 cycles.

A reset in mid-traffic loses every message and report in flight. The gateway
models must treat a reset as a disconnect of every link. Sequence numbers,
market-data sequence numbers and the core-cycle counter restart. The first
sequence number after reset is 1. The first market-data sequence number of
every instrument is 1.

Default table values after reset:

==================  ==============================================================
table               default
==================  ==============================================================
instrument          disabled, phase CLOSED, tick size 1, lot size 1, reference
                    price 0, ladder base -(LADDER_TICKS/2), base index 0,
                    reference position LADDER_TICKS/2, band 0, maximum quantity 0,
                    protection 0, minimum allocation 0
participant         disabled, self-trade mode cancel newest, home gateway 0
ingress copy        home gateway 0 for every participant
rate limit          window 0 and limit 0 on every port (no limit)
W                   0
==================  ==============================================================

Order message
=============

A message is exactly 8 beats (64 bytes) with ``tlast`` on the eighth beat.
Multi-byte fields are little endian. Byte 8b+k of the message is carried in
bits [8k+7:8k] of beat b.

=======  =====  ==================  ============================================================
bytes    bits   field               values
=======  =====  ==================  ============================================================
0        8      msg_type            1 new, 2 cancel, 3 replace, 4 mass cancel
1        8      side                0 buy, 1 sell
2        8      ord_type            0 limit, 1 market, 2 stop, 3 stop limit
3        8      tif                 0 day, 1 IOC, 2 FOK
4-5      16     participant         0 to NUM_PARTICIPANTS-1
6-7      16     instrument          0 to NUM_INSTRUMENTS-1
8-15     64     clord_id            client order ID, any value
16-23    64     price               signed, in price units
24-27    32     qty                 quantity
28-31    32     handle              exchange order handle (cancel, replace)
32-33    16     stp_group           self-trade group, 0 for none
34       8      scope               mass cancel: 0 participant, 1 participant in instrument
35       8      reserved            zero
36-39    32     display             display quantity D, 0 for a plain order
40-47    64     timestamp           gateway ingress time in nanoseconds
48-55    64     trigger             stop trigger price, signed, in price units
56-63    64     reserved            zero
=======  =====  ==================  ============================================================

The fields each type uses. A field marked 0 must be zero. A field marked any
is not checked and not used.

============  ====  ========  ====  ===========  ==========  =====  ======  =========  =====  =========  =======
type          side  ord_type  tif   participant  instrument  price  qty     handle     stp    display    trigger
============  ====  ========  ====  ===========  ==========  =====  ======  =========  =====  =========  =======
new           0-1   0-3       0-2   checked      checked     used   >0      0          any    0 or <qty  stops
cancel        0     0         0     checked      checked     0      0       used       0      0          0
replace       0     0, 2, 3   0     checked      checked     used   >0      used       0      0 or <qty  stops
mass cancel   0     0         0     checked      scope 1     0      0       0          0      0          0
============  ====  ========  ====  ===========  ==========  =====  ======  =========  =====  =========  =======

``clord_id`` and ``timestamp`` are used by every type. The scope byte must be
zero except in a mass cancel, where it is 0 or 1. The instrument of a mass
cancel with scope 0 must be zero. A new market order must have price zero and
tif IOC or FOK.

The trigger is used only by the stop types, a stop (ord_type 2) and a stop
limit (ord_type 3), and must be zero with ord_type 0 or 1. Any trigger value is
allowed on a stop type, zero included. A stop type must have tif day and
display zero, and a stop must also have price zero. A stop limit carries its
limit price in the price field. A replace carries the type of the order it
names, 0 for a limit order, 2 for a stop and 3 for a stop limit, and is checked
as that type, with its new trigger for a stop type. ord_type 1 on a replace is
outside the table.

A display quantity D of zero makes a plain order. A nonzero D makes an
iceberg (see Iceberg orders), and it is allowed only on a new limit day order
and on a replace, and only below qty. A nonzero D on a market, IOC or FOK
order, on a cancel or on a mass cancel, or a nonzero D at or above qty, is
outside the table. A replace of type 0 names a resting limit day order, so a
replace with a nonzero D below its qty can make any resting limit order an
iceberg, and a replace with D = 0 makes it a plain order. A stop type never
has a display quantity.

Ingress
=======

Each port assembles 8-beat messages. ``tready`` is low before initialization
ends and while ``i_gw_link_up`` is low. The arrival time of a message is the
value of ``i_time`` in the cycle its last beat is accepted.

A message whose ``tlast`` comes on a beat other than the eighth is rejected for
LENGTH when its ``tlast`` beat is accepted. Beats after a missing ``tlast`` are
discarded up to and including the next ``tlast`` beat, and that whole run
produces exactly one LENGTH reject. The port then starts a new message. A
LENGTH reject carries the fields of the first 8 beats received, or zeros for
beats not received.

A complete message is checked in this order, and the first failing check gives
the reason:

1. FIELD: a field outside the values of the order message table, including
   nonzero reserved bytes and a display quantity that the type does not allow.
2. PARTICIPANT: participant not below NUM_PARTICIPANTS.
3. INSTRUMENT: instrument not below NUM_INSTRUMENTS, for a type that uses it.
4. QUANTITY: zero quantity on a new order or a replace.
5. HOME_GATEWAY: the ingress copy of the participant's home gateway is not
   this port.
6. TS_REGRESSION: the timestamp is below the last accepted timestamp of this
   port.
7. TS_AHEAD: the timestamp is greater than the arrival time plus
   TS_AHEAD_MAX_NS.
8. RATE: the participant has already had RATE_LIMIT accepted messages on this
   port in the current rate window.

Only a message that passes every check is accepted. An accepted message
updates the port's last accepted timestamp (initially 0) and the participant's
rate count. A rejected message changes neither.

Rate windows are kept per port. The port holds a window start S, initially 0.
When an 8-beat message completes with arrival time A and A >= S +
RATE_WINDOW, S becomes A and every participant's count on the port restarts at
0. This happens whether the message is accepted or rejected, but not for a
LENGTH reject. A
RATE_WINDOW or RATE_LIMIT of 0 disables the rate check.

An accepted message goes into the port's hold-back queue. A rejected message
goes to the sequencer's immediate queue with its reason, and is sequenced and
journaled like any other.

When ``i_gw_link_up`` falls, the port stops accepting beats and drops a partly
received message. It puts a disconnect marker into its own hold-back queue,
behind every message whose last beat was accepted before the link fell. Its
arrival time is ``i_time`` when the port registers the drop, at most 16 ns
after the first cycle the link is low.
Its timestamp is the larger of that arrival time and the port's last accepted
timestamp, and it becomes the port's last accepted timestamp, so a later
message with a smaller timestamp is rejected for TS_REGRESSION and timestamps
never decrease within a port's queue. The marker is sequenced
like a message of that port. A fall of ``i_gw_link_up`` while an earlier
marker of the port still waits to be queued adds no marker.

A LENGTH reject has slot 0. An ingress reject keeps only the low bits of its
raw side, ord_type and tif fields (1, 2 and 2 bits).

Sequencing
==========

The sequencer gives every message, reject, admin command and disconnect marker
one sequence number. Sequence numbers are 64 bits, start at 1 after reset, and
have no gap and no duplicate.

Hold-back and release. Each accepted message and each disconnect marker has a
key (timestamp, rank), where

* slot = floor(timestamp / ROTATE_NS) mod NUM_GATEWAYS
* rank = (port - slot) mod NUM_GATEWAYS

and a window W, the late window W_L when the message enters its hold-back
queue, at most four cycles after its arrival. The message is late if arrival +
SEQ_D_NS > timestamp + W.

The sequencer applies HOLD_W through two windows, both 0 after reset. The late
window W_L takes the value of HOLD_W at once when HOLD_W is not above it.
Otherwise W_L grows in each cycle by the advance of ``i_time`` over the
previous cycle until it reaches HOLD_W, so a raise takes effect no faster than
time passes. The release window W_R follows W_L, except that for
SEQ_W_FALL_CYCLES cycles after each fall of W_L it keeps its value while W_L
is below it. So W_R is never below W_L, and it follows a fall of W_L
SEQ_W_FALL_CYCLES cycles late, or later when W_L falls again in between. The
release horizon H is the
largest value of ``i_time`` - W_R since reset, and 0 while that is negative. H
never decreases.

* A message that is not late is released when its timestamp is at most H and
  its key is the smallest key among the heads of all non-empty hold-back
  queues.
* A late message is released as soon as it is at the head of its port's queue,
  whatever the other keys are, and is flagged late.
* Within one port, messages are released in arrival order.
* When several heads are late, they go round-robin: the first late port at or
  after the one following the last late port taken goes first (port 0 after
  reset). With W = 0 most messages are late, so a fixed priority would starve
  the high ports.
* A port whose head key is not yet loaded holds back the merge but never the
  immediate queue.
* A port whose queue holds a message whose key is not yet visible to the merge
  blocks every release. SEQ_D_NS bounds the time from arrival until the key is
  visible, so a message that is not late is never passed by a larger key.

As a consequence, every message that is not late is released in (timestamp,
rank) order, across every HOLD_W write, while ``i_time`` advances by less
than SEQ_D_NS over any two cycles, that is by at most 31 ns a cycle. A message
blocks every release from the cycle after its push, and the releases decided
until then use a horizon formed from ``i_time`` of two cycles before. A late message carries no ordering guarantee against other ports.

Immediate queue. Ingress rejects and admin commands need no hold-back. They
enter the immediate queue in the order they reach it. When both the immediate
queue and the merge have a message ready, the two alternate. The order between
an immediate message and a held message is therefore decided by cycle timing,
and the reference model takes it from the journal.

Rate. The sequencer releases at most one message every two cycles. A port
holds ``tready`` low once HOLD_DEPTH + 10 of its messages and markers wait
for release (its hold-back queue and the stages ahead of it).

Handles and the order store
===========================

Every new order that passes ingress gets a handle when it is released, in
sequence order, unless it is rejected later. A handle is 32 bits: the order's
index in its low log2(NUM_ORDERS) bits and, above them, the low bits of the
sequence number of the message that allocated it.

* The index is the lowest free index at allocation. Which indexes are free
  depends on the timing of frees, so the reference model takes handle values
  from the journal and checks that no live index is handed out twice.
* A new order that finds no free index is rejected with STORE_FULL. It is
  journaled with handle_valid 0.
* An index is freed only after its order has ended and left its participant
  chain.
* Every order record has a live bit. It is cleared by the initialization sweep
  and when its order ends. A cancel or replace is rejected with
  UNKNOWN_HANDLE when the index is not below NUM_ORDERS, the record is not
  live, the record's handle differs from the message's handle, or the record's
  participant or instrument differs from the message's.

Pre-trade
=========

Pre-trade holds the instrument table and the participant table and applies the
checks of the instrument's phase, in sequence order. Table changes arrive only
as sequenced admin commands, so every message sees the tables as left by the
messages sequenced before it.

Instrument fields: enable, phase, tick size T, lot size, reference price,
ladder base, base index, reference position, band (ticks), maximum quantity,
protection (ticks), minimum allocation.

Participant fields: enable, self-trade mode, home gateway.

Ladder. An instrument's ladder covers the prices ladder_base + p*T for
positions p from 0 to LADDER_TICKS-1. The circular index of position p is
(base_index + p) mod LADDER_TICKS. The base always moves in whole multiples of
WORD_TICKS positions, and base_index moves with it, so a position keeps its
circular index while the order rests.

Checks on a new order or a replace, in this order:

1. INSTR_DISABLED: the instrument is disabled (new only).
2. PART_DISABLED: the participant is disabled (new only).
3. PHASE: the phase table below refuses the message.
4. MAX_QTY: the maximum quantity is nonzero and qty is above it.
5. LOT: qty, or a nonzero display quantity, is not a multiple of the lot
   size.
6. LADDER: for a limit order or a stop limit, price - ladder_base is
   negative or not below T * LADDER_TICKS, or for a stop or a stop limit the
   same holds for trigger - ladder_base.
7. TICK: for a limit order or a stop limit, price - ladder_base is not a
   multiple of T, or for a stop or a stop limit trigger - ladder_base is not.
8. BAND: for a limit order or a stop limit, the band is nonzero and the
   position of the price differs from the reference position by more than
   the band. The trigger has no band check.
9. STORE_FULL: a new order that found no free handle.

A cancel is checked for PHASE only. A mass cancel is not checked.

Phases and what each message does in them:

==================  =========  ==========  ===========  ========  ==========
message             CLOSED     PRE_OPEN    CONTINUOUS   HALTED    CLOSING
==================  =========  ==========  ===========  ========  ==========
new limit day       PHASE      rests       matches      PHASE     rests
new IOC or FOK      PHASE      PHASE       matches      PHASE     PHASE
new market          PHASE      rests       matches      PHASE     rests
new stop type       PHASE      rests       rests        PHASE     rests
cancel              PHASE      accepted    accepted     accepted  accepted
replace             PHASE      rests       matches      PHASE     rests
mass cancel         accepted   accepted    accepted     accepted  accepted
==================  =========  ==========  ===========  ========  ==========

Phase transitions, set by the INSTR_PHASE command. Any other transition is an
admin error.

==============  ==============  ============================================================
from            to              book work
==============  ==============  ============================================================
CLOSED          PRE_OPEN        none
CLOSED          CONTINUOUS      none
PRE_OPEN        CONTINUOUS      opening uncross
PRE_OPEN        CLOSED          every resting order expires (EXPIRY)
CONTINUOUS      HALTED          none
CONTINUOUS      CLOSING         none
CONTINUOUS      CLOSED          every resting order expires
HALTED          CONTINUOUS      none
HALTED          PRE_OPEN        none
HALTED          CLOSED          every resting order expires
CLOSING         CLOSED          closing uncross, then every resting order expires
==============  ==============  ============================================================

Because every order is a day order, a CLOSED instrument has an empty book and
an empty stop book. A stop type rests in the stop book (see Stop orders) in
every phase that accepts it, and a replace of a stop type never matches.

Reference price. INSTR_REF with price R requires R - ladder_base to be a
multiple of T, or it is an admin error. Let d = (R - ladder_base) / T.

* If 0 <= d < LADDER_TICKS, the base moves by s = floor(d / WORD_TICKS) -
  LADDER_TICKS / (2 * WORD_TICKS) words (s may be negative or zero). The new
  ladder base is ladder_base + 64*s*T, base_index becomes (base_index + 64*s)
  mod LADDER_TICKS, and the reference position becomes d - 64*s. Resting
  orders whose old position is below 64*s (s > 0) or at or above
  LADDER_TICKS + 64*s (s < 0) are purged.
* Otherwise every resting order of the instrument is purged, the ladder base
  becomes R - (LADDER_TICKS/2)*T, base_index is unchanged and the reference
  position is LADDER_TICKS/2.

A purged order gets an unsolicited cancel with reason PURGE. A move of s words
purges each side from the end that leaves the ladder, the sells and then the
buys, from the lowest price up for s > 0 and from the highest price down for
s < 0, in time order within a level. A full purge takes the orders in the
order of an expiry (Stop orders, Mass cancels, expiry and purge).

INSTR_TICK sets tick and lot size. It is an admin error unless the phase is
CLOSED, both values are nonzero and the reference price is a multiple of the
new tick size. It sets the ladder base to R - (LADDER_TICKS/2)*T and the
reference position to LADDER_TICKS/2, and leaves base_index unchanged.

Matching
========

Messages of one instrument are processed strictly in sequence order. Messages
of different instruments are processed concurrently, so the interleaving of
their outputs is decided by the core's cycle timing. It is the same on replay.

A level's total and its shown aggregate are exact. A level can hold up to
NUM_ORDERS orders of 2\ :sup:`32` - 1 lots, and every rule below works on the
exact sums, the FOK count, the pro-rata total and the auction's volumes
included.

Continuous trading, price-time build. A buy order crosses when its limit is at
or above the best ask, a sell when its limit is at or below the best bid. The
aggressor fills against the best opposite level first, and within a level
against the oldest order first. Every fill is at the resting order's price, for
min(aggressor remaining, resting remaining). A resting order that reaches zero
leaves the book, and a level with no order leaves the book. A level that holds
an iceberg is taken in the two passes of Iceberg orders, which give exactly
these fills when every order of the level is plain.

After the walk, the aggressor's remainder, if any:

=====================  ===================================================
order                  remainder
=====================  ===================================================
limit day              rests at the tail of its price level
limit IOC              unsolicited cancel, reason IOC_REMAINDER
market (IOC or FOK)    unsolicited cancel, reason MARKET_REMAINDER
FOK                    never has a remainder (see below)
=====================  ===================================================

FOK. Before any fill, the core computes the quantity the order can fill within
its limit, in match order. Every quantity in the count is a total remaining
quantity, hidden quantity included, except where stated. Without a self-trade
group, the count is the sum of the crossing levels' total aggregates. With a
group, it depends on the participant's mode:

=================  ===========================================================
mode               quantity counted
=================  ===========================================================
cancel oldest      every crossing resting order outside the group, whole.
                   Same-group orders are skipped.
cancel newest,     every crossing resting order met before the first
cancel both        same-group order in match order (best price first, then
                   time order), whole, except at the level that holds that
                   order, where only the shown quantity of the orders ahead
                   of it counts. The count stops at that order. Without a
                   crossing same-group order, every crossing order counts
                   whole.
=================  ===========================================================

The shown quantity is counted at that level because an iceberg ahead of the
same-group order refreshes behind it, and the aggressor stops at the
same-group order before any hidden quantity trades. For a plain order the
shown quantity is the whole remaining quantity. If the count is below the
order's quantity, the order is rejected with FOK_UNFILLABLE and nothing
changes. Otherwise it is acknowledged and filled completely.

Market orders. The limit of a market order is the best opposite price at the
time the core processes it, plus (buy) or minus (sell) the instrument's
protection in ticks, clipped to the ladder. A market order that finds no
opposite order is rejected with NO_LIQUIDITY.

Self-trade prevention. When the aggressor meets a resting order with the same
nonzero self-trade group, the aggressor's participant mode applies:

=================  ===========================================================
mode               action
=================  ===========================================================
cancel newest      the aggressor's remainder is cancelled (SELF_TRADE) and it
                   stops
cancel oldest      the resting order is cancelled (SELF_TRADE) and the walk
                   goes on
cancel both        both are cancelled (SELF_TRADE) and the aggressor stops
=================  ===========================================================

A resting day limit order that cannot get a level record (both candidate
buckets full) is refused: a new order that did not fill is rejected with
LEVELS_FULL, and a remainder after fills gets an unsolicited cancel with
reason LEVELS_FULL.

Cancel. A cancel of a live order removes it and reports its remaining quantity
as cancelled. A cancel of an order that has already ended is rejected with
UNKNOWN_HANDLE. Because an instrument's messages are processed in order, a
cancel sequenced after an aggressor that fills its order sees the order as
it is after that aggressor.

Replace. A replace gives a new total quantity Q, a new price and a new display
quantity D for a resting order. It keeps the order's side, time in force and
self-trade group. Q at or below the quantity already filled is rejected with
REPLACE_FILLED. When the price is unchanged, Q is below the current total
quantity and D equals the order's display quantity, the order keeps its place:
its remaining quantity becomes Q - filled and its shown quantity min(shown,
Q - filled). Otherwise the order leaves its level and enters again at the tail
of the level of its new price with remaining quantity Q - filled and display
quantity D, and in continuous trading it first aggresses like a new order.
Every replace that changes D, from or to 0 included, therefore loses the
order's place. The handle does not change. After a replace the
order's client order ID is the replace message's. A replace whose ord_type
differs from the type of the order it names is rejected with FIELD and the
order is unchanged. This check comes right after the handle check. The replace
of a stop type is given in Stop orders.

Call phases. In PRE_OPEN and CLOSING, orders rest without matching, so the book
can be crossed. A new limit day order or a replace rests at its price. A new
market order is accepted and becomes a limit day order at its protection limit:
the reference position plus (buy) or minus (sell) the protection in ticks,
clipped to positions 0 and LADDER_TICKS-1, at the price of that position. The
limit is fixed when pre-trade checks the order, its ack carries that price, and
from then on it is an ordinary limit order, also after the uncross. New IOC and
FOK orders are refused with PHASE, because nothing can execute before the
uncross.

Uncross. The opening uncross runs when INSTR_PHASE moves an instrument from
PRE_OPEN to CONTINUOUS, the closing uncross when it moves from CLOSING to
CLOSED. For a price p, let B(p) be the total remaining quantity, hidden
quantity included, of the resting buy orders with price at or above p, and
S(p) that of the sell orders at or below p. The executable volume is V(p) =
min(B(p), S(p)) and the imbalance is B(p) - S(p). The candidates are the prices of the occupied levels of both
sides. The auction price is the candidate that, in this order:

1. maximizes V(p),
2. minimizes the absolute imbalance,
3. is nearest the instrument's reference price,
4. is the lower of the two, when two candidates are equally near the
   reference price.

If the largest V(p) is zero (an empty side, or a book that does not cross),
nothing executes and the auction record has volume 0, imbalance 0, imbalance
side 0 and the reference price as its price.

Otherwise every buy order priced at or above the auction price P and every
sell order at or below it is executable, and exactly V(P) trades on each side.
A side whose executable quantity, B(P) or S(P), equals V(P) is full, and every
executable order of a full side is filled completely, hidden quantity
included. When both sides are full, every executable order of the book is
filled completely. Otherwise the side with the larger executable quantity is
cut at its last executable level, the level of that side with the worst price
at or better than P. This is the level at P when the side has one, and else a
better-priced level. Every order of the cut side at a better price than its
last executable level is filled completely, and the quantity left for that
level, which can be zero, is taken there by the shown pass and then the hidden
pass of Iceberg orders. An order that is filled completely is never
refreshed, so only orders of the cut level refresh.

Both sides are taken in price-time order: buys from the highest price and
sells from the lowest, oldest first within a level, and at the cut level in
the order of its two passes. Two cursors pair the next buy with the next sell,
and each fill is at price P for the smaller of the two orders' available
quantities. An order's available quantity is its remaining quantity, except in
the shown pass of the cut level, where it is its shown quantity. An order
stays under its cursor, possibly for several fills, until its available
quantity is used. The cut level is taken in time order in both builds, so the
marginal level is never allocated pro rata. Orders that are not filled
completely keep resting with their remaining quantity and their place, except
that the icebergs refreshed at the cut level rest at its tail in the order of
their refreshes.

The uncross publishes, in order: the auction record (price P, volume V(P),
imbalance the absolute imbalance at P, word_c the imbalance side, 0 when buys are
in surplus or there is no imbalance and 1 when sells are), then for each fill
the buy order's fill report and the sell order's fill report (aggressor flag
clear on both, price P), then the level records of the levels the fills
changed, then the phase record. The fills' level records are one level change
or delete record per level, sent when the cursor of its side leaves the level
or stops in it. When both cursors leave or stop at one fill, the buy side's
record comes first. Self-trade prevention does not apply to the fills of an
uncross. A closing uncross is followed by the expiry of every resting
order. Every report and record of the uncross carries the sequence number of
the INSTR_PHASE command. Messages of the instrument sequenced after the command
wait in its queue and see the book after the uncross and the new phase.

Pro-rata build. The allocation differs from the price-time build only within
a level. Which levels the aggressor reaches, the FOK check, IOC and market
order remainders and the trade record per level are as in the price-time
build.

The top order of a level is the order that created the level while its price
was better than the best price of its side, or while that side was empty. A
top order is always the head of its level. It stays the top order while it
rests there, also after a replace that keeps its place. Once it leaves or
refreshes, the level has no top order until the level is deleted and created
again. A fill that leaves the top order with shown quantity keeps it the top
order.

Only the shown pass of a level can be divided pro rata. When the aggressor
reaches a level with remaining quantity Q, the level's shown aggregate S at
that moment, same-group orders included, decides:

* Q >= S: the shown pass is taken whole. It runs in time order exactly as in
  the price-time build, and the hidden pass follows in time order.
* Q < S: the shown pass is divided as below. No hidden pass follows and the
  aggressor reaches no further level, except in the case under cancel oldest
  given below.

A level of plain orders has S equal to its total, so these rules are the
pro-rata rules of a level without icebergs. Every quantity of the division is
a shown quantity. The eligible orders of the level are found first (see
self-trade prevention below). The top order, if it is eligible, is filled
min(Q, q) first, where q is its shown quantity. Let Q' be what is left of Q
and T the sum of the shown quantities of the other eligible orders. If Q' >=
T, every other eligible order is filled its shown quantity. Otherwise each
other eligible order gets the share floor(Q' x q / T), a share below the
instrument's minimum allocation is set to zero, and the rest of Q', Q' minus
the sum of the shares, is given in time order, each order taking up to its
shown quantity less its share. An order's fill is its share plus what it took
of the rest. T and the product Q' x q are exact, so a shown aggregate above
2\ :sup:`32` - 1 is allocated correctly. Each order gets at most one fill in
a divided shown pass. Time order in a divided pass is the order of the level
when the aggressor reached it. An iceberg whose fill uses its whole shown
quantity with hidden quantity left refreshes as in any shown pass, and the
orders that refresh move to the tail in that order. The fills are reported in
time order, and an order whose fill is zero gets no report.

When the shown pass is taken whole, every eligible order of the level is
filled its shown quantity, and the rules above and below give exactly the
fills, refreshes, cancels and report order of the price-time build: the
orders are filled or cancelled in time order, and self-trade prevention acts
as in the price-time build. The engine fills such a pass, and every hidden
pass, as the price-time build does, with no shares computed. Under cancel
oldest the orders of the aggressor's group can bring S above Q while Q' still
covers T. Every eligible order of that level is then filled its shown
quantity, its group orders are cancelled, the hidden pass follows, and the
aggressor goes on to the next level with what is left. A level whose shown
aggregate is above 2\ :sup:`32` - 1 is never taken whole, because Q has 32
bits.

Self-trade prevention in a pro-rata level applies when the aggressor has a
nonzero self-trade group and the level holds an order of that group:

=================  ===========================================================
mode               eligible orders and action
=================  ===========================================================
cancel oldest      every other order of the level is eligible. Each order of
                   the group is cancelled (SELF_TRADE), so T leaves it out,
                   also one that comes after the aggressor's last fill.
cancel newest      the orders ahead of the first order of the group, in time
                   order. After their fills, if the aggressor has quantity
                   left, its remainder is cancelled (SELF_TRADE) and it stops.
cancel both        as cancel newest, but before the aggressor's cancel the
                   first order of the group is cancelled too (SELF_TRADE).
=================  ===========================================================

The fills and SELF_TRADE cancels of one level are reported in the time order
of the resting orders, so this is the same set of orders that the FOK check
counts. Under cancel newest and cancel both, an aggressor that is filled
completely within the eligible orders stops without a self-trade cancel.
Under cancel oldest, an aggressor that is filled completely in a level still
cancels every order of its group in that level, and reaches no further level.

A cancel or replace of an order of a level that an aggressor is allocating is
sequenced after or before the aggressor, and sees the book after or before all
of its fills. Aggressors of different instruments are matched in different
contexts, and their results do not depend on each other. In the pro-rata
build two of them can divide levels taken in part at once. A third that
reaches such a level waits until one of the two has finished its level, which
delays its outputs but does not change them.

Mass cancel. A participant mass cancel cancels every order of the participant
(scope 0), or of the participant in one instrument (scope 1), that was
sequenced before the mass cancel. Orders sequenced after it are never
cancelled by it. The walker follows the participant's chain from its oldest
order and stops at the first order sequenced after the request, because each
chain entry holds its order's sequence number. Requests taken while the
walker is busy wait in sequence order. A mass cancel is not atomic. The walker
issues at most one cancel every two core cycles, and each joins its
instrument's queue when the dispatcher admits it, so until the walker reaches
an order, messages sequenced after the request can still fill, replace or
cancel it. The point at which each order is reached depends only on core
cycles, so replay repeats it. A disconnect marker does the same for
every participant whose home gateway, as set by the last PART_CONFIG sequenced
before the marker, is the marker's port. Orders cancelled by a participant mass
cancel or a disconnect get no individual report. The mass cancel is
acknowledged when taken (RPT_MASS_ACK, qty 0, done 0, event_index 0) and again
when complete (RPT_MASS_ACK, qty = orders cancelled, done 1, event_index 1). A
walker cancel that finds its order already gone (filled or cancelled by an
earlier message of its instrument) changes nothing, sends nothing and is not
counted in qty.

An instrument mass cancel (INSTR_CANCEL) cancels every order of the
instrument, and each cancelled order gets an unsolicited cancel with reason
INSTR_CANCEL, as purged and expired orders do with PURGE and EXPIRY.

Mass cancels run in the background. The dispatcher admits walker cancels and
taken messages into the matching core, one of them a core cycle. While a
walker cancel and a message both wait, it admits two walker cancels and then
one message, and either is admitted alone while the other does not wait. An
instrument mass cancel is one message whose walk cancels one order a core
step. Its steps go ahead of the core's round robin, except that after two of
them a step of another ready context goes first. The core steps and the
market-data records
follow the admitted work, so these ratios also divide the core steps and the
market-data beats, and neither a walk nor the other messages wait for the
other to finish. Both arbitrations are core-domain state and replay repeats
them. Where a walker cancel falls among the messages of its instrument is
seen on the outputs and is not fixed further.

With nothing else to do, the walker issues one cancel every two core cycles,
and the core completes one in the same time. An instrument mass cancel sends
each order's unsolicited cancel to the order's home gateway, which sends one
six-beat report every six cycles, and the walk waits while that gateway's
report buffer is full. With all its orders homed on one gateway it cancels one
order every six cycles once that buffer has filled, and 5,000 such orders take
4.76 cycles an order on an idle engine in both builds (top_mass_instr_one_idle,
``make test``).

Iceberg orders
==============

An iceberg is a resting limit day order with a nonzero display quantity D
below its total quantity. Only part of its remaining quantity, the shown
quantity, is in the book's published state and in the shown pass of an
aggressor. The rest is hidden, and it is shown again, D at a time, when
trading uses up the shown quantity. An order with D = 0 is a plain order,
whose shown quantity is always its whole remaining quantity, and every rule of
this section then reduces to the rules of Matching.

Records. The core, the allocation unit, the auction unit and the state hash
share these fields of the order and level records:

=======  ===========  ==========================================================
record   field        meaning
=======  ===========  ==========================================================
order    qty          total quantity: the new order's, or Q after a replace
order    leaves       total remaining quantity, shown and hidden
order    display      D, 0 for a plain order
order    shown        shown quantity
level    total        sum of the leaves of the level's orders
level    shown        sum of the shown quantities of the level's orders
level    count        number of orders at the level, icebergs included
=======  ===========  ==========================================================

After every step of the core, every resting order and every level of the book
meet these invariants:

* 0 < shown <= leaves, so every resting order shows quantity and every level
  has a nonzero shown aggregate.
* shown = leaves when display is 0, and shown <= display otherwise.
* The level's total and shown are the sums of its orders' leaves and shown
  quantities, so the level's shown is at most its total.
* The hidden quantity of an order is leaves - shown.

An iceberg that comes to rest, as a new order, as the remainder of an
aggressor or after a replace that loses its place, takes shown = min(D,
leaves). As an aggressor an iceberg trades its whole remaining quantity, and D
takes effect only when it rests.

Two passes at a level. When an aggressor with remaining quantity A reaches a
level, let E be the order that is the level's tail at that moment. The level
is taken in at most two passes.

1. Shown pass. The orders from the head to E are met in time order. Each is
   filled min(A, shown), and its leaves, its shown quantity and A go down by
   the fill. An order whose leaves reach zero leaves the book. An order whose
   shown quantity reaches zero with leaves left refreshes in the step of that
   fill: its shown quantity becomes min(D, leaves), and it moves to the tail of
   the level with a new time priority, that of the refresh. An order that is
   the tail when it refreshes, such as an order alone at its level, stays
   where it is. The pass ends when E has been met, when A is zero or when
   self-trade prevention stops the aggressor. A refreshed order is behind E,
   so the shown pass does not meet it again.
2. Hidden pass. If A is not zero when the shown pass ends, every order met in
   it has left the book or refreshed, so the level holds only the orders that
   refreshed in this pass, in the order of their refreshes. The hidden pass
   meets each of them once, in that order, and fills it min(A, leaves), with
   no refresh and no move. Its shown quantity becomes min(shown, leaves after
   the fill), so the fill takes hidden quantity first. The pass ends when A is
   zero, or when the level is empty, and the aggressor then goes on to the
   next crossing level.

A resting order therefore gets at most two fills from one aggressor at one
level, one in each pass, and only orders filled in the shown pass are filled
in the hidden pass. When A reaches zero in the shown pass, the orders not yet
met keep their places, the last order met keeps its place unless it refreshed,
and the orders refreshed in the pass follow at the tail in the order of their
refreshes. When A reaches zero in the hidden pass, the level holds the
refreshed orders that were not filled completely, in the order of their
refreshes.

Every fill of either pass is at the level's price and is reported as any fill
is. A refresh sends no report and no market data record of its own. It is done
in the step of the fill that causes it, so fills in either pass keep the fill
rate of Targets.

Limits and self-trade prevention. Both passes run only at levels within the
aggressor's limit, which for a market order is its protection limit, so
hidden quantity never trades outside it. A market order finds liquidity when
the opposite side holds an order, and every resting order shows quantity, so
NO_LIQUIDITY is decided as for plain orders. In the shown pass a same-group
resting order is met in time order and the mode of Matching applies, and a
resting order cancelled by it is cancelled with its whole remaining quantity.
The hidden pass meets only orders that were filled in the shown pass, so it
never meets a same-group order.

The pro-rata build divides a shown pass in the cases given in Matching, and
takes the hidden pass in time order. The FOK count, the uncross and the
replace rules for icebergs are given in Matching too.

Every cancel ends an iceberg with its whole remaining quantity, shown and
hidden: a cancel message, a participant mass cancel, a disconnect, an
instrument mass cancel, an expiry, a purge and a self-trade cancel.

Stop orders
===========

A stop (ord_type 2) or a stop limit (ord_type 3) rests in its instrument's
stop book until the market reaches its trigger price. It is then triggered
and runs as an order of its own: a stop as a market order, IOC, and a stop
limit as a limit day order at its limit price. Nothing publishes the stop
book, so market data never shows a stop before it is triggered.

Last price. Every instrument keeps a last price. It is 0 after reset and is
set:

* to the reference price by every accepted INSTR_REF, INSTR_TICK and
  INSTR_ENABLE (enable or disable),
* to the price of every fill in continuous trading, so after an aggressor it
  is the price of its last fill,
* to the auction price by an uncross whose volume is above zero. An uncross
  without volume leaves it unchanged.

Prices are compared by their ladder positions. A position p of the ladder is
below position q when p < q.

Entry. A buy stop whose trigger is at or below the last price, or a sell stop
whose trigger is at or above it, is rejected with STOP_PRICE, in every phase.
Any other stop type that passes pre-trade is acknowledged (price the limit
price, 0 for a stop, qty and leaves the order quantity) and joins the tail of
the level of its trigger in the stop book of its side. The stop book has the
same levels as the book, in the same level pool, and a stop that cannot get a
level record is rejected with LEVELS_FULL. Stops at one trigger keep time
order. The order keeps the protection in ticks and the self-trade mode that
pre-trade attached to its message, and the self-trade group of its message.

Trigger. A buy stop is triggered when its trigger is at or below the last
price, a sell stop when its trigger is at or above it. The core checks at the
end of every operation of the instrument in continuous trading that changed
the last price or made the phase continuous:

* a new order or a replace that filled,
* a triggered order,
* INSTR_REF and INSTR_ENABLE,
* INSTR_PHASE to CONTINUOUS, after its uncross and its phase record.

Stops never trigger in a call phase, while halted or while closed. When stops
are triggered, one of them runs at a time, chosen in this order:

1. buy stops before sell stops, when both sides have triggered stops,
2. within a side, the best trigger first (the lowest buy trigger, the highest
   sell trigger),
3. within a trigger, time order.

The check is made again after each triggered order, which can change the last
price and trigger further stops. This cascade runs to its end before the next
message of the instrument. Every report and market data record of the cascade
carries the sequence number and the late flag of the message that started it,
and the event index goes on counting from that message's last report.

A triggered stop leaves the stop book and its owner gets a TRIGGERED report.
It then runs with its handle, client order ID, side, self-trade group and
quantity, and without an ack:

==============  ==============================================================
type            runs as
==============  ==============================================================
stop            market order, IOC. Its limit is the best opposite price at
                that moment plus (buy) or minus (sell) its protection in
                ticks, clipped to the ladder. Without an opposite order it is
                cancelled with NO_LIQUIDITY, and a remainder is cancelled with
                MARKET_REMAINDER.
stop limit      limit day order at its limit price. It aggresses, and its
                remainder rests at the tail of its level as a limit order. A
                remainder without a level record is cancelled with
                LEVELS_FULL.
==============  ==============================================================

These cancels are unsolicited cancels, because the order was acknowledged at
entry. In the pro-rata build a triggered order is allocated with the
instrument's minimum allocation as pre-trade attached it to the message that
started the cascade. A stop limit whose limit price lies outside the ladder when it is
triggered, because the reference price moved while it rested, is cancelled
with PURGE right after its TRIGGERED report. A triggered stop limit that rests
is a limit order from then on, named by a replace of type 0.

Cancel. A cancel of a stop type removes it from the stop book and reports it
as any cancel does (price the limit price, 0 for a stop).

Replace. A replace of a stop type names it with its own type (row L5 of the
design review), and is checked in this order after the handle check:

1. FIELD when the types differ (see Matching),
2. STOP_PRICE when the new trigger is already reached, as at entry.

On either reject the order is unchanged. An accepted replace keeps the order's
place in the stop book when the trigger and the limit price are unchanged and
the new quantity is below the order's quantity, and the replaced report has
the priority-kept flag. Otherwise the order moves to the tail of the level of
its new trigger, and a move that finds no level record gets the replaced
report and then an unsolicited cancel with LEVELS_FULL. A replace of a stop
type never matches and never triggers, in any phase. It sets the order's
quantity, price, trigger and client order ID, and the protection and
self-trade mode attached to the replace. A stop type has nothing filled, so
REPLACE_FILLED never applies.

Mass cancels, expiry and purge. Stops are linked into their participant's
chain when the dispatcher takes them, so participant mass cancels and
disconnects cancel them as they cancel resting orders. Expiry (every move to
CLOSED), INSTR_CANCEL and a full purge cancel the sell orders of the book from
the lowest price up and then the buy orders from the highest price down, in
time order within a level. Expiry and INSTR_CANCEL then clear the stop book:
the sell stops from the lowest trigger, then the buy stops from the highest
trigger, time order within a trigger, each with an unsolicited cancel
(EXPIRY, INSTR_CANCEL). An INSTR_REF that moves the ladder purges, after the
book's orders, the sell stops and then the buy stops whose trigger position
leaves the ladder, each side walked as the book's side is. A full purge
purges every stop. Purged stops get unsolicited cancels with PURGE. The last
price then becomes the new reference price, and in continuous trading the
trigger check follows.

Auctions and snapshots leave the stop book alone: an uncross never counts or
fills a stop, and a snapshot holds no stop. Every stop type that ends gives
the chain unit one unlink, and a stop limit that is triggered and rests keeps
its handle and its chain place.

Execution reports
=================

A report is 48 bytes, 6 beats of 64 bits, ``tlast`` on the sixth. It goes to
the home gateway of its participant as held by the event generator when the
core produces the report. The event generator's copy is written when the
dispatcher takes a PART_CONFIG. A report whose cause was sequenced before a
PART_CONFIG can therefore still go to the new home, when its instrument is
processed after that take. The choice depends only on core cycles, so replay
repeats it. A reject of an ingress reject goes to the port the message arrived
on.

A report beat can still leave in the first cycle that ``i_gw_link_up`` is
low, and a report whose last beat leaves then counts as delivered. From the
next cycle until the link returns, the gateway's reports, including those
already buffered, are discarded and counted. A report whose first beat has
left and whose last has not is then cut: ``tvalid`` falls without ``tlast``,
and the report is counted as discarded. When the link returns, reports
buffered before the drop are discarded first, so the gateway never receives
a report from before the drop.

=======  ====  =============  ======================================================
bytes    bits  field          meaning
=======  ====  =============  ======================================================
0        8     rpt_type       1 ack, 2 reject, 3 fill, 4 cancelled, 5 unsolicited
                              cancel, 6 replaced, 7 mass cancel ack, 8 triggered
1        8     reason         reason code, 0 when none
2        8     side           side of the order
3        8     flags          bit 0 late, bit 1 aggressor, bit 2 priority kept,
                              bit 3 done (the order has ended)
4-5      16    participant
6-7      16    instrument
8-15     64    seq            sequence number of the cause
16-23    64    clord_id       client order ID of the order
24-27    32    handle         handle of the order, 0 on a reject without one
28-31    32    event_index    index of this report among its cause's reports, from 0
32-39    64    price          order price; fill price on a fill
40-43    32    qty            order quantity; fill quantity; cancelled quantity
44-47    32    leaves         remaining quantity after the event
=======  ====  =============  ======================================================

An ingress or pre-trade reject is reported when the dispatcher takes the
message, so it can reach a gateway ahead of the reports of earlier messages of
its instrument (for example ahead of the expiry cancels of an INSTR_PHASE
sequenced before it, or ahead of the ack of the order that a rejected replace
names).

The reports of one cause, in order:

================================  ==================================================
cause                             reports
================================  ==================================================
any rejected message              reject
new order, rests without fills    ack
new order that crosses            ack, then per fill: aggressor fill, resting fill,
                                  then the remainder's unsolicited cancel if any
cancel                            cancelled (qty = remaining cancelled)
replace                           replaced, then the fills as for a new order
mass cancel, disconnect           mass cancel ack at the take and at the end
self-trade cancel                 unsolicited cancel for each order cancelled, at the
                                  point of the walk where it happens
uncross (INSTR_PHASE)             per fill: buy order's fill, sell order's fill
triggered stop type               triggered, then the reports of a new order that
                                  crosses, without its ack, all after the reports
                                  of the operation that triggered it
================================  ==================================================

Field rules:

* Every report carries the late flag of its cause. The aggressor flag is set
  on the aggressor's own fills only. The priority-kept flag is set on a
  replaced report whose order keeps its place.
* A fill's ``leaves`` is the order's remaining quantity after the fill, and
  its done flag is set when that is zero.
* For an iceberg, qty and leaves carry total quantities, shown and hidden, as
  for a plain order: an ack or replaced report carries the order's total
  quantity and its remaining quantity, a fill its fill quantity and the
  remaining quantity after it, and a cancelled or unsolicited cancel report
  the whole remaining quantity. No report carries D or the shown quantity.
* A reject carries the allocated handle when the journal shows one, otherwise
  the message's handle, and leaves 0, except REPLACE_FILLED, whose leaves is
  the order's remaining quantity. Its done flag is set for a new order only.
  An ingress reject counts as a new order when the low four bits of its
  msg_type byte are 1, because the journal keeps only those bits.
* A cancelled report carries the order's client order ID, price and remaining
  quantity (as qty), with leaves 0.
* An IOC that fills nothing is acknowledged and then cancelled with
  IOC_REMAINDER.
* The ack of a market order in continuous trading and its remainder's cancel
  carry price 0.
* With cancel both, the resting order's cancel is reported before the
  aggressor's.
* A replace whose re-entry finds no level gets its replaced report and then an
  unsolicited cancel with LEVELS_FULL.
* Mass cancel acks carry reason 0. Mass cancel and PART_CANCEL acks go to the
  participant's home gateway. The two acks of a disconnect go to the marker's
  port with participant, instrument and client order ID 0. INSTR_CANCEL sends
  one unsolicited cancel per cancelled order and no ack.
* A REPLACE_FILLED reject carries the side of the order it names.
* A triggered report carries the trigger price as price, the order quantity
  as qty and the remaining quantity as leaves, with reason 0 and done 0. It
  goes to the home gateway of the stop's participant.

Market data
===========

Market data records are two or three beats of 128 bits. Beat 0 is the same for
every record.

=======  ====  =============  =================================================
bytes    bits  field          meaning
=======  ====  =============  =================================================
0        8     md_type        1 level add, 2 level change, 3 level delete,
                              4 trade, 5 auction, 6 phase, 7 snapshot begin,
                              8 snapshot level, 9 snapshot end, 10 level
                              change (wide), 11 snapshot level (wide)
1        8     side           level side, or the aggressor's side in a trade,
                              0 in auction, phase, snapshot begin and end
2-3      16    instrument
4-7      32    md_seq         per instrument, from 1, no gap
8-15     64    seq            sequence number of the cause
16-23    64    price          level price or trade price
24-27    32    word_a         see below
28-31    32    word_b
32-35    32    word_c         third beat
36-39    32    word_d
40-43    32    word_e
44-47    32    word_f
=======  ====  =============  =================================================

Trade, auction, wide level change and wide snapshot level records have three
beats. The others have two. A word that the table below leaves empty is zero.

======================  ===============  ==============  ================  ===============  ================
record                  word_a           word_b          word_c            word_d           word_e
======================  ===============  ==============  ================  ===============  ================
level add               level qty        order count     (none)            (none)           (none)
level change            level qty        order count     (none)            (none)           (none)
level change (wide)     level qty        order count     level qty
                        bits [31:0]                      bits [63:32]
level delete            0                0               (none)            (none)           (none)
trade                   traded qty       orders filled   level qty after   order count      level qty after
                                                         bits [31:0]       after            bits [63:32]
auction                 volume bits      imbalance bits  imbalance side                     volume bits
                        [31:0]           [31:0]                                             [63:32]
phase                   new phase                        (none)            (none)           (none)
snapshot level          level qty        order count     (none)            (none)           (none)
snapshot level (wide)   level qty        order count     level qty
                        bits [31:0]                      bits [63:32]
======================  ===============  ==============  ================  ===============  ================

The auction record carries bits [63:32] of the imbalance in word_f. A level
quantity is exact. It sums up to NUM_ORDERS orders of 2\ :sup:`32` - 1 lots,
so it can pass 32 bits. A level change or snapshot level whose level quantity
is above 2\ :sup:`32` - 1 is sent in its wide form, with bits [31:0] in word_a
and bits [63:32] in word_c of a third beat, and in its short form of two beats
otherwise. The short form keeps a mass cancel's level records at two beats, so
that they can leave at one order every two cycles. A level add carries the
quantity of the one order that opened the level and a level delete carries
none, so they have no wide form. A trade record always carries the level
quantity after the aggressor in two words. The volume and the imbalance of an
auction can pass 32 bits in the same way, because they add up whole sides of
the book. Bits above bit 49 of every 64-bit quantity are zero. A wide record is
otherwise the record it stands for, and every rule below that names a level
change or a snapshot level applies to both forms.

The level quantity of every level add, change, snapshot level and trade record
is the level's shown aggregate, so hidden quantity is never published, and the
order count counts every order of the level. A trade record's traded quantity
is the sum of the aggressor's fills at the level in both passes, and its orders
filled counts each resting order once, also one filled in both passes. The
auction record's volume and imbalance are those of Matching, on total
quantities.

One trade record is sent per aggressor and level, when the aggressor leaves the
level or stops. It carries the level's state after the aggressor, including
self-trade cancels at that level. When the aggressor leaves a level where it
filled nothing but cancelled resting orders, a level change or delete record
is sent instead. A level that an order joins or leaves outside an aggression
gets one level add, change or delete record per order, also in a purge, an
expiry or a mass cancel. A replace that keeps the order's place sends a level
change record, except when the level's shown aggregate is unchanged (an
iceberg whose hidden quantity alone went down), when it sends none.

Every accepted INSTR_PHASE command publishes one phase record for its
instrument (word_a the new phase). It comes after the records of an uncross
and before any other record of the book work the change starts, such as
expiries.

A snapshot sends snapshot begin, the bid
levels from low to high price, the ask levels from low to high price, then
snapshot end. Begin and end carry zero words and price.

Journal and replay
==================

Every sequenced message becomes one journal record when the dispatcher takes
it. A record is two beats of 256 bits (512 bits), or three beats (768 bits)
when its extended bit is set. Bits [255:0] are beat 0, and bits [767:512] are
the third beat.

==========  ====  ===============  ====================================================
bits        bits  field            meaning
==========  ====  ===============  ====================================================
3:0         4     kind             0 gateway message, 1 ingress reject, 2 admin,
                                   3 disconnect marker
7:4         4     msg_type
8           1     side
9           1     ord_type         bit 0
11:10       2     tif
12          1     late
13          1     handle_valid     a handle was allocated (new order)
14          1     extended         the record has a third beat, which carries D and
                                   the trigger
15          1     ord_type         bit 1
19:16       4     port
23:20       4     zero
31:24       8     reason           ingress reject reason, else 0
47:32       16    participant
63:48       16    instrument
127:64      64    seq
191:128     64    timestamp
255:192     64    price
319:256     64    clord_id
351:320     32    qty
383:352     32    handle           allocated handle of a new order, else the message's
415:384     32    release_delta    time input at release minus timestamp, signed,
                                   saturating
463:416     48    core_cycle       core cycle of the take
479:464     16    stp_group
487:480     8     scope
495:488     8     admin_op
511:496     16    check            low 16 bits of CRC-64/XZ of bits [495:0], then
                                   of bits [767:512] when the extended bit is set,
                                   byte 0 first
543:512     32    display_qty      D, third beat only
607:544     64    trigger          trigger, third beat only
767:608     160   zero             third beat only
==========  ====  ===============  ====================================================

Admin records carry the command's arguments in participant, instrument, price,
qty, handle and scope, as in the register map, with port 0, clord_id 0 and a
timestamp of 0. Fields narrower in the journal than in the message (msg_type,
side, ord_type, tif) carry the low bits of an ingress reject's raw field.

The extended bit is set exactly when the record is a gateway message (kind 0)
of type new or replace with a nonzero D or with ord_type 2 or 3, including one
that pre-trade will reject, so that replay repeats the LOT, LADDER and TICK
checks. Every other record has two beats, no D and no trigger. An ingress
reject keeps neither, as it keeps no other reserved byte. A three-beat record
takes three cycles of the journal stream.

Determinism. Everything from the dispatcher to the output buffers is the core
domain. It advances under one enable. The enable drops when an output buffer
lacks room for the worst case of the next two cycles. In replay it also drops
in the cycle after each take, and while the next record is not at the
dispatcher, except that while a record that has reached the replay reader's
output is on its way, the core runs until the counter reaches that record's
core cycle.
Work that frees a handle the allocator waits for is therefore done, as it was
when the journal was written. When the replay input holds, the core stops in
the cycle after the last take, and the work of that record goes on when the
next record arrives or when CTRL.REPLAY is cleared. The core-cycle counter counts enabled
cycles from 0 after reset. Nothing in the core domain reads the time input or
the tables. Given the same records at the same core cycles, the core makes the
same steps and writes the same bytes to every output stream.

Replay. CTRL.REPLAY may be set only while STATUS.IDLE is set, and it can be
cleared at any time. A write that sets it while IDLE is clear is ignored. The
journal record, reports and market data of a message that the dispatcher took
before CTRL.REPLAY was set can still leave after it is set. In replay the
ingress ports hold ``tready`` low, the journal output carries no new record,
and records from the replay input pass through the handle allocator and
pre-trade to the dispatcher, which takes each at its recorded core cycle. The allocator claims
the journaled handle and waits while that index is still in use. Replay stops
with an error status, STATUS[15:8] giving the code:

====  ===========  ==============================================================
code  name         fault
====  ===========  ==============================================================
1     framing      ``tlast`` on the first beat of a record, or on the second when its
                   extended bit is set, or missing on its last beat
2     check        check field wrong
3     gap          sequence number not the previous one plus 1
4     past         core cycle not above the previous record's, or already below
                   the core-cycle counter when the record reaches the allocator
====  ===========  ==============================================================

STATUS.REPLAY_ACTIVE is set while CTRL.REPLAY is set and no replay error
holds, so it falls when replay stops with an error and REPLAY_ERROR rises.
Records ahead of the faulty one are delivered. Nothing from the faulty record
on is delivered until CTRL.REPLAY is cleared. Clearing it discards what the
replay reader holds, also a record at its output that the handle allocator is
still refusing. Records that the allocator has already taken are then taken
by the dispatcher as in live operation, without waiting for their core cycle,
and journaled. Live sequencing then continues with the number after the
sequence number of the last record that the allocator took, or where it stood
if it took none, so the live journal follows the replayed records without a
gap. A CMD write while CTRL.REPLAY is set is answered OKAY once its command is
in the sequencer's immediate queue, which holds four and takes nothing else
during replay. The queued commands are sequenced in order, numbered on from
there, once CTRL.REPLAY is cleared, and the disconnect marker of a link that
fell during replay can take a number among them. Every later CMD write of
the replay finds the queue full: it is answered SLVERR, with ``bvalid`` two
cycles after the later of its address and data handshakes, and its command
is dropped with no effect, the ingress home copy of a PART_CONFIG included.
Replaying a journal from reset gives byte-identical
report and market-data streams and identical state hashes.

State hash
==========

The state hash of an instrument is the XOR of the CRC-64/XZ of
each of the following images: the order image of every resting order
of the instrument, the instrument's image, and the instrument's image at
reset. The last term makes every hash zero after reset. The instrument image
and the image at reset are 40 bytes. The order image is 32 bytes for a plain
order, 40 bytes for an iceberg and 48 bytes for a stop type in the stop book. An image is taken with byte 0 in bits
[7:0], as the journal's check field is.

Order image:

========  ====  ===========  ===========================================================
bits      bits  field        meaning
========  ====  ===========  ===========================================================
31:0      32    handle       the order's handle
46:32     15    participant  below NUM_PARTICIPANTS
47        1     side         0 buy, 1 sell
63:48     16    stp_group    self-trade group, 0 for none
127:64    64    price        the order's price
191:128   64    clord_id     client order ID, the replace's after a replace
223:192   32    qty          total quantity: the new order's, or Q after a replace
255:224   32    leaves       total remaining quantity, shown and hidden
287:256   32    display      D, iceberg only
319:288   32    shown        shown quantity, iceberg only
========  ====  ===========  ===========================================================

The image of a stop type in the stop book is 48 bytes. Its bits 255:0 are as
above, with the limit price as price (0 for a stop) and leaves equal to qty.

========  ====  ===========  ===========================================================
bits      bits  field        meaning
========  ====  ===========  ===========================================================
263:256   8     ord_type     2 stop, 3 stop limit
319:264   56    zero
383:320   64    trigger      the trigger price
========  ====  ===========  ===========================================================

A triggered stop leaves the stop book, and a stop limit that then rests
enters the book with the image of a plain limit order.

The image of a plain order ends at bit 255, and the CRC is taken over those 32
bytes alone, so a plain order's term is independent of the iceberg fields.
The image of an iceberg is the same 32 bytes followed by display and shown,
and the CRC is taken over all 40 bytes. The quantity filled is qty minus leaves. The image does not hold the order's
place in its level, so two books that differ only in time priority within a
level have the same hash.

Instrument image:

========  ====  ===============  =====================================================
bits      bits  field            meaning
========  ====  ===============  =====================================================
0         1     enable
3:1       3     phase            as in ``phase_e``
15:4      12    zero
31:16     16    instrument       the instrument's index
44:32     13    base_index       circular index of ladder position 0
47:45     3     zero
60:48     13    ref_pos          reference position
63:61     3     zero
127:64    64    ref_price        reference price
191:128   64    ladder_base      price of ladder position 0
223:192   32    tick_size
255:224   32    lot_size
319:256   64    last_price       the last price (see Stop orders)
========  ====  ===============  =====================================================

The image at reset holds the defaults of the instrument table: disabled,
CLOSED, base index 0, reference position LADDER_TICKS/2, reference price 0,
ladder base -(LADDER_TICKS/2), tick size 1, lot size 1 and last price 0. The band, maximum
quantity, protection and minimum allocation are left out for room. They act
through the pre-trade checks and the walk, whose results appear in the report
stream.

Updates. The core presents one update for every order that comes to rest
(old image invalid), every resting order that leaves the book (new image
invalid), every change of a resting order's image (a fill that leaves a
remainder, a refresh, a replace), and every change of the instrument image (INSTR_REF,
INSTR_TICK, INSTR_PHASE, INSTR_ENABLE, and every change of the last price). A replace that loses its place may be
presented as one change, because the place is not in the image. A fill that
refreshes an iceberg is one change, to the image after the refresh, and a
hidden-pass fill that changes leaves and shown is one change. An admin
command that is an admin error changes no image.

Checkpoint. A CHECKPOINT command starts a new epoch when the dispatcher takes
it, once every context is idle. The value at the checkpoint therefore holds
every message sequenced before the command and none after it. The cancels of
the mass-cancel walker are not sequenced: a checkpoint taken while a mass
cancel or a disconnect is being walked holds the orders the walker cancelled
before the take, and not those it cancels after. That point depends only on
core cycles, so replay repeats it. Epochs count from 0 at reset, and epoch 0
starts when the initialization sweep ends. A HASH_INSTR load that reaches the
hash unit two or more cycles after the take shows the new epoch, also while
the core is stopped. The value of every instrument at the start of the
current epoch is readable until the next checkpoint. The hash as it is
between checkpoints cannot be read.

Registers, at free offsets of the register map:

=======  ==========  ====  ================================================================
offset   name        type  fields
=======  ==========  ====  ================================================================
0x180    HASH_INSTR  RW    [15:0] instrument; a write loads HASH_LO, HASH_HI and HASH_EPOCH
0x184    HASH_LO     RO    hash bits [31:0] at the start of the loaded epoch
0x188    HASH_HI     RO    hash bits [63:32]
0x18C    HASH_EPOCH  RO    the loaded epoch, checkpoints since reset modulo 2\ :sup:`32`
=======  ==========  ====  ================================================================

The write response of HASH_INSTR is sent once the three registers hold the
new values. An instrument at or above NUM_INSTRUMENTS loads instrument 0, as
TBL_INDEX does. To read a checkpoint, software writes CMD with CHECKPOINT,
then writes HASH_INSTR and reads HASH_EPOCH until the epoch has advanced. It
then loads each instrument in turn. A HASH_EPOCH that moved on during the
pass shows that a later checkpoint was taken. HASH_LO, HASH_HI and HASH_EPOCH
read 0 until the first HASH_INSTR write after reset.

Register map
============

All registers are 32 bits. Bits outside a register's fields read as 0, except
bits [31:8] of CMD_ARG5, which read back as written and are not used. Writes
to read-only registers are ignored. An access to an unmapped address gets
SLVERR. Byte strobes are honoured on RW registers, and a write to CMD is taken
whatever its strobes.

=======  ==============  ====  ================================================================
offset   name            type  fields
=======  ==============  ====  ================================================================
0x000    ID              RO    0x4C4D4531
0x004    BUILD           RO    [0] ALLOC_MODE, [7:4] NUM_GATEWAYS-1, [31:16] NUM_INSTRUMENTS-1
0x008    CTRL            RW    [0] REPLAY
0x00C    STATUS          RO    [0] INIT_DONE, [1] IDLE, [2] REPLAY_ACTIVE, [3] REPLAY_ERROR,
                               [15:8] replay error code, [16] CMD_BUSY
0x010    HOLD_W          RW    [13:0] W in ns; a write whose value, after its byte strobes,
                               is above 10,000 stores 10,000
0x014    IRQ_STATUS      W1C   [0] replay error, [1] admin error
0x018    IRQ_ENABLE      RW    same bits
0x01C    ADMIN_ERROR     RO    [7:0] cause of the last admin error, [31:8] low bits of its seq
0x020    RATE_WINDOW_0   RW    port 0 rate window in ns; port p at 0x020 + 8p
0x024    RATE_LIMIT_0    RW    [15:0] port 0 message limit per window; port p at 0x024 + 8p
0x100    CMD_ARG0        RW    [15:0] instrument, [31:16] participant
0x104    CMD_ARG1        RW    price bits [31:0]
0x108    CMD_ARG2        RW    price bits [63:32]
0x10C    CMD_ARG3        RW    value A (qty field)
0x110    CMD_ARG4        RW    value B (handle field)
0x114    CMD_ARG5        RW    [7:0] scope byte
0x118    CMD             WO    [7:0] admin op; the write issues the command
0x140    TBL_INDEX       RW    [15:0] entry index; a write loads TBL_DATA
0x144    TBL_SELECT      RW    [0] 0 instrument, 1 participant
0x148    TBL_DATA0..8    RO    at 0x148 + 4i, the loaded entry, see below
0x180    HASH_INSTR      RW    state hash readout, see State hash
0x184    HASH_LO         RO
0x188    HASH_HI         RO
0x18C    HASH_EPOCH      RO
0x200    COUNTER_LO/HI   RO    counter c at 0x200 + 8c (low word) and 0x204 + 8c (high word);
                               reading the low word latches the high word
=======  ==============  ====  ================================================================

STATUS.IDLE is clear from the cycle in which a message's last beat is accepted
at an ingress port, a link drop is registered or a CMD write is taken, until
the dispatcher has taken the message, reject, marker or admin command that it
makes, and while the dispatcher holds a message or the replay reader has a
record ready for the handle allocator. A CMD write refused in replay, which
makes no command, clears IDLE only in the cycle in which it is taken and the
next.

Admin commands. A write to CMD queues one admin command in the sequencer's
immediate queue. While the command cannot be queued, STATUS.CMD_BUSY is set
and the write response is held, except during replay (Journal and replay).
The register file takes no other write while it holds that response, so a
host that holds an output stream also holds its own later writes; reads go
on.
The command's effect happens at its place in sequence order.

==============  ====  ==============================================================
op              code  arguments
==============  ====  ==============================================================
INSTR_REF       1     instrument, price = new reference price
INSTR_TICK      2     instrument, A = tick size, B = lot size
INSTR_LIMITS    3     instrument, A = maximum quantity, B = band in ticks
INSTR_PROTECT   4     instrument, A = protection in ticks, B = minimum allocation
INSTR_PHASE     5     instrument, scope = new phase
INSTR_ENABLE    6     instrument, scope bit 0 = enable
PART_CONFIG     7     participant, scope = {home gateway [7:4], 0, mode [2:1], enable [0]}
INSTR_CANCEL    8     instrument
PART_CANCEL     9     participant, instrument, scope as in a mass cancel message
SNAPSHOT        10    instrument
CHECKPOINT      11    none
==============  ====  ==============================================================

An admin command with an instrument or participant out of range, an unknown
op, a refused phase transition, or invalid INSTR_REF or INSTR_TICK arguments
is an admin error: it is sequenced and journaled, changes nothing, sets
ADMIN_ERROR and IRQ_STATUS bit 1. ADMIN_ERROR gives the cause as a reason
code: FIELD for an unknown op, INSTRUMENT or PARTICIPANT for an index out of
range, PHASE for a refused transition or an INSTR_TICK outside CLOSED, and TICK
for invalid INSTR_REF or INSTR_TICK arguments. Self-trade mode 3 is reserved
and must not be written. PART_CONFIG also writes the ingress copy of
the home gateway when the command is written, ahead of its sequenced effect.

A TBL_INDEX write loads TBL_DATA0..8 with the entry of the written index in
the table that TBL_SELECT names, and its response is sent once they hold it,
with ``bvalid`` at most five cycles after the later of the address and data
handshakes, whatever the traffic, the output streams or a replay do. The
entry shows every admin command that pre-trade has applied. A command that is
sequenced but still on its way through pre-trade may not show yet.
A TBL_INDEX out of range loads the fields of entry 0. TBL_DATA words for an
instrument: 0 {phase [3:1], enable [0]}, 1 tick size,
2 lot size, 3 reference price low, 4 reference price high, 5 band, 6 maximum
quantity, 7 protection, 8 minimum allocation. For a participant: 0 {home [7:4], mode [2:1],
enable [0]}, others 0.

Counters:

=====  =======================================================
index  counts
=====  =======================================================
0      messages sequenced
1      ingress rejects
2      pre-trade rejects, STORE_FULL included
3      late messages
4      fill events, one for each pair of fill reports
5      reports discarded on a down link
6      core cycles
7      admin errors
=====  =======================================================

Reason codes
============

=====  ==================  ============  ==========================================================
code   name                raised by     meaning
=====  ==================  ============  ==========================================================
1      LENGTH              ingress       tlast not on the eighth beat
2      FIELD               ingress,      field out of range, reserved bits set or display not
                           core          allowed; replace type not the named order's (core)
3      PARTICIPANT         ingress       participant out of range
4      INSTRUMENT          ingress       instrument out of range
5      QUANTITY            ingress       zero quantity
6      HOME_GATEWAY        ingress       participant not homed on this port
7      TS_REGRESSION       ingress       timestamp below the port's last accepted
8      TS_AHEAD            ingress       timestamp beyond time + TS_AHEAD_MAX_NS
9      RATE                ingress       participant over the port's rate limit
16     INSTR_DISABLED      pre-trade     instrument disabled
17     PART_DISABLED       pre-trade     participant disabled
18     PHASE               pre-trade     message not allowed in the phase
19     MAX_QTY             pre-trade     above the maximum order quantity
20     LOT                 pre-trade     quantity or display not a multiple of the lot size
21     TICK                pre-trade     price not on a tick
22     LADDER              pre-trade     price outside the ladder
23     BAND                pre-trade     price outside the band
24     STORE_FULL          allocator     no free order handle
25     ADMIN               pre-trade     admin error
32     LEVELS_FULL         core          both candidate buckets full
33     UNKNOWN_HANDLE      core          handle unknown, stale or not owned
34     REPLACE_FILLED      core          replace quantity at or below filled
35     NO_LIQUIDITY        core          market order with no opposite order
36     FOK_UNFILLABLE      core          FOK not fully fillable
37     SELF_TRADE          core          self-trade prevention cancel
38     STOP_PRICE          core          stop trigger already reached by the last price
48     IOC_REMAINDER       core          IOC remainder cancelled
49     MARKET_REMAINDER    core          market order remainder cancelled
50     MASS_CANCEL         none          never sent
51     DISCONNECT          none          never sent
52     PURGE               core          order outside the ladder after a reference move
53     EXPIRY              core          day order expired at close
54     INSTR_CANCEL        core          order cancelled by an instrument mass cancel
=====  ==================  ============  ==========================================================

Requests that meet
==================

=====================================================  ==========================================================
requests                                               outcome
=====================================================  ==========================================================
allocation and free of the same index in one cycle     the allocation cannot take that index in that cycle; it is
                                                       free from the next cycle
store full and a free in the same cycle                the allocation is refused (STORE_FULL) in that cycle
cancel against an order being filled                   the cancel runs after the aggressor in sequence order and
                                                       sees the result
two messages of one instrument                         strictly in sequence order
messages of two instruments                            concurrent; output interleaving by core cycle, repeated on
                                                       replay
table write against a message in flight                the write is an admin command; messages sequenced before it
                                                       see the old value, after it the new
two ports with the same key                            impossible: rank differs per port
immediate queue against merge                          alternate; order taken from the journal
walker cancel against a fill of the same order         in sequence order within the instrument; a cancel for an
                                                       order already gone is dropped and not counted
new order during a mass cancel of its participant      never cancelled by that mass cancel
PART_CONFIG against reports in flight                  a report uses the home held when the core produces it
HOLD_W write against held messages                     a held message keeps the late flag set at its push, and
                                                       its release follows H (Sequencing)
reset against any transfer                             lost; no port is ready until init ends
stop triggered against the instrument's next message   the cascade ends first; the message sees its result
cancel or replace of a stop that a cascade triggers    sequenced after the cause, so it finds the order ended or
                                                       resting as a limit order (type 0)
=====================================================  ==========================================================

Targets and how they are measured
=================================

=======================================================  ==========================  ============================
target                                                   how measured                make target
=======================================================  ==========================  ============================
80 million sequenced messages per second (one per four   one-million-message random  ``make perf``
cycles), 64 instruments, 30% crossing                    run, cycles per message
each fill beyond the first at most two cycles            long sweep, cycles between  ``make test`` (core sweep)
                                                         fill events at the core
                                                         output
ack within 64 cycles, W = 0, idle engine                 cycles from the last        ``make test`` (latency)
                                                         ingress beat to the first
                                                         ack beat
auction uncross within 200 cycles plus two per level     dispatch of the uncross to  ``make test`` (auction)
                                                         the auction record
participant mass cancel or disconnect of 5,000 orders,   cycles from the walk's      ``make test``
idle engine: at most 2.00 cycles an order                first cancel record to its  (top_mass_alone,
                                                         last, per order; the take   top_disconnect_alone)
                                                         to closing acknowledgement
                                                         time is reported as
                                                         latency
participant mass cancel of 5,000 orders over 64          the same for the walker,    ``make perf``
instruments beside the throughput mix offered at one     and cycles per message      (top_mass_rate),
message every four cycles: walker at most 4.00 cycles    sequenced over the walk     ``make test``
                                                                                     (top_mass_walk)
an order, other messages at most 8.00 cycles a message
the same for INSTR_CANCEL beside traffic on other        the command's take to its   ``make test``
instruments                                              last record, per order,     (top_mass_instr)
                                                         and per message meanwhile
=======================================================  ==========================  ============================

Unit interfaces
===============

The units connect with valid/ready handshakes carrying the ``lme_pkg``
structures. A transfer happens in a cycle with valid and ready high. Valid and
data are held while ready is low. Units in the core domain take the advance
enable ``i_core_en``; in a cycle with it low, none of their state changes and
none of their outputs transfers.

=====================  ======================  ==========================  =====================================
from                   to                      signals                     carries
=====================  ======================  ==========================  =====================================
lme_ingress[p]         lme_seq                 hold_valid/ready, hold_msg  msg_t, accepted message or disconnect
lme_ingress[p]         lme_seq                 rej_valid/ready, rej_msg    msg_t, ingress reject with reason
lme_regs               lme_seq                 admin_valid/ready,          msg_t, kind ADMIN
                                               admin_msg
lme_seq                lme_regs                admin_room                  the immediate queue has room
lme_regs               lme_ingress[p]          home_wr_valid, part, port;  ingress home copy, rate settings
                                               rate_window, rate_limit
lme_regs               lme_seq                 hold_w                      W in ns
lme_seq                lme_freelist            valid/ready, msg            alloc_msg_t, handle fields zero
lme_replay             lme_freelist            valid/ready, msg            alloc_msg_t with journaled handle and
                                                                           core cycle
lme_freelist           lme_pretrade            valid/ready, msg            alloc_msg_t with handle
lme_pchain             lme_freelist            free_valid, free_index      one free per cycle, always accepted
lme_pretrade           lme_dispatch            valid/ready, msg            core_msg_t with table fields
lme_dispatch           lme_journal             take_valid, take_msg,       core_msg_t and the core cycle, only
                                               take_cycle; journal room    when the journal has room
lme_dispatch           lme_match               start_valid, start_ctx,     core_msg_t for an idle context
                                               start_msg
lme_match              lme_dispatch            done_valid, done_ctx        context finished
lme_dispatch           lme_pchain              link_valid, part, index,    link at the take; drop frees a
                                               seq, instr; drop_valid,     handle of a message that never rests
                                               index
lme_dispatch           lme_pchain              walk_valid/ready, walk_msg  a mass cancel or disconnect taken
lme_pchain             lme_dispatch            cancel_valid/ready,         walker cancels, and the closing ack
                                               cancel_msg, walk_end_valid  once the walk is complete
                                               and ready, walk_end_rpt
lme_match              lme_dispatch            done_gone                   a walker cancel found its order gone
lme_match              lme_pchain              unlink_valid, index         orders ended, up to two per cycle
lme_dispatch           lme_evgen               rpt_valid, rpt; home_wr     report_t for rejects at the take,
                                                                           home gateway updates
lme_match              lme_evgen               rpt_valid[2], rpt[2],       report_t and md_event_t per core
                                               md_valid, md                cycle
lme_evgen              lme_egress[g]           valid, rpt                  report_t for gateway g
lme_evgen              lme_mdtx                valid, md                   md_event_t
lme_evgen, lme_mdtx,   lme_core_ctl            room                        room for two cycles of worst case
lme_pchain
lme_match              lme_hash                hash_valid, hash_upd        hash_upd_t, one state hash update
                                                                           a core cycle
lme_dispatch           lme_hash                checkpoint                  CHECKPOINT taken
lme_regs               lme_hash                hash_rd_valid, instr;       HASH_INSTR readout
                                               done, value, epoch
lme_regs               lme_pretrade            tbl_rd_valid, select,       TBL_INDEX readout, done one or two
                                               index; done, data           cycles after valid rises
=====================  ======================  ==========================  =====================================

The mass-cancel walker in the chain unit sends each cancel to the dispatcher as
a core_msg_t of kind KIND_GATEWAY and msg_type MSG_CANCEL with scope 8'hFF,
carrying the order's handle, participant and instrument and the request's
sequence number. It joins its instrument's queue like a taken message but is
not journaled, because replay repeats the walk. The core sends no report for
it and raises done_gone with its done when the order was already gone.

Admin commands reuse core_msg_t fields on their way to the core. For
INSTR_PHASE, pos[2:0] carries the phase before the command and phase the new
one. For INSTR_REF, ref_shift is the number of words the base moves (the most
negative value means a full purge), cidx is the base index before the move and
pos the new reference position. For every admin command, call_price is
the reference price after the command, and the core takes the last price of
INSTR_REF, INSTR_TICK and INSTR_ENABLE from it, because price is journaled as
the command's argument. For INSTR_ENABLE, pos is the reference position and
cidx the base index. For INSTR_TICK, pos is LADDER_TICKS/2. For a stop type, trigger,
trigger_pos and trigger_cidx carry the trigger and its position and circular
index, and pos and cidx are zero for a stop. For INSTR_REF, INSTR_TICK,
INSTR_PHASE and INSTR_ENABLE, hash_delta is the CRC-64/XZ of the instrument
image before the command XOR that of the image after it, worked out by
pre-trade from its table with the last price zero in both images. The core
adds the change of the last price. These four commands go to the core, which passes hash_delta to the
state hash at their head step.

Latency budget, W = 0 and an idle engine, from the last ingress beat to the
first ack beat (64 cycles allowed):

=============================================  ======
stage                                          cycles
=============================================  ======
ingress, last beat to hold-back queue          4
hold-back queue to release                     8
handle allocator                               2
pre-trade, dividers included                   18
take, journal tap and insert step              10
event generator to first egress beat           6
total                                          48
=============================================  ======

Level hash. A level is found by two-choice hashing of its key k = {book (1
bit, 1 for the stop book), instrument (16 bits), side (1 bit), circular index
(13 bits)}, a 31-bit value. The levels of both books share the buckets. With B =
log2(NUM_LEVELS / 8), the two candidate buckets are the top B bits of the low
32 bits of k * 0x9E3779B1 (bucket RAM 0) and of k * 0x85EBCA6B (bucket RAM 1).
Each bucket has four ways. A new level goes to the candidate bucket with fewer
used ways, bucket RAM 0 on a tie, lowest free way first.
