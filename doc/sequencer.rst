=======================
Ingress and sequencer
=======================

Each gateway port has one ingress unit (``lme_ingress``) that turns 8-beat
messages into ``msg_t`` records, checks them and sends them either to its
hold-back queue in the sequencer or to the sequencer's immediate queue. The
sequencer (``lme_seq``) merges the hold-back queues by (timestamp, rank),
interleaves the immediate queue and gives every record its sequence number.

Ingress
=======

Ports
-----

===============  ===  =====  =============================================================
port             dir  width  meaning
===============  ===  =====  =============================================================
i_clk            in   1      clock
i_rst_n          in   1      synchronous reset, active low
i_enable         in   1      beats may be taken (initialization has ended, no replay)
i_time           in   64     time in ns
i_link_up        in   1      gateway link state
i_rx_tvalid      in   1      gateway stream valid
o_rx_tready      out  1      gateway stream ready
i_rx_tdata       in   64     beat, byte 0 in bits [7:0]
i_rx_tlast       in   1      last beat of a message
i_rate_window    in   32     RATE_WINDOW of the port in ns
i_rate_limit     in   16     RATE_LIMIT of the port
i_home_wr_valid  in   1      write of the home table copy
i_home_wr_part   in   16     its participant, ignored at or above NUM_PARTICIPANTS
i_home_wr_port   in   4      the participant's home gateway
o_hold_valid     out  1      accepted message or disconnect marker for the hold-back queue
i_hold_ready     in   1      hold-back queue ready
o_hold_msg       out  msg_t  the message with its slot
o_rej_valid      out  1      ingress reject for the immediate queue
i_rej_ready      in   1      immediate queue ready
o_rej_msg        out  msg_t  the reject, kind REJECT with its reason
o_busy           out  1      a unit is on its way through the port, for STATUS.IDLE
o_init_done      out  1      the rate counter sweep has ended
===============  ===  =====  =============================================================

================  =======  ============================================================
parameter         default  meaning
================  =======  ============================================================
PORT              0        the port's own number, for the home check and ``msg_t.port``
NUM_GATEWAYS      8        ports, 2 to 16, for the rotation slot
NUM_PARTICIPANTS  256      participants, a power of two
NUM_INSTRUMENTS   512      instruments, for the INSTRUMENT check
================  =======  ============================================================

Pipeline
--------

Beats are written into an 8-word assembly register, one beat per cycle. The
cycle that takes a ``tlast`` beat (or a disconnect marker, see below) starts one
unit down a three-stage pipeline. The pipeline never stalls. Instead
``o_rx_tready`` is held low unless both output queues (4 entries each) have room
for every unit in flight plus one.

==========  =================================================================
stage       work
==========  =================================================================
assembly    beat stored, arrival time and i_time + TS_AHEAD_MAX_NS registered
1           field checks 1 to 7 on the assembly register, rate counter read
2           rate check, last accepted timestamp, window start and counter write
3           slot added, push to the hold-back output or the reject output
==========  =================================================================

The output queues are ``lme_fifo`` instances with a registered head, so
``o_hold_valid`` rises 4 cycles after the last beat of an accepted message
(``make test TESTS=ingress_basic`` reports the largest value seen).

``o_rx_tready`` is low until the rate counter sweep ends, while ``i_enable`` or
``i_link_up`` is low, and while a disconnect marker waits.

``o_busy`` is high from the cycle that takes a ``tlast`` beat or registers a
link fall until the unit has left its output queue, the cycle of that transfer
included. It is also high while a disconnect marker waits to enter the
pipeline. The first cycle is formed combinationally from ``i_rx_tvalid``,
``i_rx_tlast`` and ``i_link_up``, and the rest from the stage valid bits, the
two queue counts and the marker flag. In the cycle in which the sequencer
takes a unit, ``o_busy`` still counts it, so the port and the sequencer's idle
flag never both miss it.

Length errors
-------------

A ``tlast`` before the eighth beat ends the unit as a LENGTH reject. When the
eighth beat has no ``tlast``, the port keeps the eight words and drops every
further beat up to and including the next ``tlast``, which ends the run as one
LENGTH reject. Words that were not received read as zero in the reject, and the
slot of a LENGTH reject is 0.

Checks
------

