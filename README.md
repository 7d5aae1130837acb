# Lawsonite-ME

Lawsonite-ME 1.0 is an exchange matching engine in synthesizable SystemVerilog,
for 2 to 16 order-entry gateways, up to 4,096 instruments and 256K resting
orders, targeted at 320 MHz on ASAP7. Normalized 64-byte order messages enter
on one 64-bit AXI4-Stream per gateway. They are sequenced fairly by timestamp,
journaled, checked against the instrument and participant tables and matched
per instrument in sequence order. Execution reports leave per gateway, market
data on a 128-bit stream and every sequenced input on a 256-bit journal.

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
[doc/design_review.rst](doc/design_review.rst). The code review of release
1.0, with the state of each finding, is
[doc/code_review.rst](doc/code_review.rst). The tools behind each step and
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
  interrupt.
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

Figures of the futures build are marked. The figures come from the merged
design unless the row says otherwise.

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | equities: 3.002 cycles a message (1,000,000 in 3,001,816 cycles), met; futures: 3.012 cycles a message (1,000,000 in 3,011,547 cycles), met; no model error in either run | `make perf` (top_throughput, top_throughput_futures) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles in both builds, met | `make test` (top_latency, top_latency_futures) |
| each fill beyond the first at most two cycles | equities: 2 cycles at the core output (match_sweep) and 2.00 at the resting orders' egress (top_fill_sweep), met; futures: 2.00 on a pro-rata level where every order gets a share (top_prorata_sweep), 2.00 at the core output (match_prorata_whole) and at the resting orders' egress (top_fill_sweep_futures) on levels of several orders taken whole, met; 2.00 on a level where every share is zero (top_prorata_zero_shares), met; sweeps across levels taken whole into a level taken in part 2.00 with levels of 40 orders ahead (match_prorata_mixed_deep) and of 200 (top_prorata_mixed), met, and 2.30 (every share zero) and 3.23 (every order a share) with levels of 8 orders ahead (match_prorata_mixed), missed | `make test` |
| auction uncross within 200 cycles plus two per occupied level | 8,247 cycles for 4,096 levels (limit 8,392), 253 for 100 levels (limit 400), 60 for 289 levels beside traffic on seven other instruments (limit 778), both builds, met | `make perf` (4,096 levels: top_auction_levels_max, top_auction_levels_max_futures), `make test` (top_auction_levels_1, _100, top_auction_busy) |
| mass cancel of 5,000 orders on an idle engine, at most 2.00 cycles an order between its two acks | participant mass cancel 2.002 in both builds (10,011 cycles), disconnect walk of four participants 2.002 in both builds (10,011 cycles); missed | `make test` (top_mass_alone, top_disconnect_alone and their futures twins) |
| participant mass cancel of 5,000 orders over 64 instruments beside the throughput mix: walker at most 4.00 cycles an order, other messages at most 8.00 cycles a message | walker 3.56, other messages 6.08 (top_mass_walk, from the ports); walker 3.39, other messages 5.92 (top_mass_rate); met | `make test`, `make perf` |
| INSTR_CANCEL of 5,000 orders beside the mix on other instruments, the same limits | 3.27 cycles an order, other messages 5.08 cycles a message; met | `make test` (top_mass_instr) |
| 90% of lines and branches | 96.4% of lines (4,449 of 4,617) and 96.2% of branches (1,349 of 1,402), met; every cover point bin of the test plan reached | `make coverage` |
| 320 MHz on ASAP7, full size | equities on the present design: 1,163,109 cells, 300,182 registers, 1,199 macros, area 2,515,939 um2, +64 ps on the synthesis tool's layout estimate, -1,772 ps with an ideal clock (a report egress); `lme_match` alone -1,196 ps with an ideal clock (earlier); futures not synthesized again (earlier -1,796 ps); no layout of either build; missed | `make synth SYNTH_RUNS=equities` |
| top-level test of the netlist | the synthesized netlists of both reduced builds (design before the mass-cancel arbitration) ran the smoke test from unknown values and passed, with every control output known after reset | the X check command of `make pnr`, run by hand on the synthesis step's netlists |
| routed, no DRC, no negative slack at WC and BC, equivalent | at reduced size under the port clock of the Implementation document: `lme_seq` met (hold +67.86 ps WC, +2.84 ps BC; setup +298.80 ps WC), `lme_journal` (hold +73.31 and +7.33 ps), `lme_regs` (+66.45, +9.67) and `lme_freelist` (+78.21, +9.97) met, each routed with no DRC, equivalent and through the X check; `lme_match` not laid out again (last: hold -6 ps at BC, equivalence not finished); the equities build (634,105 cells) stopped after global placement for time, the futures build not run; missed | `make pnr` |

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
cores, it is kept under about 200 minutes of processor time, and these checks
are left out of it and run by hand:

