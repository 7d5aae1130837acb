===============================================
Dispatcher, participant chains and core control
===============================================

Three units sit at the entry of the core domain. ``lme_core_ctl`` holds the
advance enable and the core-cycle counter. ``lme_dispatch`` takes sequenced
messages from pre-trade, taps them to the journal, ends the messages that need
no book work and hands the rest to the contexts of ``lme_match``, one
instrument per context. ``lme_pchain`` keeps every participant's chain of
orders and returns the handle of every order that ends to the handle
allocator. The mass-cancel walker (``lme_mcancel``, inside the chain unit)
follows those chains and sends one cancel per order back into the
dispatcher.

The host unit ``lme_host``, which turns the idle flags of the ingress ports,
the sequencer and the dispatcher and the core enable into STATUS.IDLE and the
counters, is described here as well.

All four are synchronous to ``i_clk`` with a synchronous active-low reset.
The dispatcher and the chain unit change state only in a cycle with
``i_core_en`` high, with the one exception of the chain unit's drain described
below.

Core control
============

The enable register is set in cycle t+1 when every room input is high and the
replay hold is low in cycle t. The core-cycle counter starts at 0 after reset
and counts the cycles in which the enable is high, so the core cycle of a take
is the counter value in the take cycle. The room inputs are combined in one
AND, so the top decides which units stop the core. An ``o_init_done`` must not
be given as a room, because the init sweeps themselves advance with the
enable.

===============  ===  ===========  ==============================================
port             dir  width        meaning
===============  ===  ===========  ==============================================
i_room           in   N_ROOM       every unit's room for two core cycles
i_replay_hold    in   1            replay record not at the dispatcher
o_core_en        out  1            advance enable, a register
o_core_cycle     out  64           enabled cycles since reset
===============  ===  ===========  ==============================================

Host unit
=========

``lme_host`` holds the register file ``lme_regs`` behind the AXI4-Lite port
and computes what its STATUS.IDLE bit and its counters read. The AXI4-Lite
signals and every register output pass through unchanged, so the host unit
adds no cycle at the ports.

STATUS.IDLE is high when no ingress port is busy, the sequencer and the
dispatcher report idle, no replay record is offered to the handle allocator,
no message is on its way from the allocator's input to the dispatcher's take,
and no CMD write is being taken. The allocator-to-take term is a count of 8
bits, up by one for a transfer into the allocator and down by one for a take,
which covers the inner stages of the allocator and pre-trade. Its assertions
forbid a take while it is zero and a transfer in while it is full.

A STATUS read takes IDLE in the cycle in which its address is accepted, and a
CTRL write that sets REPLAY checks it in the cycle after both of its
handshakes. IDLE is combinational in the events that clear it, so a read or a
CTRL write in the cycle of the event already finds it clear:

* an ingress port's busy flag rises in the cycle that takes a last beat or
  registers a link fall;
* ``lme_regs`` clears IDLE in the cycle that completes the address and data
  handshakes of a CMD write and in the next cycle, in which the write is
  carried out. From then on ``o_admin_valid`` is high, which the sequencer's
  idle flag covers, unless the command was refused in replay and never
  raises it.

Each counter register adds its increment in every cycle:

=====  ===================  ==============================================================
index  counter              increment
=====  ===================  ==============================================================
0      messages sequenced   1 for a transfer out of the sequencer
1      ingress rejects      1 for such a transfer of a reject
2      pre-trade rejects    pre-trade's reject flag
3      late messages        the sequencer's late flag
4      fills                the matching core's fill flag in an enabled cycle
5      discards             the number of egress ports that discard a report in the cycle
6      core cycles          1 in an enabled cycle
7      admin errors         pre-trade's admin error flag
=====  ===================  ==============================================================

The increments are ``$clog2(NUM_GATEWAYS + 1)`` bits wide, enough for a
discard on every gateway in one cycle.