Checks 1 to 7 are evaluated in parallel in stage 1 and the first failing one
gives the reason. The home-gateway check reads a NUM_PARTICIPANTS x 1 flop
table, which is reset to "homed here" on port 0 and "not homed here" on every
other port, and which is written by ``i_home_wr_*`` for participants below
NUM_PARTICIPANTS. TS_AHEAD compares against i_time + TS_AHEAD_MAX_NS taken in
the cycle of the last beat, in 65-bit arithmetic.

The display quantity (bytes 36 to 39) is part of the FIELD check. A nonzero D
is a FIELD reject on a cancel or a mass cancel, on a new market, IOC or FOK
order, and on a new order or replace whose quantity is at or below it. A zero
quantity with a zero D is left to the QUANTITY check. D is carried in
``msg_t.display`` of an accepted message, and stage 2 clears it in a reject,
which the journal records without D.

The trigger (bytes 48 to 55) is checked in the same FIELD term. It must be zero
unless ord_type is 2 (stop) or 3 (stop limit). A stop type must have tif day
and D = 0, and a stop must also have price 0. A new order takes ord_type 0 to 3.
A replace takes ord_type 0, 2 or 3, the type of the order it names, and is
checked as that type, while a cancel and a mass cancel take ord_type 0 only.
The trigger is carried in ``msg_t.trigger`` and cleared in a reject, as D is,
and ``msg_t.ord_type`` keeps the low two bits of the raw byte, so a reject of
ord_type 6 carries 2.

Synthesized alone with these checks (``make synth SYNTH_RUNS=lme_ingress``),
the unit has 45,177 cells and 3 ps of slack by the synthesis tool's layout
estimate, against 43,032 cells and 0 ps on the same path on a copy of the tree
before stop orders. That path runs from ``i_rate_window`` through the
window-end adder, which the checks do not touch.

The rate window test A >= S + RATE_WINDOW compares the arrival time with a
register that holds S + RATE_WINDOW from the previous cycle. It is applied to
every complete 8-beat message, accepted or not, but not to LENGTH rejects or
markers. Because complete messages are at least 8 cycles apart, the one-cycle
lag never meets a window change made by the previous message. A change of
RATE_WINDOW or RATE_LIMIT applies to messages that reach stage 2 at least one
cycle later.

Rate counters
-------------

Counts are kept in two ``lme_ram_1r1w`` banks of NUM_PARTICIPANTS/2 entries,
split by the low participant bit, so that the reset sweep clears two entries a
cycle. An entry holds an 8-bit epoch and a 16-bit count that saturates. A new
window increments the port's epoch instead of clearing the RAM, and an entry
whose epoch differs from the current one counts as zero.

=====================  ========================================================
field                  meaning
=====================  ========================================================
epoch [23:16]          window in which the count was last written
count [15:0]           accepted messages of the participant in that window
=====================  ========================================================

To stop an old epoch from matching again after 256 windows, a scrub walks both
banks one row per cycle whenever stage 1 does not read, and rewrites a row with
a stale epoch as (current epoch, 0). One pass takes at most about
NUM_PARTICIPANTS/2 x 8/7 cycles, and the window can advance at most once per
8 cycles, so an entry is revisited within far fewer than 256 window changes.
The ``a_epoch_reach`` assertion checks that fewer than 127 windows start during
one pass. A write in the same cycle as a read of the same row is forwarded to
the read data.

Rotation slot
-------------

The slot floor(ts / 1000) mod NUM_GATEWAYS is computed by ``lme_ingress_slot``
in four stages without a divider. The 64-bit timestamp is split into sixteen
4-bit digits, and a constant table, built at elaboration by a constant function,
gives each digit's residue modulo 1000 x NUM_GATEWAYS. The stages add the
residues in four groups, add the groups, reduce the sum below the modulus with a
compare ladder over its first fifteen multiples, and turn the residue into the
slot with a ladder over multiples of 1000. The pipeline starts from the
timestamp beat (beat 5), so its result is ready when the message reaches
stage 3.

Disconnect
----------

The first cycle with ``i_link_up`` low after a high cycle drops the partial
message and records i_time as the marker's arrival time. In the next cycle the
marker's timestamp is set to the larger of the arrival time and the port's last
accepted timestamp, and the same value starts the slot pipeline and is written
to the last accepted timestamp. A message whose last beat was taken before the
fall is by then either in stage 2, where its timestamp is used if it is accepted
in that cycle, or already counted in the last accepted timestamp. A message
that arrives after the marker and is stamped below the marker's timestamp is
rejected for TS_REGRESSION. Timestamps therefore never decrease within the
port's hold-back queue, and the marker's slot is computed from its timestamp,
not from its arrival time.

