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
refresh, stop and stop-limit orders with triggering, and exact level totals
past 32 bits.

```
                                                                            +------------------- core domain (one advance enable) -------------------+
 gateway rx[i] --> ingress[i] ---> sequencer ---> handle -----> pre-trade --+-> dispatcher ---> matching core ---> event generator ---> egress[i] ---+--> gateway tx[i]
  64b AXI-S       (parse, rate,    (hold-back,    allocator     (tables,    |   (pending        (contexts, step      (routing by home)                |    64b AXI-S
 link up[i] ----> rejects,         merge, seq#)   (free list)   dividers)   |    buffer)         pipeline, book)  -> market data tx -----------------+--> md 128b AXI-S
                  marker)              ^              ^                     |   chain unit and mass-cancel walker   journal tap ----------------------+--> journal 256b AXI-S
 AXI4-Lite --> register file --> admin commands       |                     +-------------------------------------------------------------------------+
 replay 256b AXI-S --> replay reader -----------------+ (replaces the sequencer in replay mode)
```

## Builds

Two parameter sets of one top, `lme_top` (`rtl/builds.mk`):

| build | allocation | gateways | instruments | orders | levels | ladder |
|---|---|---|---|---|---|---|
| equities | price-time | 8 | 512 | 65,536 | 16,384 | 2,048 ticks |
| futures | pro-rata | 16 | 128 | 32,768 | 8,192 | 2,048 ticks |

## Features

* Ingress per gateway with message assembly, every field check, timestamp
  checks, a rate limit per participant and the disconnect marker.
* Fair sequencing by timestamp through SRAM hold-back queues, with the late
  rule and gap-free sequence numbers.
* Handle allocation from a hierarchical free bitmap, with replay claims.
* Pre-trade instrument, participant and phase tables with the tick, lot,
  ladder, band and maximum quantity checks, and admin commands in sequence
  order.
* Matching per instrument: limit and market orders with protection, IOC, FOK,
  cancel and replace with the priority rule, self-trade prevention in three
  modes, reference moves with purge, expiry at close, snapshots and
  instrument mass cancel.
* Price-time allocation in the equities build, and pro-rata allocation in the
  futures build with a top order, minimum allocation and two allocation units.
* Exact level totals and shown aggregates, up to NUM_ORDERS orders of
  2^32 - 1 lots at one price, with a wide form of the level records in market
  data past 32 bits.
* Iceberg orders with hidden refresh.
* Stop and stop-limit orders, triggered by the last price in cascades.
* Opening and closing call auctions.
* Participant mass cancel and cancel on disconnect by the mass-cancel walker.
* Execution reports per gateway, market data with per-instrument sequence
  numbers and a journal of every sequenced input.
* Replay mode, in which a live run's journal replayed from reset gives
  byte-identical reports and market data and the same state hashes.
* A state hash per instrument, with checkpoints.
* An AXI4-Lite register file with admin commands, table readout, counters and
  an interrupt (register header `include/lme_regs.h`).
* Proofs (`make formal`) of the sequencer's merge order at every depth by
  k-induction with 4 gateways and HOLD_DEPTH 4, and to depth 24 with 2
  gateways, of the handle allocator's uniqueness at every depth, of the
  pro-rata unit's refresh at the head of a level to depth 26 with 2 orders,
  and of the register file's write channel at every depth: every write
  answered within a bound during replay, a CMD write refused exactly when
  the immediate queue is full in replay, a TBL_INDEX write answered only
  once TBL_DATA holds its entry, with one load for each write, and
  CTRL.REPLAY set only from IDLE and cleared by a CTRL write at any time
  (the register file's proof assumes pre-trade's table read of one or two
  cycles, which simulation checks).

The ports and registers are specified in the
[interface specification](doc/interface.rst). Each unit has its own document
in `doc/`, and the tests are planned in the [test plan](doc/verification.rst).
The [build and verification flow](doc/flow.rst) gives the make steps, and
[Implementation](doc/implementation.rst) gives synthesis and layout. The
design reviews and the code review, with the state of each finding, are
tabled in [Design review](doc/design_review.rst) and
[Code review](doc/code_review.rst).

