============
Known issues
============

The engine meets the targets of the requirements in both builds except where
this list says otherwise. Each entry gives the issue in one line and its
reason, and the unit document or the test plan named in the reason holds the
longer account. A figure names the test and make target that measured it. A
test that fails on an issue is also named in ``dv/known_issues.list``, which
the test runner reads, so it still runs in CI and is reported without failing
it. The open findings of the code review stand with their reasons in the Code
review document.

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - In the futures build's one-million-message run, the fill cost over an
       aggressor's fill reports with no other cause's output between is 2.38
       cycles a fill over 2,142 fills, against 2.33 over 2,988 before the
       pro-rata count pass was skipped (top_throughput_futures, ``make perf``,
       printed and not judged).
     - The spans that qualify changed with the faster allocation. Over all
       resting fill reports the cost fell from 11.14 to 6.99, and the run takes
       3.003 cycles a message against 3.010.
   * - The count pass of a pro-rata aggressor with a self-trade group overlaps
       none of the fills ahead of its level.
     - Its request goes to an allocation unit only when the level is the
       current one (Pro-rata allocation unit, Latency and cost).
   * - A third aggressor that reaches a level taken in part waits for an
       allocation unit.
     - The futures build has two allocation units, and each serves one level
       at a time.
   * - The futures build holds two copies of the shown quantities, self-trade
       groups, hidden flags and next links of the order store.
     - Each allocation unit scans a level from a full mirror of its own, so
       that two aggressors of different instruments allocate at once.
   * - A triggered stop takes three steps of its own, and a fourth when its
       bitmap word empties, against the architecture's budget of one remove
       step (match_stop_steps, ``make test``).
     - The lookup of its level, the level record and the trigger step run
       ahead of the steps of its order, 13 steps against 4 for the operation
       alone and 6 for the stop's market order (Matching core, Stop orders).
       Keeping each side's best trigger level in the header was not tried.
   * - A walker cancel at a level above 2\ :sup:`32` - 1 lots takes three
       cycles of the market-data port, against two.
     - Its level change goes out in the wide form of three beats (Interface
       specification, Market data). The walk-alone tests rest orders at levels
       within 32 bits, and no test times a walk over wider levels.
   * - With every day limit order and replace of the throughput mix an
       iceberg, the engine takes 3.122 and 3.129 cycles a message in the
       equities and futures builds, against 3.004 and 3.432 without display
       quantities (top_iceberg_throughput\*, ``make perf``, 100,000 messages).
     - Each such message is journaled with a third beat, so the journal
       carries 0.88 beats a cycle. Why the futures build is faster with
       icebergs was not traced (test plan, Icebergs).
   * - An INSTR_CANCEL whose orders all belong to one gateway misses the
       mass-cancel rate. 5,000 orders take 4.763 cycles an order on an idle
       engine in both builds (limit 2.00), and beside the throughput mix 5.414
       (equities) and 5.157 (futures) cycles an order, with the other
       messages at 9.685 and 9.803 cycles a message (limits 4.00 and 8.00)
       (top_mass_instr_one_idle, ``make test``; top_mass_instr_one_idle_futures,
       top_mass_instr_one, top_mass_instr_one_futures, ``make perf``).
     - Each cancelled order sends a six-beat unsolicited cancel to its home
       gateway, which carries one report every six cycles, and the walk waits
       once that gateway's report buffer is full. Beside the mix the gateway
       also carries the mix's own reports, and the stalled core holds the
       other messages back. The design was not changed for it.
   * - An INSTR_CANCEL of 5,000 orders spread over every gateway takes 2.001
       cycles an order on an idle engine in both builds (10,004 cycles, limit
       2.00) (top_mass_instr_idle, top_mass_instr_idle_futures, ``make perf``).
     - The walk leaves 8 cycles, not 2, between the last level record of one
       side of the book and the first of the other. The participant walk
       alone takes 9,998 cycles (top_mass_alone).
   * - Uncrosses that start together run one after another.
     - The auction walk serves one instrument at a time. No test times several
       uncrosses together.

