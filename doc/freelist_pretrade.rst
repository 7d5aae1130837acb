==============================
Handle allocator and pre-trade
==============================

The handle allocator (``lme_freelist``) gives every accepted new order the
lowest free order index and builds its handle. Pre-trade (``lme_pretrade``)
holds the instrument and participant tables, applies the checks of the
instrument's phase and applies the admin commands, in sequence order. Both sit
between the sequencer and the dispatcher, outside the core domain.

Handle allocator
================

Operation
---------

Free indexes are kept in a two-level bitmap of 64-bit words. Each leaf word
covers 64 order indexes and is held in a register-file RAM (``lme_ram_1r1w``,
banks of at most 2,048 words). One summary bit per leaf word, held in flops,
is set when the word has a free index. The top level is the OR of each group of
64 summary bits. The lowest free index is found from the summary flops and one
leaf word.

Allocation works from one leaf word held in a register, the cached word. An
allocation takes the lowest set bit of the cached word when the cached word is
the lowest word with a free index. Otherwise the allocator writes the cached
word back, reads the lowest word from the RAM and takes the allocation one
cycle later. After the init sweep word 0 is in the cache, so an allocation in
the first cycle after ``o_init_done`` rises is served at once.

A free of an index in the cached word updates the register. A free of another
word is a read-modify-write of the RAM through a one-entry write stage, which
merges a second free of the same word and hands its data to a refill of that
word. A word whose summary bit is clear is taken as all zero, so its RAM
content is not read.

The allocator takes one message and one free per cycle. An allocation waits
for one cycle when its word must be fetched. The refill also waits while a free
of another non-empty word holds the RAM read port, or while a dirty cached word
and the free write stage need the write port in the same cycle. A free is never
refused.

==============================  =============================================================
message                         action
==============================  =============================================================
live mode, gateway new order    lowest free index; ``handle_valid`` 1 and ``handle`` set, or
with reason NONE                ``handle_valid`` 0 when no index is free (reason stays NONE)
replay mode, ``handle_valid``   the index of ``handle`` is claimed; the message waits while
                                that index is in use
any other message               passed through unchanged
==============================  =============================================================

The handle is ``make_handle(ORDER_W, index, seq[31:0])``: the index in the low
log2(NUM_ORDERS) bits and the low bits of the sequence number above it.

A free and an allocation in the same cycle do not meet: the allocation of that
cycle sees the bitmap before the free, as the specification requires for a full
store.

Ports and timing
----------------

===================  ======  ================  ==============================================
port                 dir     width             meaning
===================  ======  ================  ==============================================
i_replay             in      1                 claim journaled handles instead of allocating
i_valid, o_ready     in/out  1                 message handshake
i_msg                in      alloc_msg_t       message from the sequencer or replay reader
o_valid, i_ready     out/in  1                 message handshake towards pre-trade
o_msg                out     alloc_msg_t       message with handle fields
i_free_valid         in      1                 free of ``i_free_index``, always accepted
i_free_index         in      ORDER_W           index to free
o_init_done          out     1                 init sweep finished
===================  ======  ================  ==============================================

A message is on ``o_valid`` two cycles after it is taken. ``o_ready`` depends
combinationally on ``i_ready``. The init sweep writes one leaf word per cycle,
NUM_ORDERS/64 cycles in all. A free must not come before ``o_init_done``
rises. The logic would ignore it, but an assertion reports it as an error.

The parameter ``WORD_W`` (default 64) sets the word width. Other values serve
only the formal proof at small sizes.

Checks
------

The module asserts that an allocated index is free and a freed index is in use
(against a simulation-only reference bitmap), that the summary bit of the
cached word matches its contents, and the output hold rule.

``formal/lme_freelist.sby`` proves with ``abc pdr``, unbounded, that a tracked
symbolic index is never delivered twice with ``handle_valid`` set unless it was
freed in between. The environment may free the tracked index only while it is
out, gives sequencer messages no handle, and is otherwise free (any message,
replay mode in any cycle, any other free, any reset). The proof runs at 32
orders in 4-bit words, which gives eight leaf words in two summary groups, so
the cache refill, the write-back and the free write stage all take part.
Concurrent assertions are left out of the proof, because
the Yosys front end does not read them.

Pre-trade
=========

Pipeline
--------

Pre-trade is one in-order pipeline with a single advance enable, so a message
leaves exactly 18 cycles after it is taken when the output is ready.

==========  ===================================================================
cycle       step
==========  ===================================================================
0           take; read the instrument and participant entries
1           table stage: disabled, phase and maximum quantity checks; admin
            commands and their table write; trigger - ladder_base; lot and
            display dividers started