The marker enters the pipeline three cycles after the fall, or later if the
hold-back output has no room, so it follows every message already accepted and
reaches stage 3 no earlier than its slot. ``o_rx_tready`` stays low until the
marker has entered. A second fall while a marker still waits adds no marker,
because no beat can be taken between the two.

Sequencer
=========

Ports
-----

=============  ===  ====================  ====================================================
port           dir  width                 meaning
=============  ===  ====================  ====================================================
i_clk          in   1                     clock
i_rst_n        in   1                     synchronous reset, active low
i_time         in   64                    time in ns
i_hold_w       in   14                    HOLD_W in ns, through the windows (see Windows)
i_replay       in   1                     CTRL.REPLAY: no load into the output register
i_rpl_take     in   1                     the allocator takes a replayed record
i_rpl_seq      in   64                    that record's sequence number
i_hold_valid   in   NUM_GATEWAYS          per port, a message for its hold-back queue
o_hold_ready   out  NUM_GATEWAYS          per port, the hold-back queue has room
i_hold_msg     in   NUM_GATEWAYS x msg_t  the messages
i_rej_valid    in   NUM_GATEWAYS          per port, an ingress reject
o_rej_ready    out  NUM_GATEWAYS          per port, the reject is taken
i_rej_msg      in   NUM_GATEWAYS x msg_t  the rejects
i_admin_valid  in   1                     admin command from the register file
o_admin_ready  out  1                     the command is taken
o_admin_room   out  1                     the immediate queue has room, for the register
                                          file's refusal of a command during replay
i_admin_msg    in   msg_t                 the command
o_valid        out  1                     sequenced message, from a register
i_ready        in   1                     the allocator takes it
o_msg          out  seq_msg_t             message, sequence number, late flag and release time
o_late         out  1                     one-cycle pulse in the first cycle of a late message
o_idle         out  1                     nothing in a queue, in the output register or at
                                          an input, in the same cycle (see Idle)
o_init_done    out  1                     high from the first cycle after reset
=============  ===  ====================  ====================================================

============  =======  ============================================
parameter     default  meaning
============  =======  ============================================
NUM_GATEWAYS  8        ports, 2 to 16 (the limit of the merge tree)
HOLD_DEPTH    512      RAM entries of each hold-back queue
============  =======  ============================================

Hold-back queues
----------------

Each port has an ``lme_fifo_sram`` of HOLD_DEPTH entries (plus its 4-entry input
and 2-entry output stages). An entry holds the message without its reason and
admin_op, which are zero for an accepted message and a marker, and without its
port, which is the queue's own. These are set again at the head. In place of
the late rule's limit timestamp + W (65 bits) the entry keeps the 14-bit window
W of the message, the late window W_L of the cycle the message was taken, and
the limit is added behind the head (see Merge). The entry is then 507 bits, within the two 256-bit columns of the
RAM's macros, so a queue of 512 entries stays at four 256 x 256 macros, 32 in
the equities build and 64 in the futures build. The trigger and the second
ord_type bit add 65 bits to the entry, and with the due time kept it would be
562 bits. The macro choice of ``lme_ram_pkg`` then takes 36 tiles of
256 x 32 a queue, 288 macros in the equities build and 576 in the futures build.

==============================  ====  ===================================
entry field                     bits  source
==============================  ====  ===================================
kind, msg_type                  12    message
side, ord_type, tif             5     message
participant, instrument         32    message
clord_id, price, trigger        192   message
qty, display, handle            96    message
stp_group, scope                24    message
timestamp, arrival              128   message
slot                            4     message
w                               14    W_L in the cycle of the push
==============================  ====  ===================================

Synthesized alone (``make synth SYNTH_RUNS=lme_seq``), the sequencer keeps its
32 macros and has 118,025 cells and 110 ps of slack by the synthesis tool's
layout estimate, against 118,557 cells and 115 ps on a copy of the tree before
stop orders. The adder of the due time has left the path from ``i_hold_w``
into the queues, which was the worst path there. These figures predate the
windows, which add about 230 flops, a 64-bit subtract and a split 64-bit compare
between registers. The head of each queue is the output register of the FIFO,
so the head keys are in flops.

Merge
-----

