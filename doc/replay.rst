=============
Replay reader
=============

The replay reader (``lme_replay``) turns the 256-bit replay stream back into
sequenced messages while CTRL.REPLAY is set. It assembles each journal record
from its two beats, or three when the record's extended bit is set, checks its
framing, check field, sequence number and core cycle, and hands the rebuilt message to the handle allocator in place of
the sequencer. It is the inverse of the journal tap and reads the record layout
of the specification's journal table.

Operation
=========

Beat 0 of a record is held in a register, and so is beat 1 when the extended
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

The check over three beats is formed from the check over two, so the reader
holds one CRC network over bits [495:0]. Appending 256 bits to a message moves
its CRC-64/XZ through 256 zero steps of the register, a constant 64 x 64 map
(``lme_crc64_zeros``), and XORs in the CRC of the appended bits alone. The
start value and final XOR of all ones cancel through that map. The long check
is therefore the short CRC moved over 256 bits, XOR the CRC of the third beat.
Only the low 16 bits of each are used. The extended bit picks the long or the
short check. Both sit in the record stage's cycle.

The first record after CTRL.REPLAY rises, or after reset, sets the expected
sequence number and core cycle. Every later record must carry the previous
sequence number plus one and a core cycle above the previous record's.

Journal tap
-----------

The journal tap (``lme_journal``), whose stream the reader reads, sets the
extended bit for a gateway new order or replace with a nonzero display
quantity or with ord_type 2 or 3, whatever pre-trade decides about it. It
writes ord_type bit 0 to bit 9 and bit 1 to bit 15, takes the check over the
third beat too, formed from the two-beat check as in the reader, and sends
that beat, with D and the trigger, after the other two. Its third beat has 160
constant zero bits, which synthesis removes from the third beat's CRC.

D and the trigger of a record (96 bits, zero when the extended bit is clear)
travel beside the record in a front queue and an ``lme_fifo_sram`` of their
own. Each sees the same handshakes as the record's queue or buffer, so the
pairs move in step. The record's buffer stays 512 bits wide on its two
64 x 256 macros, and the second buffer takes four 64 x 28 macros. One buffer
of 608 bits would have needed 22 of the narrow macros, by the wrapper's choice
of the smallest area, and one front queue of 608 bits would hold a flop
array over synthesis's limit of 4,096 bits. An assertion checks that each pair
agrees on ready, valid and count.

Synthesized alone (``make synth SYNTH_RUNS='lme_journal lme_replay'``) with
stop orders, the journal tap has 42,063 cells, 10,974 registers,
9,875 um\ :sup:`2` with its six macros and 48 ps of slack by the synthesis
tool's layout estimate, and the reader 18,382 cells, 3,563 registers,
2,827 um\ :sup:`2` and 78 ps. With iceberg orders alone the same runs gave
33,010 cells, 9,304 registers and 44 ps for the journal tap and 15,038 cells,
3,498 registers and 13 ps for the reader. Most of the journal tap's growth is
the queues that carry D and the trigger, with 1,670 more registers and their
multiplexers. The reader's release time adds its 32-bit delta to the low half
of the timestamp and selects the high half from the carry and the sign. With
a plain 64-bit adder, and the trigger added, the reader missed the clock by
3 ps in the same run.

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
``sm.msg.ord_type``           record bits 15 and 9
``sm.msg.display``            display_qty of the third beat when the extended
                              bit is set, else 0
``sm.msg.trigger``            trigger of the third beat when the extended bit
                              is set, else 0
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
                                    extended bit is set, or no ``tlast`` on the last beat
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
replay_err_frame_second     ``tlast`` on beat 1 of a three-beat record, an iceberg's or a
                            stop type's
replay_err_check            one flipped bit anywhere in the checked bits, the extended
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

Half of the gateway new orders and replaces are of a stop type, with a
random trigger that is zero one time in five, and one in three of the others
carries a display quantity, so both have three beats. Every test but the fault
and drop runs must rebuild at least one iceberg record and one stop type
record. In the round trips the journal tap is given random display quantities,
triggers and order types on every kind, and only a gateway new order or
replace may keep its D and trigger, and only when it is extended. Each record
on the journal stream is also compared bit by bit with the record that the
testbench builds from the record table, check field and ``tlast`` included,
and a round trip passes only when every record was compared and some were of a
stop type and some icebergs.

Each fault test checks the code, that every good record ahead of the fault
came out, that nothing came out after it, and that clearing CTRL.REPLAY clears
the fault.

With stop orders all 16 tests pass in the simulator and in Verilator
(``SIM=verilator``). Four faults were applied by hand to copies of the RTL: the
journal tap's long check without the move over 256 bits, its extended bit
left clear for a stop limit, and the reader's trigger not rebuilt each failed
``replay_roundtrip``, and the reader's long check without the move failed
``replay_random``. They are not rows of the mutant table.
