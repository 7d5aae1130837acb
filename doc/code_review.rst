===========================
Code review for release 1.0
===========================

Every file of ``rtl/`` was read once for release 1.0, together with the unit
documents that describe it. Most files were read in full. ``lme_match_walk``,
``lme_match_prorata``, ``lme_alloc_prorata_scan`` and ``lme_auction_walk`` were
read for their first 140 to 220 lines and then searched for the patterns of
the second table, and ``lme_alloc_prorata_emit``, ``lme_auction_fill`` and
``lme_auction_read`` were only searched. The macro models in ``rtl/macros/``
were not reviewed. For release 1.1, ``lme_match_exec``, ``lme_match_head`` and
``lme_match_enter`` were read again in full, line by line, together with
``lme_match``, ``lme_match_pkg`` and ``lme_match_hash``, and the findings of
that reading are in the tables below. Logic lines are counted without comments, blank lines and
the assertion block.

The review was made on an older tree. Since then the execute stage of the
matching core was split into ``lme_match_exec``, ``lme_match_head`` and
``lme_match_enter``, the mass-cancel walker was rewritten and ``lme_skid`` was
removed. The new and rewritten files were not reviewed again. Each finding
below was looked up in the present tree, by searching for its text and reading
the lines, and its state is given there. Line numbers are those of the present tree, and a finding
whose lines are gone has none. Of the 98 findings of the review, 55 are fixed and 43 are
open. Two of the open ones are split into a fixed row and an open row, by file
(rpt_count, and the fixed WAYS and LANES). The reading for release 1.1 added
six findings, of which five are fixed and one is open.

Four checks found nothing wrong. ``lme_ingress`` stays below the split limit
(540 logic lines in the present tree). ``lme_ingress_slot``, ``lme_rr_arb``,
``lme_crc64``, ``lme_sweep``, ``lme_core_ctl`` and ``lme_ostore`` gave no
finding. The latencies of the Ingress and sequencer document (4 and 5 cycles)
agreed with the figures printed by ``make test
TESTS=ingress_basic,seq_latency`` at the review, and were not measured again.
The port tables of the documents Matching core and Pro-rata allocation unit
agree with the present ports of ``lme_match`` and ``lme_alloc_prorata``, and
with the ``book_rd_t`` and ``lane_entry_t`` records.

