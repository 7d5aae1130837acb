=============
Replay reader
=============

The replay reader (``lme_replay``) turns the 256-bit replay stream back into
sequenced messages while CTRL.REPLAY is set. It assembles each journal record
from its two beats, or three when the record's display bit is set, checks its
framing, check field, sequence number and core cycle, and hands the rebuilt message to the handle allocator in place of
the sequencer. It is the inverse of the journal tap and reads the record layout
of the specification's journal table.

Operation
=========

Beat 0 of a record is held in a register, and so is beat 1 when the display
bit (bit 14 of beat 0) announces a third beat. When the last beat arrives the
whole record is loaded into the record stage, with the third beat beside it or
zero for a two-beat record. There the check field, the sequence number and the
core cycle are compared in one cycle. A record that passes is rebuilt into an
``alloc_msg_t`` and loaded into the output register, which holds it until the
allocator takes it.

Every beat after beat 0 is taken only while the record stage is empty. This
keeps ``o_rpl_tready`` independent of ``i_ready`` and still reads one beat a
cycle, the line rate of the stream: a two-beat record every two cycles and a
three-beat record every three.

The check is computed twice, over bits [495:0] and over those bits followed by
the third beat, and the display bit picks one. Both CRCs sit in the record
stage's cycle.

The first record after CTRL.REPLAY rises, or after reset, sets the expected
sequence number and core cycle. Every later record must carry the previous
sequence number plus one and a core cycle above the previous record's.

Journal tap
-----------

The journal tap (``lme_journal``), whose stream the reader reads, sets the
display bit for a gateway new order or replace with a nonzero display
quantity, takes the check over the third beat too, and sends that beat after
the other two. Its front queue and its SRAM buffer stay 512 bits wide, so the
buffer keeps its two 64 x 256 macros. A record with the display bit is a
gateway new order or replace, whose kind, reason, scope, admin_op and
reserved_b fields are all zero, so it carries D in those 32 bits through the
queues, and the beat register restores the record and D. An assertion checks
that those fields are zero when the tap takes such a record.

Synthesized alone (``make synth SYNTH_RUNS='lme_journal lme_replay'``), the
journal tap with the third beat has 33,010 cells, 8,205 um\ :sup:`2` and 44 ps of
slack by the synthesis tool's layout estimate, and the reader 15,038 cells,
2,328 um\ :sup:`2` and 13 ps. On a copy of the tree of release 1.1, before
the third beat, the same runs give 33,067 cells and 28 ps for the journal tap
and 11,499 cells and 10 ps for the reader, so the reader grows by 3,539 cells
and the journal tap keeps its size.

Records on their way
--------------------

The core cycle of every record is noted in a 32-entry FIFO (``o_due_valid``,
``o_due_cycle``) when it enters the output register, and each take by the
dispatcher (``i_taken_valid``) removes the oldest. The dispatcher lets the
core advance up to the cycle of that oldest record while it waits at the
allocator's input or passes through the allocator and pre-trade, so that an
allocator waiting for a handle index the core is about to free is not left
waiting on a stopped core. A record enters the output register only while the
FIFO has room, and the FIFO is cleared with CTRL.REPLAY. Clearing CTRL.REPLAY
withdraws a record the allocator is still refusing, which the allocator's
input assumption allows.

Rebuilt message
---------------

============================  ==================================================
field                         value
============================  ==================================================
``sm.msg.kind``               record kind
``sm.msg.reason``             record reason for kind 1 (ingress reject), else 0
``sm.msg.port``, message      record fields of the same name; msg_type is
fields, ``admin_op``,         zero-extended to 8 bits
``timestamp``
``sm.msg.display``            display_qty of the third beat when the display
                              bit is set, else 0
``sm.msg.handle``             record handle when ``handle_valid`` is 0 (the
                              handle of a cancel or replace), else 0
``sm.msg.arrival``, ``slot``  0, because the record does not carry them
``sm.seq``, ``sm.late``       record seq and late
``sm.release_time``           timestamp plus the sign-extended release_delta
``handle_valid``, ``handle``  record handle_valid, and the record handle when
                              it is set, else 0
``replay_cycle``              record core_cycle, zero-extended to 64 bits
============================  ==================================================

A record whose release delta saturated in the journal rebuilds the saturated
release time. Pre-trade recomputes every pre-trade reason, so the reason of a
gateway message that pre-trade rejected is not needed.

Errors
------

A fault stops the reader. ``o_rpl_tready`` stays low, no further record is
presented, and ``o_error`` and ``o_error_code`` hold until reset or until
CTRL.REPLAY is cleared. Every good record ahead of the faulty one is still
delivered, including a record already on ``o_valid``. Nothing from the faulty
record on is delivered, and a beat taken in the cycle the fault is found is
discarded.

====  =======  ===================  ===========================================================
code  name     ``lme_pkg`` value    fault
====  =======  ===================  ===========================================================
1     framing  ``RPL_ERR_FRAMING``  ``tlast`` on beat 0, or on beat 1 of a record whose
                                    display bit is set, or no ``tlast`` on the last beat
2     check    ``RPL_ERR_CHECK``    low 16 bits of the CRC-64/XZ of bits [495:0], and of
                                    the third beat after them when there is one, differ
                                    from the check field