``lme_seq_merge`` finds the smallest key (timestamp, rank), with
rank = (port - slot) mod NUM_GATEWAYS, among the valid heads. It compares two
levels per stage (groups of four, then the four group winners), so its result
describes the heads of two cycles before. A release is allowed only while the
merge is settled, which means that no head changed in the current or the
previous cycle and no queue holds entries without a valid head. A head that
arrives, or that follows a release, therefore holds every release until the
tree has seen it. The late limit timestamp + w of each head is registered one
cycle after the head and the late flag (arrival + SEQ_D_NS > limit) one cycle
later. The ripe flag (timestamp at most the release horizon H, see Windows) is
registered one cycle after the head, from the horizon register. Both flags are
held low in a cycle in which the head is new, so the limit of the head before
it is never used. They are computed from the head rather than at the push, so
that the adder and the compares stay off the path from the input ports. A head
is settled for two cycles before it can be released, so both flags describe it
when they are used, and the extra register adds no cycle to a release.

Release rules, evaluated in the cycle the output register is loaded:

* Nothing is loaded while ``i_replay`` is set.
* A late head is released first, in round-robin order among ports with a late
  head.
* Otherwise the tree winner is released if it is ripe.
* Held and immediate messages alternate when both are ready.
* A message is loaded only into an empty output register, so releases are at
  least two cycles apart and ``o_valid`` never rises in the cycle after a
  transfer.

The sequence number (64 bits, 1 after reset) and ``release_time`` (i_time in the
loading cycle) are written with the message. ``o_late`` pulses in the first
cycle of ``o_valid`` for a late message.

Windows
-------

The sequencer keeps the windows of the interface's Sequencing rules in
registers: the late window W_L and the release window W_R (14 bits each), a
fall counter (4 bits) and the release horizon H (64 bits), all 0 after reset.
``i_time`` arrives late in the cycle, so it is only registered: ``time_r`` holds
it from the cycle before and ``time_prev_r`` from the cycle before that, and
every window step works on these registers.

* The advance is ``time_r - time_prev_r``, 0 in the first cycle after reset and
  if the time went back, and saturated at 16,383.
* W_L becomes HOLD_W when HOLD_W is not above it or when W_L plus the advance
  reaches HOLD_W, and W_L plus the advance otherwise.
* A fall of W_L (HOLD_W below W_L) loads the counter with SEQ_W_FALL_CYCLES,
  and the counter then counts down to 0. While it is not 0, W_R keeps its
  value, or takes W_L's if W_L grows past it, so W_R is never below W_L.
  Otherwise W_R equals W_L.
* H becomes ``time_prev_r`` - W_R when that is larger, and is 0 while it is
  negative, so H never decreases. The compare runs in two 32-bit halves.

The advance that W_L takes is the step that ``time_prev_r`` takes into the next
cycle, so ``time_prev_r`` - W_L, and with it H, stands still while a raise
takes effect. The windows thus see ``i_time`` two cycles late and HOLD_W one
cycle late. A message takes W_L of the cycle of its push, and a head becomes
ripe in the cycle after H reaches its timestamp.

Sequence numbers and replay
---------------------------

The sequence number advances with each load. Each replayed record that the
handle allocator takes (``i_rpl_take``, from ``replay_valid && replay_ready`` in
``lme_top``) loads it with the record's sequence number plus 1. Nothing is
loaded while ``i_replay`` (CTRL.REPLAY) is set, so an admin command written to
CMD in replay waits in the immediate queue. The first load after CTRL.REPLAY is
cleared therefore takes the number after the last record that the allocator
took, or the number where it stood if the allocator took none. A record that
the replay reader still holds when replay ends, or one stopped by a replay
error, was never taken and changes nothing. A take needs ``i_replay`` and a load
needs its absence, so the two never meet. In replay the register file refuses a
CMD write that finds the immediate queue full, which it sees from
``o_admin_room`` (Interface specification, Journal and replay).

Idle
----

``o_idle`` is combinational and has no lag. It is high exactly when no
hold-back queue holds an entry (their counts include the input and output
stages), the immediate queue is empty, the output register is empty, and none
of ``i_hold_valid``, ``i_rej_valid`` and ``i_admin_valid`` is high. A message is
therefore covered from the cycle it is offered at a sequencer input until the
allocator takes it from the output register. ``lme_host`` covers it from that
take on. The sequencer does not cover a message that is still in an ingress
unit's pipeline or in its output queue without being offered.