=====================  ===  =====================================================
port                   dir  meaning
=====================  ===  =====================================================
i_axil_*, o_axil_*     i/o  AXI4-Lite port of the block
o_irq                  out  interrupt
o_hold_w ... o_replay  out  register outputs of ``lme_regs``, passed through
i_tbl_rd_*,            in   table and state hash readout, replay and admin error
i_hash_rd_*,                status, passed to ``lme_regs``
i_replay_*,
i_admin_error*
i_core_en              in   advance enable
i_seq_take             in   transfer out of the sequencer
i_seq_reject           in   the sequencer's message is an ingress reject
i_seq_late             in   late message
i_seq_idle             in   sequencer idle
i_ingress_busy         in   busy flag of each ingress port
i_replay_valid         in   replay record offered to the allocator
i_front_take           in   transfer into the allocator
i_pretrade_take        in   the dispatcher's take
i_pretrade_reject      in   pre-trade reject
i_dispatch_idle        in   dispatcher idle
i_fill                 in   fill of the matching core
i_discard              in   report discarded, one bit per gateway
=====================  ===  =====================================================

Dispatcher
==========

The take
--------

A message is taken in a cycle with ``i_valid`` and ``o_ready`` high. ``o_ready``
is high only in an enabled cycle after the init sweep, and only when these
hold:

* a message with book work finds a free pending-buffer entry, counting the one
  the message of the previous cycle will use, and the message store's write
  buffer is not holding;
* a checkpoint finds the dispatcher idle;
* no waiting instrument is being bound to a context in this cycle, the
  walker's closing acknowledgement is not taken in this cycle, and no walker
  cancel goes ahead of the take by the walker's share (below);
* a mass cancel, PART_CANCEL, disconnect marker or PART_CONFIG finds room in
  the walker's request queue (``i_walk_ready``);
* in live mode the journal has room; in replay mode the record's
  ``replay_cycle`` equals ``i_core_cycle``.

In the take cycle the message and the core cycle go to the journal tap, and
the outputs of the table below are set from the message alone. A message is
accepted when its reason is RSN_NONE.

======================================  ================================================
message                                 at the take
======================================  ================================================
accepted new, cancel, replace           to a context (new: ``o_link`` with its handle
                                        index and sequence number)
accepted INSTR_REF, INSTR_PHASE,        to a context
INSTR_CANCEL, SNAPSHOT
accepted PART_CONFIG                    ``o_home_wr``, port from the home field of
                                        ``part_config_t``, and ``o_walk`` request
accepted CHECKPOINT                     taken only while the dispatcher is idle
accepted mass cancel, PART_CANCEL       mass cancel acknowledgement to the home gateway,
                                        ``o_walk`` request
disconnect marker                       mass cancel acknowledgement to the marker's port,
                                        ``o_walk`` request
ingress reject (KIND_REJECT)            reject to the arrival port
rejected gateway message                reject to the home gateway
rejected admin command, other admin     nothing
any message with a handle not linked    ``o_drop`` with its handle index
======================================  ================================================

The take reports carry event index 0, the cause's sequence number and late
flag, and these fields:

==============  ==============================  ========================================
field           reject                          mass cancel acknowledgement
==============  ==============================  ========================================
route_by_port   1 for an ingress reject         1 for a disconnect marker
rpt_type        RPT_REJECT                      RPT_MASS_ACK
reason          the message's reason            0
side            the message's side              0
done            1 for a new order               0
participant,    the message's                   the message's, 0 for a disconnect
instrument,
clord_id
handle          the message's handle field      0
price, qty      the message's                   0
leaves          0                               0
==============  ==============================  ========================================

A message's handle field holds the allocated handle when ``handle_valid`` is
set, so a rejected new order that was given a handle reports that handle and
frees it through ``o_drop``.

Every accepted new order with a handle is linked, whatever its type and time
in force. A stop or a stop limit is therefore in its participant's chain from
its take, so a participant mass cancel or a disconnect reaches it while it
rests in the stop book. An order that ends without resting, such as an IOC,
a market order or a stop rejected with STOP_PRICE, is unlinked by the
matching core as any order that ends.

Contexts and the pending buffer
-------------------------------

Every message with book work passes through the pending buffer, a store of
PENDING_DEPTH entries that keeps one queue per instrument. A message is
written into a free entry in the cycle after its take (the route stage). An
instrument is in one of three states:

* bound: a context holds it, and its queue's head and tail are kept in the
  context;
* waiting: no context holds it, its queue's head and tail are in the
  instrument record, and it stands in the waiting list;
* free: no context and no queued message.

The route stage appends the message to its instrument's queue. When the
instrument is free, it is bound to the lowest free context if nobody waits,
and otherwise it joins the tail of the waiting list. Whenever a context is free
and the waiting list is not empty, the oldest waiting instrument is bound to
the lowest free context. Because a bind is issued only in a cycle without a
take, the route stage and a bind never meet.

