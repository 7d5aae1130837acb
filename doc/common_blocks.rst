=============
Common blocks
=============

The common blocks are small parameterized modules that the units share: RAM
wrappers, FIFOs, a pipelined divider, a CRC-64 network, a priority encoder, a
round-robin arbiter and an init-sweep counter. None of them uses ``lme_pkg``.
The RAM wrappers import a package of their own, ``lme_ram_pkg``, and the CRC
network imports ``lme_crc64_pkg``. Every block that holds control state has
``i_clk`` and a synchronous active-low ``i_rst_n``. RAM contents are never
reset, and no block relies on initial values. The file list
``rtl/lme_common.f`` names every block and every macro model, with paths from
the repository root. The unit lists (``rtl/lme_core.f`` and the like) leave it out, so
that ``rtl/lme_top.f`` and every unit testbench's list read it exactly once,
ahead of the unit lists they include.

Memories
========

Macro selection
---------------

An array of at most 4,096 bits is built from flops. A larger array is tiled
onto one kind of ASAP7 macro, in width and in depth. The macro is chosen at
elaboration by total cost, which is the number of tiles times the macro area
plus 100 um\ :sup:`2` per tile for halo and routing. The overhead keeps a
slightly denser small macro from winning at the price of many more tiles. Ties
go to the earlier macro of the table. Unused columns of the last tile are
written with padding and never read. The flop limit, the macro tables and the
choice are kept once, in ``lme_ram_pkg``, which ``rtl/lme_common.f`` lists
first. The tables are in the order of the wrappers' macro instances.

=======================  ==================  =================  ==============
macro                    used by             words x bits       area (um2)
=======================  ==================  =================  ==============
fakeram7_2048x39         ``lme_ram_sp``      2,048 x 39         3,386.98
fakeram7_256x256         ``lme_ram_sp``      256 x 256          2,793.00
fakeram7_64x256          ``lme_ram_sp``      64 x 256           1,556.10
fakeram7_128x64          ``lme_ram_sp``      128 x 64           361.15
fakeram7_256x32          ``lme_ram_sp``      256 x 32           351.12
fakeram7_64x28           ``lme_ram_sp``      64 x 28            87.78
fakeregfile_128x64       ``lme_ram_1r1w``    128 x 64           280.90
fakeregfile_64x64        ``lme_ram_1r1w``    64 x 64            234.08
fakeregfile_32x46        ``lme_ram_1r1w``    32 x 46            102.14
=======================  ==================  =================  ==============

Some results of the rule:

===============  ==================  ==================
words x bits     lme_ram_sp          lme_ram_1r1w
===============  ==================  ==================
2,048 x 64       2 x 2048x39         16 x 128x64
4,096 x 64       4 x 2048x39         (too large)
1,000 x 100      16 x 256x32         16 x 128x64
1,024 x 32       4 x 256x32          8 x 128x64
512 x 256        2 x 256x256         16 x 128x64
512 x 64         4 x 256x32          4 x 128x64
90 x 100         2 x 128x64          2 x 128x64
===============  ==================  ==================

Address copies
--------------

A late address that reaches the pins of many macros through one gate is slow
however the logic before it is built, because the gate drives the load of
every pin. The tiles of a wrapper are therefore split into groups of at most
eight (``RAM_GROUP_MACROS``), taken in order along the rows, and each group's
address, enable and write enable pins are driven by a copy of their own. A
group is ``ram_sp_groups(width, depth)`` of ``lme_ram_pkg``, which is one for
flops, and ``ram_pdp_groups(width, depth)`` gives the same for the banks of
``lme_ram_pdp``. A user that selects a read address late makes one copy of
its select per group and passes them all, and the wrapper checks that their
number is one or the group count.

Copies are equal logic, which synthesis would merge again. Each copy is
declared with the ``dont_touch`` attribute, so that it gets gates of its own
back to registers or to wires declared with ``keep``. The ``keep`` wires
mark where the copies begin, so that a copy repeats only the last select and
not the logic before it.

The models under ``rtl/macros/`` are written from the pin names of the
platform's LEF and Liberty files. All enables and write masks are active high.
The single-port model drives unknown read data after a write and in a cycle
without access, because the macro's read data is not specified there. The
register file model reads before it writes on the same edge and drives unknown
read data after a cycle without a read, as the platform's model does. Every
model asserts that an enabled access has a known address and write enable.

lme_ram_sp
----------

