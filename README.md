# Lawsonite-ME

Lawsonite-ME is an exchange matching engine in synthesizable SystemVerilog,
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
[doc/design_review.rst](doc/design_review.rst). The tools behind each step and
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
and 16-gateway points.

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
  rest in time order and the three self-trade modes within a level. The
  allocation unit scans each level from its own mirror of the order store, so
  the core spends a step only on orders that receive quantity or a self-trade
  cancel (doc/alloc.rst). It is tested on its own and in the matching core;
  at the top, the futures build runs only the auction tests.
* Participant chains and the mass-cancel walker: participant mass cancel,
  scope one instrument, and cancel on disconnect, bounded by sequence number.
* Event generator, report egress with link-down discard, market data with
  per-instrument sequence numbers, journal output.
* AXI4-Lite register file with admin commands, table readout, counters and
  interrupt.
* State hash per instrument, updated by the core at its own step rate, with
  checkpoints and the HASH_INSTR, HASH_LO, HASH_HI and HASH_EPOCH registers.
* Replay reader, tested on its own (see the known issues).

## Measured results

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | 3.00 cycles a message (1,000,000 in 3,001,829 cycles), met | `make perf` (top_throughput) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles, met | `make test` (top_latency) |
| each fill beyond the first at most two cycles | 2 cycles at the core output (match_sweep) and 2.00 cycles a fill at the resting orders' egress (top_fill_sweep), met; pro-rata build: 2 cycles at the core output on a level where every order gets a share (match_prorata_shares) and across single-order levels (match_prorata_sweep), met | `make test` |
| auction uncross within 200 cycles plus two per occupied level | at the top, from the take of the phase command to the first beat of the auction record: 8,247 cycles for 4,096 levels crossed over the whole ladder (limit 8,392), 253 for 100 levels all in the crossed range (limit 400), 60 for 289 levels beside random traffic on seven other instruments (limit 778), in both builds, met; at the core, 202 levels in 458 cycles | `make test` (top_auction_levels_*, top_auction_busy; match_auction_deep) |
| mass cancel at one order every two cycles, beside the other participants' messages at one every four cycles (5,000 resting orders, 64 instruments) | walker 2.21 cycles an order to the closing acknowledgement, other messages 19.83 cycles a message during the walk, both missed | `make perf` (top_mass_rate) |
| 320 MHz on ASAP7, full size | equities: 1,079,968 cells, 1,183 macros, +30 ps on the synthesis tool's layout estimate, -1,506 ps with an ideal clock (worst path in a report egress); futures: not synthesized again after the timing changes (earlier: +78 ps and -1,796 ps); measured before the auction unit and pro-rata allocation were merged; no layout of either build | `make synth` |
| routed, no DRC, no negative slack at WC and BC, equivalent | not met: `lme_seq` (reduced size) is routed with no DRC, equivalent, setup met at both corners (+276 ps WC), but hold is -165 ps (WC) and -120 ps (BC); `lme_match` (reduced size) is routed with no DRC, meets setup at both corners, and hold at WC (+6.16 ps) but not at BC (-6.13 ps), with its equivalence check not finished when this was recorded; the register file, handle allocator and journal tap passed under the earlier 10 ps hold uncertainty and were not laid out again | `make pnr` |

## Running

```
make lint      # Verilator -Wall and slang on both builds and every unit top
make elab      # synthesis lint: no latches, loops, undriven or multiply driven nets
make test      # unit and top-level tests in the simulator (SIM=verilator for Verilator)
make mutants   # the mutant table
make ci        # lint, test, elab and mutants, the command CI runs (.ci/run)
make perf      # one-million-message throughput run, outside CI
make model     # Murphi protocol models, outside CI
make formal    # SymbiYosys proofs
make synth     # full-size synthesis of both builds
make pnr       # reduced-size layout, unit by unit, with equivalence
```

## Known issues

* Not built: the futures parameter point of the top-level tests outside the
  auction tests, so pro-rata allocation is tested only by its unit tests and
  the matching core's tests in the pro-rata build.
* The auction walk serves one instrument at a time, so an uncross that starts
  while another instrument's runs waits for it. The top-level tests time one
  uncross at a time, never several together.