A bound context with a queued message and no message in ``lme_match`` is ready.
One ready context a cycle, chosen round robin, starts its head message: the
entry is read and freed, and the message leaves on ``o_start`` in the next core
cycle. ``i_done`` returns the context. It then starts the next message of its
instrument, and when its queue is empty and no message for its instrument is
in the route stage, it becomes free. A message taken in the cycle of a done or
before it therefore stays with that context.

The waiting list, the free entries and the queue links live in RAM behind the
wrappers, so the dispatcher stops taking only when every entry is in use.

=====================  ============================  =======================================
storage                size                          wrapper
=====================  ============================  =======================================
message store          PENDING_DEPTH x 637 bits      ``lme_ram_pdp``
next links             PENDING_DEPTH x log2 depth    ``lme_ram_1r1w``
instrument records     NUM_INSTRUMENTS x (1 + 2      ``lme_dispatch_instr``, two
                       entry indexes)                ``lme_ram_1r1w`` banks by the low
                                                     instrument bit
returned entries       PENDING_DEPTH                 ``lme_dispatch_ring``
waiting instruments    PENDING_DEPTH                 ``lme_dispatch_ring``
=====================  ============================  =======================================

Both rings are ``lme_dispatch_ring`` and not the common ``lme_fifo``, for
three reasons. Their storage is an ``lme_ram_1r1w``, which is built from flops
at the shipped depth of 256 and from register file macros at the largest
``PENDING_DEPTH`` of 1,024, where a flop FIFO would be too large. They step
only in a cycle with the core enable high, as the rest of the dispatcher does.
They need no ready or full flag, because each holds distinct entry indexes or
distinct waiting instruments, and neither can number more than
``PENDING_DEPTH``. The 1R1W RAM takes a push and a pop in every enabled cycle,
which ``lme_fifo_sram`` with its single-port RAM cannot, and a push into an
empty ring is at the head in the next cycle, as in ``lme_fifo``.

The message store keeps the message, with its display quantity and trigger
fields, without ``timestamp``, ``release_time`` and ``replay_cycle``, which
only the journal uses, so those fields are zero on ``o_start``. An order's
``trigger`` and ``trigger_pos`` share 78 bits with an admin command's
``hash_delta`` and ``ref_shift``, because no message uses both pairs. On
``o_start`` an admin command's trigger and trigger position are zero, and so
are a gateway message's hash delta and reference shift. Without the shared
bits an entry would be 714 bits wide. With them it is 637 bits, so at the
shipped depth of 256 each bank of the store stays at ten columns of 128 x 64
macros, 20 macros in all, as before stop orders. Synthesized alone (``make
synth SYNTH_RUNS=lme_dispatch``), the dispatcher has 58,026 cells, 13,608
registers and those 20 macros, and meets the clock with 88 ps to spare by the
synthesis tool's layout estimate. The stored record and its packing are in
``lme_dispatch_pkg``. Entries never used since reset are handed out from a
counter, so the returned-entry ring needs no clearing. The init sweep clears the
instrument records two a cycle and takes ``(NUM_INSTRUMENTS + 1) / 2``
enabled cycles.

A message for an idle instrument with a free context leaves on ``o_start``
three core cycles after its take (take, route, start issue). ``make test
GROUPS=core`` prints this figure for every dispatcher test.

Replay
------

In replay mode a record is taken exactly in the core cycle it carries.
``o_replay_hold`` is high in the cycle of a take, because the next record is
not known before the cycle after the take. It is also high while no record is
at the input, unless the replay reader reports a record on its way
(``i_due_valid``) whose core cycle lies beyond the next core cycle. Such a
record may wait at the allocator or pass through pre-trade while the core
advances up to its cycle.
The core therefore never enters a cycle for which a record could still
arrive, at the price of one stopped cycle after each replayed record. The
journal room is not asked in replay mode. Because the dispatcher's state
depends only on what was taken in which core cycle and on ``i_done``, every
take condition holds again at the recorded cycle.

When the journal ends, the hold stays high until replay mode is left, so the
core finishes the messages it holds only after that.