2           ladder windows of the price and of the trigger (difference against
            T << LADDER_W); position divider started
2 + P       position divider result: TICK and BAND of the price, position and
            circular index
18          lot and display divider results: LOT, TICK of the trigger, trigger
            position and circular index; the reason is chosen and the message
            leaves
==========  ===================================================================

P is the position divider's latency, ceil(LADDER_W/2) + 1. The three dividers
are ``lme_div`` with two quotient bits per stage. The display divider divides
the display quantity by the lot size beside the lot divider, with the same
depth, so the LOT check of D adds no cycle. It carries a tag that is set when
D is nonzero, and only then can its overflow or remainder give LOT, so a plain
order is judged by its quantity alone. The price's position has the position
divider, and a stop limit uses it for its limit price. The lot divider, the
display divider and the trigger's ladder window are in
``lme_pretrade_divide``.

A stop type has D = 0, so the display divider is free for it and divides the
trigger's difference from the ladder base by the tick size instead, with a
second tag bit that marks the result as the trigger's. The dividend is the low
QTY_W + LADDER_W bits of the difference, worked out in the table stage. A
trigger outside the ladder divides those bits as they are, and its result is
dropped, because LADDER comes before TICK. The trigger costs no stage, so a
message still leaves 18 cycles after it is taken.

The divider's overflow check on its dividend follows the trigger's difference
in the table stage. With the two-way split of the price's difference, that path
had 12 ps of slack, so the trigger's difference is subtracted in four 17-bit
segments, each worked out for either borrow and picked by the borrow of the
segment below. Synthesized alone (``make synth SYNTH_RUNS=lme_pretrade``),
pre-trade had 63,540 cells, 36 macros and 64 ps of slack by the synthesis
tool's layout estimate with stop orders, against 58,447 cells, 36 macros and
70 ps on a copy of the tree before stop orders. The worst path ends in
``lme_pretrade_ref`` in both, and the trigger's path is not among the
reported worst paths. On the present tree the same run gives 63,425 cells,
36 macros and 65 ps, against 63,507 cells, 36 macros and 12 ps just before the
table access moved into ``lme_pretrade_access``, with the worst path in
``lme_pretrade_ref`` again. The split adds and removes no register, so the
difference comes from synthesis.

The message itself waits in a 32-entry RAM ring while its checks run
(``lme_pretrade_payload``). A ring entry leaves out the ingress reason, which
the checks carry, the arrival time and the slot, none of which pre-trade passes
on, and it holds one handle, the allocated one when ``handle_valid`` is set.
It is 631 bits with the trigger, 14 tiles of the 32 x 46 register file as
before, where the whole message (739 bits) would need 17 and the wrapper allows
at most 16. The checks and admin commands of the table stage are in
``lme_pretrade_table``.

The reason is the first failing check in the order of the specification:
INSTR_DISABLED, PART_DISABLED, PHASE, MAX_QTY, LOT, LADDER, TICK, BAND,
STORE_FULL. An ingress reject keeps its reason. A disconnect marker and a mass
cancel are not checked, and a cancel is checked for PHASE only.

A new order or replace is checked as the type it carries:

==============  ============================  ==================
ord_type        LADDER and TICK               BAND
==============  ============================  ==================
0 limit         price                         price
1 market        none                          none
2 stop          trigger                       none
3 stop limit    price and trigger             price
==============  ============================  ==================

LADDER is given when either value is outside the ladder, and then TICK when
either is off a tick. A new stop type passes the phase check in PRE_OPEN,
CONTINUOUS and CLOSING, as a new limit day order does, and a replace keeps its
row of the phase table whatever its type.

Tables
------

Both tables are single-port RAMs (``lme_ram_sp``). The init sweep writes the
defaults of the specification to every entry in max(NUM_INSTRUMENTS,
NUM_PARTICIPANTS) cycles. The tables, the select of their one port, the init
sweep and the register file readout are in ``lme_pretrade_access``, and
``lme_pretrade`` decides which user takes the port in each cycle.

Table hazards are resolved by stalling. An admin command writes its entry in
the cycle in which it leaves stage 0, and nothing is taken in that cycle. A
message taken after an admin command therefore reads the new value, even
when it follows it directly.

