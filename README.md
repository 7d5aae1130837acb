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
| futures | pro-rata, not built: allocates by time | 16 | 128 | 32,768 | 8,192 | 2,048 ticks |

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
* Participant chains and the mass-cancel walker: participant mass cancel,
  scope one instrument, and cancel on disconnect, bounded by sequence number.
* Event generator, report egress with link-down discard, market data with
  per-instrument sequence numbers, journal output.
* AXI4-Lite register file with admin commands, table readout, counters and
  interrupt.
* Replay reader and state hash unit, each tested on its own (see the known
  issues).

## Measured results

| target of the requirements | measured | make target |
|---|---|---|
| one sequenced message every four cycles, one million messages, 64 instruments, 30% crossing | 3.00 cycles a message (1,000,000 in 3,001,829 cycles), met | `make perf` (top_throughput) |
| ack within 64 cycles of the last ingress beat, W = 0, idle engine | 41 cycles, met | `make test` (top_latency) |
| each fill beyond the first at most two cycles | 2 cycles at the core output (match_sweep) and 2.00 cycles a fill at the resting orders' egress (top_fill_sweep), met | `make test` |
| auction uncross within 200 cycles plus two per occupied level | not measured: no auction unit | |
| 320 MHz on ASAP7, full size | equities: 1,079,968 cells, 1,183 macros, +30 ps on the synthesis tool's layout estimate, -1,506 ps with an ideal clock (worst path in a report egress); futures: not synthesized again after the timing changes (earlier: +78 ps and -1,796 ps); no layout of either build | `make synth` |
| routed, no DRC, no negative slack at WC and BC, equivalent | not met: `lme_seq` (reduced size) is routed with no DRC, equivalent, setup met at both corners (+276 ps WC), but hold is -165 ps (WC) and -120 ps (BC); `lme_match` (reduced size) had not finished routing when this was recorded; the register file, handle allocator and journal tap passed under the earlier 10 ps hold uncertainty and were not laid out again | `make pnr` |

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

* Not built: pro-rata allocation (the futures build allocates by time), the
  call-auction uncross (PRE_OPEN to CONTINUOUS and CLOSING to CLOSED do not
  uncross, so a crossed call book stays crossed), and the futures parameter
  point of the top-level tests.
* The state hash unit is tested on its own but not connected to the core, and
  its registers are not in the register file.
* The replay reader is wired and tested on its own and with the journal tap,
  but no top-level replay test re-drives the engine and compares the streams.
* A participant mass cancel or disconnect sends one level record per
  cancelled order, so a long mass cancel can exceed the market-data rate.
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
  layout did not finish in time to be recorded, and its synthesis at that
  size missed the layout estimate by 93 ps.
* Timing, hold at reduced size: `lme_seq` misses hold by 165 ps (WC) and
  120 ps (BC) in `make pnr`, on paths from the input ports (minimum input
  delay 20 ps from the ideal clock edge) to flops behind a clock tree of
  about 260 ps, because the flow's hold repair stops at its buffer limit.
  The hold constraint is 50 ps and was not eased. `lme_regs`, `lme_freelist`
  and `lme_journal` passed under the earlier 10 ps hold uncertainty and were
  not laid out again.
* The shipped builds were not laid out and their netlists have not run a
  top-level test. The futures build was not synthesized again after the
  timing changes.
* The mutant table holds 30 rows: 26 killed, 2 proved equivalent, 2 waived
  (reasons in doc/mutants.rst).
