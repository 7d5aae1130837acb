Mutant survivors
================

The mutant table in ``dv/mutants.tsv`` holds deliberate test bugs, one-line
faults that ``make mutants`` applies to a copy of the RTL and runs against a
named test. The flow document describes the table, the runner and its
outcomes. This document covers the rows whose fault the first runs did not
catch, and what closes each of them. Every one of them but M038 is closed by a new test
case, by an equivalence proof that ``make mutants`` runs again each time, or by
one of the two waivers that the table allows.

========  ================  =====================================  ======================
row       unit              fault                                  closed by
========  ================  =====================================  ======================
M007      sequencer         rank of a port, ``{1'b0, port}``       waiver
                            becomes ``{1'b1, port}``
M013      pre-trade check   ``<`` becomes ``<=`` on the            proof
                            participant table address
M018      market data       half select of the counter word        waiver
                            inverted
M020      ingress           ``>=`` becomes ``>`` in the marker     proof
                            stamp compare
M021      ingress           new-order field check cleared          ``ingress_basic``
M026      chain unit        ``|hold`` becomes ``&hold`` on the     ``pchain_one_bank``
                            order RAM hold
M038      auction           reset value of the high cursor's end   open
                            flag becomes one
========  ================  =====================================  ======================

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

Proofs
------

Each proof is an eqy file in ``formal/eqy/``. The gold design is read from
``rtl/``, and the gate design is the same with the file that
``scripts/mutants.py mutate`` writes to ``build/proofs/<id>/rtl/``. Only the
changed unit's own logic is compared. Its submodules are black boxes, which is
sound here because the two designs contain the same submodules, connected to
nets that the proof shows to be equal. The named nets are collected into one
partition, with the registers as cut points, and a depth of one is enough
because each fault changes only logic between registers. A few nets without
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

A proof that does not end in a pass, or that runs past the runner's time limit,
counts as a failed row.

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

Open rows
---------

M038 sets the reset value of ``high_end_r`` in the auction unit to one. The
flag is cleared in every enabled cycle in which the unit is idle, and an
auction can only start from idle, so the flag is zero whenever it is read and
the fault is not visible at the ports. The row survives ``auction_random``. An
equivalence proof needs the reset state, because from an arbitrary state the
two designs differ while the enable stays low, and the proofs above match
registers one step at a time. No such proof has been written, so ``make
mutants`` fails on this row.
