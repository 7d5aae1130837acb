============
Known issues
============

The engine meets the targets of the requirements in both builds except where
this list says otherwise. Each entry gives the issue in one line and its
reason. A figure names the test and make target that measured it. A test that
fails on an issue is also named in ``dv/known_issues.list``, which the test
runner reads, so it still runs in CI and is reported without failing it. The
open findings of the code review stand with their reasons in the Code review
document.

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - A pro-rata sweep across levels of 8 orders taken whole into a level
       taken in part costs up to 2.97 cycles a fill beyond the first, against
       at most 2 (match_prorata_mixed, ``make test``, row 5 of the first design
       review).
     - A level taken in part that needs shares waits for the allocation
       unit's count pass, sum pass and divider, about 2N + 42 cycles for N
       orders, less what the count pass ran beside the fills of the levels
       ahead. The walk queue holds four levels, so the level is requested with
       three levels still ahead of it, 48 cycles of fills in this sweep, against
       its count pass of one cycle an order. The sweep costs 2.07 cycles a fill
       when every share of that level is zero (largest gap 7) and 2.97 when
       every order gets a share (largest gap 61), where the passes and the
       divider take about 102 cycles for 30 orders against the 64 cycles of
       fills of all four levels ahead. With
       levels of 40 orders ahead both sweeps fill at 2.00
       (match_prorata_mixed_deep). This was the second attempt, after a queue
       of three levels gave 2.30 and 3.23. A deeper queue cannot close the case
       where every order gets a share, because the fills of four small levels
       are shorter than the count and sum passes. A faster allocation unit
       would be needed. The test is listed in ``dv/known_issues.list``.
   * - The count pass of a pro-rata aggressor with a self-trade group overlaps
       none of the fills ahead of its level.
     - Its request goes to an allocation unit only when the level is the
       current one.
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
     - The steps are the lookup of its level, the level record and the trigger
       step, which removes the stop and sends its TRIGGERED report, all before
       the steps of the order it becomes. match_stop_steps prints 13 steps for
       an operation that triggers a stop, against 4 for the operation alone and
       6 for the stop's market order sent alone. An operation that triggers
       nothing takes no extra step, which the same test judges exactly for nine
       operations. Keeping the level index and head of each side's best
       trigger in the header would save two steps per trigger, at the cost of a
       lookup whenever the best trigger moves. This was not tried.
   * - With every day limit order and replace of the throughput mix an
       iceberg, the engine takes 3.122 cycles a message in the equities build
       and 3.129 in the futures build (top_iceberg_throughput\*, ``make perf``,
       100,000 messages each).
     - A new or replace message with a display quantity is journaled with a
       third beat. The mix has ten times the quantities of the throughput mix,
       so that each iceberg can show less than its total, and the same mix with
       no display quantity takes 3.004 and 3.432. The journal then carries 0.88
       beats a cycle, and the ports are held off in bursts after runs of
       journal beats. Because the mix is offered at the ports' full rate, the
       ports are held off in almost every cycle of both runs, and the
       testbench cannot tell the journal's share. Why the futures build is
       faster with icebergs than without was not traced.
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
   * - A level whose orders add up to more than 2\ :sup:`32` - 1 lots gives its
       uncross a wrong price and volume.
     - The auction reader hands the price search the 32-bit quantity of a level
       record, so such a level gives a wrapped quantity (Auction unit, Limits).
       The exact total is not kept, because it needs a wider quantity in the
       level record. No test reaches it.
   * - The uncross cuts the side in surplus as the specification states, which
       differs from the architecture's fix for row L4 of the later design
       review.
     - The specification cuts the side in surplus at its last executable level,
       the level at the auction price when that side has one and else its worst
       level priced better than the auction price, and fills its better levels
       whole. The architecture's fix fills whole every order priced better than
       the auction price, which cannot hold when the side in surplus has no
       level at the auction price. A cut level priced better than the auction
       price is reached by the auction walk tests and at the top by
       top_iceberg_edge_open and its twins.