3     gap      ``RPL_ERR_GAP``      seq is not the previous record's seq plus one
4     past     ``RPL_ERR_PAST``     core_cycle is below ``i_core_cycle``, or not above the
                                    previous record's core_cycle, when the record moves to
                                    the output register
====  =======  ===================  ===========================================================

The codes are the type ``replay_error_e`` of ``lme_pkg``, which the register
block also takes, and their names are those of the STATUS register.

One record is judged at a time, in the order check, gap, past,
so a record with a bad check field is never reported for its other fields. A
framing fault found while the record ahead of it is still in the record stage
is reported only after that record has left, so the earlier record's own fault
wins.

The second condition of code 4 catches a record that is well formed but could
only reach the dispatcher after its cycle. The dispatcher takes at most one
record per core cycle and the core cycle advances after each take, so two
records with the same or falling core cycles can never both be taken on time.

Ports and timing
================

==============  ====  ============  ====================================================
port            dir   width         meaning
==============  ====  ============  ====================================================
i_replay        in    1             CTRL.REPLAY; beats are taken only while it is high,
                                    and its fall clears the reader
i_rpl_tvalid    in    1             replay stream valid
o_rpl_tready    out   1             replay stream ready
i_rpl_tdata     in    256           beat, record bits [255:0] first
i_rpl_tlast     in    1             set on the last beat of every record, beat 1 or
                                    beat 2
o_valid         out   1             rebuilt message valid, towards the allocator
i_ready         in    1             allocator ready
o_msg           out   alloc_msg_t   rebuilt message
i_core_cycle    in    cycle_t       current core cycle
i_taken_valid   in    1             the dispatcher took a replayed record, which removes
                                    the oldest noted core cycle
i_taken_cycle   in    cycle_t       core cycle of that take, read only by an assertion
o_due_valid     out   1             a record delivered and not yet taken
o_due_cycle     out   48            core cycle of the oldest record delivered and not yet
                                    taken
o_error         out   1             a fault stopped the reader
o_error_code    out   8             fault code (``replay_error_e``), 0 without one
o_active        out   1             replay mode and no fault, read as STATUS.REPLAY_ACTIVE
==============  ====  ============  ====================================================

A record is on ``o_valid`` two cycles after the cycle in which its last beat
is taken. ``o_valid`` is gated by ``i_replay``, so a record left in the output
register is withdrawn when CTRL.REPLAY is cleared, and the allocator never sees
it in live mode. ``o_rpl_tready`` depends only on registers and ``i_replay``.
The reader has no init sweep and takes a beat in the first cycle after reset.

The record's core cycle has 48 bits. After 2\ :sup:`48` core cycles every
record would be judged past.

Checks
------

The module asserts that ``o_rpl_tready`` is low outside replay and after a
fault, that no record overwrites a full record stage, that a presented message
is held until taken, that the fault is sticky with a non-zero code, and that no
new message is presented after a fault.

Tests
=====

The testbench ``tb_lme_replay`` packs records bit by bit from the journal table
and computes the check field with its own bit-serial CRC-64/XZ, which it first
checks against the standard check value of the string ``123456789``. Each
rebuilt message is compared whole with one built from the record's fields. The
stream has random gaps and the output random backpressure. The core cycle
advances at random but never past the oldest record not yet delivered. The
tests are in ``dv/tests.d/replay.list`` and run with
``make test GROUPS=replay``.

==========================  ==============================================================
test                        what it runs
==========================  ==============================================================
replay_random               long streams, CTRL.REPLAY dropped between some of them
replay_rate                 500 records without gaps or backpressure, one beat a cycle
replay_err_frame_first      ``tlast`` on beat 0 of a random record of a stream
replay_err_frame_last       missing ``tlast`` on the last beat
replay_err_frame_second     ``tlast`` on beat 1 of a three-beat record
replay_err_check            one flipped bit anywhere in the checked bits, the display
                            bit excepted
replay_err_gap              a skipped or repeated sequence number
replay_err_past_order       a core cycle at or below the previous record's
replay_err_past_core        a core cycle below ``i_core_cycle``, on the first record or
                            after the core cycle jumps
replay_err_mixed            300 episodes of random faults, each after good records
replay_drop                 CTRL.REPLAY dropped at random points, also between two beats,
                            and a new stream after it
replay_reset                reset in mid-stream, a beat offered in the first cycle after
                            it, random start state
replay_randinit             replay_random from a random start state
replay_roundtrip            the journal tap fed with random messages at most one every two
                            cycles, its stream read back, messages compared with the
                            originals
replay_roundtrip_long       the same for 20,000 messages, journal tap from a random state
replay_roundtrip_burst      the same with one message per cycle
==========================  ==============================================================

About one gateway new order or replace in three carries a display quantity and
so has three beats, and every test but the fault and drop runs must rebuild at
least one of them. In the round trips the journal tap is given random display
quantities on every kind, and only a gateway new order or replace may keep its
own.

Each fault test checks the code, that every good record ahead of the fault
came out, that nothing came out after it, and that clearing CTRL.REPLAY clears
the fault.
