# Lawsonite-ME

Lawsonite-ME is an exchange matching engine in synthesizable SystemVerilog,
for 2 to 16 order-entry gateways, up to 4,096 instruments and 256K resting
orders, targeted at 320 MHz on ASAP7. Normalized 64-byte order messages enter
on one 64-bit AXI4-Stream per gateway. They are sequenced fairly by timestamp,
journaled, checked against the instrument and participant tables and matched
per instrument in sequence order. Execution reports leave per gateway, market
data on a 128-bit stream and every sequenced input on a 256-bit journal.
This tree is release 1.0 with the timing and code-review work of release
1.1, and from the requirements' later work iceberg orders with hidden
refresh and stop and stop-limit orders with triggering.

```
                                                                            +------------------- core domain (one advance enable) -------------------+
 gateway rx[i] --> ingress[i] ---> sequencer ---> handle -----> pre-trade --+-> dispatcher ---> matching core ---> event generator ---> egress[i] ---+--> gateway tx[i]
  64b AXI-S       (parse, rate,    (hold-back,    allocator     (tables,    |   (pending        (contexts, step      (routing by home)                |    64b AXI-S
 link up[i] ----> rejects,         merge, seq#)   (free list)   dividers)   |    buffer)         pipeline, book)  -> market data tx -----------------+--> md 128b AXI-S
                  marker)              ^              ^                     |   chain unit and mass-cancel walker   journal tap ----------------------+--> journal 256b AXI-S
 AXI4-Lite --> register file --> admin commands       |                     +-------------------------------------------------------------------------+
 replay 256b AXI-S --> replay reader -----------------+ (replaces the sequencer in replay mode)
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst), and `include/lme_regs.h` is the
register header. Each unit is described in `doc/`, the test plan is
[doc/verification.rst](doc/verification.rst), the build flow
[doc/flow.rst](doc/flow.rst), synthesis and layout
[doc/implementation.rst](doc/implementation.rst), and the design review table
[doc/design_review.rst](doc/design_review.rst). The code review, with the
state of each finding, is [doc/code_review.rst](doc/code_review.rst). The tools behind each step and
their versions are in [tools/README.rst](tools/README.rst).

## Builds

Two parameter sets of one top, `lme_top` (`rtl/builds.mk`):

| build | allocation | gateways | instruments | orders | levels | ladder |
|---|---|---|---|---|---|---|
| equities | price-time | 8 | 512 | 65,536 | 16,384 | 2,048 ticks |
| futures | pro-rata | 16 | 128 | 32,768 | 8,192 | 2,048 ticks |

## What works

Each item below is exercised by the unit tests and the top-level tests named
in doc/verification.rst, run on the equities parameters and at the smallest
and 16-gateway points, and on the futures build at its own parameters, the
smallest legal set and the largest.

* Ingress per gateway: message assembly, LENGTH resynchronization, every field
  check, home gateway, timestamp regression and lead, rate limit per
  participant, disconnect marker.
* Sequencer: SRAM hold-back queues, the late rule, the (timestamp, rank) merge
  with the rank rotating each microsecond, round-robin among late heads, the
  immediate queue for rejects and admin commands, gap-free sequence numbers.
* Handle allocator: hierarchical free bitmap, 32-bit handles with a sequence
  tag, replay claims.
* Pre-trade: instrument and participant tables, the phase table, tick, lot,
  ladder, band and maximum quantity checks, admin commands in sequence order,
  reference moves in whole 64-tick words.
* Dispatcher with a per-instrument pending buffer and contexts, and the
  journal tap with the core cycle of each take.
* Matching core, price-time: insert, cancel, replace with the priority rule,
  IOC, FOK, market orders with protection, self-trade prevention, reference
  move with purge, expiry at close, instrument mass cancel, phase records and
  snapshots.
* Iceberg orders: a display quantity D in bytes 36-39 of a new or replace
  message, 0 for a plain order, with its FIELD check at ingress and its LOT
  check in pre-trade. An iceberg shows at most D of its remaining quantity,
  and the book, market data and snapshots publish only shown quantities. An
  aggressor takes a level in a shown pass up to the level's tail at its
  arrival, refreshing each iceberg that runs out of shown quantity to the
  tail in the step of its fill, and then a hidden pass that fills each
  refreshed iceberg once. The pro-rata build divides only a shown pass,
  decided from the level's shown aggregate at arrival. FOK counts totals,
  and under cancel newest and cancel both only the shown quantity ahead of
  the first own-group order at its level. The uncross prices and fills on
  totals with the cut level in the two passes, and a replace keeps priority
  only with a lower total at the same price and the same D. The journal
  carries D in a third beat of the record, so replay repeats icebergs, and
  the state hash takes D and the shown quantity in the order image. Tested
  on its own in the units and in the core, and at the top by the tests of
  `dv/tests.d/top_iceberg.list` in both builds at three points each, the
  corner cases of `top_iceberg_edge.list` and the random mixes of
  `top_iceberg_seeds.list`.
* Stop and stop-limit orders: ord_type 2 and 3 with a trigger price in bytes
  48-55, its FIELD checks at ingress and its LADDER and TICK checks in
  pre-trade, and a replace checked as the type of the order it names, with
  FIELD from the core on a mismatch (design review row L5). Each instrument
  keeps a last price, set by INSTR_REF, INSTR_TICK and INSTR_ENABLE, by every
  fill in continuous trading and by an uncross with volume. A stop whose
  trigger the last price has already reached is rejected with STOP_PRICE.
  Otherwise it rests in the instrument's stop book, two more ladders in the
  level pool, bucket RAMs and bitmap RAMs with a book bit in the level key,
  which nothing publishes. At the end of an operation in continuous trading
  that moved the last price or made the phase continuous, the core checks
  the best triggers held in the header at no step. A triggered stop leaves
  the stop book with a TRIGGERED report and runs in the same context, a stop
  as a market IOC order with protection from the best opposite price and a
  stop limit as a limit day order, buy stops first, best trigger first, then
  time, until the cascade ends and before the instrument's next message.
  Cancels, replaces that keep or lose priority, participant and instrument
  mass cancels, disconnects, expiry and the purge of a reference move reach
  stops, the journal carries the trigger in its third beat, and the state
  hash takes 48-byte stop images and the last price in the instrument image.
  Tested in the units, in the core's testbench (`dv/tests.d/match.list`,
  match_stop and its siblings in both builds) and at the top by the tests of
  `dv/tests.d/top_stop.list` in both builds at three points each.
* Opening and closing call auctions: the uncross at INSTR_PHASE, with the
  price search in one pass over the crossed range, the auction record, fills
  at the auction price in price-time order and the level records, and market
  orders of a call phase resting at their protection limit (tested in the
  pre-trade and matching core testbenches, and at the top by the tests of
  `dv/tests.d/top_auction.list` at the equities, smallest and futures points).
* Pro-rata allocation in the futures build: top order, shares floor(Q' x q / T)
  from a pipelined divider with T exact past 32 bits, minimum allocation, the
  rest in time order and the three self-trade modes within a level. A level
  taken whole is filled in time order as in the price-time build. A level taken
  in part goes to one of two allocation units, which scan it from their own
  mirrors of the order store, so two aggressors of different instruments
  allocate at once and the core spends a step only on orders that receive
  quantity or a self-trade cancel (doc/alloc.rst). The walk queue holds four
  levels, so a level taken in part is requested while the fills of up to
  three levels ahead of it run. It is tested on its own, in
  the matching core and at the top level on the futures build.
* Participant chains and the mass-cancel walker: participant mass cancel,
  scope one instrument, and cancel on disconnect, bounded by sequence number.
  A disconnect walk overlaps the home-table scan and the start of each
  participant with the walk of the one before, so it runs at the rate of a
  single participant's walk. Beside other traffic the dispatcher admits two
  walker cancels to one
  message, and an INSTR_CANCEL's walk goes ahead of the core's round robin but
  yields one step after every two, so a walk and the other messages share the
  core and the market data and replay repeats the share.
* Event generator, report egress with link-down discard, market data with
  per-instrument sequence numbers, journal output.
* AXI4-Lite register file with admin commands, table readout, counters and
  interrupt. It sits in the host unit `lme_host` with the sources of
  STATUS.IDLE and the counters, so that `lme_top` holds 588 lines of logic.
* State hash per instrument, updated by the core at its own step rate, with
  checkpoints and the HASH_INSTR, HASH_LO, HASH_HI and HASH_EPOCH registers.
* Replay reader and replay mode: a live run's journal replayed from reset
  gives byte-identical reports and market data and the same state hashes, at
  both builds and three points (`dv/tests.d/top_replay.list`).
* Proofs (`make formal`): the sequencer's merge order at every depth by
  k-induction with 4 gateways and HOLD_DEPTH 4, and to depth 24 with 2
  gateways, and the handle allocator's uniqueness at every depth, each also an
  assertion that the unit tests check in the simulator (doc/verification.rst).

## Measured results

Figures of the futures build are marked. Every figure names the make target
that measured it. The rows of stop orders and the throughput rows were
measured on the tree with stop orders, the iceberg rows on the tree with
iceberg orders before stops, and the other rows on the final design of
release 1.1, and `make test` checks every judged figure again in each
`.ci/run`. On the tree with stop orders, `make perf` ran the two
one-million-message throughput runs, with the same cycles a message and
fill costs as before stops, and the six runs of `dv/perf.d/stop.list`, which
passed. The other runs of `make perf` were not run again on it.
The two smallest points have two gateways and one instrument. There the
iceberg sweeps print their fill cost without judging it, because one port
cannot carry a report every two cycles, and the lone iceberg case checks only
its fills.

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | equities: 3.002 cycles a message (1,000,000 in 3,001,797 cycles), futures: 3.010 (1,000,000 in 3,009,539 cycles), no model error in either run, the same on the trees of release 1.1, with icebergs and with stops; met. With every day limit order and replace of a mix of ten times the quantities an iceberg: 3.122 and 3.129 (100,000 messages), printed and not judged | `make perf` (top_throughput, top_throughput_futures, top_iceberg_throughput\*) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles in both builds; met | `make test` (top_latency, top_latency_futures) |
| each fill beyond the first at most two cycles | equities: 2 cycles at the core output (match_sweep) and 2.00 at the resting orders' egress (top_fill_sweep); futures: 2.00 on a pro-rata level where every order gets a share (top_prorata_sweep), on levels of several orders taken whole at the core output (match_prorata_whole) and at the resting orders' egress (top_fill_sweep_futures), on a level where every share is zero (top_prorata_zero_shares), and on sweeps across levels of 40 orders (match_prorata_mixed_deep) and of 200 (top_prorata_mixed) taken whole into a level taken in part; met. Sweeps across levels of 8 orders taken whole into a level taken in part: 2.07 (every share zero) and 2.97 (every order a share) (match_prorata_mixed); missed | `make test` |
| the same, over the one-million-message mix, printed and not judged | at the resting orders' egress, over the spans of an aggressor's fill reports with no output of another cause between: equities 2.31 cycles a fill beyond the first (4,077 fills), futures 2.33 (2,988 fills); over all resting fill reports, which the six-beat reports and the port queues stretch: 5.61 and 11.14 | `make perf` (top_throughput, top_throughput_futures) |
| first fill on a 100-order level that needs shares, reported | 252 cycles from the aggressor's start at the core to its first fill (match_prorata_shares) and 247 from its ack at the top (top_prorata_first_fill); 4 from the ack when the level is taken whole | `make test` (match_prorata_shares, top_prorata_first_fill) |
| auction uncross within 200 cycles plus two per occupied level | 8,247 cycles for 4,096 levels in both builds (limit 8,392), 253 cycles for 100 levels (limit 400), 26 cycles for 283 levels beside traffic on seven other instruments (limit 766) and 65 for 282 levels in the futures build (limit 764); met | `make perf` (top_auction_levels_max, top_auction_levels_max_futures), `make test` (top_auction_levels_100, top_auction_busy) |
| mass cancel of 5,000 orders on an idle engine, at most 2.00 cycles an order from the walk's first cancel to its last | participant mass cancel and disconnect walk of four participants: 2.000 cycles an order (9,998 cycles from the first level record to the 5,000th) in both builds; met. The 10,011 cycles between the request's ack and its closing ack are reported as latency | `make test` (top_mass_alone, top_mass_alone_futures, top_disconnect_alone), `make perf` (top_disconnect_alone_futures) |
| participant mass cancel of 5,000 orders over 64 instruments beside the throughput mix: walker at most 4.00 cycles an order, other messages at most 8.00 cycles a message | walker 3.56 cycles an order, other messages 6.08 cycles a message (top_mass_walk, from the ports); walker 3.39, other messages 5.92 (top_mass_rate, inside the engine); met | `make test`, `make perf` |
| INSTR_CANCEL of 5,000 orders beside the mix on other instruments, the same limits | 3.27 cycles an order, other messages 5.08 cycles a message; met | `make test` (top_mass_instr) |
| each fill beyond the first at most two cycles, with icebergs | a sweep of 500 orders, four in five icebergs of 50 shown 5, through refreshes and the hidden pass (900 fills): 2.00 cycles a fill beyond the first at the equities, 16-gateway, futures and largest futures points; the pro-rata build's sweep of a level of 500 icebergs taken whole and then in its hidden pass (1,000 fills): 2.00 at the futures and largest futures points; met | `make test` (top_iceberg_sweep\*, top_iceberg_prorata\*) |
| ack within 64 cycles of the last ingress beat, W = 0, for another instrument's orders while a buy of 1,000,000 takes a lone iceberg of 1,000,000 with D = 1 (design review row L1) | two fills (1 and 999,999); 40 orders of another instrument acked in at most 41 cycles, each no later than beside a plain sell, at the equities, 16-gateway, futures and largest futures points; met | `make test` (top_iceberg_lone\*) |
| auction uncross within 200 cycles plus two per occupied level, with icebergs | a book with 32 icebergs at the cut level and icebergs at every third level: 671 cycles for 300 levels (limit 800) at the equities, 16-gateway and futures points, 263 and 267 for 100 levels (limit 400), 8,263 for 4,096 levels (limit 8,392); met | `make test` (top_iceberg_uncross\*), `make perf` (top_iceberg_uncross_futures_large) |
| stop orders: a triggered stop's steps, printed and not judged against the architecture's budget of one remove step | 3 steps of its own (lookup, level record, trigger) before the steps of the order it becomes, and a fourth when its bitmap word empties; 13 steps for an operation that triggers a stop, against 4 for the operation alone and 6 for the stop's market order alone; an operation that triggers nothing takes the same steps as without stops (judged exactly for nine operations); missed against the budget | `make test` (match_stop_steps) |
| the random mix with stops (20% of new orders) and icebergs (20%), no gaps and every output ready, printed and not judged | equities 3.036 cycles a message (20,000 in 60,726 cycles), futures 3.818 (20,000 in 76,363 cycles), no model error | `make perf` (top_stop_random_rate, top_stop_random_rate_futures) |
| 90% of lines and branches | with stop orders, the unit tests of the coverage list alone (its top-level compile was stopped by the machine's memory beside the layouts): 98.8% of lines (5,003 of 5,063) and 98.7% of branches (1,484 of 1,504), the 13 bins of the stop cover point reached, 569 of the 580 new stop lines and 141 of the 148 new stop branches; the top-level part, and the cover points that only it reaches, not measured on this tree. With iceberg orders, the whole list: 98.0% of lines and 97.6% of branches, every cover point bin reached | `make coverage` |
| 320 MHz on ASAP7, full size | with stop orders: equities build 1,344,134 cells, +89 ps by the synthesis tool's layout estimate, -383.38 ps with an ideal clock (the issue stage); futures build 2,172,723 cells, +124 ps and -364.84 ps (the pro-rata level pick) (the Implementation document, Stop orders). Release 1.1: 1,186,242 cells, +79 ps, -336.80 ps and 1,998,486 cells, +58 ps, -226.70 ps. Met by the layout estimate; no layout at full size | `make synth` |
| layout at reduced size: routed, no DRC, no negative slack at WC and BC, equivalent | with stop orders, first attempt, every criterion met (the Implementation document, Layouts with stop orders): equities WC setup +223.95 ps, hold +37.41 ps, BC +1,302.12 / +6.18 ps, 63 of 63 kept units proved equal to their RTL; futures WC +119.71 / +43.29 ps, BC +1,261.51 / +8.67 ps, 77 of 77; `lme_match` WC +269.65 / +51.10 ps, BC +1,553.32 / +12.73 ps, 28 of 28; no DRC, no unrouted net and the routed netlist equal to the synthesized one in all three; met. They ran on the tree at the freeze of the RTL, before its one later change (the last price of three admin commands taken from the call price field), which was synthesized but not laid out. With iceberg orders the equities build had missed WC setup by 23.03 ps after two attempts | `make pnr` |
| top-level test of the netlist | the routed netlists of both reduced builds with stop orders ran top_smoke from unknown values and passed, with every control output known after reset, and the routed `lme_match` passed its own gate test | the X check step of `make pnr` |

## Running

```
make lint      # Verilator -Wall and slang on both builds, four range corners and every unit top
make elab      # synthesis lint: no latches, loops, undriven or multiply driven nets
make test      # unit and top-level tests in the simulator (SIM=verilator for Verilator)
make test-verilator  # directed top-level tests of both builds in Verilator, outside CI
make mutants   # the mutant table
make coverage  # line, branch and cover point coverage in Verilator, tests of dv/coverage_tests
make formal    # SymbiYosys proofs
make ci        # lint, test, elab, mutants, coverage and formal, the command CI runs (.ci/run)
make perf      # long runs and target measurements of dv/perf.d, outside CI (below)
make model     # Murphi protocol models, outside CI
make synth     # full-size synthesis of both builds
make pnr       # reduced-size layout of the units and both builds, with equivalence
```

## What CI does not run

CI runs `make ci` (`.ci/run`). So that it finishes on a machine of two
cores, it is kept under about 200 minutes of processor time. The last
`.ci/run` here, on a clean clone of the tree with stop orders before its last
mutant-table and document commits, passed lint (31), test (556, with
match_prorata_mixed run as its known issue) and elab (31). Its mutant step
gave 106 passed and 8 failed: eight rows of earlier releases whose lines the
stop changes had moved were found gone, and after they were pointed at their
lines all eight were killed (`make mutants IDS=...`). Its coverage step
failed 31 checks: the top-level Verilator compile of the testbench passed
the runner's compile limit of 900 s (COMPILE_TIMEOUT), alone on the machine,
so the 23 top-level tests of the list were build errors, four units
(lme_host, lme_journal, lme_regs, lme_top) had no coverage data and four
cover points (report_type, report_reason, home_moved, admin_cause) none.
The unit part passed 113 tests with 98.8% of lines (4,999 of 5,059) and
98.7% of branches (1,482 of 1,502), and the stop, iceberg and auction cut
cover points hit every bin. Formal passed 4 of 4. The run closed with 846
passed and 39 failed, and used 98 minutes of processor time in 50 minutes.
The stop tests add about 7.4 minutes of processor time to the test step.
These checks are left out of it and run by hand:

* `make perf`, the lists of `dv/perf.d`:
  * the one-million-message throughput runs (top_throughput,
    top_throughput_futures) and random run (top_random_million, run to its
    end on the final tree with 1,000,048 journal records, 1,641,009
    reports, 7,917 walks and no error, in 32 minutes)
  * the mass-cancel rate run counted inside the engine (top_mass_rate)
  * the 20,000-message random runs with mass cancels (top_random_long_s1 to
    _s3)
  * the uncross of every ladder position at the equities and futures points
    (top_auction_levels_max, top_auction_levels_max_futures)
  * at the largest point of both builds, the random and mid-traffic reset
    runs (top_random_large, top_reset_mid_large, top_random_futures_large,
    top_random_nomass_futures_large, top_reset_mid_futures_large) and the
    replays (top_replay_large, top_replay_fut_large)
  * the random runs without mass cancels beyond one seed a build (the seven
    lines of `dv/perf.d/random.list`)
  * the futures replays with walks, near-full level buckets, call phases and
    a reset in mid-replay (top_replay_walks_fut, top_replay_fut_buckets,
    top_replay_fut_auction, top_replay_reset_fut)
  * the random run with icebergs and the replay of a live run with icebergs
    at the largest futures point (top_iceberg_random_futures_large,
    top_iceberg_replay_futures_large, `dv/perf.d/iceberg.list`)
  * the random and replay runs with stops at the largest futures point, a
    long replay with stops at the futures point, a long random run at the
    equities point and the random mix with stops and icebergs without gaps
    for its cycles a message (`dv/perf.d/stop.list`)
  * the futures disconnect walk on an idle engine
    (top_disconnect_alone_futures)
  * the 100,000-message random run that measures the testbench's peak
    memory (top_random_100k), and the scope-one mass cancel over a chain of
    65,299 orders with the store full (top_mass_chain)
* `make model`, the protocol models.
* `make synth` and `make pnr`, full-size synthesis and the reduced-size
  layout with its equivalence checks.

CI keeps shorter or sibling runs of the same stimulus: the random runs with
mass cancels at every point but the largest, top_random_nomass_s1 and
top_random_nomass_futures_s1, the uncross of 1 and 100 levels at every point
and of 800 levels at the smallest, the directed tests at the largest points,
top_mass_chain_small for top_mass_chain,
the replays at the other points, the random and replay runs with icebergs at
the other five points, the equities twins of the futures replays
with top_replay_fut, and top_disconnect_alone with top_mass_alone_futures.

## Design review

The two design reviews of the architecture and the review of the later
work are tabled in [doc/design_review.rst](doc/design_review.rst), with the
fix of each finding and the tests that cover it. Every fix of the three
tables is in the RTL and the specification, and every covering test named
there passes, in `make test` or `make perf`. One row keeps a figure that is
missed after its second attempt, the first review's row 5 (a pro-rata sweep
of small levels taken whole into a level taken in part,
match_prorata_mixed), in the known issues below. Row L4 of the later work is
built as the specification states it, which differs from the architecture's
wording (below). Row L5 of the later work and its finding on participant
chains are tabled with the stop tests that cover them (top_stop_replace and
top_stop_cancels at five points, top_stop_all_futures_large at the largest,
and match_stop).

The code of release 1.0 was read file by file as for a tape-out review, and
for release 1.1 every file that the review had not read in full was read in
full, line by line. The RTL that iceberg orders changed was read in the same
way. The tables hold 166 findings, of which 144 are fixed and 22 are kept
open with their reasons, in [doc/code_review.rst](doc/code_review.rst).

## Known issues

The failing tests are in `dv/known_issues.list`, each with its reason.

* Pro-rata, mixed sweeps. A level taken in part that needs shares waits for
  the allocation unit's count pass, sum pass and divider, about 2N + 42
  cycles for N orders, less what the count pass ran beside the fills of the
  levels ahead. The walk queue holds four levels, so a level taken in part is
  requested with three levels still ahead of it. A sweep across levels of 8
  orders taken whole into a level taken in part therefore costs 2.07 cycles a
  fill beyond the first when every share of that level is zero and 2.97 when
  every order gets a share (match_prorata_mixed, `make test`), against at most
  2; with levels of 40 orders ahead both take 2.00. This was the second
  attempt (a queue of three levels gave 2.30 and 3.23). A deeper queue cannot
  close the case where every order gets a share, because the fills of four
  small levels are shorter than the count and sum passes. A faster
  allocation unit would be needed. An aggressor with a self-trade group
  requests its level only when it reaches it. Two aggressors allocate at once
  and a third waits for a unit. Each unit keeps a full mirror of the order
  quantities, groups and links, so the futures build holds twice the mirror
  macros.
* Iceberg orders, auction cut. The specification cuts the side in surplus
  at its last executable level, the level at the auction price when that side
  has one and else its worst level priced better than the auction price, and
  fills its better levels whole. The architecture's fix for row L4 of the
  later work fills whole every order priced better than the auction price,
  which cannot hold when the side in surplus has no level at the auction
  price. The design follows the specification. A cut level priced better
  than the auction price is reached by the auction walk tests and at the top
  by top_iceberg_edge_open and its twins.
* Iceberg orders, pro-rata refresh. A refresh in a divided shown pass must
  be of the level's head, so that its move takes one write to each link RAM.
  The allocation unit's assertion of it (`a_refresh_at_head`) is checked in
  simulation only, with no proof.
* Iceberg orders, journal. A new or replace message with a display quantity
  is journaled with a third beat. With every day limit order and replace of
  the throughput mix an iceberg (quantities ten times the mix's, so that
  each can show less than its total), the engine takes 3.122 cycles a
  message in the equities build and 3.129 in the futures build, against
  3.004 and 3.432 for the same mix with no display quantity
  (top_iceberg_throughput\*, `make perf`, 100,000 messages each). The
  journal then carries 0.88 beats a cycle, and the ports are held off in
  bursts after runs of journal beats. The ports are held off in almost every
  cycle in both runs, because the mix is offered at the ports' full rate, so
  the testbench cannot tell the journal's share of it. Why the futures build
  is faster with icebergs than without was not traced.
* Iceberg orders, random stimulus. The random traffic uses the cancel-newest
  self-trade mode alone and fixed shares of replaces and self-trade groups,
  so cancel oldest and cancel both with icebergs are reached by directed
  tests only (top_iceberg_cancels, top_iceberg_fok, top_iceberg_edge_stp and
  their twins). A campaign of 745 random and replay runs with icebergs found
  no fault of the engine (`dv/tests.d/top_iceberg_seeds.list` keeps its
  hardest mixes).
* Iceberg orders, cover points. The iceberg cover points are sampled by the
  models of the core's and the auction walk's unit testbenches, so no
  top-level run reaches them. The pro-rata build's refreshes inside a divided
  pass are counted by the shown-pass and divided-pass bins but not by the
  refresh bins, which only the price-time tests reach.
* Coverage step, top-level compile. With the stop test cases in the top
  testbench, Verilator's compile of `tb_lme_top` for coverage takes longer
  than the runner's compile limit of 900 s, so `make coverage` (and CI)
  fails its 23 top-level tests and the checks that only they feed. The limit
  was left as it is. Verilator inlines the testbench's tasks at every call,
  and the stop cases add many calls; keeping the cases' shared steps in fewer
  call sites, or a testbench of their own, would shorten the compile. Not
  done. The unit part of the coverage list passes (98.8% of lines, 98.7% of
  branches).
* Stop orders, trigger steps. A triggered stop takes three steps of its own
  (lookup of its level, the level record, the trigger step that removes it
  and sends its TRIGGERED report), and a fourth when its bitmap word
  empties, before the steps of the order it becomes. The architecture's
  budget is one remove step. match_stop_steps (`make test`) prints 13 steps
  for an operation that triggers a stop, against 4 for the operation alone
  and 6 for the stop's market order sent alone. An operation that triggers nothing
  takes no extra step, which the same test judges exactly for nine
  operations. Keeping the level index and head of each side's best trigger in
  the header would save two steps per trigger, at the cost of a lookup
  whenever the best trigger moves. Not tried.
* Stop orders, random stimulus. The random runs of the core's testbench do
  not reach a stop limit whose limit left the ladder, and reach both sides
  triggered at once in at most two operations a run. Directed tests reach
  both (match_stop, top_stop_liquidity, top_stop_cascade).
* Stop orders, walk ledger. A walker cancel of a stop publishes nothing, so
  the scoreboard places it among its instrument's messages from later
  evidence (the reuse of the stop's index, trial runs of the next held
  message, a later walker record) and, when nothing decides, at the end of
  the run ahead of the next message. If the deciding report was discarded on
  a down link, that last choice can be wrong.
* The testbench's memory still grows by about 106 MB between 20,000 and
  100,000 messages (top_random_100k, `make perf`: 908 MB peak), half of the
  growth before the replay taps were made to keep records only in the replay
  tests. The rest was not traced.
* A replay fault's comparison takes from the outputs the records of a walk
  still running at the fault, and a report that a PART_CONFIG sequenced after
  the fault sent to a new home in the live run, and checks them for legality
  (top_replay_home_move). It cannot check that such a report left after the
  PART_CONFIG's take, because no output shows the take.
* A CHECKPOINT taken while a mass cancel is walked holds the cancels made
  before its take. No output shows that point, so such hashes are judged by
  replay only.
* The auction walk serves one instrument at a time, so uncrosses that start
  together run one after another. No test times several together.
* The auction reader hands the price search the 32-bit quantity of a level
  record, so a level whose orders add up to more than 2^32 - 1 lots gives a
  wrapped quantity, and its uncross a wrong price and volume (Auction unit,
  Limits). The exact total is not kept: it needs a wider quantity in the
  level record. No test reaches it.
* Layouts with stop orders (`make pnr`). They ran on the tree at the freeze
  of the RTL, and the one later change (pre-trade leaves an admin command's
  price as written and the core takes the last price of INSTR_REF,
  INSTR_TICK and INSTR_ENABLE from the call price field) was synthesized
  (`make synth`) but not laid out. The equities layout was stopped twice by
  the machine (memory at clock-tree synthesis, a full disk at the fill step)
  and finished from its routed result by the flow's own stage targets and
  the make step's sign-off commands, and its GDS merge was not run. The unit
  proofs of the bucket hash units took up to 1,345 s of their 1,800 s budget
  on the shared machine. The latest clock arrival of the futures tree at WC
  (748.5 ps) and of `lme_match` at BC (357.6 ps) lie past the figures of the
  constraints' table by 20.3 and 8.5 ps. The journal's record check is now
  one check network per unit (the three-beat check formed from the two-beat
  one), which closed the equities miss of 23.03 ps that the layouts with
  iceberg orders had.
* The hold slack at BC is small in every layout (+6.18 ps to +12.73 ps with
  stop orders, +0.59 ps to +10.22 ps with icebergs), because the flow's estimated parasitics read faster than the
  extracted ones of sign-off. The flow's hold repair margin is 20 ps.
* Neither build was laid out at full size. Full-size synthesis with stop
  orders meets the layout estimate (+89 ps and +124 ps), with its worst
  ideal-clock paths in the issue stage (equities, -383.38 ps) and the
  pro-rata level pick (futures, -364.84 ps). `lme_match` alone at the
  futures sizes gives -598.16 ps with an ideal clock on the final tree, from
  a context's queued level quantity to the pro-rata pick's request register,
  though its estimate is met (+59 ps).
* The participant-chain unit meets the layout estimate by only 7 ps alone at
  the equities sizes since the walker reads a returned head in the cycle it
  arrives, a RAM read to a RAM address in one cycle (synthesized by hand, not
  by a make target).
* The mutant table (deliberate test bugs, `make mutants`) holds 18 rows of
  stop orders, M103 and M105 to M121, drawn by the script (seed 14) on the
  lines that stop orders added, file by file ahead of the core and rule by
  rule in it, 12 of them in control logic (the Mutants document, Rows drawn
  on the stop lines). M104 left the table when the line it was drawn on was
  rewritten. Their first runs killed 15; M113 is killed by
  top_stop_liquidity, M121 by match_stop_every_word, a core test added for
  it, and M116 (the journal's third-beat register at reset) is proved
  equivalent. Rows of earlier releases whose lines the stop changes moved or
  rewrote were pointed at the lines that now hold their logic (M021, M029,
  M050, M053, M057 to M059, M084, M087 to M091 and M099). The last `.ci/run`
  found eight of them (M029, M050, M053, M057, M058, M059, M084, M099) not
  yet pointed, as gone, and all eight were killed when run again after
  (`make mutants IDS=...`).
* The table also holds the 75 rows of release 1.1 and 23 of iceberg orders: M080 to M086, chosen by hand on
  the core's lines, and M087 to M102, drawn by the script on the lines that
  iceberg orders added in eleven files (seed 12). The script could draw no
  row on the new lines of the sequencer and of the core's hash image
  builder, which are struct fields and field copies that none of its faults
  applies to. In the last `.ci/run` the 23 rows of iceberg orders were
  killed. M014, a row of release 1.1, survived a first run on this tree,
  because the pre-trade test's random stream had changed with icebergs and
  no longer reached the instrument table's bound; the test now sends a
  quarter of its out-of-range instruments to the first index past the
  table, and kills it. Of the 75, 69 were killed, 4 are proved equivalent (M013, M020,
  M038, M064) and 2 are waived with their reasons in the Mutants document:
  M007 (the sequencer's rank offset, which keeps the order of every rank for
  up to 16 gateways) and M018 (the transmitter's half select, a permutation
  of the counter RAM that no port shows). Neither waived row is proved,
  because the two designs hold different register or RAM contents. The proof
  of M064 rests on the rule that no order read from a chain carries the
  number of the mass cancel being walked, which the system keeps but the
  walker's ports do not.