A register-file table read (``i_tbl_rd_valid``) takes the RAM port for one
cycle, the first in which no admin command writes, so it waits one cycle at
most, and no message is taken in that cycle. The read never waits for the
pipeline. When stage 0 holds a message that cannot advance, the read goes
ahead of it, and stage 0 reads its own entries again in the next cycle. In
that cycle stage 0 neither advances nor writes, and the next stage gets a
bubble. The read returns the table as written by the commands that have left
stage 0, so a command held in stage 0 does not show yet. ``o_tbl_rd_done``
rises in the cycle after the read with the entry in the TBL_DATA layout, the
packed struct ``tbl_instr_data_t`` or ``tbl_part_data_t`` of ``lme_pkg``. An
index out of range reads the fields of entry 0, as the register map gives.

A message whose instrument or participant index is out of range reads entry 0.
Its table fields are then those of entry 0 and carry no meaning.

INSTR_REF and INSTR_TICK
------------------------

These two commands need an exact 64-bit division. Their arguments are worked
out by ``lme_pretrade_ref`` before the command is taken: the unit reads the
instrument entry, divides the price difference (INSTR_REF) or the reference
price (INSTR_TICK) by the tick size, and forms the new entry. Nothing behind
the command is taken meanwhile, about 38 cycles. The command then passes
through the pipeline like any other and writes the precomputed entry in its
table stage.

Only one such division is in flight, so the divider is a single radix-4 step
used 33 times over the 65-bit dividend rather than a pipeline of 33 stages.
Its step is ``div_radix4_step`` of ``lme_div_pkg``, the function that the
two-bit stages of ``lme_div`` call, and the division takes as many cycles as
the pipeline did.

Admin commands
--------------

An admin command with an error changes nothing and leaves with reason ADMIN.
``o_admin_error`` pulses when it leaves, with the cause on
``o_admin_error_reason`` and its sequence number on ``o_admin_error_seq``.

=======================================================  ===============
error                                                    cause reported
=======================================================  ===============
unknown op (0 or above 11)                               FIELD
instrument out of range (instrument ops, PART_CANCEL     INSTRUMENT
with scope 1)
participant out of range (PART_CONFIG, PART_CANCEL)      PARTICIPANT
refused phase transition                                 PHASE
INSTR_TICK while the phase is not CLOSED                 PHASE
INSTR_REF price not a multiple of the tick size from     TICK
the ladder base; INSTR_TICK with a zero argument or a
reference price that is not a multiple of the new tick
=======================================================  ===============

Table fields on the output
--------------------------

==============  ================================================================
field           value
==============  ================================================================
phase           the instrument's phase after the message
price           the message's price, which the journal keeps
trigger         the message's trigger
pos             new or replace of a limit order or stop limit: position of the
                price (floor of the division, 0 outside the ladder); new market
                order in PRE_OPEN or CLOSING: position of its protection limit;
                INSTR_REF: new reference position; accepted INSTR_ENABLE: the
                reference position; accepted INSTR_TICK: LADDER_TICKS/2;
                INSTR_PHASE: the phase before the command; otherwise 0
cidx            new or replace of a limit order or stop limit, call-phase market
                order: (base_index + pos) mod LADDER_TICKS; INSTR_REF:
                base_index before the move; accepted INSTR_ENABLE: base_index;
                accepted INSTR_PHASE: the reference position; otherwise 0
trigger_pos     new or replace of a stop type with its trigger in the ladder:
                position of the trigger (floor of the division); otherwise 0
trigger_cidx    as trigger_pos: (base_index + trigger_pos) mod LADDER_TICKS;
                otherwise 0
call_price      new market order in PRE_OPEN or CLOSING: the price of its protection
                limit; otherwise the instrument's reference price after the message
protect_ticks   the instrument's protection after the message
min_alloc       the instrument's minimum allocation after the message
stp_mode, home  the participant's entry after the message
ref_shift       INSTR_REF: words moved, signed, or the most negative value for a
                full purge; otherwise 0
hash_delta      INSTR_REF, INSTR_TICK, INSTR_PHASE and INSTR_ENABLE without an
                error: CRC-64/XZ of the 40-byte instrument image before XOR that
                after, bits 319:256 (the last price) zero in both; otherwise 0
handle          the allocated handle when ``handle_valid``, else the message's
==============  ================================================================

A new market order in PRE_OPEN or CLOSING passes the phase check. Its limit
position is the reference position plus (buy) or minus (sell) the protection,
clipped to 0 and LADDER_TICKS-1, worked out in the table stage. Its price, the
position times the tick size less the ladder difference of its zero price, is
formed in the next two stages (a multiply, then an add), and the message
leaves with ``call_price`` set. The LADDER, TICK and BAND checks do not apply
to it.

``o_reject`` pulses when a gateway message leaves with a reason.

Ports
-----