Ingress, sequencer, allocator, hash and shared blocks
=====================================================

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - fix or reason
   * - lme_ingress.sv
     - 38, 268
     - The timestamp beat is the bare number 5.
     - fixed
     - localparam TIMESTAMP_BEAT
   * - lme_ingress.sv
     - 42
     - in_flight is sized [STAGES:0] for a count of at most three.
     - fixed
     - FLIGHT_W = $clog2(STAGES + 1)
   * - lme_ingress.sv
     -
     - A comment strings two facts together with a semicolon.
     - fixed
     - a label and a sentence
   * - lme_ingress.sv
     -
     - a_queue_flags compares o_empty with !o_valid and o_full with !o_ready of
       two lme_fifo instances, which lme_fifo assigns exactly so. The assertion
       can never fail.
     - fixed
     - removed, and the four unread flags are waived with the reason
   * - lme_ingress.sv
     - 107, 437
     - s2_rate_write is a second name for s2_accept.
     - open
     - It names the use at the rate RAM and adds no logic.
   * - lme_seq.sv
     - 6, 11
     - i_hold_w is declared with the bare width [13:0].
     - fixed
     - HOLD_W_BITS, the 14-bit field of the HOLD_W register
   * - lme_seq.sv
     - 35, 36
     - QUEUE_COUNT_W repeats the default stage depths of lme_fifo_sram as bare
       numbers.
     - fixed
     - QUEUE_IN_DEPTH and QUEUE_OUT_DEPTH, passed to the FIFO by name
   * - lme_seq.sv
     - 356, 360
     - a_slot_range and a_queue_flags sit inside the port loop in the middle of
       the module.
     - fixed
     - moved to a loop in the assertion block
   * - lme_seq.sv
     - 360
     - Half of a_queue_flags (o_full implies !o_ready) holds by the FIFO's own
       assigns.
     - fixed
     - only the half that checks something is kept (full implies not empty)
   * - lme_seq.sv
     - 351
     - Half of a_immediate_flags (o_empty equals !o_valid) holds by the
       assigns of lme_fifo.
     - fixed
     - only the half on the registered full flag is kept
   * - lme_seq.sv
     -
     - Comments are joined with semicolons.
     - fixed
     - rephrased
   * - lme_seq.sv
     - 203
     - late_request is ANDed with i_rst_n so that the arbiter sees no unknown
       request before the first clock. This simulation concern costs one gate
       a port in the netlist.
     - open
     - harmless in the netlist
   * - lme_seq_merge.sv
     - 48, 49
     - unused_final_key, an XOR reduction of 68 bits, is kept only to silence
       the unused-signal warning.
     - fixed
     - a Verilator waiver with its reason on final_nxt
   * - lme_seq_merge.sv
     -
     - A comment is joined with semicolons.
     - fixed
     - rephrased
   * - lme_freelist.sv
     - 409, 410
     - The elaboration size check sits at the top of the module.
     - fixed
     - moved to the assertion block
   * - lme_freelist.sv
     - 373
     - The sequence tag of the handle is taken as seq[31:0], a bare width.
     - fixed
     - seq[HANDLE_W-1:0]
   * - lme_freelist.sv
     -
     - Two lines are not in Verible's format.
     - fixed
     - reformatted
   * - lme_hash.sv
     -
     - Comments are joined with semicolons.
     - fixed
     - rephrased
   * - lme_hash.sv
     - 29, 37, 179
     - BANKS = 2 is named, but the bank select is bit 0 of the index and row_of
       shifts by one, so the value cannot be changed.
     - open
     - not changed since the review
   * - lme_auction.sv
     - 88, 90, 116
     - The outputs o_done and o_result are themselves the registers, without
       the _r name of the house style.
     - fixed
     - done_r and result_r, assigned to the ports
   * - lme_prio_enc.sv
     -
     - Parameter MSB_FIRST is set by no instance, so its branch is dead.
     - fixed
     - removed with the testbench's branch, and common_prio_enc_msb became
       common_prio_enc_wide (64 bits, lowest first)
   * - lme_skid.sv
     -
     - lme_skid is instantiated nowhere in the design.
     - fixed
     - The module and its testbench were removed.
   * - lme_clock_gate.sv
     - all
     - lme_clock_gate is instantiated nowhere. The core domain runs on the
       advance enable of lme_core_ctl, and the Makefile keeps a special
       synthesis lint rule for the gate.
     - open
     - It is kept as the wrapper for a build that gates the core clock
       (Common blocks, Clock gate).
   * - lme_match_hash.sv
     - 35, 113
     - The order image is built from bare bit ranges.
     - fixed
     - a packed struct order_image_t with the fields of the order image of the
       specification (State hash), and an elaboration check that it is IMAGE_W
       bits
   * - lme_pkg.sv
     -
     - A comment is joined with a semicolon.
     - fixed
     - rephrased
   * - dv/mutants.tsv
     -
     - Rows on these files had lost their lines, some to earlier merges. Four
       rows match text that occurs several times, so only the line picks the
       intended place.
     - fixed
     - Every row follows its line, and each was killed or proved at the time
       except M007, which stays waived. The rows were not run again for this
       document.

Patterns in several files
=========================

