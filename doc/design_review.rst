=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan followed, and a third,
by one reviewer with the same documents, covered the later work of iceberg and
stop orders. Each finding below is a concrete case worked through the plan.
The tables give the fix that went into the architecture and the
specification, or for the later work the fix as built, and the test or run
that covers it. A row whose test does not exist yet says so, and the Known
issues document lists it.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - An order linked into its participant chain ends without resting (reject, IOC, FOK, full fill) and is never unlinked. Its handle is reused by another participant and two chains merge.
     - high
     - Every order that ends is unlinked, whether it rested or not. Frees come only from the chain unit after the unlink. Links are made at the dispatcher's take.
     - pchain_quick_reuse and pchain_random (unit), top_part_cancel and top_walk_busy, and top_mass_reuse, the full case: an order ended by a pre-trade reject, an IOC, a FOK kill, a full fill, a cancel, a crossing replace, a self-trade cancel and a market order without liquidity, each followed by another participant's new order (seven of the eight took the freed index, the crossing replace freed a lower one), then a mass cancel of each participant.
   * - 2
     - Instruments share level buckets. Live and replay interleave two instruments differently, so one run rejects for bucket full and the other does not.
     - high
     - The core advances under one enable and replay takes each record at its journaled core cycle. Two-choice hashing over two bucket RAMs.
     - match_buckets (unit, both buckets full), top_replay_buckets and top_replay_fut_buckets (eight instruments filling 1,024 levels with LEVELS_FULL rejects, the live run replayed from reset and every stream compared byte for byte). Both pass. top_replay_buckets runs in ``make test`` and top_replay_fut_buckets in ``make perf``.
   * - 3
     - Replay is not byte-identical: sweeps on two instruments interleave differently, and ingress rejects were not journaled.
     - high
     - Core-cycle determinism as in 2. Ingress rejects are sequenced, journaled and reported by the event generator.
     - replay_roundtrip (journal into the replay reader), dispatch_mixed (dispatcher replay of its own journal), and the top-level replay tests of ``dv/tests.d/top_replay.list`` (both builds at three points, with ingress rejects, sweeps, mass cancels and link drops on several instruments), which compare every report stream, the market data and the state hash at every checkpoint with the live run. The tests of both builds pass, and top_replay_err_* check the outputs ahead of a faulty record of each replay error code.
   * - 4
     - Four-message hold-back FIFOs mark a burst late and let a larger timestamp pass.
     - high
     - SRAM hold-back queue of HOLD_DEPTH (512) per port. The merge holds only head keys.
     - seq_burst (unit, line-rate burst at W = 10 us, nothing late).
   * - 5
     - Pro-rata spends a step on every order of a level, zero shares included.
     - high
     - The allocation unit scans the level from a mirror at one order per cycle, and the core steps only on orders that receive quantity.
     - match_prorata_shares (core, pro-rata build: one step and two cycles per fill on a level where every order gets a share), prorata_cost (unit: 2.20 cycles of scan per order and one entry on a level of 200 orders where all shares are zero), match_prorata_random_1 to 3 (core against its model's pro-rata allocation), top_prorata_sweep (futures build: 2.00 cycles a fill at the resting orders' egress, 1,000 orders that each get a share), top_prorata_scan (futures build: 1.00 cycle an order from ack to last output, levels of 100 and 1,000 orders where every share is zero, where it was 2.00 before the later decision below). Levels taken whole fill in time order at 2.00 cycles a fill (match_prorata_whole, top_fill_sweep_futures), the futures build runs one million messages at 3.009 cycles a message (top_throughput_futures, ``make perf``), and a sweep of levels of 8 orders taken whole into a level taken in part fills at 2.00 cycles a fill in both of its cases since the allocation unit skips the count pass without a self-trade group (match_prorata_mixed, and row R6 of the review after iceberg orders).
   * - 6
     - With W = 0, a message that enters at time T is not late, but a larger key from another port was already released.
     - high
     - Late if arrival + D > timestamp + W, with D = SEQ_D_NS. A port whose head key is not yet in the compare blocks every release.
     - seq_edge and seq_edge_sixteen (unit), the bounded proof formal/lme_seq.sby.
   * - 7
     - A four-deep follow-on queue per context stalls the dispatcher for every instrument.
     - high
     - A pending buffer in SRAM with a linked queue per instrument. The dispatcher stops only when it is full.
     - dispatch_many_instr and dispatch_full (unit), and two runs of a 5,000-order mass cancel beside the throughput mix of the other participants: top_mass_walk (``make test``), judged against the model from the ports, and top_mass_rate (``make perf``). With the walker's share of the dispatcher (second review, row 6) the other messages are sequenced at 6.08 and 5.92 cycles a message during the walk, against the target of 8.00.
   * - 8
     - A circular ladder whose base sits inside a word hides the true best bid.
     - high
     - The ladder base moves only in whole 64-tick words.
     - pretrade_random (unit, reference moves), top_ref_purge and top_ref_purge_small.
   * - 9
     - A disconnected gateway's reports fill its buffer and stall the engine. Held orders are released after the cancel-on-disconnect and rest.
     - high
     - Reports of a down link are discarded and counted. The disconnect marker queues behind the port's held messages.
     - out_link (unit), top_disconnect, top_link_cut.
   * - 10
     - Mass cancel sequenced order by order falls below one order every two cycles.
     - high
     - One journal record per request. The walker runs in the core domain at one order every two cycles when alone, and beside other traffic shares the engine as in second review row 6.
     - walker_rate_alone and walker_rate_alone_gaps (unit, 2.00 cycles an order against a core that finishes each cancel at once), walker_overlap and walker_overlap_gaps (unit, a disconnect of four participants against a participant mass cancel of as many orders). At the top, a 5,000-order participant mass cancel alone runs at 2.000 cycles an order from its first cancel record to its last (top_mass_alone, ``make test``), and a disconnect walk of four participants, whose scan and participant starts overlap the walk, at the same 2.000 (top_disconnect_alone), both in both builds. The 10,011 cycles between the acks of each, 13 more than the walk, are reported as latency. Beside the throughput mix the walk takes 3.56 cycles an order in top_mass_walk (``make test``) and 3.39 in top_mass_rate (``make perf``), against the target of 4.00.
   * - 11
     - An aggressor's reports and market data exceed the output streams and stall everything.
     - high
     - SRAM report buffers per gateway. One trade record per aggressor and level carrying the level's new state.
     - out_worst and out_rate (unit), top_fill_sweep.
   * - 12
     - The auction walk shares round-robin steps and misses its target.
     - medium
     - The uncrossing context has priority. The price search reads each level of the crossed range once.
     - match_auction_time and match_auction_deep (core, the uncross time from the start of the command at the core to the auction record, beside traffic on other instruments). At the top, top_auction_busy and top_auction_busy_futures time the opening uncross of a 300-level book from the take of the phase command to the auction record, against 200 cycles plus two per level, while random traffic with no gaps runs on the other instruments, and top_auction_levels_* time the uncross alone. Both pass.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Two aggressors whose resting orders all have even indexes keep one bank busy with reads, so buffered writes never drain and a fill is lost.
     - high
     - The pseudo-dual-port wrapper raises a hold when its write buffer nears full, and the core stops issuing steps while the RAMs drain. The hold is core-domain state, so replay repeats it.
     - common_ram_pdp (unit, even-bank pattern), match_even_hold (core), pchain_one_bank (chain unit).
   * - 2
     - Order records survive reset, so a stale handle passes the tag check and frees another order's index.
     - high
     - Every order record has a live bit, cleared by the init sweep and when the order ends. A cancel or replace of a record that is not live is rejected.
     - match_directed (unit), top_reset_handle.
   * - 3
     - A disconnect walk reaches orders entered after the gateway reconnected and cancels them. A mass cancel taken while the walker is busy has the same fault.
     - high
     - Each chain entry holds its order's sequence number and a walk ends at the first order sequenced after its request. Requests taken while the walker is busy wait in sequence order.
     - The walker's unit tests, top_walk_busy.
   * - 4
     - A timestamp far in the future blocks its port and the disconnect marker behind it.
     - high
     - Ingress rejects a timestamp more than TS_AHEAD_MAX_NS ahead of the time input with TS_AHEAD and leaves the port's last timestamp.
     - ingress_basic (unit), top_ingress_rejects.
   * - 5
     - Home-gateway changes steer reports and disconnect walks but are not journaled.
     - high
     - PART_CONFIG is a sequenced admin command. The event generator, the walker and pre-trade keep copies written in sequence order, and ingress keeps its own copy.
     - top_home_move.
   * - 6
     - Mass-cancel confirmations exceed a gateway's egress rate, and level records per cancel exceed the market-data stream.
     - high
     - A participant mass cancel sends no per-order report, only an ack at the take and one at the end. Level records stay one per order, two 128-bit beats each, so a walk alone fills the market-data stream at its rate of one cancel every two cycles. Beside other traffic the engine shares its steps and beats by a fixed arbitration in core-domain state: the dispatcher admits two walker cancels and then one message while both wait, and the walk of an INSTR_CANCEL goes ahead of the core's round robin but yields one step after every two while another context is ready. The core and the market-data stream carry the admitted work in order, so neither a walk nor the other messages wait for the other to finish, and replay repeats the arbitration.
     - The report part by top_part_cancel. The arbitration by walker_share, walker_rate and walker_rate_gaps (unit, every cycle of the dispatcher's share checked at its ports), walker_replay (the share repeated core cycle for core cycle), match_clear and match_clear_gaps (core, every step of the INSTR_CANCEL share checked). The rates by top_mass_walk and top_mass_rate (walker 3.56 and 3.39 cycles an order, other messages 6.08 and 5.92 cycles a message, targets 4.00 and 8.00) and top_mass_instr (INSTR_CANCEL 3.27 cycles an order, other messages 5.08). The walk alone by top_mass_alone and top_disconnect_alone in both builds, both at 2.000 cycles an order from the first cancel record to the last, with 10,011 cycles between the acks reported as latency. Replay of walks beside traffic by top_replay_walks and top_replay_walks_fut.

Review of the later work
========================

Iceberg orders and stop orders are built. In "covered by", the six
points of a top-level test are the equities build at its own parameters, at
the smallest point (``_small``) and with 16 gateways (``_16gw``), and the
futures build at its own parameters, the smallest legal set (``_futures_small``)
and the largest (``_futures_large``), in ``dv/tests.d/top_iceberg.list`` and
``dv/tests.d/top_stop.list``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix as built
     - covered by
   * - L1
     - A sell iceberg of 1,000,000 shown 1 rests alone at its level. A buy of 1,000,000 refreshes it after every fill, so one aggressor makes a million fills and reports, fills the pending and egress buffers and stalls every instrument.
     - high
     - An aggressor takes a level in at most two passes. The shown pass meets the orders in time order up to the order that was the level's tail when the aggressor arrived, each filled up to its shown quantity. An iceberg whose shown quantity runs out with hidden quantity left refreshes in the step of that fill, with one write to each of the order, level, next-link and previous-link RAMs, and moves behind the tail unless it is the tail. The hidden pass then fills each refreshed iceberg once, in refresh order, with the smaller of the aggressor's remaining quantity and its own, with no refresh and no move. A resting order gets at most two fills from one aggressor at one level, so the lone iceberg makes two fills (1 and 999,999).
     - top_iceberg_lone at the six points: the two fills and the end of the resting order, beside a plain sell of 1,000,000 that fills once. At the four points with a second instrument and a third port, 40 orders of another instrument, sent back to back from a third port behind the buy, are each acked within 64 cycles and at most two cycles later than beside the plain sell (41 cycles beside both in top_iceberg_lone). At the two smallest points only the fills are checked. The level of icebergs swept through both passes by top_iceberg_sweep at the six points, with every fill of the sweep checked against a list worked out from the sequence order and the fill cost at the resting orders' egress judged at the four points with enough ports (2.00 cycles a fill beyond the first in top_iceberg_sweep). In the core, match_iceberg_sweep and match_prorata_iceberg_sweep (both builds: two fills per iceberg through refreshes and the lone iceberg's two fills, every fill at most two cycles after the one before). model_selftest checks the reference model's two fills against a trace worked out by hand.
   * - L2
     - A FOK buy of 6 under cancel newest meets iceberg A (shown 2, total 10) and then S (5) of its own group at one level. Counting A's total ahead of S, the check passes, the walk fills 2, A refreshes behind S, S cancels the aggressor and the FOK is filled in part.
     - high
     - The FOK count adds the totals of the crossing levels. Under cancel newest and cancel both, at the level that holds the first order of the aggressor's group, it adds only the shown quantity of the orders ahead of that order and stops there. Under cancel oldest the orders of the group are skipped and every other order counts whole.
     - top_iceberg_fok at the six points: FOKs equal to shown plus hidden over three levels and one below it filled, one above it rejected with nothing changed. The case of the row under cancel newest and cancel both: the FOK of 6 rejected, one of 2 filled from A's shown quantity, then one of 1 rejected with S at the head, and of two FOKs across a better level, 11 rejected and 10 filled, with S never touched. Under cancel oldest a FOK of 11 is rejected on A's total and one of 6 fills A in both passes with S cancelled between them. In the core, match_iceberg and match_prorata_iceberg_cases run the same rule against the testbench's model, with counts past 32 bits with and without a group. model_selftest checks the model's case under each mode.
   * - L3
     - In the pro-rata build, 8 icebergs of shown 5 and total 50 rest at a level and a buy of 60 arrives. Taken in rounds, the divided second round is known only after the first round's refreshes, so the scan and the divider sit between two fills of one aggressor.
     - high
     - Both builds take a level in the same two passes. Whether the shown pass is divided is decided from the level record when the aggressor reaches the level: a quantity at or above the level's shown aggregate takes the shown pass whole in time order and the hidden pass follows in time order, with no shares computed, and a smaller quantity divides the shown pass on shown quantities and ends the aggressor there, except under cancel oldest when the group's own orders raise the shown aggregate. The allocation unit's mirror holds shown quantities, and icebergs that a divided pass empties refresh to the tail in the level's order at arrival.
     - top_iceberg_prorata_futures and top_iceberg_prorata_futures_large: a level of 500 icebergs taken whole and then in its hidden pass, every fill checked and the fill cost judged at two cycles a fill beyond the first, the case of the row (eight shown fills of 5 and one hidden fill of 20), a shown pass divided with a refresh and then taken whole, and a top order that refreshes in a divided pass. top_iceberg_prorata_futures_small runs the same with 200 icebergs and does not judge the fill cost, which its one resting port cannot carry. In the core, match_prorata_iceberg (the case of the row in 9 fills at two cycles a fill, divided passes with refreshes, cancel oldest followed by the hidden pass) and match_prorata_iceberg_random_1 and _2, and in the allocation unit prorata_iceberg and prorata_iceberg_random.
   * - L4
     - At an opening uncross, icebergs of equal display quantity rest on both sides. One fill empties both shown quantities, so one step needs two next-link, two previous-link and two level writes.
     - medium
     - The auction price and volume are found on total quantities. A side whose executable quantity equals the volume is full, and every executable order on it is filled whole, hidden quantity included, with no refresh. When only one side is full, the other, the side in surplus, is cut at its last executable level, its worst-priced level at or better than the auction price. That is the level at the auction price when the side has one, and otherwise its worst level priced better than the auction price. Its better levels are filled whole, and only the cut level takes the two passes, so one step refreshes at most one order. This differs from the architecture's wording, which fills whole every order priced better than the auction price and gives the two passes only to the other side's level at the auction price. That cannot hold when the side in surplus has no level at the auction price. For example, with a sell of 5 at 100, buy icebergs of 10 shown 2 and then 6 shown 3 at 101, and the reference price below 100, both candidates give a volume of 5 and an imbalance of 11, so the auction price is 100. The buys are in surplus and have no level at 100, and filling them whole would take 16 against a volume of 5. The specification cuts the buys at 101 instead, where the shown pass fills 2 and 3 and both icebergs refresh, to rest with 8 and 3 in refresh order (the Interface specification, Matching, Uncross).
     - top_iceberg_auction at the six points: an uncross whose price the hidden quantity decides, with the full buy side's iceberg filled whole and the sells cut at the auction price in both passes, then the case of the row at one price, with the sells full and the two buy icebergs cut in both passes and resting in refresh order, which a later sell checks. No top-level test reaches a cut level priced better than the auction price. The auction walk tests reach it. auction_walk_iceberg, auction_walk_gaps and auction_walk_ladder_2048, whose directed books include the example above, and auction_walk_plain, on plain orders only, check every fill, record and book write against a model of the uncross rules, and each fails unless a cut level beyond the price was met. In the core, auction_core_iceberg and auction_core_iceberg_deep uncross books with icebergs against the testbench's model. model_selftest checks the model's uncross priced by hidden quantity, the equal icebergs on both full sides and a closing uncross that refreshes at the cut level.
   * - L5
     - A replace with ord_type limit and D = 10 names a resting stop limit. Ingress and pre-trade check it as a limit, and the core keeps the stop type with an unchecked trigger of 0. The reverse turns a limit order into a limit at price 0.
     - medium
     - A replace carries the type of the order it names (0 limit, 2 stop, 3 stop limit) and is checked at ingress and in pre-trade as that type, with its new trigger for a stop type. The core compares the type with the order record's right after the handle check and rejects a mismatch with FIELD, leaving the order unchanged (the Interface specification, Matching, Replace, and Stop orders, Replace).
     - top_stop_replace at five points and the replace case of top_stop_all_futures_large at the largest: a limit-type replace with D = 10 naming a stop limit, a stop-limit-type replace naming a limit order, a stop-type replace naming a stop limit or a limit order and a limit-type replace naming a stop, each refused with FIELD, after which every order trades exactly as entered. In the core, match_stop and match_prorata_stop send both mismatches of the row. At ingress and in pre-trade, ingress_basic and pretrade_stops check a replace as the type it carries.
   * - also seen
     - The dispatcher links only resting-capable limit orders into participant chains, so a resting stop would escape participant mass cancel and disconnect, and its index would be freed at the take while the order still rests.
     - high
     - The dispatcher links every new order that has a handle at its take, whatever its type, so every stop and stop limit is in its participant's chain and the walker of a participant mass cancel or a disconnect reaches it as it reaches a resting order. Its index is freed only after the chain unit's unlink (the Interface specification, Stop orders, Mass cancels, expiry and purge). The dispatcher already linked every new order so, because of the first review's row 1, and needed no change.
     - top_stop_cancels at five points and the cancels case of top_stop_all_futures_large at the largest: a participant's mass cancel message with four stop types and a resting order, PART_CANCEL of another participant with two stop types, which must count 5 and 2, and a link drop of port 1 with three stop types of its participants resting, none of which is released by later trades at its trigger. dispatch_mixed checks that stop types are linked at the take.