=====================  ======  ===========  ==================================================
port                   dir     width        meaning
=====================  ======  ===========  ==================================================
i_clk                  in      1            clock
i_rst_n                in      1            synchronous reset, active low
i_valid, o_ready       in/out  1            message handshake
i_msg                  in      alloc_msg_t  message from the handle allocator
o_valid, i_ready       out/in  1            message handshake towards the dispatcher
o_msg                  out     core_msg_t   message with its reason and table fields
i_tbl_rd_valid         in      1            table read of the register file
i_tbl_rd_select        in      1            0 for the instrument table, 1 for the participant
                                            table
i_tbl_rd_index         in      TBL_INDEX_W  entry to read
o_tbl_rd_done          out     1            the read data are valid
o_tbl_rd_data          out     288          the entry in the TBL_DATA layout
o_reject               out     1            a gateway message leaves with a reason
o_admin_error          out     1            an admin command with an error leaves
o_admin_error_reason   out     reason_e     its cause
o_admin_error_seq      out     seq_t        its sequence number
o_init_done            out     1            both tables swept
=====================  ======  ===========  ==================================================

Verification
============

The testbenches check every output against models written from the
specification and end with ``TEST PASSED`` or ``TEST FAILED``. They are listed
in ``dv/tests.d/alloc.list`` and run with ``make test GROUPS=alloc``.

=========================  ======================================================
test                       content
=========================  ======================================================
freelist_full_free         full store, a new order and a free in the same cycle
freelist_exhaust           exhaustion, frees in random order, recovery
freelist_random            random traffic and backpressure against a model,
                           including full-store phases (also at 8,192 orders)
freelist_replay            replay claims, some of indexes still in use
freelist_reset             reset in mid-traffic, allocation in the first cycle
                           after init, random start state
freelist_randinit          random traffic from a random start state
pretrade_random            every reason in every phase where it can occur,
                           every transition, admin errors, reference moves,
                           table reads, display quantities on and off a lot
pretrade_hazard            input always valid and output always ready: admin
                           command then order for the same instrument, latency
                           exactly 18
pretrade_backpressure      output ready 30% of cycles, frequent table reads,
                           random start state
pretrade_wide_ladder       LADDER_TICKS 8,192 and 5 instruments
pretrade_stops             as pretrade_random with 60% of new orders and
                           replaces of a stop type
pretrade_stops_hazard      as pretrade_hazard with 60% stop types and
                           LADDER_TICKS 8,192
pretrade_readout           output held for 20 to 200 cycles at a time and ready
                           for 1 to 8, a table read in most cycles, half of
                           them of the entries of the youngest message taken
=========================  ======================================================

One in four new limit day orders and replaces of more than one lot carries a
display quantity of whole lots below its quantity, and one in five of those is
moved off a lot. Every pre-trade test fails unless some display quantity gave
LOT with a quantity on a lot and some passed.

In every pre-trade test 15% of new orders and replaces are of a stop type
(``+stop_percent`` sets the share), with a trigger drawn as a limit price is:
near the reference position, sometimes off a tick and sometimes outside the
ladder. Ingress rejects that pass through carry a random ord_type and trigger.
Every test fails unless each of these was seen: LADDER and TICK given once by a
stop limit's price and once by a trigger, BAND, MAX_QTY, LOT, INSTR_DISABLED and
PART_DISABLED on a stop type, a stop and a stop limit passing in each of
PRE_OPEN, CONTINUOUS and CLOSING, a stop type refused in CLOSED and in HALTED,
a passing replace of each of the types 0, 2 and 3, a passing trigger further
from the reference position than the band, a trigger whose circular index
wraps, and an INSTR_ENABLE or INSTR_TICK with its price and position.

A table read is judged by the readout rule of the Tables section. Only the
youngest message taken can be in stage 0, so a read can miss only that
message, and only when it is an admin command. The testbench places it from
the ports. In a cycle with the output valid and not ready every stage holds,
and in a cycle with the output ready every stage moves except a stage 0 that
reads its entries again after a table read. A read must miss the command while
it is placed in stage 0 and must show it once it is placed further on. A cycle
with the output neither valid nor ready leaves its place open, and a read may
then show either entry until a later cycle or read places it.
``o_tbl_rd_done`` must rise one cycle after ``i_tbl_rd_valid``, or two when an
admin command may have left stage 0 in the first. A read must not go ahead of
an admin command in stage 0 in a cycle with the output ready, and no message
may be taken from the rise of ``i_tbl_rd_valid`` to the read. pretrade_readout
fails unless some reads went ahead of a held order and named another entry,
and some went ahead of a held admin command that changes the entry read.

The allocator's testbench keeps its own count of free indexes from the
messages it sees taken and the frees it sends, and expects a new order to be
refused exactly when that count is zero.