## Measured results

Figures of the futures build are marked. Every figure names the make target
that measured it. The synthesis, layout and netlist-test rows were measured
on this tree, with the layout flow mends. The throughput rows were measured
on the tree before, with the TBL_INDEX write answered once its entry is
loaded, and the coverage row in this tree's `.ci/run`. This tree changes the
RTL there only in the pro-rata allocation unit's emitter and share dividers,
whose new forms were each proved equal to the old one, module by module. The INSTR_CANCEL row is of the tree with the sequencing and idle
mends, the pro-rata fill and first-fill rows of the tree with exact level
totals, the rows of stop orders of the tree with stop orders, the iceberg
rows of the tree with iceberg orders before stops, and the other rows of the
final design of release 1.1. `make test` checks every judged figure again in
each `.ci/run`. `make perf` ran the two one-million-message throughput runs
on the tree before, with the same cycle counts as on the two trees before it, the two
long register bus runs on the tree before, and the INSTR_CANCEL runs on the tree
with the sequencing and idle mends. The other runs of `make perf` were not run again.
The two smallest points have two gateways and one instrument. There the
iceberg sweeps print their fill cost without judging it, because one port
cannot carry a report every two cycles, and the lone iceberg case checks only
its fills.

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | equities 3.002 cycles a message (1,000,000 in 3,001,796 cycles), futures 3.003 (1,000,000 in 3,003,439 cycles), no model error in either run; met. With every day limit order and replace of a mix of ten times the quantities an iceberg: 3.122 and 3.129 (100,000 messages, on the tree with iceberg orders), printed and not judged | `make perf` (top_throughput, top_throughput_futures, top_iceberg_throughput\*) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles in both builds; met | `make test` (top_latency, top_latency_futures) |
| each fill beyond the first at most two cycles | equities: 2 cycles at the core output (match_sweep) and 2.00 at the resting orders' egress (top_fill_sweep); futures: 2.00 on a pro-rata level where every order gets a share (top_prorata_sweep), on levels of several orders taken whole at the core output (match_prorata_whole) and at the resting orders' egress (top_fill_sweep_futures), on a level where every share is zero (top_prorata_zero_shares), and on sweeps across levels of 8 (match_prorata_mixed, 2.00 when every share is zero and 2.00 when every order gets one, largest gap 2), 40 (match_prorata_mixed_deep) and 200 orders (top_prorata_mixed) taken whole into a level taken in part; met | `make test` |
| the same, over the one-million-message mix, printed and not judged | at the resting orders' egress, over the spans of an aggressor's fill reports with no output of another cause between: equities 2.31 cycles a fill beyond the first (4,095 fills), futures 2.38 (2,142 fills); over all resting fill reports, which the six-beat reports and the port queues stretch: 5.61 and 6.99 | `make perf` (top_throughput, top_throughput_futures) |
| first fill on a 100-order level that needs shares, reported | 123 cycles from the aggressor's start at the core to its first fill (match_prorata_shares, 252 before the count pass was skipped) and 118 from its ack at the top in the futures build and its smallest point (top_prorata_first_fill and top_prorata_first_fill_small, 247 before); 4 from the ack when the level is taken whole | `make test` (match_prorata_shares, top_prorata_first_fill, top_prorata_first_fill_small) |
| auction uncross within 200 cycles plus two per occupied level | 8,247 cycles for 4,096 levels in both builds (limit 8,392), 253 cycles for 100 levels (limit 400), 26 cycles for 283 levels beside traffic on seven other instruments (limit 766) and 65 for 282 levels in the futures build (limit 764); met | `make perf` (top_auction_levels_max, top_auction_levels_max_futures), `make test` (top_auction_levels_100, top_auction_busy) |
| mass cancel of 5,000 orders on an idle engine, at most 2.00 cycles an order from the walk's first cancel to its last | participant mass cancel and disconnect walk of four participants: 2.000 cycles an order (9,998 cycles from the first level record to the 5,000th) in both builds; met. The 10,011 cycles between the request's ack and its closing ack are reported as latency | `make test` (top_mass_alone, top_mass_alone_futures, top_disconnect_alone), `make perf` (top_disconnect_alone_futures) |
| participant mass cancel of 5,000 orders over 64 instruments beside the throughput mix: walker at most 4.00 cycles an order, other messages at most 8.00 cycles a message | walker 3.56 cycles an order, other messages 6.08 cycles a message (top_mass_walk, from the ports); walker 3.39, other messages 5.92 (top_mass_rate, inside the engine); met | `make test`, `make perf` |
| INSTR_CANCEL of 5,000 orders beside the mix on other instruments, the same limits, and alone at most 2.00 cycles an order | orders spread over every gateway: 3.27 cycles an order, other messages 5.08 cycles a message, met; alone 2.001, missed by one gap of 8 cycles where the walk turns to the other side of the book. Orders all of one gateway, whose report stream carries one cancel every six cycles: beside the mix 5.414 and 9.685 (futures 5.157 and 9.803), alone 4.763 in both builds; missed (Known issues) | `make test` (top_mass_instr, top_mass_instr_one_idle), `make perf` (top_mass_instr_one\*, top_mass_instr_idle\*) |
| each fill beyond the first at most two cycles, with icebergs | a sweep of 500 orders, four in five icebergs of 50 shown 5, through refreshes and the hidden pass (900 fills): 2.00 cycles a fill beyond the first at the equities, 16-gateway, futures and largest futures points; the pro-rata build's sweep of a level of 500 icebergs taken whole and then in its hidden pass (1,000 fills): 2.00 at the futures and largest futures points; met | `make test` (top_iceberg_sweep\*, top_iceberg_prorata\*) |
| ack within 64 cycles of the last ingress beat, W = 0, for another instrument's orders while a buy of 1,000,000 takes a lone iceberg of 1,000,000 with D = 1 (design review row L1) | two fills (1 and 999,999); 40 orders of another instrument acked in at most 41 cycles, each no later than beside a plain sell, at the equities, 16-gateway, futures and largest futures points; met | `make test` (top_iceberg_lone\*) |
| auction uncross within 200 cycles plus two per occupied level, with icebergs | a book with 32 icebergs at the cut level and icebergs at every third level: 671 cycles for 300 levels (limit 800) at the equities, 16-gateway and futures points, 263 and 267 for 100 levels (limit 400), 8,263 for 4,096 levels (limit 8,392); met | `make test` (top_iceberg_uncross\*), `make perf` (top_iceberg_uncross_futures_large) |
| stop orders: a triggered stop's steps, printed and not judged against the architecture's budget of one remove step | 3 steps of its own (lookup, level record, trigger) before the steps of the order it becomes, and a fourth when its bitmap word empties; 13 steps for an operation that triggers a stop, against 4 for the operation alone and 6 for the stop's market order alone; an operation that triggers nothing takes the same steps as without stops (judged exactly for nine operations); missed against the budget | `make test` (match_stop_steps) |
| the random mix with stops (20% of new orders) and icebergs (20%), no gaps and every output ready, printed and not judged | equities 3.036 cycles a message (20,000 in 60,726 cycles), futures 3.818 (20,000 in 76,363 cycles), no model error | `make perf` (top_stop_random_rate, top_stop_random_rate_futures) |
| 90% of lines and branches | on this tree, the whole coverage list (unit tests and the top-level tests of both builds) in the last `.ci/run`: 98.5% of lines (5,426 of 5,511) and 98.4% of branches (1,651 of 1,678), every bin of the eight cover points of the test plan reached, top_iceberg_event at the top included, 156 checks passed (146 tests) and none failed; met | `make coverage` |
| 320 MHz on ASAP7, full size | plain `make synth` on this tree: equities build 1,403,371 cells, +27 ps by the synthesis tool's layout estimate (latest path from the order store's macro read to the core's market data register), -300.72 ps with an ideal clock; futures build 2,188,389 cells, +72 ps by the estimate (from pre-trade's instrument table read into the unit that works out the REF and TICK arguments of an admin command), -198.85 ps with an ideal clock; met by the estimate in both. On the tree before: +27 ps and -161 ps. No layout at full size. Synthesis times the memory macros with their typical views, so a path that starts at a macro pin is not known at the slow corner (Known issues) | `make synth` |
| layout at reduced size: routed, no DRC, no negative slack at WC and BC, equivalent | on this tree, plain `make pnr` on a clean checkout, all seven tops at once, one attempt, 7 passed and 0 failed in 160 minutes: equities WC setup +137.44 ps, hold +74.39 ps, BC +1,301.76 / +16.65 ps; futures WC +150.99 / +69.64 ps, BC +1,240.46 / +12.36 ps; `lme_match` WC +266.37 / +67.98, BC +1,501.38 / +21.49; `lme_seq` WC +254.64 / +91.06, BC +1,399.35 / +29.45; `lme_journal` WC +27.70 / +88.81, BC +1,244.30 / +24.98; `lme_regs` WC +242.98 / +82.92, BC +1,356.59 / +34.25; `lme_freelist` WC +1,312.83 / +97.16, BC +1,585.34 / +34.49. The flow's own final timing of both corners is met in every layout (lowest hold +12.31 ps, futures), every synthesis meets its layout estimate (futures +34 ps), and no layout has a route DRC, antenna, slew, capacitance or unrouted-net violation. Equivalence: equities 63 of 63 kept units proved equal to their RTL, futures 67 of 67 (the pro-rata units proved inside `lme_match`), `lme_match` 28 of 28, and every routed netlist equal to its synthesized one. Setup at WC fell from the tree before in the equities, futures and `lme_journal` layouts with the larger hold margin (Known issues). The memory macros are timed at their typical corner at both WC and BC, so setup at WC and hold at BC on paths from or to a macro pin are not known from these figures (Known issues) | `make pnr` |
| top-level test of the netlist | on this tree, in the same `make pnr`: the routed netlists of both reduced builds ran top_smoke from unknown values and passed, with every control output known after reset, and the routed `lme_regs`, `lme_freelist`, `lme_journal`, `lme_seq` and `lme_match` passed their own gate tests | the X check step of `make pnr` |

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
make perf      # long runs and target measurements of dv/perf.d, outside CI
make model     # Murphi protocol models, outside CI
make synth     # full-size synthesis of both builds
make pnr       # reduced-size layout of the units and both builds, with equivalence
```

`make synth` synthesizes both builds at their full sizes, so every unit is
synthesized inside each build. Both builds hold far more than 40,000 cells, so
`make pnr` lays them out at reduced sizes (two gateways, four instruments,
1,024 orders and levels, a ladder of 512 ticks), each whole, and also lays out
`lme_regs`, `lme_freelist`, `lme_journal`, `lme_seq` and `lme_match` alone.
Every other unit of the block diagram is laid out inside both reduced builds,
where it is proved equal to its own RTL, and the pro-rata units inside
`lme_match` of the futures build. The sizes are given in the Implementation
document, section Reduced sizes. Each target fails when any of its runs misses
a criterion, and `make pnr` judges the synthesis estimate, sign-off timing at
both corners, the flow's own final figures, routing, equivalence and the
netlist's reset check of each top.

CI runs `make ci` from `.ci/run`. The checks that CI leaves out, and the last
CI run, are given in the test plan, section CI and make perf. The tools
behind each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Known issues

Every known issue is listed, one line and a reason each, in
[Known issues](doc/known_issues.rst). The failing tests among them are named
in `dv/known_issues.list`, which the test runner reads, so they run in CI
without failing it.