.. list-table::
   :header-rows: 1
   :widths: 22 35 6 37

   * - files and lines
     - finding
     - state
     - fix or reason
   * - lme_match_pkg 139, 284, 293, lme_match_issue 57, 75, 171, lme_match_exec
       225-231, lme_match_walk 82, 306, lme_match_top_order 40-60,
       lme_auction_walk 128-130, 351-396, lme_auction_fill 136-156, 348,
       lme_auction_read 146-201
     - The bit index inside a 64-tick word is written as the bare 6 and [5:0]
       in about 35 lines, where a WORD_BITS = $clog2(WORD_TICKS) would name it.
     - open
     - not changed since the review
   * - lme_match_issue 25, lme_auction_walk 33, lme_auction_read 37
     - BUCKETS = NUM_LEVELS / 8 repeats the bucket size (WAYS x BUCKET_RAMS) as
       a bare 8 in five files.
     - open
     - lme_match and lme_match_enter derive it from BUCKET_RAMS x WAYS. The
       issue stage and the auction units keep the 8, and lme_match stops
       elaboration when BUCKET_RAMS x WAYS is not 8.
   * - lme_match_pkg 403, lme_match_issue 36
     - Functions named bitmap_addr build the same bitmap address in more than
       one place.
     - open
     - The copy in lme_match_exec is gone, and the local one of the issue stage
       remains.
   * - lme_alloc_prorata_scan 55-57, lme_alloc_prorata_emit 54-56,
       lme_alloc_prorata 58
     - The entry kind is a logic [1:0] with KIND_OTHER, KIND_TOP and KIND_GROUP
       declared twice as localparams, and not an enum in lme_alloc_prorata_pkg.
     - open
     - not changed since the review
   * - lme_seq 35, lme_egress 25, lme_mdtx 30, lme_journal 23
     - Capacities are written as DEPTH + 4 + 2, which repeats the default stage
       depths of lme_fifo_sram.
     - fixed
     - Each capacity is derived from the depths passed to its FIFO.
   * - lme_regs 140, lme_journal 61, lme_replay 74, lme_egress 211, lme_mdtx
       245, lme_evgen 199, lme_top 678
     - Unused inputs and flags are XOR-reduced into unused signals to quiet the
       linter (lme_journal reduces the whole i_msg), where the house style asks
       for a waiver with its reason.
     - open
     - Only the unused core enable of lme_egress is gone, with the port.
   * - lme_pchain 262, 320, lme_dispatch 632
     - Read addresses are muxed to zero when no read is made, a mux on the late
       address path that a RAM with an enable does not need.
     - open
     - The rewritten walker has no such mux. The chain unit and the dispatcher
       keep theirs.
   * - lme_pretrade 119, 619, lme_pretrade_table 37, lme_match_exec 44-46,
       lme_match_walk 44-46, lme_match_head 26-28, lme_match_enter 44-46
     - One-letter signal names m, p, c and n stand for the message, payload,
       context and next context.
     - open
     - The split copied the names into the two new modules.
   * - lme_regs 111-136, lme_top 100-118, lme_pretrade 18
     - Register fields have bare widths such as [13:0], [31:0], [15:0] and
       [23:0], where the HOLD_W, RATE_LIMIT and TBL_INDEX widths could be named
       once in lme_pkg.
     - open
     - The replay error code is now replay_error_e, and the others remain.
   * - lme_regs 340, lme_dispatch 254, lme_mcancel 216, lme_pretrade_table
       211-213
     - The PART_CONFIG scope (home [7:4], mode [2:1], enable [0]) is sliced by
       bare bit numbers in four files, where a packed struct or function in
       lme_pkg would hold it once.
     - open
     - not changed since the review
   * - lme_mdtx 84, lme_evgen 76
     - Both keep their own init-sweep counters, where every other unit uses
       lme_sweep.
     - fixed
     - Both clear their tables with lme_sweep.
   * - lme_mdtx 104, 149, lme_evgen 111, lme_match 184
     - i_rst_n is used as logic in RAM enables. lme_match gives the reason at
       110, and the others give none.
     - open
     - not changed since the review
   * - lme_evgen_queue 71-73, lme_evgen 202-206
     - Parameter checks are initial blocks with $fatal, where the other modules
       use a generate-time $error.
     - open
     - not changed since the review
   * - lme_pretrade_ref 181-194, lme_match 610-636
     - Outputs are assigned as registers directly, without an _r register.
     - open
     - lme_auction is fixed (first table). The other two remain.