Function
========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - The uncross cuts the side in surplus as the specification states, not
       as the architecture's fix for row L4 of the later design review.
     - That fix fills whole every order priced better than the auction price,
       which cannot hold when the side in surplus has no level at the auction
       price (Auction unit). top_iceberg_edge_open and its twins reach such a
       cut level.
   * - A CMD write in live operation waits for the immediate queue, which
       drains only as fast as the outputs are taken, so a host that holds an
       output with ``tready`` low holds that write's response and every
       later register write for as long; reads go on.
     - The Register map states it. top_cmd_live_hold and the
       top_probe_flood_live lines check it, and the write is answered within
       a few cycles of the outputs running again. No bound is given.
   * - The Register map gives RATE_WINDOW and RATE_LIMIT of port p at
       0x020 + 8p and 0x024 + 8p without saying that only ports below
       NUM_GATEWAYS are mapped.
     - The register file answers an access above the last port with SLVERR,
       as for any unmapped address. The random register bus test touches
       only the ports of the build.
   * - A replay from reset leaves the ingress home copies of the participants
       at reset, so a participant's order on its home port is rejected for
       HOME_GATEWAY until the host writes its PART_CONFIG again.
     - The ingress copy is written by the CMD write, not by the sequenced
       command (Interface specification, Register map), and replayed records
       do not pass through the register file. top_replay_seq and
       top_replay_cmd_full write PART_CONFIG again after the replay.

Verification
============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - The rule that a refresh in a divided shown pass is of the level's head
       is proved for levels of two orders only, to depth 26
       (lme_alloc_prorata_head, ``make formal``).
     - The unbounded engine did not close at two orders within five minutes,
       and at four orders the bounded run reached depth 16 in about a minute.
       The assertion ``a_refresh_at_head`` checks every level in simulation.
   * - The core's random runs do not reach a stop limit whose limit left the
       ladder, and reach both sides triggered at once in at most two
       operations a run.
     - Directed tests reach both cases (match_stop, top_stop_liquidity,
       top_stop_cascade), and the random stimulus was left as it is.
   * - The scoreboard can misplace a walker cancel of a stop whose deciding
       report was discarded on a down link.
     - Such a cancel publishes nothing, so it is placed from later evidence,
       and with none it goes ahead of the next message (test plan, Reference
       model).
   * - ``tb_lme_mass.svh`` counts only the short form of a walker's level
       change.
     - A walk over a level above 2\ :sup:`32` - 1 would be undercounted.
       Every book of its tests stays within 32 bits, so no run is affected.
   * - The testbench's memory grows by about 106 MB between 20,000 and 100,000
       messages (top_random_100k, ``make perf``, 908 MB peak).
     - The live book and the orders put aside on index reuse grow with the
       run, and the rest was not traced (test plan, Testbench memory).
   * - After a replay fault, a report that a later PART_CONFIG sent to a new
       home is checked for legality but not for when it left.
     - No output shows the PART_CONFIG's take (top_replay_home_move, test
       plan, Replay).
   * - The state hash of a CHECKPOINT taken while a mass cancel is walked is
       judged by replay only.
     - Such a checkpoint holds the cancels made before its take, and no output
       shows that point.
   * - The reference model cannot judge an INSTR_LIMITS or INSTR_PROTECT
       command written while a participant mass cancel of the traffic is
       walked. top_table_stall_flip_cmd_mass and its ``_fut`` twin fail on
       it ("handle index handed out while live").
     - The model holds such a command, and every message after it, until the
       walk is placed, and puts an order aside only in an instrument that a
       walk holds. When a held message has ended an order in the engine and
       the allocator hands its index to a new order, the model still counts
       the order as live. The same runs without mass cancels pass
       (top_table_stall_flip_cmd), and the runs fail the same way on the tree
       before the table readout change. The model was not changed.
   * - top_random_million (``make perf``) is not known to fill the order
       store.
     - Its log does not show it. top_mass_chain (``make perf``) and
       top_mass_chain_small (``make test``) fill the store on purpose.