Immediate queue
---------------

Ingress rejects and admin commands are taken one per cycle by a round-robin
arbiter over the NUM_GATEWAYS reject inputs and the admin input, into a 4-entry
``lme_fifo``.

Latency and rate
----------------

=====================================================  ========  ====================================
path                                                   cycles    measured by
=====================================================  ========  ====================================
last ingress beat to ``o_hold_valid``                  4         ``make test TESTS=ingress_basic``
hold-back transfer to ``o_valid``, idle, W = 0         5         ``make test TESTS=seq_latency``
=====================================================  ========  ====================================

Ordering
--------

A message that is not late has arrival + SEQ_D_NS <= timestamp + W, where W is
W_L in the cycle of its push. When its queue has room it is pushed 4 cycles
after its arrival, and from the next cycle its queue holds every release until
the tree has seen its key. Only a release decided in or before the cycle of the
push can pass it. Such a release uses a horizon of at most ``time_prev_r`` -
W_L of the push cycle, since W_R is never below W_L, W_L grows by no more than
``time_prev_r`` advances, and a fall only lowers it. That bound is the arrival
time, plus the advance of ``i_time`` over the two cycles after the arrival,
minus W. The message is therefore never passed by a larger key while ``i_time``
advances by less than SEQ_D_NS over two cycles, the step limit of the
interface specification (Sequencing), across every HOLD_W write. The hold of
W_R after a fall
is not needed by this argument, because a message blocks from its push on. It
follows the interface's rule, and it delays releases for at most
SEQ_W_FALL_CYCLES cycles after a fall. The guarantee does not cover a message
that waited at a full hold-back queue.

The concurrent assertion ``a_merge_order`` checks in every simulation that a
released held message comes from a valid head and, when it is not late, has the
smallest key of all heads, has a timestamp at most H, and leaves while no queue
has an entry without a head. ``formal/lme_seq.sby`` proves the same expression,
together with the window rules of ``a_release_window_covers``,
``a_horizon_rises`` and ``a_late_window_bound``, by bounded model checking to
depth 24 with 2 ports, HOLD_DEPTH 2 and times limited to 12 bits.
``formal/lme_seq_unbounded.sby`` proves them at every depth by k-induction with
4 ports, HOLD_DEPTH 4 and full-width times. In both proofs HOLD_W,
``i_replay``, ``i_rpl_take`` and ``i_rpl_seq`` are free in every cycle. The
environment assumes only a reset in the first cycle, a time that never
decreases, slots below NUM_GATEWAYS and, in the bounded proof, the narrow
times.

Assertions
==========

==========================  =====================================================================
assertion                   checks
==========================  =====================================================================
a_merge_order               merge order, as above
a_held_from_head            a held release reads a valid head while the merge is settled
a_spacing                   no two loads in consecutive cycles
a_seq_gap_free              each load takes the next sequence number
a_seq_replay_take           a replayed record's take sets the next number to its own plus 1
a_no_load_in_replay         nothing is loaded while ``i_replay`` is set
a_replay_take_in_replay     a replayed record is taken only while ``i_replay`` is set
a_release_window_covers     W_R is never below W_L
a_horizon_rises             the release horizon never decreases
a_late_window_bound         W_L is never above the HOLD_W of the cycle before, after a fall too
a_output_stable             ``o_msg`` is held while ``o_valid`` waits for ``i_ready``
a_hold_room, a_reject_room  the ingress credit never overfills an output queue
a_ready_rules               ``o_rx_tready`` only with the link up, enabled and initialized
a_epoch_reach               fewer than 127 windows start during one scrub pass
a_message_spacing           complete messages reach the rate counters at least two cycles apart
a_marker_stamp_order        a marker enters stage 1 with no message left to accept, and its
                            timestamp is at least its arrival and equals the last accepted
                            timestamp
a_last_ts_rises             the last accepted timestamp never falls outside a reset
a_busy_output               ``o_busy`` is high while either output queue offers a unit
a_slot_range                every slot is below NUM_GATEWAYS
a_held_fields_zero          a message entering a hold-back queue has a zero reason and admin_op
a_held_port                 a message entering a hold-back queue carries that queue's port
a_trigger_on_stops          an accepted message has a zero trigger unless it is a stop type
g_entry_width               elaboration error when a queue entry is wider than 512 bits
==========================  =====================================================================