A single-port RAM with one access per cycle. A read returns its data in the
next cycle, and the data is held until the next read, also through writes and
disabled cycles. On macros, the output is taken from the tile row of the last
read and copied into a hold register in the cycle after every read, so nothing
depends on what a macro drives after a write.

=============  =========  ======================  ==========================================
port           dir        width                   meaning
=============  =========  ======================  ==========================================
i_clk          in         1                       clock
i_en           in         COPIES                  access enable; nothing is accessed when low
i_we           in         COPIES                  write when high, read when low
i_addr         in         COPIES x ADDR_W         word address, below DEPTH
i_wdata        in         WIDTH                   write data
o_rdata        out        WIDTH                   read data, from the cycle after the read
=============  =========  ======================  ==========================================

``ADDR_W`` is ``$clog2(DEPTH)``, and at least 1. ``COPIES`` is 1 (the
default) or the group count. With one copy and more than one group, the
wrapper declares the copies itself from the one port, so that synthesis
repeats the user's select for each group. With a copy per group, copy ``g``
drives group ``g``, and copy 0 also sets the output mux. The copies must be
equal, which the wrapper asserts.

The block has no reset. The flag of the output mux (``read_r``) is loaded in
every cycle from ``i_en`` and ``i_we``, so it is known from the first read
on, and it selects read data only, which has no meaning before the first
read.

lme_ram_1r1w
------------

One read port and one write port, both usable in every cycle. Read data comes
one cycle after the read and is held until the next read, also through writes.
A read of the address that is written in the same cycle returns the old data.
On macros, the output in the cycle after a read is taken from the tile row of
that read, and it is copied into a hold register in the same cycle, which
serves every later cycle until the next read. The held data therefore does not
depend on what a macro drives while it is not read. The hold costs WIDTH + 1
flops and a 2:1 mux per output bit in each wrapper on macros.

=============  =========  ======================  ==========================================
port           dir        width                   meaning
=============  =========  ======================  ==========================================
i_clk          in         1                       clock
i_rd_en        in         1                       read enable
i_rd_addr      in         ADDR_W                  read address
o_rd_data      out        WIDTH                   read data, from the cycle after the read
i_wr_en        in         1                       write enable
i_wr_addr      in         ADDR_W                  write address
i_wr_data      in         WIDTH                   write data
=============  =========  ======================  ==========================================

Arrays of more than 4,096 bits are tiled onto the register file macros while
at most 16 tiles are needed (at most 131,072 bits, for example 2,048 x 64).
A larger array stops elaboration with an error that names the size. A larger
array with one read and one write per cycle should be built from
``lme_ram_pdp``, which keeps the new-data rule instead.

The block has no reset. The flag of the output mux (``read_r``) is loaded in
every cycle from ``i_rd_en``, as in ``lme_ram_sp``, so it is known from the
first read on, and it selects read data only.

lme_ram_pdp
-----------

The pseudo-dual-port wrapper gives one read and one write per enabled cycle
from two single-port banks, selected by the low address bit, and a write
buffer. Every write is first registered in a write stage and reaches the banks
in the next enabled cycle, so that a write address computed late in the
user's cycle never drives the macro pins. In every enabled cycle the read goes
to its bank. The staged write goes straight to the other bank when that bank
is not read and the buffer holds no entry for it. Otherwise the write enters the buffer,
or it overwrites the buffer entry of the same address, so the buffer never
holds two entries for one address. Each bank that is not read in the cycle
takes the oldest buffered write for that bank, so writes to one bank leave the
buffer in order.

A read returns its data in the next enabled cycle, and the data is held until
the next read. A read in the same cycle as a write to the same address returns
the new data. A read of an address held in the write stage or the buffer
returns that data, the newest first.

=============  =========  ======================  ==================================================
port           dir        width                   meaning
=============  =========  ======================  ==================================================
i_clk          in         1                       clock
i_rst_n        in         1                       synchronous reset, active low
i_clear        in         1                       drop every division in flight, at the
                                                  next edge and whatever ``i_en``
i_en           in         1                       advance enable; no state changes and no bank is
                                                  accessed while low
i_rd_valid     in         1                       read request
i_rd_addr      in         ADDR_COPIES x ADDR_W    read address, one equal copy per group
o_rd_data      out        WIDTH                   read data, in the enabled cycle after the read
i_wr_valid     in         1                       write request
i_wr_addr      in         ADDR_W                  write address
i_wr_data      in         WIDTH                   write data
o_hold         out        1                       stop issuing reads
=============  =========  ======================  ==================================================