Single findings
===============

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - fix or reason
   * - lme_top.sv
     - all
     - The module holds 635 logic lines, above the limit of about 600. The
       counters, status and in-flight count could go to a module of their own.
     - open
     - not split
   * - lme_top.sv
     -
     - STATUS.REPLAY_ACTIVE read CTRL.REPLAY while the reader's o_active was
       unused, so after a replay fault STATUS showed REPLAY_ACTIVE with
       REPLAY_ERROR.
     - fixed
     - The bit is taken from o_active (lme_regs 444), and the replay fault
       tests check it.
   * - lme_top.sv
     - 159, 405, 678
     - free_count (o_free_count of lme_freelist) is read by nothing in the
       design, only by the allocator's testbench.
     - open
     - not changed since the review
   * - lme_match_exec.sv
     - all
     - The module held 685 logic lines, above the limit.
     - fixed
     - split into lme_match_exec (419 logic lines), lme_match_head (207) and
       lme_match_enter (209)
   * - lme_match_exec.sv
     -
     - rpt_count is an int in combinational logic and indexes o_rpt_valid.
     - fixed
     - The finish step sets its two report slots directly.
   * - lme_match_walk.sv
     - 75
     - rpt_count is an int in combinational logic and indexes o_rpt_valid.
     - open
     - not changed since the review
   * - lme_match_enter.sv
     - 52-54
     - hit_count [3:0], used [2:0] and free_way [1:0] are bare widths that
       follow WAYS and BUCKET_RAMS.
     - fixed
     - HIT_W, USED_W, WAY_W and BUCKET_RAM_W, derived from WAYS and
       BUCKET_RAMS
   * - lme_match.sv
     -
     - The fill arithmetic of the execute stage drove the event index and the
       other context fields that follow from the step's read data into every
       context register in the execute cycle. The reduced-size layout missed
       setup at WC by 356 ps on the event index.
     - fixed
     - The fields that no issue reads are written from a completion register
       in the next cycle (Matching core, Step pipeline), with assertions on
       the hazards.
   * - lme_match.sv
     -
     - The execute stage read its context through a select on ex_ctx_r whose
       decode drove every bit of the context, about 400 ps ahead of the fill
       arithmetic in synthesis.
     - fixed
     - The execute stage works on a copy of the context taken at issue, with
       a pending completion taken along, and an assertion compares the copy
       with the context register.
   * - lme_match_exec.sv
     - 320
     - The in-place step took two adders after the level read, to subtract the
       old remaining quantity and add the new one.
     - fixed
     - one subtraction of the decrease of the total, which the context gives
   * - lme_match_exec.sv
     - 363
     - The finish step set o_done twice for a clearing walk, and its comment
       named only the cases of an order.
     - fixed
     - the inner assignment removed and the comment completed
   * - lme_match_exec.sv
     - 421
     - The default arm of the step case cannot be reached, because all eight
       steps are listed.
     - open
     - Kept, so that a corrupted step ends its message rather than leaving the
       context busy for ever.
   * - lme_match_head.sv
     - 51-54
     - The head step takes a reference move modulo the ladder and relies on
       pre-trade to send a move of the whole ladder or more as a full purge,
       with no check.
     - fixed
     - assertion a_ref_move_in_ladder in lme_match_exec
   * - lme_match_head.sv, lme_pretrade_table.sv
     - head 170-171, table 198, 204
     - The phase before an INSTR_PHASE arrives in msg.pos[2:0], because
       pre-trade writes the phase into the pos field (and the reference
       position into cidx). A field reused for another meaning is easy to
       break.
     - open
     - The reuse is documented (Handle allocator and pre-trade, Table fields
       on the output).
   * - lme_match.sv
     -
     - Parameter NUM_PARTICIPANTS is used only by the size check, so it is
       dead.
     - fixed
     - removed, with its connection in lme_top and in the unit testbench and
       its value in the reduced-size layout parameters
   * - lme_match.sv
     -
     - ctx_q, a wire view of the context registers, carries a _q suffix outside
       the house style.
     - fixed
     - renamed contexts
   * - lme_match.sv
     -
     - sweeping_r is a wire (!init_done_r) with a register's name.
     - fixed
     - renamed sweeping
   * - lme_match.sv
     -
     - x_rpt_valid, x_md and the other execute outputs carry a one-letter
       prefix.
     - fixed
     - renamed with the ex_ prefix of the other execute-stage signals
   * - lme_match_pkg.sv
     - 124-178
     - The scan_t fields sw_valid, sw_rw and pf_rw and the ctx_t fields q, rem,
       orec, oprev, onext and ins_idx are abbreviations, not whole words.
     - open
     - not changed since the review
   * - lme_match_pkg.sv
     - 284-431
     - One UNUSEDSIGNAL waiver covers every function of the package, with a
       reason that fits the report functions only.
     - fixed
     - the reason now covers every function of the package
   * - lme_match_pkg.sv
     - 5-25
     - OIDX_W 18, LIDX_W 16, BIDX_W 13, WIDX_W 7 and the 12 of BMP_ADDR_W are
       bare numbers for the largest build, not derived from MAX_LADDER_TICKS
       and the largest sizes.
     - fixed
     - derived from MAX_INSTRUMENTS, MAX_ORDERS, MAX_LEVELS and MAX_WORDS, the
       largest sizes of the parameter ranges, and from WAYS and BUCKET_RAMS
   * - lme_match_pkg.sv
     - 459-472
     - way_select takes idx[1:0], so WAYS = 4 cannot change.
     - fixed
     - way_select and way_bucket follow WAY_W and BUCKET_RAM_W. Because the
       issue stage and the auction units still divide NUM_LEVELS by 8 and
       lme_match_enter compares two bucket RAMs, lme_match stops elaboration
       unless BUCKET_RAMS is 2 and BUCKET_RAMS x WAYS is 8.
   * - lme_match_prorata.sv
     - 129, 303
     - The pro-rata hook takes 1'(l), so LANES = 2 cannot change.
     - open
     - not changed since the review
   * - lme_match_issue.sv
     - 35, 47
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_match_prorata.sv
     - 38, 179
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_alloc_prorata.sv
     - 273
     - A 32 x 32 multiply sits in one stage at 320 MHz, while
       lme_alloc_prorata_scan splits its product into halves for timing.
     - open
     - not changed. ``lme_match`` synthesized alone at the futures sizes has
       its worst path in a stage of the allocation's divider, not in this
       product (Implementation, Results). The whole futures build was not
       synthesized at full size.
   * - lme_alloc_prorata.sv
     - 104, 120
     - run_rst_n, made of i_rst_n and the flush, drives the reset ports of the
       scan, the emitter and the FIFOs, so a functional clear travels on the
       reset pins.
     - open
     - not changed since the review
   * - lme_alloc_fifo.sv
     - all
     - The module is the price-time fill rule, combinational and without a
       queue. Its name reads as a FIFO, and i_clk, i_rst_n and i_valid serve
       only the assertions.
     - open
     - not renamed
   * - lme_auction_read.sv
     - 41, 44
     - COUNT_W = 3 and FOUND_W = 3 are bare, where $clog2(AHEAD + 1) and
       $clog2(FOUND_DEPTH + 1) would follow the depths.
     - open
     - not changed since the review
   * - lme_mcancel.sv
     - 108, 180
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_mcancel.sv
     - 541
     - The end record of a home write carries rpt_type_e'(8'd0), a value
       outside the enum.
     - open
     - not changed since the review
   * - lme_mcancel.sv
     - 64-69
     - state_e was 4 bits wide for 8 states, and ST_END was reached only as
       the default.
     - fixed
     - The rewritten walker has four states in 2 bits and enters ST_END
       explicitly.
   * - lme_mcancel.sv, lme_pchain.sv
     - mcancel 47-48, 529-530, pchain 642
     - o_cursor_valid and o_cursor feed only a simulation check in lme_pchain.
     - open
     - not changed since the review
   * - lme_pchain.sv
     - 113-136
     - Stage signals a_valid_r, b_is_head and so on use single-letter stage
       names.
     - open
     - not changed since the review
   * - lme_pchain.sv
     - 162, 249
     - hold [5:0] and the room margins LINK_DEPTH - 2 and UNLINK_DEPTH - 4 are
       bare.
     - open
     - not changed since the review
   * - lme_dispatch.sv
     - 125-128
     - The route-stage names r_valid_r, r_rec_r and r_match carry a
       single-letter prefix beside the _r suffix.
     - open
     - not changed since the review
   * - lme_dispatch.sv
     - 655, 700, 722
     - a_ready_with_enable, a_walk_request_room and a_barrier_idle restate terms
       of take_ok (222-224), so they cannot fail.
     - open
     - not changed since the review
   * - lme_dispatch.sv
     - 65
     - WALK_REQ_W = 6 is bare, while the walker's request queue holds 8.
     - open
     - not changed since the review
   * - lme_egress.sv
     -
     - Port i_core_en is unused.
     - fixed
     - The port was removed.
   * - lme_egress.sv
     - 207, 229
     - a_quiet_when_down restates o_tx_tvalid = beat_valid_r && link_r.
     - open
     - not changed since the review
   * - lme_evgen.sv
     - 174, 216
     - a_deliver_with_room restates o_gw_valid = queue_valid && i_gw_room.
     - open
     - not changed since the review
   * - lme_regs.sv
     - 131, 306-320
     - admin_msg_r is combinational (always_comb) but named as a register.
     - open
     - not changed since the review
   * - lme_replay.sv
     - 218, 226
     - due_rst_n (i_rst_n && i_replay) drives the reset port of a FIFO.
     - open
     - not changed since the review
   * - lme_ram_sp.sv
     - 150, 168
     - read_r selects the output mux and is control state without a reset,
       because the wrapper has no reset port.
     - open
     - not changed since the review
   * - lme_ram_pdp.sv
     -
     - The flop limit 4096 repeats FLOP_MAX_BITS of the other two wrappers as a
       bare number.
     - fixed
     - All three wrappers take RAM_FLOP_MAX_BITS from lme_ram_pkg (4).
   * - lme_pretrade_ref.sv
     - 24, 74
     - SHIFT_W = LADDER_W - 5 and BITS_PER_STAGE(2) are bare (the 5 is
       WORD_BITS - 1).
     - open
     - not changed since the review
   * - lme_pretrade_ref.sv
     - 70-76
     - A 33-stage pipelined 65-bit divider serves one INSTR_REF or INSTR_TICK
       at a time.
     - open
     - an area note, not taken up
   * - lme_pretrade.sv, lme_hash.sv
     - pretrade 557-561, hash 149-155
     - A second lme_crc64 instance on a zero input makes the constant crc(0).
       It folds to a constant in synthesis but reads as logic.
     - open
     - not changed since the review
   * - lme_pretrade.sv
     - 288-299
     - The TBL_DATA layout is written as bare bit ranges.
     - open
     - not changed since the review
   * - lme_evgen_queue.sv
     - 40, 80
     - A pop is guarded by count_r != 0, and an assertion also forbids a pop
       when empty.
     - open
     - not changed since the review

