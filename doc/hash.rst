=======================
State hash (lme_hash)
=======================

The state hash unit keeps one 64-bit hash per instrument that sums up the
instrument's book, its stop book and its own state. The matching core presents
every change of a resting order or a resting stop as an old and a new image,
and every change of an instrument as a delta and a change of its last price.
The unit takes the CRC-64/XZ of both images and XORs them into the
instrument's hash. A
checkpoint starts a new epoch, and the value of every hash at the checkpoint
stays readable through the register file while processing continues. The unit
is in the core domain, so a replay of a journal from reset gives the same
hashes at the same checkpoints.

Definition
==========

The state hash, its images, updates, checkpoints and registers are defined in
the interface specification, section "State hash".

Ports
=====

=================  ===  ========  ==================================================================
port               dir  width     meaning
=================  ===  ========  ==================================================================
i_clk              in   1         clock
i_rst_n            in   1         synchronous reset, active low
i_core_en          in   1         advance enable of the core domain
i_upd_valid        in   1         an update, taken in a cycle with ``i_core_en``
i_upd_instr        in   16        its instrument, below NUM_INSTRUMENTS
i_upd_old_valid    in   1         the old image is valid (0 for an order that comes to rest)
i_upd_old_stop     in   1         the old image is a stop type's in the stop book, 48 bytes
i_upd_old_image    in   384       old order image: 48 bytes for a stop type, else 40 bytes,
                                  or 32 when its display field is 0
i_upd_new_valid    in   1         the new image is valid (0 for an order that leaves)
i_upd_new_stop     in   1         the new image is a stop type's
i_upd_new_image    in   384       new order image, the same
i_upd_direct       in   1         the update is the delta below, and the images are ignored
i_upd_delta        in   64        delta worked out ahead, XORed into the hash as it is
i_upd_last_change  in   64        old last price XOR new last price, 0 when unchanged
i_checkpoint       in   1         start a new epoch, taken in a cycle with ``i_core_en``
i_rd_valid         in   1         read request, taken in any cycle
i_rd_instr         in   16        instrument to read; out of range reads instrument 0
o_rd_done          out  1         one-cycle pulse, two cycles after the request
o_rd_value         out  64        hash at the start of the epoch, held until the next done
o_rd_epoch         out  32        that epoch, held until the next done
o_init_done        out  1         the initialization sweep has ended
=================  ===  ========  ==================================================================

The one parameter is NUM_INSTRUMENTS (1 to 4,096, default 512). At most one
update and one checkpoint are taken a cycle. A direct update carries the
change of the hash itself, crc(old) XOR crc(new), for an image that its sender
has already reduced. Pre-trade takes that delta over the 40-byte instrument
images with the last-price bytes zero in both. The change of the last price
is added by the unit from ``i_upd_last_change``, with or without images or a
delta beside it, so a fill that moves the last price is one update. An update
in the same cycle as a checkpoint counts in the epoch that the checkpoint
ends. An update with neither image valid and no last-price change changes
nothing. Updates and checkpoints must not be
presented before ``o_init_done``. Every output is registered.

Design
======

Pipeline
--------

An update goes through an input register and two stages. It is taken only in
a cycle with ``i_core_en``, and the stages behind the input register advance
in every cycle. Cycle t below is the enabled cycle that takes the update.

==========  ===============================================================================
cycle       work
==========  ===============================================================================
t           the update is presented and the XOR of its valid images is registered
t + 1       CRC of that XOR, registered, and read of the instrument's current hash
t + 2       the CRC is XORed into the hash read, and the result is written to the hash and
            its copy; the instrument's first update of the epoch also writes the value it
            found to the checkpoint RAM
==========  ===============================================================================

Because CRC-64/XZ is affine, crc(a) XOR crc(b) equals crc(a XOR b) XOR crc(0).
The CRC of an image is the CRC of zeros of its length, XORed with a part that
is linear in the data. Zero bytes ahead of the data add nothing to the linear
part. A plain order's 32-byte image is therefore placed behind 16 zero bytes
and an iceberg's 40-byte image behind 8, where each linear part is the same as
alone, and a stop type's 48-byte image is taken as it is. One ``lme_crc64``
over 384 bits then serves both images of any update. A stop flag selects the
48-byte length. Without it, an image is an iceberg's when its display field
(bits [287:256]) is nonzero. The bits above 255 of a plain order's image and
above 319 of an iceberg's are ignored.

The change of the last price needs no CRC of its own. Its term is crc(before)
XOR crc(after) of the 40-byte instrument image, which is the linear part of a
40-byte image holding only the change in its last 8 bytes. Those are the last
8 bytes of the 384-bit input too, where the linear part of a bit depends only
on the number of bits behind it, so the change is XORed into bits [383:320]
of the image XOR and its term comes out of the same CRC.