Implementation
==============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - Plain ``make pnr`` runs all seven tops at once and needed about 22 GB
       of memory while both builds were routed, on a machine of 24 GB.
     - A full-size futures synthesis started beside it was ended by the kernel
       for want of memory, and an earlier plain run beside other work filled
       the disk with the flow's step databases, which the layout step now
       deletes once a top's flow ends. ``make synth`` and other large runs
       must not share the machine with it.
   * - The last ``.ci/run`` used 284.5 minutes of processor time, above the
       budget of about 200, and took 59.4 minutes on 8 cores.
     - It shared the machine with the equivalence proofs and X checks of
       ``make pnr`` for its first 28 minutes, and the run before, on the tree
       before, used 183.3 minutes. This tree adds 12 tests of a few seconds
       each. The run was not repeated alone, so whether the budget is met, and
       whether a two-core machine finishes within 120 minutes, is not known
       on this tree.
   * - Full-size synthesis meets the layout estimate by only 27 ps in the
       equities build and 72 ps in the futures build (``make synth``), with
       ideal-clock slacks of -300.72 and -198.85 ps. Neither build was laid
       out at full size.
     - The equities path runs from the order store's macro read to the
       core's market data register, and the futures path from pre-trade's
       instrument table read into the unit that works out the REF and TICK
       arguments of an admin command. The synthesis
       tool trades spare time for area, so such margins move by up to about
       160 ps between trees whose paths did not change; the futures build
       missed by 161 ps on the tree before. Layouts run at reduced sizes.
   * - The proof of ``lme_auction_walk`` takes 801 s of its 1,800 s budget
       in plain ``make pnr`` on this tree (829 s on the tree before), and on
       an earlier tree it gave no answer in 1,794 s.
     - That earlier run shared the machine with the tests. A proof that runs
       past the budget fails ``make pnr``, so a loaded machine can fail a
       layout that meets every other criterion.
   * - The splits of ``lme_pretrade`` (into ``lme_pretrade_access``) and of
       ``lme_match`` (into ``lme_match_book``) were not proved equivalent to
       the modules they came from.
     - The equivalence runs of both gave no answer. Every test passes on the
       split tree with the same seeds, and the layouts prove the split units
       against their RTL (``make pnr``).
   * - The equities layout with stop orders has no GDS merge.
     - The machine stopped it twice (memory, then a full disk), and it was
       finished from its routed result without the merge.
   * - The GDS merge of the second equities layout of the earlier rounds did
       not finish.
     - It ended when the disk filled. The merges of the final layouts ran.
   * - No DRC or LVS beyond the router's own check was run.
     - The platform has no sign-off deck.
   * - The unit proofs of the bucket hash units took up to 1,345 s of their
       1,800 s budget in the equities layout with stop orders.
     - The machine was shared with other runs. With iceberg orders they took
       up to 360 s.
   * - The latest clock arrival of the futures tree at WC (748.5 ps) and of
       ``lme_match`` at BC (357.6 ps) lie past the constraints' table by 20.3
       and 8.5 ps (``make pnr``, stop orders).
     - The table holds the figures after clock-tree synthesis, and sign-off
       times the ports against the table, not against the routed tree.
   * - With iceberg orders the second equities layout missed setup at WC by
       23.03 ps (``make pnr``).
     - The first attempt met setup (+114.73 ps) with 54 of 55 unit proofs, and
       the second proved 61 of 61 and missed on the journal buffer's count
       register. These were the two attempts, and the layouts with stop orders
       meet setup in both builds (Implementation).
   * - In the reduced futures build the pro-rata units are proved inside
       ``lme_match``, not each between its own ports (``make pnr``).
     - Kept apart, the units were built with the wire estimate of their own
       size, and the reduced futures synthesis missed the layout estimate by
       72 to 280 ps on paths inside them or at their ports, over seven
       variants of the RTL and of the synthesis effort and aim. Flattened into
       ``lme_match`` the same RTL meets it by 34 ps, and ``lme_match`` with
       them was proved in 187 s, every unit of the top in a run by hand with
       the scripts of ``make pnr``.
   * - The memory macros are timed at their typical corner at both WC and BC,
       so setup at WC and hold at BC on paths from or to a macro pin are not
       known from the figures of ``make synth`` and ``make pnr``.
     - Every fakeram7 and fakeregfile view of the platform is characterized
       at tt, 0.7 V and 25 C only, and synthesis, the WC and BC library lists
       of the layout and both sign-off runs read that one view. The latest
       full-size path of the equities build starts at the order store's read
       (+15 ps by the layout estimate), and the BC hold slacks at macro pins
       are a few picoseconds (Implementation).
   * - Setup at WC fell to +137.44 ps in the equities layout, +150.99 ps in
       the futures layout and +27.70 ps in ``lme_journal``, from +208.94,
       +171.06 and +177.14 on the tree before (``make pnr``).
     - The hold margin was raised from 20 to 35 ps, and slew and capacitance
       are repaired again after each hold repair, so that the flow's own
       final figures meet hold and slew (Implementation, Layout flow mends).
       The hold repair pads port paths, which the flow times with the
       earliest tree arrival as the port clock, and the latest path of
       ``lme_journal`` runs from its message input. Each layout ran once.
   * - The hold slack at BC is small in every layout.
     - The parasitics of global routing, which the last hold repair reads,
       read faster than the extracted ones after detailed routing by up to
       about 21 ps. With a repair margin of 35 ps it is +12.36 to +34.49 ps
       on this tree, +6.34 to +23.58 ps on the tree before with 20 ps,
       +2.64 to +20.92 ps on the tree before that, +4.46 to +17.09 ps with
       exact level totals, +6.18 to +12.73 ps with stop orders and +0.59
       to +10.22 ps with icebergs.
   * - The equities and ``lme_match`` layouts of the final tree of release 1.1
       ran with a hold repair margin of 10 ps.
     - The margin was raised to 20 ps after the first futures layout missed
       hold at BC by 1.06 ps, and only the second futures layout (+2.47 ps)
       ran with it.
   * - A two-corner layout run pads outputs for hold and reads ports worse than
       sign-off does.
     - The port clock has one latency in such a run, so the flow times an early
       launch at the fast corner against a late capture at the slow one.
   * - The participant-chain unit meets the layout estimate by only 7 ps alone
       at the equities sizes.
     - The walker reads a returned head in the cycle it arrives. The figure is
       from a synthesis run by hand, not by a make target.

Mutants
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - A probe of 26 one-line faults drawn on the emitter, the divider and
       the allocation unit (not rows of the table) left 8 alive against the
       new top-level division cases, seven existing pro-rata top-level tests,
       ``prorata_edges``, ``prorata_random_1``, ``prorata_iceberg`` and four
       ``common_div`` tests.
     - The faults were drawn on the tree before the carry-select dividers and
       the emitter's new form. Four lie in the divider's radix-2 carry-select
       stage, which no pro-rata divider used on that tree, two on reset or
       default values of the emitter (``prev_r``, ``refresh``) and two in the
       allocation unit (``o_hold`` and the default of the entry's narrow flag,
       which the multiply stage sets). Whether they are equivalent was not
       judged.
   * - Mutant rows M007 and M018 are waived and not proved.
     - The two designs hold different register or RAM contents, and neither
       fault shows at a port (Mutant survivors).
   * - The proof of mutant row M064 rests on a rule of the system that the
       walker's ports do not keep.
     - It assumes that no order read from a chain carries the number of the
       mass cancel being walked.
   * - No mutant row lies on the lines that iceberg orders added to the
       sequencer and to the core's hash image builder.
     - The lines are struct fields and field copies, and none of the draw
       script's faults applies to them.
