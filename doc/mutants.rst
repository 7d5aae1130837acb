Mutant survivors
================

The mutant table in ``dv/mutants.tsv`` holds deliberate test bugs, one-line
faults that ``make mutants`` applies to a copy of the RTL and runs against a
named test. The flow document describes the table, the runner and its
outcomes. This document covers the rows whose fault the first runs did not
catch, and what closes each of them. Every one of them is closed by a new test
case, by an equivalence proof that ``make mutants`` runs again each time, or by
one of the two waivers that the table allows.

========  ================  =====================================  ================================
row       unit              fault                                  closed by
========  ================  =====================================  ================================
M007      sequencer         rank of a port, ``{1'b0, port}``       waiver
                            becomes ``{1'b1, port}``
M013      pre-trade check   ``<`` becomes ``<=`` on the            proof
                            participant table address
M014      pre-trade check   ``<`` becomes ``<=`` on the            ``pretrade_wide_ladder``
                            instrument range of the head message
M018      market data       half select of the counter word        waiver
                            inverted
M020      ingress           ``>=`` becomes ``>`` in the marker     proof
                            stamp compare
M021      ingress           new-order field check cleared          ``ingress_basic``
M026      chain unit        ``|order_hold`` becomes                ``pchain_one_bank``
                            ``&order_hold`` on the order RAM
                            hold
M038      auction           reset value of the high cursor's end   proof
                            flag becomes one
M048      matching core     the fill-or-kill count no longer       ``match_directed``
                            stops at an order of the aggressor's
                            self-trade group
M052      matching core     a sell market order's protection       ``match_directed``
                            limit below the ladder's end becomes
                            the top position
M064      walker            ``>`` becomes ``>=`` in the walk's     proof
                            sequence bound
M095      matching core     ``+`` becomes ``-`` in the total of a  ``match_iceberg``
                            group's fill-or-kill count
M102      matching core     the clear of a level's top order flag  ``match_prorata_iceberg_cases``
                            on a refresh inverted
M113      matching core     the end of a triggered stop limit      ``top_stop_liquidity``
                            purged off the ladder cleared
M116      journal           reset value of the third beat's        proof
                            register becomes all ones
M121      matching core     ``!= '0`` becomes ``!= '1`` on the     ``match_stop_every_word``
                            sell stop summary of a clearing walk
========  ================  =====================================  ================================

Rows drawn within one rule
--------------------------

The matching core has a row for each rule below. Each row was drawn with
``LINES`` from the lines that carry out the rule, so the line is random among
them and the fault comes from the fixed list as for any other row. The ranges
are those of the file when the row was drawn. Since the execute stage was
split, M055, M056 and M058 sit in ``lme_match_head.sv``. The file of M049 is
now named ``lme_price_time_fill.sv``, and ``dv/mutants.tsv`` gives every row's
present file and line.

==============================  ===========================================  ====
rule                            lines drawn among                            row
==============================  ===========================================  ====
self-trade, cancel newest       ``lme_match_walk.sv`` 198-199, 275-278       M048
self-trade, cancel oldest       ``lme_alloc_fifo.sv`` 23, 29, 31             M049
self-trade, cancel both         ``lme_match_walk.sv`` 259-273                M050
FOK against the crossing total  ``lme_match_walk.sv`` 189-203, 355           M051
market protection limit         ``lme_match_issue.sv`` 110-126               M052
replace priority                ``lme_match_exec.sv`` 354-358, 527-531,      M053
                                536-571
IOC remainder                   ``lme_match_exec.sv`` 316-317, 625-635       M054
purge on a reference move       ``lme_match_exec.sv`` 150-153, 385-391,      M055
                                612-614
expiry at close                 ``lme_match_exec.sv`` 363, 370, 377          M056
level delete at count zero      ``lme_match_exec.sv`` 436-450                M057
walker cancel of an ended       ``lme_match_exec.sv`` 146-147, 332-334       M058
order
state hash update               ``lme_match_hash.sv`` 48-95                  M059
walk queue of four levels,      ``lme_match_prorata.sv`` 226-230             M078
pick still queued
walk queue of four levels,      ``lme_match_walk.sv`` 341-344                M079
advance past a level
==============================  ===========================================  ====

The walker's second row (M064) was drawn from its request decode and its
sequence and scope decision (``lme_mcancel.sv`` 172-190 and 259-280), away
from the timing of its reads. The rows of the hash unit, journal, register
file, replay reader and event generator (M060 to M063, M065) were drawn from
the whole file. M065 was drawn on the event generator's own sweep counter, and its
line followed that counter into ``lme_sweep``, which the event generator now
instantiates.

Rows drawn on the iceberg lines
-------------------------------

The rows M087 to M102 were drawn on the lines that iceberg orders added or
changed, which are the added lines of the feature's difference from the main
branch. Each file was drawn on its own, with ``LINES`` set to its added lines
and ``SEED=12``, and with the unit name that the table already gives the file.
The test named at the draw is the unit test of that unit that sends icebergs.
The first draws gave six control rows in fourteen, so one more row each was
drawn, with the same seed, in the allocation unit's emit stage and in the walk
step with ``MATCH='^\s*(end\s+else\s+if|else\s+if|if)\b|\bcase\b|state'``,
which keeps the condition lines among the added lines. Eight of the sixteen
rows are in control logic. The hand-chosen rows M080 to M086 on the fill unit,
the walk and the in-place step came before these draws.

=============================  ================  =======
file                           rows              control
=============================  ================  =======
``lme_ingress.sv``             M087              0
``lme_pretrade.sv``            M088              0
``lme_journal.sv``             M089              1
``lme_replay.sv``              M090              1
``lme_hash.sv``                M091              0
``lme_price_time_fill.sv``     M092, M093        1
``lme_match_walk.sv``          M094, M095, M102  2
``lme_match_exec.sv``          M096              0
``lme_alloc_prorata_emit.sv``  M097, M101        1
``lme_match_prorata.sv``       M098              1
``lme_auction_fill.sv``        M099, M100        1
=============================  ================  =======

The files are those of the draw. M088 has since moved with the display
divider into ``lme_pretrade_divide.sv``, and ``dv/mutants.tsv`` gives every
row's present file and line.

``lme_seq.sv`` and ``lme_match_hash.sv`` have no row. Their added lines are
the fields of the sequencer's queue entry and of the order image, with the
functions that copy a message or a record into them field by field, and no
operator of the fixed list applies to a plain copy, so both draws found no
line. The sequencer's new lines are checked by ``seq_random``, which sends
random display quantities through the queues, and the order image by the state
hash compares of ``match_iceberg``.

Rows drawn on the stop lines
----------------------------

The rows M103 to M121 were drawn on the lines that stop and stop-limit orders
added, which are the added lines of the feature's difference from the commit
that specified it. Every draw used ``SEED=14`` and ``COUNT=1``. The units
ahead of the core and the journal, hash and dispatcher record were drawn file
by file on all their added lines. ``lme_pretrade_divide.sv`` is new, but the
lot and display dividers moved into it unchanged, so its draw kept only the
lines whose text was not already in ``lme_pretrade.sv``. ``lme_dispatch.sv``
has no added line. In the matching core each rule below was drawn on its own
with ``LINES``, as for the rows drawn within one rule. The first seven core
draws gave one control row, so one more row each was drawn for the entry, the
trigger step and the clearing walks with the ``MATCH`` expression of the
iceberg draws, which keeps the condition lines. M111 drops the ``!`` of an
``if`` condition and M121 changes the constant of one, so the class of both
was corrected by hand to control. Five of the ten core rows and thirteen of
the nineteen rows were in control logic. M104 has since left the table,
because its line (the reference price selected into a message's price) was
rewritten when that price moved to ``call_price``, so twelve of the eighteen
rows that remain are in control logic.

=============================  ========================================  ==========  ====================  =======
rule or file                   lines drawn among                         rows        test                  control
=============================  ========================================  ==========  ====================  =======
ingress                        ``lme_ingress.sv``, added lines           M103        ``ingress_basic``     1
pre-trade                      ``lme_pretrade.sv``, added lines          M104        ``pretrade_stops``    1
pre-trade table                ``lme_pretrade_table.sv``, added lines    M105        ``pretrade_stops``    0
pre-trade dividers             ``lme_pretrade_divide.sv``, new lines     M106        ``pretrade_stops``    1
pre-trade payload              ``lme_pretrade_payload.sv``, added lines  M107        ``pretrade_stops``    1
sequencer                      ``lme_seq.sv``, added lines               M108        ``seq_random``        1
stop entry                     ``lme_match_enter.sv``, added lines       M109, M119  ``match_stop``        1
STOP_PRICE of a new stop       ``lme_match_head.sv`` 91-94, 145-149      M110        ``match_stop``        0
replace checks                 ``lme_match_head.sv`` 95-97, 179-186,     M111        ``match_stop``        1
                               196, 210-211
trigger check and order        ``lme_match_exec.sv`` 233-235, 574-586    M112        ``match_stop``        1
trigger and seek steps         ``lme_match_stop.sv`` 118-181, 199-213    M113, M120  ``match_stop``        1
run of a triggered order       ``lme_match_stop.sv`` 56-61, 66-96,       M114        ``match_stop``        0
                               182-196
stop passes of clearing walks  ``lme_match_walk.sv`` 429-431, 479-480,   M115, M121  ``match_stop``        1
                               504-526
journal                        ``lme_journal.sv``, added lines           M116        ``replay_roundtrip``  1
state hash                     ``lme_hash.sv``, added lines              M117        ``hash_random``       1
dispatcher record              ``lme_dispatch_pkg.sv``, added lines      M118        ``dispatch_mixed``    1
=============================  ========================================  ==========  ====================  =======

The test is the one named at the draw, and M104 is the row that left the
table. M113 now names ``top_stop_liquidity``,
M121 names ``match_stop_every_word`` and M116 is closed by a proof, as
described below.

Rows drawn on the table readout lines
-------------------------------------

The rows M126 to M140 were drawn with ``SEED=16`` on the lines that the
table readout change added or rewrote, one draw for each of
``lme_pretrade.sv``, ``lme_pretrade_access.sv`` and ``lme_regs.sv``. Their
first run killed all of them, so none is listed above. The Test plan,
Mutants, gives the draw and the rows that only the design's assertions catch.

New tests
---------

M021 clears the field error of a new order whose side, order type or time in
force is out of range, whose handle is not zero or whose scope is set. No case
of ``ingress_basic`` sent such an order, so the fault went unseen. The
testbench's sequence of reject reasons now also sends a market order with day
time in force, a market order with a price, and one new order with each of
those fields wrong, followed by a good order. Each of them must be rejected
with the field reason. With the fault the first out-of-range order is rejected
with another reason, and the test fails.

M026 lets the chain unit keep issuing while only some of its order RAMs raise
their hold. The earlier chain tests never filled the write buffer of a
pseudo-dual-port RAM, because links and unlinks spread over both banks. The
``pchain_one_bank`` test uses even order indexes only, and alternates runs of
200 steps of links with runs of 100 steps of unlinks at full rate. Every unlink
then reads bank 0 of the order RAMs while the writes of the operation ahead of
it also go to bank 0, so the writes are buffered and the hold is raised. The
run under ``make test TESTS=pchain_one_bank`` saw a hold in 3717 cycles, and
the test fails if it sees none. With the fault the write buffer overflows, and
the RAM's overflow assertion fails.

M048 lets a fill-or-kill order under a self-trade group count past an order of
its own group when its mode is cancel newest or cancel both. The row was drawn
against ``match_random_1``, whose fill-or-kill orders seldom meet an order of
their own group ahead of enough quantity, and it survived. The ``fok_exact``
case of ``match_directed`` already sends such an order: a buy of 5 in group 3
under cancel newest, with 4 at the best price, 4 of its own group behind and 4
more beyond. It must be rejected as unfillable. With the fault the order goes
live, fills 4 and is then cancelled by self-trade prevention, and the test
fails, so the row now names ``match_directed``.

M052 turns the clip of a sell market order's protection limit at the bottom of
the ladder into the top position, so such an order finds no crossing level.
Every market order of the random tests meets its best price near the middle
of the ladder, where the clip is never used. A new case of
``match_directed`` places bids at the first two positions of the ladder and
asks at the last two, then sends market orders whose protection reaches past
the bottom, past the top and past the whole ladder, and one without
protection, which stops at the best level. With the fault the first sell
market order is not filled and the test fails. The row now names
``match_directed``.

M014 lets an admin command name the first instrument past the table, which
then reads a table row that does not exist. ``pretrade_wide_ladder`` used to
send such a command from its random stream alone, and the row was killed.
The pre-trade testbench's display quantities changed that stream, and the
row survived a first run of the tree with iceberg orders. An admin command
that goes past the table now names the first index past it one time in
four, so every run reaches the bound, and the row is killed again (the RAM
wrapper's address assertion fires).

M095 subtracts a resting order's total quantity in place of adding it, in the
count of a fill-or-kill order with a self-trade group, at an order before the
last of its level. When the total is above the sum so far, the difference
wraps and the sum is held at all ones, so the order is taken as fillable when
the level's tail is reached. Every FOK order of the iceberg cases that counted
past the first order of a level under a group could be filled in any case, and
the row survived ``match_iceberg``. The FOK cases of that test now also place
an iceberg of 10 shown 2 and a plain order of 3 at one buy price, then send
two FOK sells under group 9 and cancel newest, of 14 and of 13. The first must
be rejected as unfillable and the second filled. With the fault the sell of 14
goes live, and the test fails. ``match_iceberg_random_1`` and
``match_iceberg_random_2`` also fail with the fault.

M102 inverts the condition that clears a level's top order flag when an order
refreshes, so a refresh keeps the flag and every other fill step clears it.
Only the pro-rata allocation reads the flag, and the row survived
``match_iceberg``, which runs the price-time build. The same iceberg cases in
the pro-rata build, ``match_prorata_iceberg_cases``, fail with the fault: at
price 310 the top iceberg refreshes and moves behind the plain order of 3,
and the next buy of 3 is then divided, where the fault fills the plain order
whole as a top order. The row now names that test.

M113 clears the end of the trigger step for a stop limit whose limit has left
the ladder, when no seek of the best trigger follows. The context then stays
in the trigger step on an order that is no longer live. In ``match_stop`` such
a stop limit is always released while another buy stop waits in a further
word of the stop ladder, so its removal is always followed by a seek and the
changed line never runs. Every ``match_stop`` and ``match_prorata_stop`` test
passes with the fault. The last round of ``top_stop_liquidity`` releases a
lone sell stop limit whose limit a reference move of three words put off the
ladder. With the fault the trigger step's assertion that its order is a live
stop fails, and the row now names that test.

M121 compares the sell stop summary with all ones instead of zero when a
clearing walk chooses its first stop pass. The summary has a bit for
every word of the largest ladder the design takes (8192 ticks, 128 words).
At a smaller ladder the summary is never all ones, so the sell stop pass is
always taken, which only adds an empty pass when the instrument has buy stops
and no sell stops, and the outputs are the same. At 8192 ticks with a sell stop
in every word the pass is skipped and the sell stops are never cancelled. No
test filled the sell stop ladder that far, and the row survived every
``match_stop``, ``match_prorata_stop`` and ``top_stop`` test of the
simulator's lists. The new test ``match_stop_every_word`` runs the core
testbench at a ladder of 8192 ticks. A trade near the top of the ladder sets
the last price, a sell stop of 1 is entered in each of the 128 words and the
instrument is closed, and the same is done again with an instrument cancel.
With the fault the sell stops are not expired, and the state hash check fails.
The row now names that test.

Proofs
------

Each proof is an eqy file in ``formal/eqy/``. The gold design is read from
``rtl/``, and the gate design is the same with the file that
``scripts/mutants.py mutate`` writes to ``build/proofs/<id>/rtl/``. Only the
changed unit's own logic is compared. Its submodules are black boxes, which is
sound here because the two designs contain the same submodules, connected to
nets that the proof shows to be equal. A proof that does not end in a pass,
or that runs past the runner's time limit, counts as a failed row.

M013 and M020 change only logic between registers. Their named nets are
collected into one partition, with the registers as cut points, and a depth of
one is enough. A few nets without
names stay in partitions of their own, one a bit (264 in the pre-trade proof).
Every partition is proved with the SAT solver of Yosys, which finished where
SymbiYosys with Yices had not left its induction step after five minutes.

M013 reads the participant table at ``head.participant`` when it is at most
``NUM_PARTICIPANTS`` instead of below it. The specification makes
``NUM_PARTICIPANTS`` a power of two, so that index truncates to 0, which is the
address an out-of-range participant reads in any case. The proof runs at the
unit's default sizes (256 participants).

M020 stamps the disconnect marker with the last accepted timestamp rather than
its own time when the two are equal. The two values are then the same, so the
stamp does not change. The compare itself is left unmatched, since it differs
between the designs.

M038 sets the reset value of ``high_end_r`` in the auction unit to one. The
flag is only read through ``met``, which matters only while the unit runs an
auction. The flag is cleared in every enabled cycle in which the unit is idle,
and the state register leaves idle only in an enabled cycle, so the flag is
zero whenever the unit runs and the fault is not visible at the ports. The row
survives ``auction_random``. Because the two designs leave reset in different
states and differ while the unit is idle with the enable low, the method of
the other two proofs cannot be used. Both designs are first simulated for one
clock with ``i_rst_n`` low by the ``sim`` command of Yosys, and the state that
this leaves is written back as the initial value of every register. The proof
therefore starts from reset, and a later reset is still an input of the
proof. ``high_end_r``, ``met`` and ``state_r`` are left unmatched, so every
partition that depends on them holds both copies of the flag and of the state
register as state. The other registers are matched by name and stay cut
points.

Each partition of M038 is proved by the PDR engine of ABC, through the sby
strategy of eqy. PDR gives an unbounded proof and finds the invariant on its
own, which is that the two state registers are equal and that the two flags
are equal whenever the unit is not idle. Induction cannot prove the same
partitions at any depth. With the enable held low, an unreachable pair of
states, one design in the run state and the other in the sum state, keeps the
partition outputs equal for any number of cycles, and SymbiYosys with Yices at
depth 20 left 18 partitions undecided. The proof runs at the package's widths
with no size reduced, and took 119 s under ``make mutants IDS=M038``. A run
with the gate's clear in the idle state also removed, so that the flag is one
during the first auction, failed on the ``decide`` partition.

M064 lets the walker cancel an order whose sequence number equals that of the
request it walks, where the design cancels only orders numbered below it.
Every sequenced message takes its own number, an order carries the number of
the message that entered it and a request that of its mass cancel, so no
order read from a chain carries the number of the request being walked, and
the fault is not visible. The row survives ``walker_random``. At the unit's
ports the two numbers are free, so both designs are read with the module of
``formal/eqy/M064_rule.sv`` bound into the walker, and the gold and gate
scripts move the walker's own uses of ``i_rd_seq`` onto that module's output.
The module passes the order number on unchanged unless it equals the number
of the request being walked, which it moves one up, so every other value
still reaches the walker. Both designs are then flattened with their FIFOs and
RAMs, the named nets form one partition with the registers as cut points, and
SAT at depth one proves it. Without the rule the same proof fails on the
partition of the request register, which shows that the rule is what the
proof rests on. It took 105 s of wall-clock time and 42 s of processor time
under ``make mutants IDS=M064``.

M116 sets the reset value of ``beat_extension_r`` in the journal to all ones.
The register holds the display quantity and trigger of the record being sent,
and reaches ``o_tdata`` only on a record's third beat. The serializer loads it
with every record it takes, and the beat index leaves zero only after such a
load, so the reset value is never sent. The row survives
``replay_roundtrip``. As for M038, both designs are simulated for one clock
with ``i_rst_n`` low and start from the state this leaves. The register, the
beat valid and index registers and the last-beat flag are left unmatched. The
partitions of the output data, valid and last flag and of the buffer's ready
are merged, because eqy always matches ports and the ready of a black box, and
cut there the beat index could leave zero without a load. The FIFOs and CRC
blocks are black boxes. The merged partition is proved by PDR, whose
invariant is that the two registers are equal unless the serializer is idle
at beat zero. It took 379 s under ``make mutants IDS=M116``. The same proof
without the merge failed on the output data partition, and with a gate that
loads the register inverted, which is visible, it failed on the merged
partition. Without the reset simulation it also passes, because the gold
registers then start undefined and the outputs are compared only once the
gold design has been reset.

Waivers
-------

M007 changes how the sequencer ranks a port against the rotation slot. Ports
at or above the slot keep the rank ``port - slot``. Ports below it get
``port - slot + 16`` in place of ``port - slot + NUM_GATEWAYS``. For up to 16
gateways and slots below ``NUM_GATEWAYS`` the new ranks are still above every
rank of the first group and in the same order among themselves, and ranks are
only compared, as the low part of the merge key. The fault is therefore not
visible at the ports. It is not proved because the merge tree registers hold
different ranks in the two designs, so a proof that matches registers cannot
be used, and the slot range of every queued message would have to be carried
through the hold-back queues as an assumption.

M018 swaps which half of a counter word in the market data transmitter belongs
to the even and which to the odd instrument. Both halves start at zero and are
read and written through the same select, so the sequence numbers on the output
are the same and only the layout of the counter RAM differs. It is not proved
because the RAM contents of the two designs differ, and an equivalence check
that matches state cannot relate them.
