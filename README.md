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
  rest in time order and the three self-trade modes within a level. The
  allocation unit scans each level from its own mirror of the order store, so
  the core spends a step only on orders that receive quantity or a self-trade
  cancel (doc/alloc.rst). It is tested on its own, in the matching core and at
  the top level on the futures build.
* Participant chains and the mass-cancel walker: participant mass cancel,
  scope one instrument, and cancel on disconnect, bounded by sequence number.
* Event generator, report egress with link-down discard, market data with
  per-instrument sequence numbers, journal output.
* AXI4-Lite register file with admin commands, table readout, counters and
  interrupt.
* State hash per instrument, updated by the core at its own step rate, with
  checkpoints and the HASH_INSTR, HASH_LO, HASH_HI and HASH_EPOCH registers.
* Replay reader and replay mode: a live run's journal replayed from reset
  gives byte-identical reports and market data and the same state hashes, at
  both builds and three points (`dv/tests.d/top_replay.list`).

## Measured results

Figures of the futures build are marked. The throughput runs and synthesis
were not repeated after the auction unit, pro-rata allocation and the state
hash were merged; the other figures come from the merged design.

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | equities: 3.00 cycles a message (1,000,000 in 3,001,829 cycles), met; futures: 5.332 cycles a message, missed | `make perf` (top_throughput, top_throughput_futures) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles in both builds, met | `make test` (top_latency, top_latency_futures) |
| each fill beyond the first at most two cycles | equities: 2 cycles at the core output (match_sweep) and 2.00 at the resting orders' egress (top_fill_sweep), met; futures: 2.00 on a pro-rata level where every order gets a share (top_prorata_sweep), met, and 2.53 (match_prorata_whole) to 2.57 (top_fill_sweep_futures) on levels of several orders taken whole, missed | `make test` |
| auction uncross within 200 cycles plus two per occupied level | 8,247 cycles for 4,096 levels (limit 8,392), 253 for 100 levels (limit 400), 60 for 289 levels beside traffic on seven other instruments (limit 778), both builds, met | `make test` (top_auction_levels_*, top_auction_busy) |
| mass cancel at one order every two cycles beside the other participants' messages at one every four (5,000 resting orders, 64 instruments) | walker 2.21 cycles an order, other messages 19.83 cycles a message (top_mass_rate); 2.39 and 21.14 measured from the ports (top_mass_walk); missed | `make perf`, `make test` |
| 90% of lines and branches | 96.4% of lines (4,380 of 4,543) and 96.0% of branches (1,321 of 1,376), met; every cover point bin of the test plan reached | `make coverage` |
| 320 MHz on ASAP7, full size | equities: 1,079,968 cells, 1,183 macros, +30 ps on the synthesis tool's layout estimate, -1,506 ps with an ideal clock; `lme_match` alone -1,196 ps with an ideal clock; futures not synthesized again (earlier -1,796 ps); no layout of either build; missed | `make synth` |
| routed, no DRC, no negative slack at WC and BC, equivalent | `lme_seq` at reduced size routed with no DRC and equivalent, but hold -165 ps (WC) and -120 ps (BC); `lme_match` at reduced size routed with no DRC, setup met at both corners (WC +366 ps), hold +6 ps at WC and -6 ps at BC, equivalence not finished; missed | `make pnr` |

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
make perf      # one-million-message throughput run and random run with mass cancels, outside CI
make model     # Murphi protocol models, outside CI
make synth     # full-size synthesis of both builds
make pnr       # reduced-size layout, unit by unit, with equivalence
```

## Known issues

The failing tests are in `dv/known_issues.list`, each with its reason.

* The futures build misses the throughput target (5.332 cycles a message).
  The same traffic runs at about 3 cycles a message with price-time
  allocation, so the cost is in the pro-rata path.
* In the futures build a level of several orders that the aggressor takes
  whole costs 2.53 cycles a fill. The allocation unit reads every order of
  such a level twice through one mirror port, and the next level's count
  waits for the current level's fills (doc/alloc.rst). The unit also serves
  one aggressor at a time, an aggressor waits about 2N + 40 cycles before its
  first fill on a level of N orders that needs shares, and a level whose
  shares are all zero is scanned at two cycles an order, where the design
  review's fix states one.
* A mass cancel beside other traffic misses both rates. A walker cancel takes
  two core steps and a two-beat level record, so a walk at one order every two
  cycles uses every step of the core. Letting the dispatcher take messages
  ahead of walker cancels gave 5.90 cycles an order and 4.03 a message, and
  was not kept.
* The one-million-message random run with mass cancels (`make perf`,
  top_random_million) has not run to the end, because the testbench's memory
  grows with the run (841 MB at 20,000 messages, stopped at 2.8 GB).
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
  binary by hand); top_store_full_futures and
  top_mass_walk were not run in Verilator.
* auction_small_ties fails in Verilator and passes in the simulator. Its
  closing check asks for a book with volume above 32 bits, and with 95% small
  quantities such a book depends on the random stream, which differs between
  the two simulators for the same seed. It is left out of the coverage run.
* Timing: the matching core misses 320 MHz at full size by 1,196 ps with an
  ideal clock, on the issue path to the order store's read address. This is
  the second attempt at this clock, after the RAM wrapper's write stage
  (-2,020 ps before). At reduced size `lme_seq` fails hold by 165 ps because
  the layout's hold repair stops at its buffer limit, `lme_match` fails hold
  at BC by 6 ps, and its equivalence check did not finish. `lme_regs`, `lme_freelist`
  and `lme_journal` passed layout under the earlier 10 ps hold uncertainty
  only. The shipped builds were not laid out, their netlists have not run a
  top-level test, and the synthesis figures predate the auction unit and
  pro-rata allocation.
* `lme_match_exec` holds 707 lines of logic, above the style's limit of about
  600.
* The mutant table holds 44 rows: 39 killed, 3 proved equivalent (M013, M020,
  M038) and 2 waived, with reasons in doc/mutants.rst.