* `make perf`, the lists of `dv/perf.d`:
  * the one-million-message throughput runs (top_throughput,
    top_throughput_futures) and random run (top_random_million)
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
  * the futures disconnect walk on an idle engine
    (top_disconnect_alone_futures, a known issue)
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
the replays at the other points, the equities twins of the futures replays
with top_replay_fut, and top_disconnect_alone with top_mass_alone_futures.

## Known issues

The failing tests are in `dv/known_issues.list`, each with its reason.

* In the futures build a level taken in part that needs shares waits for the
  allocation unit's count pass, sum pass and divider, about 2N + 42 cycles for
  N orders, before its first fill, less what the count pass ran beside the
  fills of the levels ahead, which are at most two levels because the walk
  queue holds three. A sweep across levels of 8 orders taken whole into a
  level taken in part therefore costs 2.30 cycles a fill when every share of
  that level is zero and 3.23 when every order gets a share
  (match_prorata_mixed); with levels of 40 orders ahead both take 2.00. An
  aggressor with a self-trade group requests its level only when it reaches
  it. Two aggressors allocate at once (top_prorata_two_books), and a third
  waits for a unit. Each unit keeps a full mirror of the order quantities,
  groups and links. The first fill on a level of 100 orders that needs shares
  leaves 247 cycles after the aggressor's ack (top_prorata_first_fill).
* A mass cancel on an idle engine takes 2.002 cycles an order between its two
  acks (top_mass_alone, 10,011 cycles for 5,000 orders), against at most
  2.00. A walker cancel costs two core steps and a two-beat level record, so
  the cancels enter the dispatcher two cycles apart, and 13 cycles of latency
  at the two ends come on top: five from the take to the first cancel and
  eight from the last cancel to its done, in whose cycle the closing ack is
  taken. The closing ack cannot leave earlier, because its count leaves out
  the cancels whose order had already gone, which the core reports only with
  the done. A disconnect walk overlaps its home-table scan and the start of
  each participant with the walk, and takes the same 10,011 cycles for four
  participants (top_disconnect_alone). Both builds give the same figures.
* The one-million-message random run with mass cancels (`make perf`,
  top_random_million) runs to its end on the bounded testbench (1,000,048
  journal records, no error while the traffic ran) but then fails with 256
  model errors, which say that the walks of the last two mass cancels never
  reached some orders. The likely cause is the testbench's end-of-run drain,
  which takes 400 quiet cycles as the end, while a walk of one instrument
  can step silently over a long chain of the participant's other orders.
  This is not confirmed. The run peaked at 3.58 GB, and the testbench's
  memory still grows by about 0.23 GB for every 100,000 messages, for a
  reason not found. It was run before the mass-cancel arbitration was
  merged.
* A replay fault's comparison takes the engine's records of a walk still
  running at the fault from the outputs and checks them for legality, as the
  walker's place is timing-dependent. A PART_CONFIG sequenced after the fault
  can in the same way send a report of an earlier cause to a new home gateway
  in the live run only. The comparison does not allow for that, and no test
  provokes it.