==================  ===  ===========  ====================================================
port                dir  width        meaning
==================  ===  ===========  ====================================================
i_clk               in   1            clock
i_rst_n             in   1            synchronous reset, active low
i_core_en           in   1            advance enable of the core domain
i_core_cycle        in   cycle_t      core cycle, from ``lme_core_ctl``
i_replay            in   1            replay mode (CTRL.REPLAY)
i_due_valid         in   1            a replay record is on its way from the replay reader
i_due_cycle         in   48           core cycle of the oldest record delivered by the
                                      replay reader and not yet taken
i_valid             in   1            message from pre-trade, held while ``o_ready`` is low
o_ready             out  1            take possible, only with ``i_core_en``
i_msg               in   core_msg_t   the message
o_jnl_valid         out  1            journal tap: a message was taken
o_jnl_msg           out  core_msg_t   the taken message
o_jnl_cycle         out  cycle_t      core cycle of the take
i_jnl_room          in   1            journal room, asked in live mode only
o_start_valid       out  1            message for an idle context, ``lme_match`` always
                                      accepts
o_start_ctx         out  CTX_W        the context
o_start_msg         out  core_msg_t   the message
i_done_valid        in   1            a context has finished its message
i_done_ctx          in   CTX_W        the context
i_done_gone         in   1            with ``i_done_valid``: the finished message was a
                                      walker cancel whose order had already ended
o_link_valid        out  1            link of an accepted new order at the take
o_link_part         out  part_t       its participant
o_link_index        out  ORDER_W      its order index
o_link_seq          out  seq_t        its sequence number
o_link_instr        out  instr_t      its instrument
o_drop_valid        out  1            a message whose handle never rests
o_drop_index        out  ORDER_W      the handle's index
o_rpt_valid         out  1            report made at the take
o_rpt               out  report_t     the report
o_home_wr_valid     out  1            home gateway write of an accepted PART_CONFIG
o_home_wr_part      out  part_t       the participant
o_home_wr_port      out  port_t       the new home gateway, home field of the scope
o_walk_valid        out  1            walker request at the take
i_walk_ready        in   1            the walker's request queue has room
o_walk_msg          out  core_msg_t   the taken message
i_cancel_valid      in   1            walker cancel
o_cancel_ready      out  1            walker cancel admitted
i_cancel_msg        in   core_msg_t   the cancel
i_walk_end_valid    in   1            end of a walker request
o_walk_end_ready    out  1            end taken
i_walk_end_rpt      in   report_t     closing report of the request
o_replay_hold       out  1            replay: hold the core
o_checkpoint        out  1            an accepted CHECKPOINT is taken in this cycle
o_idle              out  1            every context free, nothing queued or in the route
                                      stage, no walker request open and no walker cancel
                                      in flight
o_init_done         out  1            instrument records swept
==================  ===  ===========  ====================================================

Participant chains
==================

Each participant has a chain of its orders, oldest first. The participant
record holds head, tail and count. Every order has a previous link, a next
link, a second copy of the next link and its sequence number, so that the
mass-cancel walker can read the chain and stop at the first order sequenced
after its request. Every order record also holds its participant, which an
unlink needs.

Links and drops enter one queue of eight, in take order, and unlinks enter a
second queue of sixteen that accepts two a cycle. One operation a cycle goes
through a three-stage pipeline. The issue stage takes a link or drop whenever
one is queued, and an unlink otherwise, so an order's link always goes ahead
of its unlink. In the issue stage an unlink reads the order's participant and
links, the lookup stage reads the participant record, and the update stage
computes and writes everything:

==========  ===================================================================
operation   update stage
==========  ===================================================================
link        order record and sequence number written, previous link = old tail,
            next link of the old tail = the order, tail = the order, count + 1
unlink      neighbours joined (previous and next written when the order is in
            the middle), head or tail moved when the order is at an end, count
            - 1, ``o_free`` with the order's index
drop        ``o_free`` with the index, no chain access
==========  ===================================================================

An operation misses only the writes of the operation one stage ahead, which
are forwarded into the lookup stage. Every other write reaches it through the
RAM wrappers, whose read of an address written in the same cycle returns the
new data. The pipeline stops issuing while any wrapper's write buffer is
holding.

``o_room`` is high when the link queue has two free places and the unlink
queue four. The core stops one cycle after the room falls, so the room must
cover two cycles of the most input a cycle, one link or drop and two unlinks
(``ROOM_CYCLES``, ``LINK_ROOM`` and ``UNLINK_ROOM``). The queues drain
only through the pipeline, so the unit also advances in a cycle with the
enable low while its own room is low. The number of such steps depends only on
the unit's state, and the core cannot restart before the room is back, so the
chains are the same at every core cycle on replay. ``o_free`` is valid in any
cycle, and the handle allocator takes it in any cycle.