Verification
============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - The rule that a refresh in a divided shown pass is of the level's head
       is checked in simulation only.
     - The refresh must be of the head so that its move takes one write to each
       link RAM. The allocation unit's assertion ``a_refresh_at_head`` checks it
       in every simulation, and no proof of it was run.
   * - Random stimulus reaches icebergs under the cancel-newest self-trade mode
       only.
     - The random traffic uses cancel newest alone and fixed shares of replaces
       and self-trade groups, so cancel oldest and cancel both with icebergs are
       reached by directed tests only (top_iceberg_cancels, top_iceberg_fok,
       top_iceberg_edge_stp and their twins). A campaign of 745 random and
       replay runs with icebergs found no fault of the engine, and
       ``dv/tests.d/top_iceberg_seeds.list`` keeps its hardest mixes.
   * - No top-level run samples the iceberg cover points.
     - They are sampled by the models of the core's and the auction walk's unit
       testbenches. The pro-rata build's refreshes inside a divided pass are
       counted by the shown-pass and divided-pass bins but not by the refresh
       bins, which only the price-time tests reach.
   * - ``make coverage``, and so CI, fails its 23 top-level tests and the
       checks that only they feed.
     - With the stop test cases in the top testbench, Verilator's compile of
       ``tb_lme_top`` for coverage takes longer than the runner's compile limit
       of 900 s, and the limit was left as it is. Verilator inlines the
       testbench's tasks at every call, and the stop cases add many calls.
       Keeping the cases' shared steps in fewer call sites, or giving them a
       testbench of their own, would shorten the compile. Neither was done. The
       unit part of the coverage list passes (98.8% of lines, 98.7% of
       branches).
   * - The core's random runs do not reach a stop limit whose limit left the
       ladder, and reach both sides triggered at once in at most two operations
       a run.
     - Directed tests reach both cases (match_stop, top_stop_liquidity,
       top_stop_cascade), and the random stimulus was left as it is.
   * - The scoreboard can misplace a walker cancel of a stop whose deciding
       report was discarded on a down link.
     - A walker cancel of a stop publishes nothing, so the scoreboard places it
       among its instrument's messages from later evidence (the reuse of the
       stop's index, trial runs of the next held message, a later walker
       record). When nothing decides, it places the cancel at the end of the
       run ahead of the next message, and that choice can be wrong when the
       deciding report was lost.
   * - The testbench's memory grows by about 106 MB between 20,000 and 100,000
       messages (top_random_100k, ``make perf``, 908 MB peak).
     - The growth is half of what it was before the replay taps were made to
       keep records only in the replay tests. The live book and the orders that
       the walk placement puts aside when the engine reuses their index grow
       with the run. The rest was not traced.
   * - After a replay fault, a report that a later PART_CONFIG sent to a new
       home is checked for legality but not for when it left.
     - The comparison takes from the outputs the records of a walk still
       running at the fault and a report that a PART_CONFIG sequenced after the
       fault sent to a new home in the live run, and checks them for legality
       (top_replay_home_move). It cannot check that such a report left after
       the PART_CONFIG's take, because no output shows the take.
   * - The state hash of a CHECKPOINT taken while a mass cancel is walked is
       judged by replay only.
     - Such a checkpoint holds the cancels made before its take, and no output
       shows that point.
   * - top_random_million (``make perf``) is not known to fill the order
       store.
     - Its log does not show whether the store filled. top_mass_chain (``make
       perf``) and top_mass_chain_small (``make test``) fill the store on
       purpose.