* A CHECKPOINT taken while a mass cancel is walked holds the cancels made
  before its take. No output shows that point, so such hashes are judged by
  replay only.
* The auction walk serves one instrument at a time, so uncrosses that start
  together run one after another. No test times several together.
* Verilator runs the directed top-level tests of both builds through
  `make test-verilator`, outside CI. top_disconnect and
  top_reset_mid used to fail there because Verilator orders a signed
  associative array key as unsigned, which put the model's negative prices
  above the positive ones. The model now keys its books by the price with the
  sign bit inverted, and both tests pass in Verilator. Of the 94 tests of
  `make test-verilator`, 92 ran and passed (top_mass_reuse from the runner's
  binary by hand). The other two, top_store_full_futures and top_mass_walk,
  were run later on the merged design and pass (`make test-verilator
  TESTS=...`). top_mass_walk took 1,983 s of its 3,000 s wall-clock limit on
  a machine shared with other runs, so a busier machine can end it at that
  limit.
* auction_small_ties fails in Verilator and passes in the simulator. Its
  closing check asks for a book with volume above 32 bits, and with 95% small
  quantities such a book depends on the random stream, which differs between
  the two simulators for the same seed. It is left out of the coverage run.
* Timing: the matching core misses 320 MHz at full size by 1,196 ps with an
  ideal clock, on the issue path to the order store's read address. This is
  the second attempt at this clock, after the RAM wrapper's write stage
  (-2,020 ps before). At reduced size the ports of a laid-out block are now
  timed against a virtual clock at the block's own clock-tree delay, and
  `lme_seq`, `lme_journal`, `lme_regs` and `lme_freelist` pass layout with
  it. `lme_match` was not laid out again (last: hold -6 ps at BC, equivalence
  not finished). The reduced builds miss the synthesis estimate in
  `lme_pretrade` (equities by 73 ps at 634,105 cells, futures by 7 ps at
  677,291 cells). The equities layout was stopped after global placement for
  time, and the futures build was not laid out. The netlists of both reduced
  builds pass the top-level smoke test. At full size the equities build meets
  the synthesis estimate (+64 ps) and the futures build was not synthesized
  again.
* CI's processor time: the merged design's .ci/run passed (581 passed, 0
  failed) in 42 minutes on 8 cores and used 217.2 CPU-minutes, above the
  budget of about 200 for a two-core machine. The runs of one parameter set
  of the engine now share the simulator's compile, the coverage run builds
  Verilator's run-time library once, and five futures twins moved to
  `make perf` (test plan, Processor time of CI). `make test` then
  used 90.1 CPU-minutes (129.9 before) and `make coverage` 54.9 (65.5
  before). With the other steps as before, .ci/run comes to about 167
  CPU-minutes, an estimate, since it was not run. Each top-level coverage
  build still costs about 500 s of compile, because Verilator inlines
  the testbench's tasks at every call.
* `lme_match_exec` holds 769 lines, above the style's limit of about 600
  lines of logic. It was not split, as the pro-rata and mass-cancel changes
  were made in the core at the same time.
* The pro-rata build carries two allocation units with a full mirror each,
  96 memory macros at the futures size instead of 48.
* On the merged design's CI run the mutant table held 71 rows: 65 killed, 4
  proved equivalent (M013, M020, M038, M064) and 2 waived, with reasons in
  doc/mutants.rst (`make mutants`). The walker's rewrite for the overlapped
  disconnect took away the line of M032, and its three new rows M075 to
  M077 are killed (`make mutants IDS=M075,M076,M077`), while M064 is still
  proved.
  On the first CI run of the merged design two rows failed: M028 ended at
  the runner's wall-clock limit, because the matching core's testbench went
  on printing an assertion failure every cycle up to its cycle watchdog, and
  M054's line had moved. A failing simulation now ends at its hundredth
  error, M054 follows its line, and both are killed (`make mutants`).
  The proof of M064 rests on the rule that no order read from a chain carries
  the number of the mass cancel being walked, which the system keeps but the
  walker's ports do not.