=====================  ==============================  ===============================
storage                size                            wrapper
=====================  ==============================  ===============================
previous, next, next   NUM_ORDERS x log2 NUM_ORDERS    ``lme_ram_pdp`` each
copy
order participant      NUM_ORDERS x log2               ``lme_ram_pdp``
                       NUM_PARTICIPANTS
order sequence number  NUM_ORDERS x 64                 ``lme_ram_pdp``
order instrument       NUM_ORDERS x log2               ``lme_ram_pdp``
                       NUM_INSTRUMENTS
participant records    NUM_PARTICIPANTS x (3 log2      two ``lme_ram_pdp`` banks by
                       NUM_ORDERS + 1)                 the low participant bit
=====================  ==============================  ===============================

The init sweep clears the participant records two a cycle, in
``NUM_PARTICIPANTS / 2`` enabled cycles.

===============  ===  ===============================================================
port             dir  meaning
===============  ===  ===============================================================
i_core_en        in   advance enable of the core domain
i_link_*         in   link at the take, with participant, index, sequence number and
                      instrument
i_walk_*         in   walker request from the dispatcher's take, valid/ready
o_cancel_*       out  walker cancel to the dispatcher, valid/ready
o_walk_end_*     out  end of a walker request and its closing report, valid/ready
i_drop_*         in   index of a handle that never rested
i_unlink_*       in   up to two orders that ended
o_free_*         out  index returned to the handle allocator, one a cycle
o_room           out  room for two core cycles of worst case
o_init_done      out  participant records swept
===============  ===  ===============================================================

Mass-cancel walker
==================

The dispatcher sends every accepted participant mass cancel, PART_CANCEL,
disconnect marker and PART_CONFIG to the walker at its take. The walker serves
one request at a time. A request that finds the walker idle and its queue
empty is loaded in its take cycle, and the others wait in a request queue of
eight, in take order. A take of such a message waits while the queue is full.
The dispatcher counts every request from its take until its end is taken, and
is idle only at a count of zero. The count holds up to WALK_REQ_DEPTH + 1
requests, the walker's queue and the request it serves. The parameter
``WALK_REQ_DEPTH`` of ``lme_dispatch`` (8 by default) must equal the depth of
the walker's request queue (``REQ_DEPTH`` of ``lme_mcancel``, also 8).
A PART_CONFIG writes the walker's own copy of the home gateway in the cycle
after it is loaded, so a disconnect walk sees exactly the homes set by the
PART_CONFIG commands sequenced before its marker. The copy is a table of
NUM_PARTICIPANTS entries in two ``lme_ram_1r1w`` banks by the low participant
bit, cleared by an init sweep of ``NUM_PARTICIPANTS / 2`` cycles alongside the
participant records.

A participant request walks one chain. A disconnect walks the chain of every
participant whose home is the marker's port, in participant order. It finds
them by a scan of the home table, one pair of participants a cycle. In every
enabled cycle in which the scan is not running, the walker reads pair 0, so a
disconnect compares its first pair in the cycle it is loaded. Pair 1 is read
in that cycle too, and counts as scanned when pair 0 has no participant on the
port. A home write is always followed by an enabled cycle of the closing
state, which reads pair 0 again before the next request is loaded. The scan
stops at a pair with a participant on the port and goes on once both of the
pair have been started, so it runs ahead of the walk.

Three stages work on the participants of a request at the same time:

==============  ==================================================================
stage           contents
==============  ==================================================================
start           the next participant found, sent to the chain unit as a walk
                operation
next            head and tail returned by that walk operation, kept in step with
                every later change of the participant's chain
cursor          the participant being walked, its current order and its tail
==============  ==================================================================

A walk operation is issued only while the link queue is empty and ahead of the
unlinks, so every order taken before the request is already in the chain. It
reads the participant's head, tail and count in the chain unit's update stage
like any other operation. Only one walk operation is in flight, and the next
is issued once the next stage is free. A participant without orders is dropped
when its walk operation returns. While the next stage holds a head, an unlink
of that order replaces it by the order's next link (or drops the participant
when the order was its tail), and every link or unlink of the participant
updates the tail. When the cursor finishes a participant, it takes the next
stage's head and tail in the same cycle and reads the head in the following
one, so the walk runs on across participants without a gap. A walk operation
that returns while the cursor is idle goes straight to the cursor, and the
head's read is issued in that cycle from the returned head.