Review after iceberg orders
===========================

A review of the tree with iceberg orders read the README and its known issues,
the constraints, the layout configuration, the coverage list, the proofs, the
walk, the journal's record path, the auction documents and the open findings
of the code review. Its findings that concern the design and its verification
are below, with the fix as built on the tree with stop orders.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix as built
     - covered by
   * - R1
     - Two buy orders of 2\ :sup:`32` - 1 lots rest at one price. The level
       record keeps a 32-bit total with a wide bit, so the auction's price
       search sums a wrapped quantity and the uncross picks a wrong price and
       volume, and every level record of market data publishes the low 32 bits.
     - high
     - A level record keeps its total and shown aggregate in 50 bits, enough
       for NUM_ORDERS orders of 2\ :sup:`32` - 1 at the largest point, and the
       wide bit is gone. A level update adds the low 32 bits and picks the high
       bits from candidates formed from the level alone, so it stays one select
       behind the 32-bit add. The fill-or-kill count, the pro-rata total and
       its whole-pass test, the auction reader, the price search and the fill
       cursors use the exact sums. A level change or snapshot level past 32 bits
       is sent in a wide form of three beats with the high word in word_c, and a
       trade record carries the level quantity after it in two words (the
       Interface specification, Market data).
     - top_wide_uncross, top_wide_records, top_wide_fok and their
       ``_small`` and ``_futures`` points, top_wide_prorata_futures and
       ``_futures_small``, top_wide_replay_small and
       top_wide_replay_futures_small (``dv/tests.d/top_wide.list``): an uncross
       priced by levels past 32 bits on both sides, which a 32-bit sum would
       price one tick away, every record of a wide level and a snapshot of it,
       fill-or-kill orders equal to an exact count and one lot above it under
       each mode, divided and whole pro-rata levels past 32 bits, and a replay
       of such a run. In the units, match_level_wide, match_prorata_level_wide,
       their ``_auction`` twins, auction_wide and auction_walk_wide, with the
       cover bins wide_price, wide_level and wide_volume.
   * - R2
     - A participant mass cancel walks 5,000 orders of one participant, each
       leaving orders at its level. With a level change record of three beats
       the market-data stream carries one order every three cycles, against
       the requirement of one every two.
     - high
     - Found while building R1, by top_mass_alone at 2.936 cycles an order. A
       level change and a snapshot level keep two beats while the level
       quantity fits 32 bits, and only their wide forms take the third beat.
     - top_mass_alone, top_disconnect_alone, top_mass_alone_futures,
       top_mass_walk and top_mass_instr, at their rate limits.
   * - R3
     - Random stimulus uses the cancel-newest self-trade mode alone, so cancel
       oldest and cancel both with hidden quantity are reached only by directed
       tests.
     - medium
     - The random test draws each participant's mode through PART_CONFIG
       before the traffic and changes one every 40 to 120 cycles while orders
       rest, with icebergs and shared self-trade groups (``+stp_modes``,
       ``+stp_group_pct``). The measuring runs keep their stimulus.
     - top_random_modes and top_random_modes_futures in ``make test``, each
       with icebergs cancelled with hidden quantity under cancel oldest and
       cancel both.
   * - R4
     - The iceberg cover points are sampled only in unit testbenches.
     - medium
     - The top testbench samples the same seven cases (top_iceberg_event) from
       the reports as the invariant replay takes them, the pro-rata build's
       refreshes in a divided pass included, and the coverage run reports them.
     - top_iceberg_fok, top_iceberg_replace and their ``_futures`` twins in the
       coverage list.
   * - R5
     - The pro-rata unit's rule that a refresh in a divided pass is at the
       level's head is checked in simulation only.
     - medium
     - A SymbiYosys proof drives the allocation unit at two orders under the
       core's protocol and asserts, as immediate assertions at its output and
       in its emitter, that an entry which refreshes an order has no previous
       order. It is bounded at depth 26, which holds a divided pass of either
       kind at full speed (the Test plan, Formal proofs). Levels of three or
       more orders are not covered, and the unbounded engine did not close.
     - lme_alloc_prorata_head in ``make formal``, which fails on a copy of the
       emitter that leaves the extra quantity in the rest. The assertion
       a_refresh_at_head checks every level in simulation.
   * - R6
     - A pro-rata sweep into a level taken in part costs 2.07 and 2.97 cycles a
       fill, against 2, because the level waits for its count pass, its sum pass
       and a divider of 33 cycles.
     - medium
     - Without a self-trade group the count pass is skipped, T and the top
       order following from the level record and the head's record, and the
       shares are divided two quotient bits a stage, in 17 cycles, or in 9 when
       Q' is below 2\ :sup:`16`. Keeping a short level's shares from the sum pass
       was not built, because the emit pass already runs about two cycles behind
       it and the target was met.
     - match_prorata_mixed at 2.00 and 2.00 cycles a fill (largest gap 2), and
       match_prorata_shares, prorata_cost and top_prorata_first_fill with the
       figures of the Pro-rata allocation unit document.