The constant term is worked out in cycle t beside the XOR. It removes the
48-byte crc(0) that the CRC of the XOR carries, and adds the crc(0) of each
valid image's own length, 32, 40 or 48 bytes. The constants are local
parameters computed at elaboration by ``crc64_of_zero`` of
``lme_crc64_pkg``. With two plain images the terms cancel to the 32-byte
crc(0), as the affine rule needs. A direct update takes no image into the XOR,
keeps only the last-price change there, and carries its delta in the
constant term, so it passes the CRC like any update.

An update taken in cycle t is written at the end of cycle t + 2. The read in cycle t + 1 happens in the same cycle as the write of the
update ahead, and a read of the address being written returns the old data.
The value written last is therefore kept in a register and replaces the read
data when the next update names the same instrument. Every older write is
already in the RAM, so back-to-back updates of one instrument need no stall.

The checkpoint travels through the pipeline beside the updates. At the end
of cycle t + 2 the epoch counter steps and every instrument's copied flag is
cleared. A copied flag is set by an instrument's first update of the epoch,
which also writes the value it found into the checkpoint RAM. The flags are
flops, one per instrument, so the whole set clears in one cycle.

The stages drain without the enable because the core can stop right after the
take of a CHECKPOINT. In replay it stops whenever the next record is not yet
known, and the epoch must still show. The order of the writes is that of the
updates taken, so the hashes do not depend on when the stages drain.

Readout
-------

A read request looks up the copy of the current hash, the checkpoint RAM and
the copied flag in the cycle it is made. The answer is the checkpoint value
when the flag is set and the current hash otherwise, since an instrument
without an update in the epoch still holds its value at the checkpoint. The
lookup sees the RAMs, the flags and the epoch counter as they were before that
cycle's write, so the value and the epoch always belong together.

The copy of the current hash gives the readout read ports of its own, so the
readout never waits for the update pipeline and never delays it. The readout
changes no core state, so it runs whatever ``i_core_en`` is and answers while
the core is stopped. A request made before ``o_init_done`` returns zero and
epoch 0.

=====================================  ===========================
path                                   cycles
=====================================  ===========================
update taken to the hash RAM           2 cycles
checkpoint taken to the new epoch      2 cycles
read request to ``o_rd_done``          2 cycles
initialization sweep                   (NUM_INSTRUMENTS + 1) / 2
                                       enabled cycles
=====================================  ===========================

Storage
-------

Each of the three arrays (current hash, its copy and the checkpoint value) is
split into two ``lme_ram_1r1w`` banks of (NUM_INSTRUMENTS + 1) / 2 words of 64
bits by the low instrument bit. The number of banks is the local parameter
``BANKS``, which may be set to any power of two from 2, with the bank taken
from the low instrument bits and the row from the bits above them. The split
lets the sweep clear an entry of every bank a cycle, and keeps a bank within
the wrapper's 2,048 x 64 limit at 4,096 instruments. At 512 instruments the six
banks are twelve 128 x 64 register file macros. The checkpoint RAM is never
cleared, because it is read only under a set copied flag.

Initialization
--------------

After reset the sweep writes zero to both hash arrays, two instruments in each
enabled cycle, and then raises ``o_init_done``. Reset clears the copied flags,
the epoch counter and the pipeline.

Synthesis of the unit alone at 512 instruments (``make synth
SYNTH_RUNS=lme_hash``) with the 384-bit images of stop types and the
last-price change gives 12,367 cells and an area of 5,154 um\ :sup:`2` with
the twelve macros, and meets the 3,125 ps clock with 1,412 ps to spare by the
synthesis tool's layout estimate. With the 320-bit images of icebergs the same
run gave 11,030 cells, 4,930 um\ :sup:`2` and 1,534 ps, and on a copy of the
tree of release 1.1, before those images, 9,974 cells, 4,752 um\ :sup:`2` and
1,550 ps.

Connection
----------

The unit sits beside the matching core in ``lme_top``. Its updates come from
``lme_match_hash`` in the core, which registers one update per core cycle
from the execute stage:

