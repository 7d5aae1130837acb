=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan followed. Each finding
below is a concrete case worked through the plan. The table gives the fix that
went into the architecture and the specification, and the test or run that
covers it. A row whose test does not exist yet says so, and the README lists it
among the known issues.

First review
============

====  ====================================================  ========  ==================================================  ==========================================
no.   failing case                                          severity  fix                                                 covered by
====  ====================================================  ========  ==================================================  ==========================================
1     An order linked into its participant chain ends       high      Every order that ends is unlinked, whether it       pchain_quick_reuse, pchain_random
      without resting (reject, IOC, FOK, full fill) and                rested or not. Frees come only from the chain       (unit). The top-level test of handle
      is never unlinked. Its handle is reused by another               unit after the unlink. Links are made at the         reuse followed by a mass cancel is not
      participant and two chains merge.                                dispatcher's take.                                   written, because mass cancel is not built.
2     Instruments share level buckets. Live and replay      high      The core advances under one enable and replay        match_buckets (unit, both buckets full).
      interleave two instruments differently, so one run               takes each record at its journaled core cycle.      The replay comparison under bucket
      rejects for bucket full and the other does not.                  Two-choice hashing over two bucket RAMs.            pressure is not written yet.
3     Replay is not byte-identical: sweeps on two           high      Core-cycle determinism as in 2. Ingress rejects     replay_roundtrip (journal into replay
      instruments interleave differently, and ingress                  are sequenced, journaled and reported by the        reader). A top-level replay of every
      rejects were not journaled.                                      event generator.                                    stream is not written yet.
4     Four-message hold-back FIFOs mark a burst late and    high      SRAM hold-back queue of HOLD_DEPTH (512) per        seq_burst (unit, line-rate burst at
      let a larger timestamp pass.                                     port. The merge holds only head keys.               W = 10 us, nothing late).
5     Pro-rata spends a step on every order of a level,     high      The allocation unit scans the level from a          Not covered: pro-rata is not built.
      zero shares included.                                            mirror at one order per cycle and the core steps
                                                                       only on orders that receive quantity.
6     With W = 0, a message that enters at time T is not    high      Late if arrival + D > timestamp + W, with D =       seq_edge, seq_edge_sixteen (unit),
      late, but a larger key from another port was                     SEQ_D_NS. A port whose head key is not yet in       the bounded proof in formal/lme_seq.sby.
      already released.                                               the compare blocks every release.
7     A four-deep follow-on queue per context stalls the    high      A pending buffer in SRAM with a linked queue per    dispatch_many_instr, dispatch_full (unit).
      dispatcher for every instrument.                                 instrument. The dispatcher stops only when it is    The top-level test with a 5,000-order mass
                                                                       full.                                               cancel is not written (no mass cancel).
8     A circular ladder whose base sits inside a word       high      The ladder base moves only in whole 64-tick words.  pretrade_random (unit, reference moves).
      hides the true best bid.                                                                                             top_ref_purge needs the purge, which the
                                                                                                                           core does not build yet.
9     A disconnected gateway's reports fill its buffer      high      Reports of a down link are discarded and counted.   out_link (unit). top_disconnect needs the
      and stall the engine. Held orders are released                   The disconnect marker queues behind the port's      walker, which is not built.
      after the cancel-on-disconnect and rest.                         held messages.
10    Mass cancel sequenced order by order falls below      high      One journal record per request. The walker runs     Not covered: the walker is not built.
      one order every two cycles.                                      in the core domain.
11    An aggressor's reports and market data exceed the     high      SRAM report buffers per gateway. One trade record   out_worst, out_rate (unit). top_fill_sweep
      output streams and stall everything.                             per aggressor and level carrying the level's new    measures at the egress only.
                                                                       state.
12    The auction walk shares round-robin steps and         medium    The uncrossing context has priority.                Not covered: the auction unit is not built.
      misses its target.
====  ====================================================  ========  ==================================================  ==========================================

Second review
=============

====  ====================================================  ========  ==================================================  ==========================================
no.   failing case                                          severity  fix                                                 covered by
====  ====================================================  ========  ==================================================  ==========================================
1     Two aggressors whose resting orders all have even     high      The pseudo-dual-port wrapper raises a hold when     common_ram_pdp (unit, even-bank pattern),
      indexes keep one bank busy with reads, so buffered               its write buffer nears full, and the core stops     match_even_hold (core).
      writes never drain and a fill is lost.                           issuing steps while the RAMs drain. The hold is
                                                                       core-domain state, so replay repeats it.
2     Order records survive reset, so a stale handle        high      Every order record has a live bit, cleared by the   match_directed (unit). The top-level
      passes the tag check and frees another order's                   init sweep and when the order ends. A cancel or     reset test does not yet send an old
      index.                                                           replace of a record that is not live is rejected.   handle after reset.
3     A disconnect walk reaches orders entered after the    high      The mass-cancel rule in the specification: orders   Not covered: the walker is not built. The
      gateway reconnected and cancels them.                            sequenced after the request are never cancelled.    chain unit keeps each order's sequence
                                                                       The chain unit keeps each order's sequence number.  number for it.
4     A timestamp far in the future blocks its port and     high      Ingress rejects a timestamp more than               ingress_basic (unit), top_ingress_rejects.
      the disconnect marker behind it.                                 TS_AHEAD_MAX_NS ahead of the time input with
                                                                       TS_AHEAD and leaves the port's last timestamp.
5     Home-gateway changes steer reports and disconnect     high      PART_CONFIG is a sequenced admin command. The       Not covered by a test that changes the
      walks but are not journaled.                                     event generator and pre-trade keep copies written   home gateway under traffic.
                                                                       in sequence order. Ingress keeps its own copy.
6     Mass-cancel confirmations exceed a gateway's egress   high      Mass cancels send no per-order report, only an      Not covered: mass cancel is not built.
      rate, and level records per cancel exceed the                    ack at the take and one at the end. Level records   The market-data rate of a long mass
      market-data stream.                                              are still one per order, so the market-data part    cancel stays open.
                                                                       is open.
====  ====================================================  ========  ==================================================  ==========================================
