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
   held by unloaded head keys.
#. A disconnect marker is stamped with the larger of the time input and the
   port's last accepted timestamp.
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
