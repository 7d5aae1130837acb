=======================
State hash (lme_hash)
=======================

The state hash unit keeps one 64-bit hash per instrument that sums up the
instrument's book and its own state. The matching core presents every change
of a resting order or of an instrument as an old and a new image. The unit
takes the CRC-64/XZ of both and XORs them into the instrument's hash. A
checkpoint starts a new epoch, and the value of every hash at the checkpoint
stays readable through the register file while processing continues. The unit
is in the core domain, so a replay of a journal from reset gives the same
hashes at the same checkpoints.

Definition
==========

This section is written as text for the interface specification, next to
"Journal and replay".

State hash. The state hash of an instrument is the XOR of the CRC-64/XZ of
each of the following 32-byte images: the order image of every resting order
of the instrument, the instrument's image, and the instrument's image at
reset. The last term makes every hash zero after reset. An image is taken as
32 bytes with byte 0 in bits [7:0], as the journal's check field is.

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
255:224   32    leaves       remaining quantity
========  ====  ===========  ===========================================================

The quantity filled is qty minus leaves. The image does not hold the order's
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
========  ====  ===============  =====================================================

The image at reset holds the defaults of the instrument table: disabled,
CLOSED, base index 0, reference position LADDER_TICKS/2, reference price 0,
ladder base -(LADDER_TICKS/2), tick size 1 and lot size 1. The band, maximum
quantity, protection and minimum allocation are left out for room. They act
through the pre-trade checks and the walk, whose results appear in the report
stream.

Updates. The core presents one update for every order that comes to rest
(old image invalid), every resting order that leaves the book (new image
invalid), every change of a resting order's image (a fill that leaves a
remainder, a replace), and every change of the instrument image (INSTR_REF,
INSTR_TICK, INSTR_PHASE, INSTR_ENABLE). A replace that loses its place may be
presented as one change, because the place is not in the image.

Checkpoint. A CHECKPOINT command starts a new epoch when the dispatcher takes
it, once every context is idle. The value at the checkpoint therefore holds
every message sequenced before the command and none after it. Epochs count
from 0 at reset, and epoch 0 starts when the initialization sweep ends. The
value of every instrument at the start of the current epoch is readable until
the next checkpoint. The hash as it is between checkpoints cannot be read.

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
pass shows that a later checkpoint was taken.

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
i_upd_old_image    in   256       old image
i_upd_new_valid    in   1         the new image is valid (0 for an order that leaves)
i_upd_new_image    in   256       new image
i_checkpoint       in   1         start a new epoch, taken in a cycle with ``i_core_en``
i_rd_valid         in   1         read request, taken in any cycle
i_rd_instr         in   16        instrument to read; out of range reads instrument 0
o_rd_done          out  1         one-cycle pulse, two cycles after the request
o_rd_value         out  64        hash at the start of the epoch, held until the next done
o_rd_epoch         out  32        that epoch, held until the next done
o_init_done        out  1         the initialization sweep has ended
=================  ===  ========  ==================================================================

The one parameter is NUM_INSTRUMENTS (1 to 4,096, default 512). At most one
update and one checkpoint are taken a cycle. An update in the same cycle as a
checkpoint counts in the epoch that the checkpoint ends. An update with
neither image valid changes nothing. Updates and checkpoints must not be
presented before ``o_init_done``. Every output is registered.

Design
======

Pipeline
--------

An update goes through an input register and two stages, all advanced only
by ``i_core_en``. The cycles below are enabled cycles.

==========  ===============================================================================
cycle       work
==========  ===============================================================================
t           the update is presented and the XOR of its valid images is registered
t + 1       CRC of that XOR, registered, and read of the instrument's current hash
t + 2       the CRC is XORed into the hash read, and the result is written to the hash and
            its copy; the instrument's first update of the epoch also writes the value it
            found to the checkpoint RAM
==========  ===============================================================================

Because CRC-64/XZ is affine, crc(a) XOR crc(b) equals crc(a XOR b) XOR
crc(0). One ``lme_crc64`` over 256 bits therefore serves both images. The
constant crc(0) is XORed in when both images are valid or neither is, and
left out when only one is, whose own CRC is then the change.

An update presented in enabled cycle t is written at the end of enabled cycle
t + 2. The read in cycle t + 1 happens in the same cycle as the write of the
update ahead, and a read of the address being written returns the old data.
The value written last is therefore kept in a register and replaces the read
data when the next update names the same instrument. Every older write is
already in the RAM, so back-to-back updates of one instrument need no stall.

The checkpoint travels through the pipeline beside the updates. At the end
of cycle t + 2 the epoch counter steps and every instrument's copied flag is
cleared. A copied flag is set by an instrument's first update of the epoch,
which also writes the value it found into the checkpoint RAM. The flags are
flops, one per instrument, so the whole set clears in one cycle.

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
update presented to the hash RAM       2 enabled cycles
checkpoint presented to the new epoch  2 enabled cycles
read request to ``o_rd_done``          2 cycles
initialization sweep                   (NUM_INSTRUMENTS + 1) / 2
                                       enabled cycles
=====================================  ===========================

Storage
-------

Each of the three arrays (current hash, its copy and the checkpoint value) is
split into two ``lme_ram_1r1w`` banks of (NUM_INSTRUMENTS + 1) / 2 words of 64
bits by the low instrument bit. The split lets the sweep clear two entries a
cycle, and keeps a bank within the wrapper's 2,048 x 64 limit at 4,096
instruments. At 512 instruments the six banks are twelve 128 x 64 register
file macros. The checkpoint RAM is never cleared, because it is read only
under a set copied flag.

Initialization
--------------

After reset the sweep writes zero to both hash arrays, two instruments in each
enabled cycle, and then raises ``o_init_done``. Reset clears the copied flags,
the epoch counter and the pipeline.

Synthesis of the unit alone at 512 instruments (``make synth
SYNTH_RUNS=lme_hash``) gave 8,733 cells and an area of 4,563 um\ :sup:`2` with
the twelve macros, and met the 3,125 ps clock with 1,320 ps to spare by the
synthesis tool's layout estimate.

Verification
============

``tb_lme_hash`` drives random inserts, removals, quantity changes and
instrument image changes on books kept in the testbench, with back-to-back
updates of one instrument, random enable gaps with random values on the
update inputs while the enable is low, checkpoints in mid-traffic and read
requests in any cycle, some beyond NUM_INSTRUMENTS. Its model holds the
current and checkpoint hash of every instrument, computed with a bit-serial
CRC-64/XZ that is checked against the published check value, and commits each
update two enabled cycles after it is presented. Every answer is compared with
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
=================  ================================================================

``make test GROUPS=hash`` passes all 11 tests in the team simulator, and
``make test GROUPS=hash SIM=verilator`` passes all 11. ``make lint`` and
``make elab`` pass on ``lme_hash``. Ten faults were applied by hand to copies
of the RTL: no forwarding, copied flags not cleared by a checkpoint, the
copied flag ignored at the readout, the crc(0) term dropped, one bank left out
of the sweep, a checkpoint write on every update, no epoch step, the readout
gated by the enable, writes not gated by the enable, and no zero before
``o_init_done``. Each was run with the settings of ``hash_hot``,
``hash_checkpoints`` and ``hash_resets`` (seed 3, random start state), and
each failed all three. They are not rows of the mutant table.