Review of the sequencing windows
================================

A review of the interface specification's rules for the sequencing windows,
live numbering after a replay and STATUS.IDLE was given only the requirements
and the specification. Its findings are below, with the fix as built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix as built
     - covered by
   * - W1
     - The first wording let W_R keep its value through the hold after a fall
       while W_L grew above it again. With HOLD_W falling every 7 cycles and
       raised in between, a message that is not late (timestamp 1,999,130 on
       port 0, arriving when W_L was 1,068) was released after a larger key,
       of the same timestamp and a larger rank, that the lower W_R had let
       out.
     - order
     - W_R follows W_L up during the hold, so it is never below W_L (the
       Interface specification, Sequencing). The assertion
       a_release_window_covers checks this in every simulation, and the
       sequencer proofs (formal/lme_seq.sby and formal/lme_seq_unbounded.sby)
       hold it in their property with HOLD_W free in every cycle.
     - top_seq_hold_bounce at its four points, and seq_fall.
   * - W2
     - The row of the HOLD_W write in Requests that meet said that a held
       message keeps the W of its arrival. Under the windows only its late
       flag is fixed, at its push, and its release follows H.
     - documentation
     - The row now says so (the Interface specification, Requests that meet).
     - top_seq_hold_fall at its four points.
   * - W3
     - The ordering guarantee was first bounded at 8 ns a cycle, SEQ_D_NS
       over the 8 cycles to visibility. A message blocks every release from
       the cycle after its push, 4 cycles after its arrival, and the releases
       decided until then use a horizon formed from ``i_time`` of two cycles
       before. The bound is therefore an advance below SEQ_D_NS over two
       cycles, at most 31 ns a cycle.
     - documentation
     - The Interface specification, Sequencing, states the bound of two
       cycles.
     - The sequencer proofs and seq_raise.
   * - W4
     - STATUS.IDLE against replay records on their way to the dispatcher. The
       handle allocator refuses the last record until a fill frees its index,
       and the host clears CTRL.REPLAY on seeing IDLE, which discards the
       refused record. This does not occur, because IDLE stays clear while the
       replay reader has a record ready for the allocator, but the wording
       ("a record waits at the replay input") did not say so.
     - documentation
     - The STATUS.IDLE paragraph now names a record ready for the handle
       allocator (the Interface specification, Register map).
     - None at the top. No test holds the allocator on the last record of a
       replay while the host polls IDLE.
   * - W5
     - IDLE counts the replay input, so a record offered there while
       CTRL.REPLAY is clear could keep IDLE low for ever. It cannot, because
       the replay reader takes no record while CTRL.REPLAY is clear.
     - documentation
     - No change.
     - None.
   * - W6
     - More than four CMD writes while CTRL.REPLAY is set fill the immediate
       queue, and the fifth write's response is held until CTRL.REPLAY is
       cleared. A host with one write outstanding can then never write the
       CTRL that clears it, and only a reset recovers.
     - hang
     - A CMD write while CTRL.REPLAY is set that finds the immediate queue
       full is refused with SLVERR at once and its command is dropped, so
       the bus stays free for the CTRL write that ends the replay (the
       Interface specification, Journal and replay). The sequencer passes the
       queue's room to the register file, which decides in the cycle after
       the write's address and data handshakes. The assertion
       a_replay_command_queued checks in every RTL simulation that a
       command let through in replay is taken at once.
     - top_replay_cmd_full, top_replay_cmd_full_small and
       top_replay_cmd_full_fut, top_replay_cmd_empty and
       top_replay_cmd_empty_fut, top_replay_cmd_live and
       top_replay_cmd_live_fut, top_replay_cmd_probe with its
       ``_small`` and ``_fut`` twins, top_regbus_random and
       top_regbus_random_fut, and the probes of ``top_replay_probe.list``.