======================  =========  ============================================
parameter               default    meaning
======================  =========  ============================================
WIDTH                   32         data width
DEPTH                   64         words; each bank holds (DEPTH + 1) / 2
WB_DEPTH                4          write buffer entries that ``o_hold`` counts
HOLD_MARGIN             2          1 to WB_DEPTH
ADDR_COPIES             1          1, or ``ram_pdp_groups(WIDTH, DEPTH)``
======================  =========  ============================================

A group spans the same tiles of both banks. Each group of each bank has its
own final select: the read address when the bank is read, else the write
address, with the enable and write enable to match. The write side of a bank
comes from registers alone. A bank with buffered entries writes its oldest
one, and a bank without them writes the staged write when it is for that
bank. Copy 0 of the read address also drives the bank choice and the
forwarding compares. With one copy and several groups, the one read address
drives the select of every group.

The buffer only grows in a cycle with both a read and a write to the same
bank, by one entry at most. If every read and every write hit the even bank,
the buffer would never drain. ``o_hold`` is therefore asserted, from
registered state, while the buffer holds more than
``WB_DEPTH - HOLD_MARGIN`` entries. Because ``o_hold`` does not count the
staged write, the buffer has ``WB_DEPTH + 1`` entries.

A bank of at most 4,096 bits is built from flops inside the wrapper rather
than from ``lme_ram_sp``. Its read takes ``i_rd_addr`` directly, and its write
takes the address and data of the drained entry or the staged write, so the
late read address never passes the bank's address mux. The behaviour at the
ports is the same for both kinds of bank. The user must stop issuing reads when it
sees ``o_hold``, and may keep writing, for example for the steps already in
flight. In a cycle without a read both banks drain, so the buffer can no
longer grow, and it empties once the writes stop. The user may see ``o_hold``
up to ``HOLD_MARGIN - 1`` enabled cycles late without overflowing the buffer.
With one step issued every cycle, ``o_hold`` can stay asserted while writes go
on at one per cycle to a bank that still holds entries.

A synchronous reset empties the buffer, so writes that are still buffered at
a reset are lost.

The module asserts that a write that needs the buffer always finds an entry
(no overflow), that no two buffer entries share an address, that the entry
count matches the valid bits, that no bank is given two accesses in one
cycle, that each bank's write enable is exactly the drain or direct write
that the buffer logic places, and that the read address copies agree on
every read. The absence of stale reads follows from the unique entries and the
forwarding order, and is checked against a reference model in the testbench.

FIFOs
=====

The two FIFOs share the handshake below. A transfer
happens on each side in a cycle with valid and ready both high.

=============  =========  ======================  ==========================================
port           dir        width                   meaning
=============  =========  ======================  ==========================================
i_clk          in         1                       clock
i_rst_n        in         1                       synchronous reset, active low
i_clear        in         1                       synchronous clear (``lme_fifo`` only)
i_valid        in         1                       input valid
o_ready        out        1                       input ready, registered
i_data         in         WIDTH                   input data
o_valid        out        1                       output valid, registered
i_ready        in         1                       output ready
o_data         out        WIDTH                   output data, registered
o_count        out        COUNT_W                 entries held (FIFOs only)
o_empty        out        1                       no entries held (FIFOs only)
o_full         out        1                       input not ready (FIFOs only)
=============  =========  ======================  ==========================================

lme_fifo
--------

A flop FIFO of ``DEPTH`` entries, with the head in the output register and
the rest in a ring. ``COUNT_W`` is ``$clog2(DEPTH + 1)``. All outputs come from
registers. ``o_ready`` is low exactly when the FIFO is full, so a push is not
taken in a full cycle even if a pop happens in it. A push into an empty FIFO is
seen at the output in the next cycle. With at least two entries the FIFO
moves one entry per cycle in and out whenever it is not full. ``i_clear``
empties the FIFO at the next edge and drops a push or pop of the same cycle.
It serves a unit that drops its work without a reset, and is tied low
elsewhere. The module asserts that no push is taken when full, no pop happens
when empty, the output holds while stalled, that a clear leaves the FIFO
empty in the next cycle, and, in simulation, that data leaves in the order it
arrived.

lme_fifo_sram
-------------

An input stage (a ``lme_fifo`` of ``IN_DEPTH`` entries), a ring of ``DEPTH``
words in ``lme_ram_sp`` and an output stage (a ``lme_fifo`` of ``OUT_DEPTH``
entries). The capacity is ``DEPTH + IN_DEPTH + OUT_DEPTH`` and ``COUNT_W`` is
``$clog2`` of that plus one. ``o_count`` and ``o_empty`` count every entry
held. ``o_full`` is the input stage's full flag, so it can rise for a cycle
while the RAM still has room.

