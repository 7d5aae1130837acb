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
   * - Full-size synthesis meets the layout estimate by 4 ps only in the
       equities build and by 14 ps in the futures build (``make synth``),
       with ideal-clock slacks of -285.50 and -266.00 ps. Neither build was
       laid out at full size.
     - The equities path runs between two stages of pre-trade's check
       pipeline, and the futures path is a radix-4 stage of the allocation
       unit's 16-bit share divider, neither changed since the tree with
       exact level totals. The tree before this one gave +2 ps and -98 ps,
       the tree with exact level totals +15 ps and +8 ps, and stop orders
       +89 ps and +124 ps (Implementation). Layouts run at reduced sizes.
   * - ``make pnr`` failed ``lme_match`` on the tree with the sequencing and
       idle mends, whose ``lme_match`` this tree keeps unchanged and did not
       lay out again: its proof of ``lme_auction_walk`` gave no answer in
       1,794 s of its 1,800 s budget.
     - The machine also ran the other layouts and the tests then. The same
       proof job run again alone, with the same budget, proved the unit in
       about 780 s, and the unit of both shipped builds was proved inside
       ``make pnr``. Every other criterion of ``lme_match`` is met.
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
   * - The reduced futures synthesis misses the layout estimate by 195 ps
       (``make pnr``, synthesis step).
     - The latest path runs in the allocation unit from its share sum to the
       emit step's remaining quantity, which is not new RTL. The layout of the
       same netlist meets setup at WC by 171.06 ps, and ``make pnr`` fails the
       futures top on the estimate. The tree before missed by
       271 ps in the replay reader, and earlier trees by 258 ps and 36 ps on
       other paths, from the same kind of run.
   * - The full-size futures build misses the layout estimate by 161 ps
       (``make synth``), where the tree before met it by 14 ps.
     - The latest path is a radix-4 stage of the allocation unit's 16-bit
       share divider, whose RTL is unchanged. The tree before, synthesized
       again, gives +14 ps, so the move follows the change of pre-trade's
       table port, far from that path. Two runs of this tree (three and four
       threads) gave the same figure, and a variant of the pre-trade change
       that is equal at the ports gave -64 ps. The path has moved by up to
       160 ps between trees whose divider did not change. The reduced
       futures layout meets setup at WC by 171.06 ps. Not mended, since the
       divider is outside the change (Implementation, Table readout).
   * - The memory macros are timed at their typical corner at both WC and BC,
       so setup at WC and hold at BC on paths from or to a macro pin are not
       known from the figures of ``make synth`` and ``make pnr``.
     - Every fakeram7 and fakeregfile view of the platform is characterized
       at tt, 0.7 V and 25 C only, and synthesis, the WC and BC library lists
       of the layout and both sign-off runs read that one view. The latest
       full-size path of the equities build starts at the order store's read
       (+15 ps by the layout estimate), and the BC hold slacks at macro pins
       are a few picoseconds (Implementation).
   * - Setup at WC in the futures layout fell to +171.06 ps, from +247.23
       on the tree before, hold at WC to +22.81 ps in futures and +44.64 ps
       in equities, from +36.77 and +55.55, and hold at BC in the equities
       layout to +6.34 ps, from +10.49 (``make pnr``).
     - The layouts of this tree meet every criterion. The latest setup end of
       both builds is the auction price search, whose RTL is unchanged, and
       the BC hold end a payload ring macro's data pin, timed with its
       typical view. The RTL change lies in the register file and in
       pre-trade's table port. Neither layout was run a second time.
   * - The hold slack at BC is small in every layout.
     - The flow's estimated parasitics read faster than the extracted ones of
       sign-off by more than the repair margin, now 20 ps. It is +6.34 to
       +23.58 ps on this tree (+16.09 ps for ``lme_seq`` and +17.09 ps for
       ``lme_match``, not laid out again), +2.64 to +20.92 ps on the tree
       before, +7.33 to +22.13 ps on the tree before that, +4.46 to +17.09 ps with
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