Each step takes two cycles. The first reads the cursor's entry in the
next-link copy, the sequence number and the instrument RAMs. In the second the
walker decides:

===================================================  ===============================================
entry                                                step
===================================================  ===============================================
sequenced after the request                          the participant is done, no cancel
another instrument in a scope-1 walk                 no cancel, the cursor moves on
otherwise                                            one cancel, the cursor moves on
cursor equal to the tail copy                        the participant is done after this entry
===================================================  ===============================================

The chain unit's update stage is the only writer of the chains, and its writes
reach a walker read of the same cycle through the RAM wrappers. A write of the
following cycle is not seen by the data the walker holds, so the update stage
corrects the walker whenever it unlinks an order (the walker's ``i_chain_*``
inputs):

* an unlink of the cursor's order moves the cursor to that order's next link
  (the participant is done when the order was the tail), drops the read in
  flight and starts a new read;
* an unlink of the order the walker steps to in that cycle gives the unlinked
  order's next link instead, and ends the participant when that order was the
  tail;
* a link behind the cursor's order in the cycle of the step cannot be followed
  through the data read, so the tail copy from the start of the cycle ends the
  participant there. Such an order was taken after the request.

The walker therefore never holds a freed index, at the cursor or in the next
stage, and no cancel names an order sequenced after the request. A request
ends once the scan is over and the start, next and cursor stages are empty.

A cancel leaves through a queue of four to the dispatcher as a
``core_msg_t``: kind KIND_GATEWAY, msg_type MSG_CANCEL, the order's handle
(index and the low bits of its sequence number), participant and instrument,
the request's sequence number, late flag and port, and scope 8'hFF, which
marks it as a walker cancel. A walker cancel enters the route stage and joins
its instrument's queue like a taken message, so it needs a free pending-buffer
entry. It is not journaled. ``lme_match`` sends no report for it, and one whose order
has already ended is dropped and counted, and returned with ``i_done_gone``.

A take and a walker cancel never enter in the same cycle. The dispatcher
shares the entry between them by a count of the walker cancels admitted since
the last take, which saturates at two (``WALK_SHARE``):

==========  ==================================================================
count       in a cycle where a walker cancel and a take are both possible
==========  ==================================================================
0 or 1      the walker cancel enters and the take waits, count + 1
2           the take goes ahead and the cancel waits for a cycle without a take
==========  ==================================================================

Every take clears the count, and a cancel admitted while the count is two
leaves it at two. A walk on its own therefore keeps its rate of one cancel
every two cycles, and the other messages alone are never held by it. While
both wait for entries of a full pending buffer, the entries go two to the
walker and one to the messages. The matching core runs what it is given in
instrument order, and the event generator and the market-data transmitter
carry the core's output in core-cycle order, so this ratio also divides the
core steps and the market-data beats between the two. The count changes only
in enabled cycles with a take or a walker cancel, both of which replay
repeats, so replay admits every walker cancel in the same core cycle.

The dispatcher counts the walker cancels in flight. When the walker has sent
the last cancel of a request it offers the closing report, and the dispatcher
takes it in place of a take in the cycle in which the last walker cancel in
flight returns its done, or later. The report is RPT_MASS_ACK with done 1,
event index 1 and qty equal to the cancels sent less those returned gone,
including a gone flag that arrives with that last done, addressed as the
acknowledgement at the take. The walker offers the report only with its
cancel queue empty, so no walker cancel enters in that cycle. The walker
serves its next request only after that. A PART_CONFIG ends the same way
without a report.

The walker advances with the chain unit's own enable, so it may step in a
stopped cycle while the unit drains its queues. Its cancels and its end only
transfer in enabled cycles. Its state therefore depends only on what the core
took in which core cycle, and replay repeats every walk.

Assertions
==========