The RAM does one access per cycle. A read is issued whenever the RAM holds
entries and the output stage will have room for the data, counting a read
already in flight and a pop in the same cycle. Otherwise the head of the input
stage is written to the RAM. While the RAM and the read pipeline are empty,
the head of the input stage moves straight to the output stage.

==========================================  ========================================
case                                        rate
==========================================  ========================================
RAM empty (bypass)                          one push and one pop per cycle
RAM not empty                               push rate plus pop rate at most one per
                                            cycle, for example one push and one pop
                                            every two cycles without a stall
pops stopped                                one push per cycle until the RAM is full
burst into an empty input stage             ``IN_DEPTH`` pushes at one per cycle
==========================================  ========================================

A push into an empty FIFO is seen at the output two cycles later. Through the
RAM, an entry takes at least four cycles. ``make test GROUPS=common``
(``common_fifo_sram`` and ``common_fifo_sram_macro``) checks one push and one
pop every two cycles in both phases with no stall, with 16 entries held.

Arithmetic and logic
====================

lme_div
-------

A pipelined unsigned restoring divider that accepts one division in every
enabled cycle. The input stage checks for overflow and registers the
operands. Each following stage computes ``BITS_PER_STAGE`` quotient bits, each
by one compare and subtract of ``DIVISOR_W + 1`` bits. With two bits per
stage the pair is chosen instead by three compares side by side, of the
remainder with the next two dividend bits against one, two and three times
the divisor, so that a stage holds one carry chain. This step is the function
``div_radix4_step`` of ``lme_div_pkg``, which also serves the REF and TICK
divider of pre-trade. It takes a divisor of up to 64 bits, zero-extended, and
``lme_div`` refuses a wider radix-4 divisor at elaboration. Three times the
divisor is formed at the input and carried down the stages. With
``CARRY_SELECT`` set, every trial subtraction is split in two halves. The
upper half is subtracted twice, once for each borrow of the lower half, and
the borrow of the lower half picks the result, so the longest carry chain of a
stage spans half the trial. With two bits per stage the three compares are
split this way in place of ``div_radix4_step``, the quotient digit is formed
from their three borrows, and the digit then selects the remainder. The
results are the same as without the option, cycle for cycle. The pro-rata
allocation unit's share dividers use it with two bits per stage for their
47-bit divisor. The latency is ``1 + ceil(QUOTIENT_W / BITS_PER_STAGE)``
enabled cycles: a division presented in enabled cycle t is seen on the outputs
in enabled cycle t plus the latency, and the outputs hold while ``i_en`` is
low.

=============  =========  ======================  ==========================================
port           dir        width                   meaning
=============  =========  ======================  ==========================================
i_clk          in         1                       clock
i_rst_n        in         1                       synchronous reset, active low
i_en           in         1                       advance enable
i_valid        in         1                       division request
i_dividend     in         DIVIDEND_W              dividend
i_divisor      in         DIVISOR_W               divisor
i_tag          in         TAG_W                   carried alongside
o_valid        out        1                       result valid
o_quotient     out        QUOTIENT_W              quotient
o_remainder    out        DIVISOR_W               remainder
o_overflow     out        1                       divisor zero, or quotient too wide
o_tag          out        TAG_W                   tag of the result
=============  =========  ======================  ==========================================

The quotient fits in ``QUOTIENT_W`` bits exactly when the dividend is below
``divisor << QUOTIENT_W``, which is checked at the input as
``(dividend >> QUOTIENT_W) < divisor``. ``o_overflow`` is set when this fails
or the divisor is zero, and the quotient and remainder are then not meaningful.
Parameters: ``DIVIDEND_W`` (64), ``DIVISOR_W`` (32), ``QUOTIENT_W`` (32),
``BITS_PER_STAGE`` (1), ``CARRY_SELECT`` (0), ``TAG_W`` (1). ``CARRY_SELECT``
needs one or two bits per stage, a divisor of at least 3 bits and a quotient
of at least 2 bits, and ``lme_div`` refuses other values at elaboration.
``BITS_PER_STAGE`` of 1 or 2 is meant for the 320 MHz clock. Its timing has
not been measured on the block alone. The testbench checks every result
against the ``/`` and ``%`` operators, with clears drawn among the divisions.

lme_crc64
---------