* top_auction_busy_futures and top_random_phases_futures fail: the futures
  build allocates continuous fills pro rata and the top-level reference model
  by time. They are in `dv/known_issues.list`.
* In Verilator 5.052 the top-level reference model orders a book with
  negative prices wrongly, because an associative array indexed by a signed
  64-bit price there puts negative keys after positive ones. Top-level tests
  are judged in the simulator. Only model_selftest was run in Verilator.
* The pro-rata allocation unit serves one aggressor at a time, so a second
  context that reaches a level of several orders waits until the first
  aggressor's walk ends. Before its first fill on such a level an aggressor
  waits for two scans of the level (440 cycles for 200 orders, prorata_cost).
* The matching core with the pro-rata changes has not been synthesized. The
  fill step's allocation adds a two-way select to the execute stage, which
  already misses the clock. `lme_match_exec` holds 707 lines that are neither
  blank nor comments (653 before the pro-rata hooks, 672 with them, and 35
  more for the auction's hooks), above the style's limit of about 600.
* The replay reader is wired and tested on its own and with the journal tap,
  but no top-level replay test re-drives the engine and compares the streams.
* A mass cancel beside other traffic misses both rates (see the measured
  results). A walker cancel takes two core steps and sends a two-beat level
  record, so a walk at one order every two cycles uses every step of the core
  and nearly every beat of the market-data stream, and the other messages wait.
  Letting the dispatcher take messages ahead of walker cancels gave 5.90 cycles
  an order and 4.03 cycles a message, and broke the walker's own rate test, so
  it was not kept.
* A CHECKPOINT taken while a mass cancel is being walked holds the orders the
  walker reached before its take. No output shows that point, so a model can
  judge such a checkpoint's hashes only by replay, not from the streams.
* Four random top-level tests with participant mass cancels (top_random_s1,
  s2, s3 and small) fail on a limit of the reference model, which cannot
  foresee when the walker reaches each order. Their variants without mass
  cancels pass. They are in `dv/known_issues.list`.
* Coverage is not measured (`make coverage` fails), and the formal proofs are
  not in CI. The sequencer's ordering proof is bounded (depth 24); the
  allocator's uniqueness proof is unbounded at 32 orders.
* Timing, matching core: at full size it meets the synthesis tool's layout
  estimate (+42 ps) but misses by 1,196 ps with an ideal clock
  (`make synth SYNTH_RUNS=lme_match`), on the issue path from the execute
  context index to the order store's read address, which ends in one gate
  driving 64 macro address pins. This is the second attempt at this clock
  for that step, after the write stage of the RAM wrapper took the execute
  stage's writes off the macro pins (-2,020 ps before). Its reduced-size
  layout is routed with no DRC and meets setup at both corners, but misses
  hold at BC by 6.13 ps, its equivalence check had not finished when this
  was recorded, and its synthesis at that size missed the layout estimate
  by 93 ps.
* Timing, hold at reduced size: `lme_seq` misses hold by 165 ps (WC) and
  120 ps (BC) in `make pnr`, on paths from the input ports (minimum input
  delay 20 ps from the ideal clock edge) to flops behind a clock tree of
  about 260 ps, because the flow's hold repair stops at its buffer limit.
  The hold constraint is 50 ps and was not eased. `lme_regs`, `lme_freelist`
  and `lme_journal` passed under the earlier 10 ps hold uncertainty and were
  not laid out again.
* With the auction unit and before the pro-rata changes, `make synth
  SYNTH_RUNS=lme_match` gave +61 ps on the layout estimate and -1,362 ps with
  an ideal clock, on a path from the execute stage's context index to the
  order store's read address. The figures above were measured before the
  auction unit and pro-rata allocation were merged.
* The shipped builds were not laid out and their netlists have not run a
  top-level test. The futures build was not synthesized again after the
  timing changes.
* The mutant table holds 30 rows: 26 killed, 2 proved equivalent, 2 waived
  (reasons in doc/mutants.rst). Ten rows of the auction unit were added
  (M038 to M047): nine are killed, and M038 survives. It changes a reset value
  that is overwritten before an auction starts, and no equivalence proof has
  been written, so `make mutants` fails on it.