Unit documents
==============

.. list-table::
   :header-rows: 1
   :widths: 18 16 34 6 26

   * - document
     - place
     - finding
     - state
     - fix or reason
   * - Ingress and sequencer
     - whole
     - There is no port or parameter table for lme_ingress or lme_seq.
     - fixed
     - both tables added from the module headers
   * - Auction unit
     - price search ports
     - i_clk and i_rst_n are missing, o_low_ready has no meaning, and o_done is
       described as one cycle where it is one enabled cycle.
     - fixed
     - corrected
   * - Auction unit
     - Verification
     - A test name split over two table lines made docutils report an unknown
       link target.
     - fixed
     - one cell
   * - Auction unit
     - Verification
     - The uncross figures came from an older design.
     - fixed
     - the present runs of match_auction_deep, match_auction_time and
       match_auction_full
   * - Auction unit
     - Verification
     - The document said the time had not been measured at the top.
     - fixed
     - The top_auction list measures it from the ports.
   * - State hash
     - whole
     - The document named the simulator by a team name.
     - fixed
     - "the simulator"
   * - Dispatcher
     - dispatcher ports
     - i_core_en, i_core_cycle, i_replay, i_due_valid, i_due_cycle and
       o_checkpoint were missing.
     - fixed
     - The table lists every present port with its width, and the replay
       section describes the hold while a record is on its way.
   * - Dispatcher
     - participant chain ports
     - i_core_en was missing.
     - fixed
     - added
   * - Replay reader
     - Ports and timing
     - o_due_valid and o_due_cycle were missing, i_taken_valid was called
       unused although it pops the due queue, and i_taken_cycle is read only by
       an assertion.
     - fixed
     - rows added and corrected
   * - Event generator, egress and market data
     - Egress, market data
     - lme_egress and lme_mdtx have no port table, and the unused i_core_en of
       lme_egress is not mentioned.
     - fixed
     - Both tables are given from the present ports, and lme_egress has no
       core enable any more.
   * - Handle allocator and pre-trade
     - allocator ports
     - Frees before o_init_done were said to be ignored, while
       a_no_free_during_init makes them an error.
     - fixed
     - The document says they must not come.
   * - Handle allocator and pre-trade
     - Pre-trade
     - There is no port table for lme_pretrade.
     - fixed
     - table added
   * - Common blocks
     - lme_prio_enc
     - The sentence on MSB_FIRST describes a removed parameter.
     - fixed
     - removed
   * - Common blocks
     - skid buffer, clock gate
     - Both blocks are described as shared, but no unit instantiates either.
     - fixed
     - The skid buffer is gone, and the clock gate's section says why it
       stays.
   * - Common blocks
     - Verification
     - The document named the simulator by a team name.
     - fixed
     - "in the simulator"
   * - Build and verification flow
     - Checks
     - A merge left a conflict marker line and the checks table twice.
     - fixed
     - The older copy was dropped.

Read at integration
===================

The changes of this release to ``lme_mcancel``, ``lme_dispatch``,
``lme_match_walk``, ``lme_pchain`` and ``lme_regs`` were read once more as
differences against the tree before them. Two findings are open.

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - note
   * - lme_mcancel.sv
     - 261
     - The home table's pair 0 is read in every cycle that the scan leaves
       the port alone, also in cycles in which the core does not advance,
       where every other RAM access of the core domain waits for the enable.
       No write falls in such a cycle and the address is the same, so the
       read data are those a gated read would leave, but that rests on the
       state sequence and not on the enable.
     - open
     - Gating the read with ``i_advance`` needs the walker and replay tests
       run again, which did not fit after the final CI run.
   * - lme_match_prorata.sv
     - 78-92
     - ``lane_entry_t`` repeats the fields of ``out_t`` in
       ``lme_alloc_prorata`` with a valid bit, and ``o_entry`` copies them
       field by field once more, because the allocation unit's outputs are
       separate ports sized by ``ORDER_W``.
     - open
     - One entry type in ``lme_alloc_prorata_pkg``, sized for the largest
       build, would serve the unit's output port, the lane array and the
       core's entry.