A combinational CRC-64/XZ (polynomial 0x42F0E1EBA9EA3693, reflected input and
output, start value and final XOR all ones) of ``i_data``. Byte 0 of the
message is ``i_data[7:0]`` and ``WIDTH`` must be a multiple of 8. Each output
bit is the XOR of a constant mask of input bits, with the masks and the
all-zero result computed at elaboration. The check value of the nine bytes
"123456789" is 0x995DC9BBDF1939FA. The polynomial, the step of the shift
register and the constant function ``crc64_of_zero(width)`` are kept in
``lme_crc64_pkg``, so that a unit which needs the CRC of an all-zero message
takes it as a constant of its own.

==========  =========  ==========  ==========================================
port        dir        width       meaning
==========  =========  ==========  ==========================================
i_data      in         WIDTH       message, byte 0 in bits [7:0]
o_crc       out        64          CRC-64/XZ of the message
==========  =========  ==========  ==========================================

lme_crc64_zeros
---------------

The CRC of a message that goes on for ``ZEROS`` more zero bits, as a constant
64 by 64 map of the CRC register. Because the register steps over zero bits
linearly and the start value and final XOR are all ones, the CRC-64/XZ of a
message A followed by a tail B is this map applied to the CRC of A, XOR the
CRC of B alone. The journal and the replay reader form the check of a
three-beat record this way from the check of its first two beats, so that each
unit has one check network. ``ZEROS`` (256) must be a multiple of 8.

==========  =========  ==========  ==========================================
port        dir        width       meaning
==========  =========  ==========  ==========================================
i_crc       in         64          CRC-64/XZ of the message
o_crc       out        64          what the CRC becomes after ``ZEROS`` zero
                                   bits, without the tail's own CRC
==========  =========  ==========  ==========================================

lme_prio_enc
------------

``o_index`` is the index of the lowest set bit of ``i_bits``. ``o_found`` is
high when any bit is set, and ``o_index`` is 0 otherwise. ``INDEX_W`` is
``$clog2(WIDTH)``, and at least 1.

lme_rr_arb
----------

A round-robin arbiter over ``N`` requests. The grant goes to the first request
at or above the pointer, wrapping around, and is combinational from
``i_req``. The pointer moves to the input after the winner only in a cycle
with ``i_advance`` high and a grant, so a grant that is not used keeps its
priority. After reset input 0 has priority.

=================  =========  ==========  ==========================================
port               dir        width       meaning
=================  =========  ==========  ==========================================
i_clk              in         1           clock
i_rst_n            in         1           synchronous reset, active low
i_req              in         N           requests
i_advance          in         1           the grant is used
o_grant            out        N           one-hot grant, zero without requests
o_grant_index      out        INDEX_W     index of the grant
=================  =========  ==========  ==========================================

lme_sweep
---------

The counter of an initialization sweep. After reset ``o_index`` is 0 and
``o_done`` is low. In every cycle with ``i_en`` high and ``o_done`` low the
index steps by one, and ``o_done`` rises after the cycle with index
``LENGTH - 1``. The user writes its cleared entries at ``o_index`` in every
such cycle, and ``o_done`` then stays high until the next reset. ``INDEX_W``
is ``$clog2(LENGTH)`` and at least 1 by default, and may be set wider.

=============  =========  ==========  ==========================================
port           dir        width       meaning
=============  =========  ==========  ==========================================
i_clk          in         1           clock
i_rst_n        in         1           synchronous reset, active low
i_en           in         1           advance enable
o_index        out        INDEX_W     entry written in this cycle
o_done         out        1           the sweep has ended
=============  =========  ==========  ==========================================

Verification
============

Each block has a self-checking testbench under ``dv/unit/common/``, run by
``make test GROUPS=common`` in the simulator and with
``make test GROUPS=common SIM=verilator``. Every
testbench has a cycle watchdog, random stimulus on a fixed seed and a
reference written in the testbench: a queue for the FIFOs, an
associative array for the RAMs, the ``/`` and ``%`` operators for the divider,
a bit-serial CRC, and loops for the encoder and the arbiter. The blocks with a
reset are reset in mid-traffic and accessed in the first cycle after it. The
``lme_ram_pdp`` test runs every read and every write on the even bank at one
of each per cycle for thousands of cycles, with the user seeing ``o_hold``
``HOLD_MARGIN - 1`` cycles late, and reads back every written address at the
end. ``common_ram_pdp_groups`` runs the same test on 16,384 words of 166 bits,
three groups of tiles in each bank, with three read address copies.