Implementation
==============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - Neither build was laid out at full size.
     - Layouts run at reduced sizes. Full-size synthesis with stop orders meets
       the layout estimate (+89 ps and +124 ps), with its worst ideal-clock
       paths in the issue stage (equities, -383.38 ps) and the pro-rata level
       pick (futures, -364.84 ps) (``make synth``). ``lme_match`` alone at the
       futures sizes gives -598.16 ps with an ideal clock on the final tree of
       release 1.1, from a context's queued level quantity to the pro-rata
       pick's request register, though its estimate is met (+59 ps).
   * - Full-size synthesis of the tree with iceberg orders was not run
       (``make synth SYNTH_RUNS='equities futures'``).
     - The full-size figures are those of the tree with stop orders and of
       release 1.1.
   * - The layouts with stop orders (``make pnr``) ran on the tree at the
       freeze of the RTL, before its one later change.
     - The change (pre-trade leaves an admin command's price as written, and
       the core takes the last price of INSTR_REF, INSTR_TICK and INSTR_ENABLE
       from the call price field) was synthesized (``make synth``) but not laid
       out.
   * - The split of the table access out of ``lme_pretrade`` into
       ``lme_pretrade_access`` was not laid out, and no equivalence proof of
       the two versions gave an answer.
     - The split moves the tables, their port select, the init sweep and the
       table readout into a module of their own and keeps every register.
       Pre-trade synthesized alone gives 63,425 cells and 65 ps by the layout
       estimate after it and 63,507 cells and 12 ps before (``make synth
       SYNTH_RUNS=lme_pretrade``). The pre-trade unit tests and the top-level
       tests top_smoke, top_pretrade_rejects and top_stop_entry passed on it
       (``make test``).
   * - The equities layout with stop orders has no GDS merge.
     - The machine stopped it twice (memory at clock-tree synthesis, a full
       disk at the fill step). It was finished from its routed result by the
       flow's own stage targets and the make step's sign-off commands, which
       leave out the merge.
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
       ``lme_match`` at BC (357.6 ps) lie past the figures of the constraints'
       table by 20.3 and 8.5 ps (``make pnr``, stop orders).
     - The table's figures for ``lme_match`` and ``lme_top`` are those after
       clock-tree synthesis, with placement parasitics. Sign-off times the
       ports against the table, which lies inside the range that the flow
       repaired to, but not against the routed tree.
   * - With iceberg orders the second equities layout missed setup at WC by
       23.03 ps (``make pnr``).
     - The first attempt met setup (+114.73 ps) with one unit proof unanswered
       (54 of 55). The second kept the record checks (``lme_crc64``) as units
       of their own, so that every unit was proved (61 of 61), and missed on the
       count register of the journal's record buffer
       (``u_journal/u_buffer.ram_count_r[6]``, TNS -23.03 ps). These were the
       two attempts on that tree. The record check
       is now one check network per unit (the three-beat check formed from the
       two-beat one), and the layouts with stop orders meet setup in both
       builds.
   * - The hold slack at BC is small in every layout.
     - It is +6.18 ps to +12.73 ps with stop orders, +0.59 ps to +10.22 ps with
       icebergs, and +6.17 ps in the final equities layout of release 1.1 with
       a 10 ps repair margin and +2.47 ps in its second futures layout with
       20 ps. The flow's estimated parasitics read faster than the extracted
       ones of sign-off by more than the margin. The flow's hold repair margin
       is now 20 ps.
   * - The equities and ``lme_match`` layouts of the final tree of release 1.1
       ran with a hold repair margin of 10 ps.
     - The margin was raised to 20 ps after the first futures layout missed hold
       at BC by 1.06 ps with 10 ps, and only the second futures layout of that
       tree ran with it.
   * - A two-corner layout run pads outputs for hold and reads ports worse than
       sign-off does.
     - The port clock has one latency in such a run, so the flow times an early
       launch at the fast corner against a late capture at the slow one.
   * - The participant-chain unit meets the layout estimate by only 7 ps alone
       at the equities sizes.
     - The walker reads a returned head in the cycle it arrives, a RAM read to
       a RAM address in one cycle. The figure is from a synthesis run by hand,
       not by a make target.

Code
====

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - ``lme_match`` holds 625 logic lines, above the split limit of about
       600.
     - The count is the code review's (no comments, blank lines or assertion
       block) on the present tree. No split of the module has been made.

Mutants
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - Mutant rows M007 and M018 are waived and not proved.
     - M007 (the sequencer's rank offset) keeps the order of every rank for up
       to 16 gateways, and M018 (the transmitter's half select) is a
       permutation of the counter RAM that no port shows, as the Mutants
       document gives. Neither is proved, because the two designs hold
       different register or RAM contents.
   * - The proof of mutant row M064 rests on a rule of the system that the
       walker's ports do not keep.
     - The proof assumes that no order read from a chain carries the number of
       the mass cancel being walked, which the system keeps and the walker's
       ports do not.
   * - No mutant row lies on the lines that iceberg orders added to the
       sequencer and to the core's hash image builder.
     - The lines are struct fields and field copies, and none of the draw
       script's faults applies to them.
   * - The last ``.ci/run`` failed eight mutant rows (M029, M050, M053, M057,
       M058, M059, M084, M099) as gone.
     - The stop changes had moved their lines, and the rows were not yet
       pointed at them. Pointed after, all eight were killed (``make mutants
       IDS=...``).