The dispatcher asserts that its input is held while not ready, that no two
takes share a core cycle, that a context runs one instrument and no instrument
runs twice, that starts and dones match the context states, that no start,
done, walker cancel or walker end meets a checkpoint, that an entry is always
found for a routed message, and that in replay a record due in an enabled
cycle is taken and none is past. The chain unit asserts the queue
bounds, that an unlinked order is in a chain whose count is not zero, that a
chain of one has head equal to tail, that a middle order's links point
elsewhere, and that an order is linked once before its unlink and a dropped
order is never linked. The walker asserts that its queues never overflow, that
its cancels hold while not taken and transfer only in enabled cycles, that it
never pushes cancels in two cycles in a row, that a cancel names an order
sequenced before its request, that a walk operation returns only while one is
outstanding, that a scanned pair arrives only with no participant found and
not started, and that its cursor and the waiting head always name linked
orders. For the last, the walker keeps a simulation copy of which orders are
in a chain, built from its ``i_chain_*`` inputs. The dispatcher asserts that a
walker request never finds more than WALK_REQ_DEPTH requests open, that a
walker cancel holds while not admitted, that every returned walker cancel and
every end was outstanding, and that the closing report is never taken while a
walker cancel is offered.

Verification
============

``dv/unit/dispatch/tb_lme_dispatch.sv`` drives random messages of every kind
into the dispatcher, with random gaps at the source, random journal room and
random enable gaps through ``lme_core_ctl``. It plays ``lme_match`` with
completion times drawn per message in core cycles. Every take is checked
against the tables above, every start against the oldest queued message of
its instrument, whose every field is compared, and no instrument may run in
two contexts or be bound beyond NUM_CONTEXTS. Half of the messages are of a
stop type, with a random trigger and trigger position and no display
quantity, and a quarter of the others carry a display quantity. The expected
start drops the shared pair that the kind does not use. A run of 1,000
messages or more must link at least one stop type and start at least one with
a nonzero trigger. A newly bound instrument must not start while an older
waiting one stays unbound for more than 2 NUM_CONTEXTS + 8 cycles, and a take
of a message with book work may not be refused for more than six cycles while
fewer than PENDING_DEPTH - 1 messages are held. After the live run the unit is
reset and the journal is replayed, and the sequence of takes, links, drops,
reports, home writes, starts and dones must repeat core cycle for core cycle.

``dv/unit/pchain/tb_lme_pchain.sv`` links, drops and unlinks random orders, up
to two unlinks a cycle, with enable gaps and a reset in mid-traffic. The model
follows every operation as it leaves the pipeline and checks the participant
record and the order's links that the unit read, so a broken chain shows at
the next operation that touches it. Most orders end a few cycles after their
link, and freed handles go back to a pool that gives them to any participant.
At the end every order is unlinked and every handle must have been freed.

===================  ============================================================
test                 what it stresses
===================  ============================================================
pchain_random        mixed traffic, one reset
pchain_random_s2     mixed traffic, two resets
pchain_quick_reuse   orders ending right after their link, handle reuse
pchain_full_queue    two unlinks a cycle, room low about a third of the time
pchain_gaps          long enable gaps, long chains
dispatch_mixed       every message kind, 12 instruments on 4 contexts
dispatch_many_instr  40 instruments on 4 contexts
dispatch_full        long completions, the pending buffer full
dispatch_gaps        enable gaps in 60 % of cycles, journal room low
dispatch_barrier     frequent checkpoints
dispatch_ctx16       16 contexts
dispatch_one_instr   one instrument, a buffer of 16
dispatch_odd_sizes   37 instruments, 5 contexts, a buffer of 20
dispatch_equities    equities sizes, 200 instruments, buffer full
===================  ============================================================

``dv/unit/walker/tb_lme_walker.sv`` connects the dispatcher and the chain unit
as the top does and plays ``lme_match`` and the handle allocator. Its stand-in
applies each message when it starts, ends orders at random as fills would, and
returns gone walker cancels. It checks every walker cancel against the request
at the head of its model (participant, home gateway at the request, scope,
instrument, sequence number), the closing report's fields and count, and that
every order of the walked set sequenced before the request has ended by the
closing report. The rate of a long walk is taken as walker cycles for each
order reached and as core cycles between cancels at the dispatcher. In every
enabled cycle of a live run it also checks the walker's share at the
dispatcher's ports, with its own count of the walker cancels since the last
take: a take and a walker cancel never transfer together, a take with book
work never passes a waiting walker cancel below the count of two, and a walker
cancel never passes a take with book work at two.

======================  ============================================================
test                    what it stresses
======================  ============================================================
walker_busy             a request taken while the walker is busy, then a new order of
                        its participant that must survive