=========================  ==================================================================
source                     update
=========================  ==================================================================
order record write         the record written is the new image, valid when its live bit is
                           set; the old image is the record read in the same step (a walk
                           step's fill or cancel), or the record that the head step of a
                           cancel or replace read (remove and in-place steps), or none (an
                           order that comes to rest)
head step of INSTR_REF,    a direct update with the message's ``hash_delta``; an INSTR_PHASE
INSTR_TICK, INSTR_PHASE,   that uncrosses runs its head step again after the auction walk,
INSTR_ENABLE               and only the first counts
change of the last price   ``last_change`` of the update of the same step
=========================  ==================================================================

``lme_match_hash`` builds each order image from the order record, with the
record's display and shown quantities above bit 255, or for a stop type in
the stop book its type and trigger, with the stop flag set. A refresh or a
hidden pass fill is one record write, so it is one update from the image
before to the image after.

A step writes the order RAM at most once and the head step of an admin
command writes no order record, so one update a cycle is enough and the core
never waits for the unit. Every step of the auction walk that writes an order
record reads the same record in that step, so the uncross fills are covered by
the first rule. Pre-trade works out ``hash_delta`` from its table:
the XOR of the instrument images before and after the command is registered
in its table stage, and the CRC of that XOR, with crc(0) XORed in, is taken in
the next stage. Synthesis of pre-trade alone with this stage, before its
table stage was split into a module of its own (``make synth
SYNTH_RUNS=lme_pretrade``), gave 58,077 cells and 41 ps of slack by the
synthesis tool's layout estimate, and its worst paths were not in the new
stage. The dispatcher raises the checkpoint in the cycle it takes a
CHECKPOINT, which it does only with every context idle. The last update of a
message ahead of it has then already been presented, and the first update of
a message behind it comes at least three cycles later. The register file
issues one read per HASH_INSTR write and holds the write response until
``o_rd_done``.

Verification
============

``tb_lme_hash`` drives random inserts, removals, quantity changes and
instrument image changes on books kept in the testbench, with back-to-back
updates of one instrument, random enable gaps with random values on the
update inputs while the enable is low, checkpoints in mid-traffic and read
requests in any cycle, some beyond NUM_INSTRUMENTS. Instrument images are 40
bytes and start with a last price of 0. Its model holds the
current and checkpoint hash of every instrument, computed with a bit-serial
CRC-64/XZ that is checked against the published check value, and commits each
update two cycles after the enabled cycle that takes it. Every answer is compared with
the model for value, epoch and timing. Resets come in mid-traffic, and a read
and an update are made in the first cycle after ``o_init_done``. The sweep is
checked against the bound NUM_INSTRUMENTS/2 + 64. At the end a last
checkpoint is taken, every instrument is read, and the model's hashes are
recomputed from the books by the definition. A test passes only when
back-to-back and one-apart updates of one instrument, reads behind the live
value and reads with the enable low have all occurred.

=================  ================================================================
test               setting
=================  ================================================================
hash_random        16 instruments, 70% updates, 20% enable gaps, one reset
hash_random_s2     two resets, more checkpoints
hash_hot           two instruments, an update in nearly every enabled cycle
hash_one           one instrument
hash_gaps          60% enable gaps, reads in 80% of cycles
hash_checkpoints   a checkpoint every few cycles and a read in every cycle
hash_resets        four resets from a random start state
hash_odd           37 instruments, random start state
hash_equities      512 instruments, random start state
hash_futures       128 instruments
hash_largest       4,096 instruments, random start state
hash_last_price    three instruments, instrument changes in 40% of updates, so that
                   last-price moves follow each other on one instrument
=================  ================================================================

Of the instrument changes, 70% are presented as direct updates, with random
images and stop flags beside them, and half of those move the last price as
well. The rest move only the last price. The direct delta is formed as
pre-trade forms it, over both images with the last price zeroed, but the
model's expected change of the hash is the CRC of the full 40-byte image
before XOR that of the image after, each taken bit by bit, so the unit's
last-price term is checked against the definition and not against its own
shortcut. A sixth of the order updates move the last price in the same
update, as a fill does.

A third of the order images are stop types' (ord_type 2 or 3 in bits
[263:256] and a trigger in [383:320], price 0 for a stop), a third icebergs',
and the rest plain orders', some with random bits above bit 255, which the
unit must ignore. A change of a stop type changes its quantity and sometimes
its trigger, or turns it into a plain order, as a triggered stop limit that
rests does. Half of the changes of other orders also change the display and
shown fields, so that an order turns from plain to iceberg or back. The model
takes a 48-byte CRC of a stop type's image, a 40-byte CRC of an iceberg's and
a 32-byte one of a plain order's. A test with updates passes only when some
updates held an iceberg image, some held a stop image, some changed each
kind, and some moved the last price beside order images and beside a delta.

In the core, ``tb_lme_match`` sums the updates of ``o_hash_upd`` per
instrument with its own CRC and, at every point where the core is idle,
compares the sums with the CRCs of its model's resting orders and of the
instrument deltas it sent. ``top_hash_regs`` reads the registers at the top
level after checkpoints and compares them with images worked out in the
testbench. A copy of the design whose in-place steps present no
old image failed match_random_1 and match_directed, and a copy whose
pre-trade sends a zero delta failed top_hash_regs.

With the stop images and the last price, ``make test TESTS='hash_*'`` passes
all 12 tests in the simulator, and in Verilator too (``SIM=verilator``).
Three faults were applied by hand to copies of the unit and each failed
``hash_random``: the last-price change XORed in at bits [319:256], the stop
flag ignored, and the last-price change taken only beside a delta. They are
not rows of the mutant table. ``make lint`` and
``make elab`` pass on ``lme_hash``. Before the stages drained without the
enable, ten faults were applied by hand to copies of the RTL: no forwarding, copied flags not cleared by a checkpoint, the
copied flag ignored at the readout, the crc(0) term dropped, one bank left out
of the sweep, a checkpoint write on every update, no epoch step, the readout
gated by the enable, writes not gated by the enable, and no zero before
``o_init_done``. Each was run with the settings of ``hash_hot``,
``hash_checkpoints`` and ``hash_resets`` (seed 3, random start state), and
each failed all three. They were not run again on the present unit, and they
are not rows of the mutant table.