Table readout at the ports
==========================

A check at the ports of both shipped builds, made after the fix of W6, found
one more fault of the register bus, in the table readout. It is below, with
the fix as built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix as built
     - covered by
   * - W7
     - A TBL_INDEX write was answered at once, and pre-trade loaded the entry
       later, when its table stage was free. Under crossing traffic a
       TBL_DATA read right after the answer could return the previous entry.
       After TBL_INDEX writes of 1 and then 2, each issued as soon as the one
       before was answered, TBL_DATA3 read 0x1388 (instrument 0) instead of
       0x1B58. A second TBL_INDEX write in the cycle in which pre-trade read
       the first entry was never loaded, and TBL_DATA kept the first entry
       until the next TBL_INDEX write. While the outputs were held the load
       waited for as long as they were.
     - data
     - A TBL_INDEX write is answered once TBL_DATA0..8 hold its entry, at
       most five cycles after the later of its address and data handshakes,
       whatever the traffic, the output streams or a replay do. The entry
       shows every admin command that pre-trade has applied, and a command
       still on its way through pre-trade may not show yet (the Interface
       specification, Register map). The register file waits for pre-trade's
       done in a write state of its own, as it does for HASH_INSTR, and
       requests the read only in that state, so with one write outstanding
       no TBL_INDEX write can be lost. Pre-trade's table read waits at most
       one cycle, for the admin write of a command leaving stage 0, and goes
       ahead of a stage 0 that cannot advance, which then reads its own
       entries again (the Handle allocator and pre-trade document, Tables).
       No register write waits on the pipeline except a live CMD write, so
       the CTRL write that ends a replay stays reachable. The register file
       proof holds the readout and its bound with pre-trade's answer as an
       assumption, and assertions at the end of lme_regs and lme_pretrade
       check both sides in every RTL simulation.
     - top_tbl_index_pair and top_tbl_index_pair_fut, the case of the row in
       120 pairs each, which fail on the tree before the fix. The lines of
       ``top_table_stall.list``: live and replay with pre-trade unable to
       advance, admin commands in flight and TBL_SELECT flipped between two
       writes. pretrade_readout, with reads that go ahead of a held stage 0.
       The probes of ``top_replay_probe.list``, which read TBL_DATA right
       after each answer, top_probe_flood_replay and its twin among them.
       The lme_regs proof and cover run. No top-level test reaches the
       answer of five cycles, in which the read waits for an admin write.
       The pre-trade unit tests and the cover run reach it. Pre-trade's
       answer within two cycles, which the proof assumes, is checked in
       simulation only. A TBL_INDEX answer one cycle before the load, and a
       load lost by it, are seen by assertions alone (the Test plan,
       Mutants, M138).