walker_unlink_next      orders ending while the walker reads and steps onto them,
                        swept over 64 delays, the first 16 ending an order as the
                        request is offered
walker_disconnect       one marker over several participants, a home moved onto the
                        port after the marker
walker_overlap          a disconnect of four participants of 900 orders each and one
                        without orders, against a mass cancel of 3,600 orders of one
                        participant
walker_overlap_gaps     the same with enable gaps in 30 % of cycles
walker_rate_alone       a walk of 3,000 orders on its own, at most 2.00 cycles an
                        order
walker_rate_alone_gaps  the same with enable gaps in 30 % of cycles
walker_rate             the walk with new orders, cancels and fills of the same
                        participant alongside, at most 3.00 cycles an order
walker_rate_gaps        the same with enable gaps in 30 % of cycles
walker_share            a source that always waits and a slow core, so the share
                        decides at least 100 entries each way
walker_random           mixed traffic with every request kind and scope
walker_random_gaps      enable gaps, walks of 300 orders
walker_reset            a reset in the middle of a walk
walker_busy_core        frequent requests, a slow core and a pending buffer of 16
walker_wide             equities sizes, walks of 1,000 orders
walker_replay           the live run's takes, dones and unlinks again from reset with
                        other enable gaps, every event compared by core cycle
======================  ============================================================

All run with ``make test GROUPS=core`` and with ``SIM=verilator``. A copy
of the dispatcher's package that rebuilt a wrong trigger failed
``dispatch_mixed``.

With a stand-in core that finishes each message in one cycle, the walks of
``walker_rate_alone`` and ``walker_rate_alone_gaps`` take 1.999 and 2.000
cycles an order (2,446 and 2,369 orders). With the participant's own traffic
alongside, the share gives that traffic up to one entry in three, and the
walks of ``walker_rate`` and ``walker_rate_gaps`` take 2.613 and 2.644 cycles
an order.

``walker_overlap`` and ``walker_overlap_gaps`` time both requests between
their acknowledgements in enabled cycles. They fail when the disconnect takes
longer than the mass cancel by more than one cycle for each pair its scan
reads before the first participant on the port, three here. Both measure
7,208 cycles for the mass cancel and 7,211 for the disconnect, whose cancels
are 2.000 core cycles apart across its four participants. ``walker_disconnect``
ends the only order of a participant while it waits for the cursor, and then
the oldest order of the participant that waits next, and fails unless both
reach the waiting stage.

Limits
======

A walk alone is held to one cancel every two core cycles by the matching
core, which spends two steps on each walker cancel, and by the market-data
stream, which carries a two-beat level record for each. On an idle engine the
cancels of a walk of N orders enter the dispatcher 2(N - 1) cycles apart from
first to last, and 13 cycles come on top at the two ends. Five go from the
take to the first cancel (the walk operation's three stages, the last of
which reads the head, the decision and the cancel queue), and eight from the
last cancel to its done (route stage, start, the head and remove steps and
the core's done register). The closing report is taken in the cycle of that
done and cannot leave sooner, because its count leaves out the cancels whose
order was gone, which the core reports with the done. A participant mass
cancel of 5,000 orders therefore takes 9,998 cycles from its first cancel
record to its last, 2.000 cycles an order, and 10,011 cycles between its
reports (top_mass_alone, ``make test``).

A scope-1 walk follows the participant's whole chain, so its time grows with
the participant's orders in every instrument. A disconnect reaches its first
participant once the scan has read the pairs before it, one pair a cycle
after pair 0. The scan and the walk operation of every later participant
overlap the walk of the one before, and a participant without orders costs
only its walk operation, so a disconnect whose first participant is in pair 0
takes as long as a participant mass cancel of as many orders (9,998 cycles
from the first cancel record to the last and 10,011 between the reports, for
5,000 orders of four participants, top_disconnect_alone). A participant
whose walk is shorter than the scan to the next participant and that
participant's walk operation leaves a gap in the cancels. Reading a
returned head in the cycle it arrives puts the participant record's read
data and the address of the walker's RAM reads in one cycle. The closing
report of a request waits until its last cancel has run in the core, and the
walker starts its next request only then. While the request queue is full,
the take stops at the next request, which holds every message behind it.

A replay record that reaches the dispatcher after its core cycle is never
taken. The hold makes this impossible for a journal whose core cycles rise,
and the replay reader is expected to reject any other, but the dispatcher
itself has no error output for it.
