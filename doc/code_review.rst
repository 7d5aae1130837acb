===========
Code review
===========

Every file of ``rtl/`` was read once for release 1.0, together with the unit
documents that describe it. Most files were read in full. ``lme_match_walk``,
``lme_match_prorata``, ``lme_alloc_prorata_scan`` and ``lme_auction_walk`` were
read for their first 140 to 220 lines and then searched for the patterns of
the second table, ``lme_alloc_prorata_emit``, ``lme_auction_fill`` and
``lme_auction_read`` were only searched, and the macro models were not read.
Logic lines are counted without comments, blank lines and the assertion block.

For release 1.1 every file that this review had not read in full was read in
full, line by line, for deadlocks, races, overflow at the largest sizes
(4,096 instruments, 256K orders, 64K levels, 8,192-tick ladders, 16
contexts), unreset control state, logic too deep for 320 MHz, dense code,
dead code and comments:

* ``lme_match_walk``, ``lme_auction_walk``, ``lme_auction_fill``,
  ``lme_auction_read``, ``lme_auction``, ``lme_price_time_fill`` (named
  ``lme_alloc_fifo`` at the review) and the macro models in ``rtl/macros/``,
* ``lme_match_prorata``, ``lme_alloc_prorata_scan``,
  ``lme_alloc_prorata_emit`` and ``lme_alloc_prorata``,
* the execute stage as split after the review (``lme_match_exec``,
  ``lme_match_head``, ``lme_match_enter``), with ``lme_match``,
  ``lme_match_pkg`` and ``lme_match_hash``,
* the rewritten mass-cancel walker ``lme_mcancel``,
* the RAM wrappers (``lme_ram_sp``, ``lme_ram_pdp``, ``lme_ram_1r1w``,
  ``lme_ostore``) and the issue stage ``lme_match_issue``,
* the files added for release 1.1, ``lme_host``, ``lme_crc64_pkg`` and
  ``lme_div_pkg``.

In the walk, the auction files and the fill rule the deepest chains found are
at most two carry chains with their muxes: in a walk step from the order
record read to the remaining quantities, the level quantity and the step's
writes, in the fill-or-kill count from the sum to its compare, in a fill of
the auction from the cursors' leaves to the order record written, and in the
price search from the four-input add of 53 bits to the enables of its
registers. All of them lie in ``lme_match``, whose timing is given in the
Implementation document. The macro models agree with the platform's models of
the macros on what the wrappers use: one port, or one read and one write
port, read data from the clock edge of the read, no write mask on the
single-port macros, the register files' mask tied to all ones, and a register
file's read before its write on the same edge. Both kinds of model drive
unknown read data after a cycle without a read, as the platform's models do.

For iceberg orders every line that the feature added to or changed in
``rtl/`` (21 files, about 980 lines added) was read within its whole module,
against the Interface's section Iceberg orders and the parts of Matching,
Journal and replay and State hash that it changes, the house style and the
unit documents. The reading looked for rules implemented differently, level
aggregates not kept on some path, shown or total quantities wrong after a
refresh, replace, cancel, purge or self-trade cancel, widths that overflow at
the specification's limits, hazards between a refresh's RAM writes and the
next step, unreset control state, changes to plain orders and logic too deep
for 320 MHz. What it found nothing wrong with is listed in the section
Iceberg orders read in full.

Stop and stop-limit orders were read in the same way, against the
Interface's and the Matching core's sections Stop orders. Their findings,
what was read and what it found nothing wrong with stand in the section Stop
orders read in full, and the open rows of the file groups on the files they
changed give the present lines.

The findings of these readings stand in the tables of their file groups,
below the findings of the review, and the sections further down record what
each reading found nothing wrong with. Line numbers are those of the present
tree, and a finding whose lines are gone has none. The tables hold 184
findings, the 98 of the review and those of the later readings, four of them
in the section Exact level totals read in full. Of them 149 are fixed and 35
are open, each with the reason it is kept.

Four checks found nothing wrong. ``lme_ingress`` and ``lme_dispatch`` stay
below the split limit (567 and 543 logic lines in the present tree).
``lme_ingress_slot``, ``lme_rr_arb``, ``lme_crc64``, ``lme_sweep``,
``lme_core_ctl`` and ``lme_ostore`` gave no finding. The latencies of the
Ingress and sequencer document (4 and 5 cycles) agreed with the figures
printed by ``make test TESTS=ingress_basic,seq_latency`` at the review, and
were not measured again.
The port tables of the documents Matching core and Pro-rata allocation unit
agree with the present ports of ``lme_match`` and ``lme_alloc_prorata``, and
with the ``book_rd_t`` record and what was then ``lane_entry_t``.

Counted in the same way, ``lme_match`` holds 488 logic lines and
``lme_match_book`` 219 in the present tree, below the split limit since the
book RAMs left ``lme_match`` (625 logic lines before).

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
     - 435, 569, 579
     - s2_rate_write is a second name for s2_accept.
     - fixed
     - folded into s2_accept, which the rate RAM's write takes directly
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
     - 195
     - late_request is ANDed with i_rst_n so that the arbiter sees no unknown
       request before the first clock. This simulation concern costs one gate
       a port in the netlist.
     - fixed
     - The gate is gone. The arbiter takes late_head, made of the FIFO's
       registered valid and late_r, both reset, and its own assertions are
       disabled during reset.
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
     - 30-53
     - BANKS = 2 is named, but the bank select is bit 0 of the index and row_of
       shifts by one, so the value cannot be changed.
     - fixed
     - bank_of and row_of follow BANKS, with an elaboration check that it is a
       power of two from 2. The hash unit tests passed with BANKS = 4 in an
       uncommitted working copy.
   * - lme_hash.sv
     - 154, 175, 179
     - The display field of an order image is sliced by its offset,
       image[IMAGE_W+:QTY_W], in three places, where a packed type of the
       40-byte image would name it.
     - open
     - Style only. The field's place is fixed by the order image of the
       Interface (State hash). Naming it changes the type of the hash unit's
       update port and of hash_upd_t. Stop orders changed both and kept the
       slices, so the change now waits for the layouts and the final CI run on
       the frozen RTL.
   * - lme_pkg.sv
     - 400-401
     - The comment on hash_upd_t joins two facts with a semicolon.
     - fixed
     - rephrased, a comment change only
   * - lme_match_hash.sv
     - 25-26
     - The comment on the order image joins two facts with a semicolon.
     - fixed
     - rephrased, a comment change only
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
     -
     - lme_clock_gate is instantiated nowhere. The core domain runs on the
       advance enable of lme_core_ctl, and the Makefile keeps a special
       synthesis lint rule for the gate.
     - fixed
     - The module, its testbench, its file list entries and its lint rule
       were removed.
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
   * - rtl/macros/fakeram7_*.sv
     - 12-24
     - The models held their read data in a cycle with ce_in low, where the
       platform's model drives unknown data. lme_ram_sp does not rely on it,
       because it copies the data in the cycle after each read, but a wrapper
       that did rely on it would have passed every test.
     - fixed
     - read data unknown in a cycle without access, as after a write
   * - rtl/macros/\*.sv
     -
     - An access with an unknown address or write enable was not flagged. The
       single-port models skipped the write or read an unknown word, where the
       platform's model spoils the whole array and prints a warning.
     - fixed
     - assertions a_access_known, a_read_known and a_write_known
   * - rtl/macros/fakeregfile_*.sv
     - 15-21
     - The models hold their read data while ren_in is low, where the
       platform's model drives unknown data. On macros lme_ram_1r1w passes the
       macro output straight to o_rd_data and promises to hold it until the
       next read (Common blocks, lme_ram_1r1w), and lme_dispatch relies on
       that hold. With unknown data while ren_in is low, common_ram_1r1w_macro
       reads unknown data and dispatch_equities fails a_bind_waiting_record.
     - fixed
     - The models drive unknown read data after a cycle without a read, now
       that lme_ram_1r1w holds the data itself.
   * - lme_ram_1r1w.sv
     - 132-155
     - On macros the output came straight from the register file tiles
       through the row mux, so the hold that the wrapper promises was the
       macro's, which the platform's model does not give.
     - fixed
     - read_r and rdata_hold_r, as in lme_ram_sp. The row mux serves the
       cycle after a read and the held copy every later cycle. This costs
       WIDTH + 1 flops and a 2:1 mux per bit for each wrapper on macros,
       1,199 flops at the equities sizes, 708 at the futures sizes and 2,107
       at the largest, counted from the instances and not synthesized. With
       the old wrapper and the strict models, common_ram_1r1w_macro,
       common_ram_1r1w_odd and dispatch_equities fail, and with the new one
       they pass.
   * - lme_ram_1r1w.sv
     - 137
     - read_r selects the output mux and is control state without a reset,
       because the wrapper has no reset port.
     - open
     - The reason given for read_r of lme_ram_sp holds here too. It is loaded
       in every cycle from i_rd_en and selects read data only.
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
       lme_auction_walk 128-130, 351-396, lme_auction_fill 157-199, 444-445,
       lme_auction_read 146-201
     - The bit index inside a 64-tick word is written as the bare 6 and [5:0]
       in about 35 lines, where a WORD_BITS = $clog2(WORD_TICKS) would name it.
     - fixed
     - WORD_BITS in lme_pkg names the bit index of a word in every file of
       the matching core, the auction unit and pre-trade.
   * - lme_match 37, lme_match_enter 39, lme_match_issue 25, lme_auction_walk
       33, lme_auction_read 37
     - BUCKETS = NUM_LEVELS / 8 repeats the bucket size (WAYS x BUCKET_RAMS) as
       a bare 8 in five files.
     - fixed
     - NUM_LEVELS / (BUCKET_RAMS * WAYS) in every file
   * - lme_match_pkg 403, lme_match_issue 36
     - Functions named bitmap_addr build the same bitmap address in more than
       one place.
     - fixed
     - Only lme_match_pkg keeps one. The issue stage calls it with its widths,
       and a SAT miter of the stage before and after (2 contexts, ladders of
       512 and 8,192 ticks) proved them equal.
   * - lme_alloc_prorata_scan, lme_alloc_prorata_emit, lme_alloc_prorata
     - The entry kind is a logic [1:0] with KIND_OTHER, KIND_TOP and KIND_GROUP
       declared twice as localparams, and not an enum in lme_alloc_prorata_pkg.
     - fixed
     - alloc_kind_e in lme_alloc_prorata_pkg
   * - lme_seq 35, lme_egress 25, lme_mdtx 30, lme_journal 23
     - Capacities are written as DEPTH + 4 + 2, which repeats the default stage
       depths of lme_fifo_sram.
     - fixed
     - Each capacity is derived from the depths passed to its FIFO.
   * - lme_regs 140, lme_journal 61, lme_replay 74, lme_egress 211, lme_mdtx
       245, lme_evgen 199
     - Unused inputs and flags are XOR-reduced into unused signals to quiet the
       linter (lme_journal reduces the whole i_msg), where the house style asks
       for a waiver with its reason.
     - fixed
     - Each unused input, flag or bit is now a Verilator waiver around its
       declaration with its reason, and every XOR-reduced unused signal is
       gone. lme_journal waives i_msg and i_cycle, whose records take only
       some fields and the low cycle bits.
   * - lme_dispatch 632
     - Read addresses are muxed to zero when no read is made, a mux on the late
       address path that a RAM with an enable does not need.
     - fixed
     - The message store takes pop_entry directly. lme_ram_pdp uses the read
       address only under i_rd_valid (bank select, forwarding, flop and macro
       reads), and has no address range assertion of its own. The same
       pop_entry reads u_next, whose lme_ram_1r1w asserts the range on every
       enabled read.
   * - lme_pretrade 119, 619, lme_pretrade_table 37, lme_match_exec 43-45,
       lme_match_walk 44-46, lme_match_head 26-28, lme_match_enter 42-44
     - One-letter signal names m, p, c and n stand for the message, payload,
       context and next context.
     - fixed
     - m and p of lme_pretrade are s0_message and payload_message, and m of
       lme_pretrade_table is message. The four steps of the matching core name
       c, n and m current, next_context and message (context is a keyword of
       SystemVerilog).
   * - lme_regs 111-136, lme_top 85-103, lme_host 32-53, lme_pretrade 18
     - Register fields have bare widths such as [13:0], [31:0], [15:0] and
       [23:0], where the HOLD_W, RATE_LIMIT and TBL_INDEX widths could be named
       once in lme_pkg.
     - fixed
     - HOLD_W_BITS, RATE_WINDOW_W, RATE_LIMIT_W, TBL_INDEX_W, HASH_EPOCH_W and
       ADMIN_ERROR_SEQ_W in lme_pkg, used by lme_regs, lme_host, lme_top,
       lme_seq, lme_ingress and lme_pretrade. The instrument and admin error
       fields of lme_regs take INSTR_W and REASON_W.
   * - lme_regs 340, lme_dispatch 254, lme_mcancel 215, lme_pretrade_table
       211-213
     - The PART_CONFIG scope (home [7:4], mode [2:1], enable [0]) is sliced by
       bare bit numbers in four files, where a packed struct or function in
       lme_pkg would hold it once.
     - fixed
     - part_config_t in lme_pkg, cast from the scope byte in all four
   * - lme_mdtx 84, lme_evgen 76
     - Both keep their own init-sweep counters, where every other unit uses
       lme_sweep.
     - fixed
     - Both clear their tables with lme_sweep.
   * - lme_mdtx 104, 149, lme_evgen 111, lme_match 184
     - i_rst_n is used as logic in RAM enables. lme_match gives the reason at
       110, and the others give none.
     - fixed
     - lme_mdtx and lme_evgen give theirs: the sweep address is not yet reset
       in the first cycle of reset and can lie past the end of the table, which
       the wrapper's range assertion catches. A change that dropped the term
       failed out_reset and out_randinit_evgen in Verilator from random
       initial values, so the term stays.
   * - lme_evgen_queue 68-70, lme_evgen 202-208
     - Parameter checks are initial blocks with $fatal, where the other modules
       use a generate-time $error.
     - fixed
     - generate-time $error blocks
   * - lme_pretrade_ref 250-254, lme_match 656-706
     - Outputs are assigned as registers directly, without an _r register.
     - fixed
     - lme_auction, lme_pretrade_ref and lme_match hold their results in _r
       registers (done_r and error_r, done_valid_r to fill_r in lme_match),
       assigned to the ports.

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
     - fixed
     - The counter increments, STATUS.IDLE, the in-flight count and the
       register file with its AXI4-Lite packing moved to lme_host, and the
       sequencer's message is widened by an assignment pattern. lme_top held
       588 logic lines and lme_host 167 (590 and 167 in the present tree).
       Moving the counters and status alone left lme_top at 621, because their
       instance needs a port line for each signal they read.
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
     - fixed
     - The port is gone. The testbench keeps its own count from the
       handshakes, and the formal environment and the gate-level reset test
       lost the port.
   * - lme_match_exec.sv
     - all
     - The module held 685 logic lines, above the limit.
     - fixed
     - split into lme_match_exec (419 logic lines), lme_match_head (207) and
       lme_match_enter (209), which hold 545, 265 and 235 in the present tree
   * - lme_match.sv
     - all
     - The module held 625 logic lines, above the limit of about 600.
     - fixed
     - The book RAM wrappers (header, order store, links, level records,
       bucket ways and bitmap words) with their write selects, the
       initialization sweep and the assertion a_level_sums_ordered moved
       unchanged into lme_match_book. lme_match holds 488 logic lines and
       lme_match_book 219.
   * - lme_match_exec.sv
     -
     - rpt_count is an int in combinational logic and indexes o_rpt_valid.
     - fixed
     - The finish step sets its two report slots directly.
   * - lme_match_walk.sv
     - 75
     - rpt_count is an int in combinational logic and indexes o_rpt_valid. It
       is also set in four places where nothing reads it afterwards, and the
       two report slots suffice only because the ack never shares a step with
       a fill or a self-trade cancel, which nothing checked.
     - fixed
     - report_slot, one bit, set only where it is read, and the assertion
       a_ack_without_fill
   * - lme_match_walk.sv
     - 257-280
     - The fill-or-kill count added level quantities or order leaves in 32
       bits, so a sum that passed 2\ :sup:`32` - 1 wrapped, and a wide level
       added only the low 32 bits of its quantity. A fillable order could be
       rejected with FOK_UNFILLABLE.
     - fixed
     - First a 33-bit add held at all ones on a carry or a wide level. The
       count is now exact. ``dry_sum`` and ``dry_whole`` are LEVEL_QTY_W (50)
       bits and add the level record's exact total, or each order's shown
       quantity and leaves, and a whole side of the book fits that width.
       match_iceberg, match_level_wide and top_wide_fok count sums past 32
       bits with and without a group.
   * - lme_match_walk.sv
     - 138-184
     - An allocation entry of a divided shown pass lowers the order's shown
       quantity and the level's shown sum by its fill, but an iceberg whose
       fill uses all its shown quantity with hidden quantity left is not
       refreshed. Its refresh moves an order from the middle of the level to
       the tail, which takes two writes to each link RAM in one step.
     - fixed
     - The walk refreshes such an order in the step of its entry. Every
       order met before it in the divided pass has left its place, so it is
       the level's head and its move takes one write to each link RAM, as in
       the shown pass (assertion a_refresh_at_head of
       lme_alloc_prorata_emit). The entry names its next order, which for
       the level's tail at arrival is the first order refreshed behind it.
   * - lme_auction_fill.sv
     - 178-183, 287-296
     - An uncross fill lowered the order's remaining quantity and the level's
       total but neither shown field, so a plain order partly filled at the
       auction price was left with a shown quantity above its remaining
       quantity, and its level published a stale shown sum.
     - fixed
     - Each fill keeps the order's shown quantity and the level's shown sum,
       a stop leaves the partly filled order min(shown, leaves) on show, and
       the level change record carries the shown sum.
   * - lme_match_pkg.sv
     - 40-41, 59
     - The comments on the order and level records join their facts with
       semicolons.
     - fixed
     - rephrased, a comment change only
   * - lme_auction_fill.sv
     - 264-265
     - The comment on the uncross fill joins two facts with a semicolon.
     - fixed
     - rephrased, a comment change only
   * - lme_match_prorata.sv
     - 47, 142
     - Two comments on the pro-rata decision join their facts with semicolons.
     - fixed
     - rephrased, a comment change only
   * - lme_match_walk.sv
     - 288
     - The new level.shown assignment left its neighbour out of Verible's
       alignment.
     - fixed
     - aligned, a format change only
   * - lme_price_time_fill.sv
     - 140-142
     - The three assignments of the end flags are not aligned as Verible
       formats them.
     - open
     - Whitespace only. The table of deliberate test bugs matches line 140 by
       its exact text (M093), so the alignment goes in together with an update
       of that row.
   * - lme_alloc_prorata_pkg.sv, lme_alloc_prorata_emit.sv, lme_match_walk.sv
     - pkg 35, emit 175, walk 154, 168
     - The entry field leaves now holds the order's shown quantity after the
       fill, and the walk tests it for zero to find a refresh, so its name no
       longer says what it holds.
     - open
     - The package comment gives the meaning. A rename changes no function but
       touches four files, and waits for their next change, after the layouts
       of both reduced builds that run on this RTL.
   * - lme_journal.sv, lme_replay.sv
     - journal 96, 309-344, replay 38, 93-134
     - The beat index is a bare [1:0] compared with 2'd1 and 2'd2, where
       JNL_MAX_BEATS of lme_pkg could give its width and the third beat a name.
     - open
     - Style only, with the same reason as the entry field above. Stop orders
       changed both files and kept the bare index.
   * - lme_replay.sv
     - 128-134, 237-239
     - The reader takes D and the trigger from any record whose extended bit
       is set, whatever its kind and type, and does not check that bits
       [767:608] of the third beat are zero.
     - open
     - The record is covered by its check field, and the journal sets the bit
       only on a gateway new order or replace (lme_journal, 117-119, and
       a_extension_only_extended for the third beat's fields). The
       Interface gives no fault code for either case, as it gives none for the
       zero fields of the first two beats, which the reader does not check
       either.
   * - lme_replay.sv
     -
     - No assertion covers the three-beat intake: nothing checks that
       beat_index_r never reaches 3, or that a third beat follows only a record
       whose extended bit is set, as a_third_beat_extended does at the
       journal's output.
     - open
     - A missing or early tlast is a framing fault, and the top_iceberg_replay
       tests compare every stream and hash of a replay with its live run. Stop
       orders changed the file without adding the assertions, so they now
       wait for the layouts and the final CI run on the frozen RTL.
   * - lme_pretrade.sv
     - all
     - The display divider took the module from 581 to 609 logic lines, past
       the split limit of about 600.
     - fixed
     - Stop orders moved the lot and display dividers with their checks into
       lme_pretrade_divide, and the trigger checks, the trigger's ports and the
       admin price took the lines back, to 603 and then 599. The table access
       (both tables with their port select, the init sweep and the register
       file readout) then moved into lme_pretrade_access, with the same
       registers and cycles. Counted as above, lme_pretrade holds 499 logic
       lines and its parts 214 (lme_pretrade_table), 204 (lme_pretrade_ref),
       160 (lme_pretrade_access), 159 (lme_pretrade_payload) and 133
       (lme_pretrade_divide).
   * - lme_match_prorata.sv
     - 97-112
     - part_r takes in_part of the execute stage's next context, so the level's
       new shown sum, two carry chains after the order record read, reaches
       part_r through one more compare and the arrival select. Only a level
       that has just become the current one is used, and its record then comes
       from the walk queue or the level read, so the long path carries no value
       that is used.
     - open
     - The path is as deep as the one before icebergs, which compared the
       level's new total and met setup at WC in the futures build at reduced
       size (Implementation, Release 1.1). Both reduced builds are being laid
       out on this RTL. If the futures build misses setup on it, in_part can
       take the record that moves into slot 0 instead.
   * - lme_match_walk.sv
     - 142-154
     - In the pro-rata build the end of a resting order and its refresh now
       come from the order record read (rest.leaves == i_alloc.fill,
       rest.leaves != rest.shown), where the end came from the entry alone,
       because the entry carries the shown quantity. Both drive the level's
       head, the unlinks and the context's next order.
     - open
     - Both are equality compares with no carry chain, shallower than the
       price-time fill's magnitude compares on the same read data, which
       already feed those registers. The layouts of both reduced builds that
       run on this RTL measure the path.
   * - lme_match_prorata.sv
     - 44-48
     - No test reached a level whose total had passed 32 bits while it held
       icebergs. Such a level is never taken whole, so the pro-rata build sends
       a shown pass that the aggressor covers to an allocation unit, which must
       then fill it as a pass taken whole ahead of the core's hidden pass.
     - fixed
     - match_iceberg_wide and match_prorata_iceberg_wide (two icebergs of
       3,000,000,000 with D = 5 at one level, a shown pass covered, one divided
       and the hidden pass after each) pass against the testbench's model.
       With exact level totals such a level is now taken whole exactly when
       the aggressor covers its shown aggregate, as any other level.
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
     - 539
     - The default arm of the step case cannot be reached by a legal step,
       because all twelve steps are listed. Only a corrupted step reaches it
       through the four unused codes of the 4-bit step_e.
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
     - head 218-219, table 211, 217
     - The phase before an INSTR_PHASE arrives in msg.pos[2:0], because
       pre-trade writes the phase into the pos field (and the reference
       position into cidx). A field reused for another meaning is easy to
       break.
     - open
     - A field of its own would widen core_msg_t and every pending-buffer
       entry for one command, and the reading side is in lme_match_head. The
       reuse is documented (Handle allocator and pre-trade, Table fields on the
       output), and a_phase_in_pos in lme_pretrade (627) now asserts that no
       later pre-trade stage writes pos of an INSTR_PHASE.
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
     - renamed with the ``ex_`` prefix of the other execute-stage signals
   * - lme_match_pkg.sv
     - 124-178
     - The scan_t fields sw_valid, sw_rw and pf_rw and the ctx_t fields q, rem,
       orec, oprev, onext and ins_idx are abbreviations, not whole words.
     - fixed
     - current_valid, current_word, prefetch_word, walk_queue, remaining,
       named_record, named_prev, named_next and insert_level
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
     - fixed
     - The lane logic and its assertions follow LANES through LANE_W.
   * - lme_match_issue.sv
     - 35, 47
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_match_issue.sv
     - 378-410
     - The read address copies were written out six times, one loop for each
       kind of RAM port (header, order, link, level, bucket and bitmap), each
       with a dont_touch copy per group of macros. The duplicate checker
       flagged them.
     - fixed
     - One generate loop over the eight address ports, each with the width
       and copy count of port_shape, and the contexts' fields in one keep
       array, port_field. The stage with this change, relative_summary and
       WORD_BITS was proved equal to the stage before them by a SAT miter of
       the two modules (2 contexts at 8,192 and 512 ticks, 3 contexts at 128
       ticks, one to three copies of each port). The same miter found a
       planted difference.
   * - lme_match_pkg.sv
     - 390-404
     - The argument word_bits of bitmap_addr and circular_word is the width
       of a word index in the ladder, and reads against WORD_BITS of lme_pkg,
       the bit index inside a word.
     - fixed
     - The argument is named word_index_bits in both, as in relative_summary.
   * - lme_match_prorata.sv
     - 38, 179
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_alloc_prorata.sv
     - 244-245
     - A 32 x 32 multiply sits in one stage at 320 MHz, while
       lme_alloc_prorata_scan splits its product into halves for timing.
     - fixed
     - The stage registers two 32 x 16 products, and the divider's input
       stage adds them, so no cycle is added.
   * - lme_alloc_prorata.sv
     -
     - run_rst_n, made of i_rst_n and the flush, drives the reset ports of the
       scan, the emitter and the FIFOs, so a functional clear travels on the
       reset pins.
     - fixed
     - The scan, the emitter, lme_fifo and lme_div have a synchronous clear
       input, and i_rst_n alone drives their reset ports.
   * - lme_alloc_fifo.sv
     - all
     - The module is the price-time fill rule, combinational and without a
       queue. Its name reads as a FIFO, and i_clk, i_rst_n and i_valid serve
       only the assertions.
     - fixed
     - renamed lme_price_time_fill, without the three ports. Its assertions
       are in the assertion block of lme_match_walk.
   * - lme_auction_read.sv
     - 41, 44
     - COUNT_W = 3 and FOUND_W = 3 are bare, where $clog2(AHEAD + 1) and
       $clog2(FOUND_DEPTH + 1) would follow the depths.
     - fixed
     - both derived from the depths
   * - lme_auction_read.sv
     -
     - ended_r was set when a started cursor found no next word, but the
       next-word search already gives no word from then on, so the flag
       changed nothing.
     - fixed
     - removed
   * - lme_auction_read.sv
     - 278-280
     - The room test of the found queue added four counts in 32 bits.
     - fixed
     - added in FOUND_W + 1 bits
   * - lme_auction_read.sv
     - 136, 272-274
     - part_r held a whole position per cursor of which only the sell
       quantity was used, and the item's sell quantity was a nested
       conditional that the formatter spread over eleven lines.
     - fixed
     - part_sell_r, and back_buy_qty and back_sell_qty assigned beside the
       stage moves
   * - lme_auction_read.sv
     - 287-525
     - The control block also loads some twenty data registers that are not
       reset (key, hash, plan, flight, back and found stages, ready buffers),
       so their load enables take a term of i_rst_n. The step flags among
       them (plan_lookup_r, flight_level_r, back_word_r and the like) are
       read only under their reset valid bits.
     - open
     - Every use was read, and none takes a value loaded before its valid
       bit is set. The reset term is one input of each load enable.
   * - lme_auction_read.sv
     - 446, 500-507
     - The reader hands the price search the 32-bit quantity of the level
       record and does not look at its wide bit, so a level whose orders add
       up to more than 2\ :sup:`32` - 1 gives a wrapped quantity, and the
       uncross a wrong price and volume (Auction unit, Limits).
     - fixed
     - The level record now holds the exact 50-bit total, and the reader
       passes it as level_qty_t through its back, part and ready stages to
       the price search, whose auc_level_t quantities have the same width.
       auction_wide, auction_walk_wide and match_level_wide_auction decide
       prices and volumes on levels past 32 bits.
   * - lme_auction_fill.sv
     - 528
     - A fill cursor finds the cut level by comparing the level record's
       32-bit total with the volume left to trade, so a level whose total has
       wrapped is taken as filled whole. The cursor then stops inside it with
       a partly filled order, which the assertion a_whole_levels_end reports.
     - fixed
     - The cut test compares the exact 50-bit total with the volume left, and
       the level's total and shown aggregate are updated with level_less,
       level_offset and level_delta of lme_match_pkg. auction_walk_wide
       reaches the bin wide_level of auction_cut.
   * - lme_auction_fill.sv, lme_auction_read.sv, lme_match_issue.sv
     - fill 136-142, read 192, issue 152-155
     - The summaries were turned to relative words by one WORDS-to-1
       multiplexer per bit and side, whose area grows with the square of
       WORDS. At 8,192 ticks (128 words) one turn took about 32,000 two-input
       multiplexers, and these files made four of them (the start words, the
       fill cursors' next word and the reader). lme_match_issue made the same
       turn once per context, 16 turns at 16 contexts.
     - fixed
     - relative_summary, one rotation by the base word in WORD_W stages
       (about 900 two-input multiplexers at 128 words), kept once in
       lme_match_pkg and used by the three files. It was proved equal to
       the copy of the auction files at 128 to 8,192 ticks, and the issue
       stage before and after by a SAT miter (lme_match_issue.sv above).
       One turn at 128 words synthesized on its own gave nearly the same
       area in both forms, because synthesis shares the old form's
       multiplexers, so the saving rests on the structure and was not
       measured in the design.
   * - lme_auction_fill.sv
     - 58-64
     - The fill cursors' scan type was named scan_t, hiding the scan_t of
       lme_match_pkg, and held the bitmap words of both sides for each side,
       of which only its own side's was used.
     - fixed
     - side_scan_t, with one word as read and one word of bits left
   * - lme_mcancel.sv
     - 108, 180
     - UNUSEDSIGNAL waivers without a reason.
     - fixed
     - each waiver gives its reason
   * - lme_mcancel.sv
     - 539
     - The end record of a home write carries rpt_type_e'(8'd0), a value
       outside the enum.
     - fixed
     - RPT_ACK. The dispatcher reports only an end of type RPT_MASS_ACK, so a
       home write still ends without a report.
   * - lme_mcancel.sv
     - 64-69
     - state_e was 4 bits wide for 8 states, and ST_END was reached only as
       the default.
     - fixed
     - The rewritten walker has four states in 2 bits and enters ST_END
       explicitly.
   * - lme_mcancel.sv, lme_pchain.sv
     - mcancel 613-632
     - o_cursor_valid and o_cursor feed only a simulation check in lme_pchain.
     - fixed
     - The four outputs (also o_next_valid and o_next_head) are gone.
       a_cursor_linked and a_next_head_linked are concurrent assertions of the
       walker on its own simulation copy of the linked orders, built from its
       i_chain_* inputs, because a freed order at the cursor would let a
       cancel name a reused handle. The chain unit keeps a copy of the same
       shape for its own link, unlink and drop checks.
   * - lme_pchain.sv
     - 130-160
     - Stage signals a_valid_r, b_is_head and so on use single-letter stage
       names.
     - fixed
     - lookup_* and update_*, and the walker's inputs from the update stage
       are i_chain_*.
   * - lme_pchain.sv
     - 46-73, 263
     - hold [5:0] and the room margins LINK_DEPTH - 2 and UNLINK_DEPTH - 4 are
       bare.
     - fixed
     - order_hold is indexed by the enum order_ram_e and sized ORDER_RAMS.
       LINK_ROOM and UNLINK_ROOM are ROOM_CYCLES (2, because the core stops
       one cycle after the room falls) times the most input a cycle, one link
       or drop and UNLINK_PORTS unlinks.
   * - lme_dispatch.sv
     - 127-136
     - The route-stage names r_valid_r, r_rec_r and r_match carry a
       single-letter prefix beside the _r suffix.
     - fixed
     - route_valid_r, route_rec_r, route_instr_r, route_match, route_bound and
       route_ctx
   * - lme_dispatch.sv
     - 699-728, 751
     - a_ready_with_enable, a_walk_request_room and a_barrier_idle restate terms
       of take_ok (222-224), so they cannot fail.
     - fixed
     - replaced by a_take_cycles_rise (no two takes in one core cycle),
       a_walk_requests_bound (at most WALK_REQ_DEPTH requests open at a new
       one), a_walk_cancel_held (a walker cancel holds until admitted) and
       a_checkpoint_quiet (no start, done, walker cancel or end at a
       checkpoint). A fault planted in the last two, in an uncommitted working
       copy, failed dispatch_mixed and dispatch_barrier.
   * - lme_dispatch.sv
     - 10, 67
     - WALK_REQ_W = 6 is bare, while the walker's request queue holds 8.
     - fixed
     - $clog2(WALK_REQ_DEPTH + 2) from a parameter WALK_REQ_DEPTH (8, the
       walker's REQ_DEPTH), with the bound asserted. lme_pchain instantiates
       the walker with its default depth, so the two defaults must agree
       until one constant is passed to both.
   * - lme_egress.sv
     -
     - Port i_core_en is unused.
     - fixed
     - The port was removed.
   * - lme_egress.sv
     - 230
     - a_quiet_when_down restates o_tx_tvalid = beat_valid_r && link_r.
     - fixed
     - replaced by a_report_starts_whole: a beat other than the first only
       follows a valid cycle, so a report cut by a down link is never resumed.
       A fault planted in it, in an uncommitted working copy, failed
       out_link.
   * - lme_evgen.sv
     - 219
     - a_deliver_with_room restates o_gw_valid = queue_valid && i_gw_room.
     - fixed
     - replaced by a_report_held: a report stays at the head of its gateway
       queue, unchanged, until it is delivered
   * - lme_regs.sv
     - 131, 306-318
     - admin_msg_r is combinational (always_comb) but named as a register.
     - fixed
     - renamed admin_msg
   * - lme_replay.sv
     -
     - due_rst_n (i_rst_n && i_replay) drives the reset port of a FIFO.
     - fixed
     - The FIFO is reset by i_rst_n and cleared while i_replay is low.
   * - lme_ram_sp.sv
     - 187, 205
     - read_r selects the output mux and is control state without a reset,
       because the wrapper has no reset port.
     - open
     - It is loaded in every cycle from i_en and i_we, so it is known from
       the first read on, and it selects read data only, which has no
       meaning before the first read. No state change depends on it. A
       reset port would change the ports of every user for no change in
       behaviour.
   * - lme_ram_sp.sv
     - 72
     - The unused columns of the last tile are written with constant
       padding, and synthesis ties every such pin of a design to one net
       (2,280 macro pins in lme_match at the equities sizes, 2,844 at the
       futures sizes).
     - open
     - A constant net has no timing path, and the layout's repair of tie
       fan-out gives the pins tie cells near them. Leaving the pins open
       would let a macro input float.
   * - lme_ram_pdp.sv
     -
     - The flop limit 4096 repeats FLOP_MAX_BITS of the other two wrappers as a
       bare number.
     - fixed
     - All three wrappers take RAM_FLOP_MAX_BITS from lme_ram_pkg (4).
   * - lme_pretrade_ref.sv
     - 26, 30
     - SHIFT_W = LADDER_W - 5 and BITS_PER_STAGE(2) are bare (the 5 is
       WORD_BITS - 1).
     - fixed
     - SHIFT_W = LADDER_W - WORD_BITS + 1 (a word index with its sign), and
       DIV_STEP for the divider's two quotient bits a cycle
   * - lme_pretrade_ref.sv
     - 68-133
     - A 33-stage pipelined 65-bit divider serves one INSTR_REF or INSTR_TICK
       at a time.
     - fixed
     - One radix-4 step, the compare of a stage of lme_div, runs 33 times in
       the same number of cycles, in place of the 34 register stages. A
       throwaway testbench compared 3,000 random divisions with the / and %
       operators, and the pretrade tests passed. Area was not measured.
   * - lme_pretrade.sv, lme_hash.sv
     - pretrade 48, hash 41
     - A second lme_crc64 instance on a zero input makes the constant crc(0).
       It folds to a constant in synthesis but reads as logic.
     - fixed
     - localparam ZERO_CRC = crc64_of_zero(IMAGE_W), a constant function of
       the new lme_crc64_pkg, which lme_crc64 uses as well
   * - lme_pretrade.sv
     - 291-313
     - The TBL_DATA layout is written as bare bit ranges.
     - fixed
     - packed structs tbl_instr_data_t and tbl_part_data_t in lme_pkg, with
       an elaboration check that each is TBL_DATA_W bits
   * - lme_pretrade_ref.sv
     - 80-103
     - The radix-4 step of the REF and TICK divider repeats the three compares
       of a stage of lme_div.
     - fixed
     - div_radix4_step in the new lme_div_pkg, called by both. It works on a
       64-bit divisor, zero-extended, which leaves the compares and the low
       remainder bits unchanged, and lme_div checks the width at elaboration.
       Neither was synthesized after the change.
   * - lme_evgen_queue.sv
     - 48, 76
     - A pop is guarded by count_r != 0, and an assertion also forbids a pop
       when empty.
     - fixed
     - The guard is gone. i_pop moves the queue, and a_no_pop_when_empty
       stays.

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
     - Both blocks and their sections are gone.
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
   * - Interface
     - TBL_DATA
     - A TBL_INDEX out of range is said to load the fields of entry 0, while
       lme_pretrade returns zeros, as the Handle allocator and pre-trade
       document and the pre-trade testbench expect.
     - fixed
     - The register map decides. lme_pretrade now returns entry 0 for an
       index out of range, and its document and testbench expect that.
   * - Dispatcher
     - storage
     - The message store is given as 527 bits an entry, while ``pend_rec_t``
       held 591 bits.
     - fixed
     - 623 bits, with the display quantity of icebergs
   * - Pro-rata allocation unit
     - opening
     - The first paragraph says the core sends the unit only a level whose
       aggressor quantity is below its shown aggregate. A wide level is sent
       also when the quantity covers its shown aggregate, as the request
       table's qty row says, and the unit then fills every eligible order its
       shown quantity.
     - fixed
     - The level record's shown aggregate is now exact, so a level is taken
       whole exactly when the aggressor covers it, and a level above
       2\ :sup:`32` - 1 is always divided, because the aggressor's quantity
       has 32 bits. The first paragraph is right as it stands.

Read at integration
===================

The changes of this release to ``lme_mcancel``, ``lme_dispatch``,
``lme_match_walk``, ``lme_pchain`` and ``lme_regs`` were read once more as
differences against the tree before them. Both findings are fixed.

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - note
   * - lme_mcancel.sv
     - 260
     - The home table's pair 0 is read in every cycle that the scan leaves
       the port alone, also in cycles in which the core does not advance,
       where every other RAM access of the core domain waits for the enable.
       No write falls in such a cycle and the address is the same, so the
       read data are those a gated read would leave, but that rests on the
       state sequence and not on the enable.
     - fixed
     - The read is gated with ``i_advance``. walker_*, pchain_*, top_mass_*,
       top_disconnect*, top_walk_*, top_replay*, top_part_cancel and
       top_home_move pass under ``make test``.
   * - lme_match_prorata.sv
     -
     - ``lane_entry_t`` repeats the fields of ``out_t`` in
       ``lme_alloc_prorata`` with a valid bit, and ``o_entry`` copies them
       field by field once more, because the allocation unit's outputs are
       separate ports sized by ``ORDER_W``.
     - fixed
     - ``alloc_entry_t`` in ``lme_alloc_prorata_pkg``, sized for the largest
       build, is the unit's output port, the lane array and the core's entry
       (``alloc_t`` names it).

Pro-rata files read in full
===========================
.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - fix or reason
   * - lme_match_prorata.sv
     - 234-257
     - A lane that takes the pick in the cycle in which its context leaves
       the walk is never released, because no later step of that walk
       executes, and it stays owned by a context that is not walking.
     - fixed
     - Such a lane is flushed at once. a_owner_walking asserts that an owned
       lane's context is walking.
   * - lme_match_prorata.sv
     - 327-342
     - a_one_lane_a_context and a_no_entry_unowned name lane 0 and the pair
       of lanes 0 and 1 only.
     - fixed
     - Both are generated for every lane and every pair.
   * - lme_match_prorata.sv
     - 138-151
     - The candidate search of each context subtracts the total of each
       level taken whole and compares the rest with the next level's total,
       four 32-bit carry chains in a row in front of the pick register.
     - open
     - It meets the layout estimate. In ``lme_match`` at the futures sizes
       (``make synth SYNTH_RUNS=lme_match_futures``) the latest path into the
       pick register has 98 ps to spare, and the futures build at reduced
       size meets setup at WC after routing (Implementation, Release 1.1). A
       register inside the search would delay every request by a cycle.
   * - lme_alloc_prorata.sv
     - 184-187
     - The scan took a request in the cycle its last pass ended, while that
       level's entries could still be in the divider. The entries of a next
       level that skip the divider would then overtake them and be dropped by
       the emitter, and the unit would wait for them forever. The core
       flushes a unit between levels and the testbench waits for the last
       entry, so neither sent such a request.
     - fixed
     - A request is taken only once the level queue is empty. The level
       queue is two deep instead of four.
   * - lme_alloc_prorata_scan.sv
     - 336-365
     - The pass position, the pass scope, the group count and the boundary
       flag, which end the passes, were not reset. Each is loaded with a
       request before use.
     - fixed
     - reset
   * - lme_alloc_prorata_scan.sv
     - 143-150
     - The zero-share check added the two half products and then compared the
       sum with T, two carry chains in a row.
     - fixed
     - The check is the sign of one three-term sum.
   * - lme_alloc_prorata_emit.sv
     - 38
     - The outputs repeat the fields of the allocation entry one port each,
       and the unit copies them into its own record.
     - fixed
     - o_entry of type alloc_entry_t
   * - lme_alloc_prorata_emit.sv
     -
     - The aggressor's remaining quantity was carried through the output
       queue (32 bits in each of eight entries) to a port that the core does
       not read, since it keeps that quantity itself.
     - fixed
     - removed. a_rest_given reads the emitter's own remainder.
   * - lme_alloc_prorata_emit.sv
     - 173
     - The count of group orders still to cancel was not reset.
     - fixed
     - reset
   * - lme_alloc_prorata_emit.sv
     - 87-140
     - The fill of an order takes five 32-bit carry chains in a row (the
       share against the minimum, the room, the part of the rest, the fill and
       the aggressor's remainder) and ends at the level queue's pop.
     - open
     - It meets the layout estimate (``make synth
       SYNTH_RUNS=lme_alloc_prorata``), and with an ideal clock, before the
       synthesis tool's repair, it is 228 ps short at the level queue. The
       futures build at reduced size meets setup at WC after routing
       (Implementation, Release 1.1). A register inside the emitter would add
       a cycle to every entry.

Walker read in full
===================

``lme_mcancel`` was read in full, line by line, after the changes above, for
deadlocks, races, overflow at the largest sizes, unreset control state,
paths that cannot meet the clock, dense or cryptic code, dead code and
comments. Four checks found nothing wrong. ``issued_r`` is a 32-bit quantity
and counts at most NUM_ORDERS cancels, and the scan pointer stops at the last
pair. A cancel is decided only after a read that found room in the cancel
queue, and no other cancel is pushed in between, so a decided cancel always
has room. A returned walk operation never meets a full next stage
(``a_walk_start_once``), so the cursor takes either the waiting head or the
returned one. The unused count and full outputs of the two FIFOs carry waivers
with their reasons.

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - fix or reason
   * - lme_mcancel.sv
     - 258-269
     - The read address of pair 1 at a disconnect load depended on the
       compare of pair 0's read data, a RAM read to a RAM address in one
       cycle.
     - fixed
     - Pair 1 is read at every disconnect load, and its data count as
       scanned only when pair 0 held no participant on the port. The ports
       see the same cycles.
   * - lme_mcancel.sv
     - 224-229, 261-269
     - A request that finds the walker idle is loaded in its take cycle, so
       the dispatcher's take decision reaches the home table's read address
       through the bypass.
     - open
     - The table is in flops at every legal size (at most 512 entries of 4
       bits a bank), so the address drives a flop read mux and not a macro.
       The chain unit with the walker met its clock alone at the equities
       sizes with the returned head's read as its worst path (Known issues,
       Implementation). Both reduced builds, which hold it, meet setup at WC
       after routing (Implementation, Release 1.1).
   * - lme_mcancel.sv
     - 328-330
     - The comment on o_rd_index said that a register alone chose the
       address, while a returned head goes from the participant record's read
       data to the address in one cycle.
     - fixed
     - The comment names the path. The path itself is a listed known issue.
   * - lme_mcancel.sv
     - 218
     - The instrument scope was decoded from the scope byte of every request
       kind, so a disconnect marker rested on ingress leaving its scope zero.
     - fixed
     - decoded for participant requests only
   * - lme_mcancel.sv
     - 364
     - The scan pointer scan_r had no reset.
     - fixed
     - reset to zero
   * - lme_mcancel.sv
     - 445-486
     - act_r, cand_pair_r, next_part_r, next_head_r, next_tail_r, part_r,
       cur_r and tail_r have no reset.
     - open
     - They are data. Each is loaded before a reset flag (state_r, cand_r,
       slot_full_r or walking_r) lets it be read.
   * - lme_mcancel.sv
     - 554-556
     - Nothing checked NUM_PARTICIPANTS. With two participants the sweep
       writes pair 0 in its last cycle, and a load in the next enabled cycle
       would compare the data read before that write.
     - fixed
     - An elaboration check asks for a power of two of at least 4, inside
       the specification's range of 16 to 1,024.
   * - lme_mcancel.sv
     - 560-566
     - The participant and the instrument of a request are cut to the table
       widths without a check, so an out-of-range value would alias.
     - fixed
     - a_request_participant_range and a_request_instrument_range
   * - lme_mcancel.sv
     - 222, 256, 320
     - Two comments were joined with semicolons, and the scan read's nested
       condition had no label.
     - fixed
     - rephrased, and a label for the scan read


Iceberg orders read in full
===========================

The lines of the feature were read as described at the top, and their
findings stand in the tables of their file groups. These checks found nothing
wrong.

* Both level aggregates are kept on every path that writes a level record:
  the insert and join of ``lme_match_enter``, the removal of a cancel, a
  walker cancel or a replace that loses its place, the replace that keeps its
  place, the fills, refreshes and self-trade cancels of the walk and of the
  allocation entries, the clearing walks of expiry, instrument mass cancel
  and purge, and the fills and the stop of the uncross.
* The candidates of ``lme_price_time_fill`` give the rules of Iceberg orders
  in each case: a shown-pass fill short of the shown quantity, a fill that
  uses it up and refreshes to min(D, remaining), and a hidden-pass fill that
  leaves min(shown, remaining) on show. With D = 0 the shown quantity equals
  the remaining quantity, no refresh is taken and the results are those of
  the fill rule before icebergs. The sums of D are 33 bits wide, and the
  doubled shown quantity of the level candidates is taken modulo
  2\ :sup:`32`, as every 32-bit level sum is.
* A refresh that moves an order writes the level record, the next link of the
  old tail and the order's own previous link, one write to each RAM, in the
  walk, in an allocation entry and in the uncross. A refresh and an unlink
  never fall in one step, and at most one side of an uncross refreshes in a
  fill (``a_one_refresh``). The next step reads the links through the
  forwarding of ``lme_ram_pdp``. The next link of the new tail and the
  previous link of the new head are left stale, and no unlink reads them,
  because the level's head and tail decide every unlink.
* In a divided shown pass the orders filled up to their shown quantity form a
  prefix of the eligible orders in time order, because the top order is
  filled first and the rest of Q' is given in time order, and the group
  orders ahead of them have been cancelled or end the eligible orders. A
  refresh there is therefore of the level's head, as ``a_refresh_at_head``
  asserts. The emitter's refresh and the walk's agree while each mirror holds
  the shown quantity and hidden flag of the order store, which every order
  write of the core, the uncross's included, updates.
* The fill-or-kill count with a group gives the table of Matching in each
  mode: shown quantities ahead of a same-group order at its level, totals at
  every level before it, and totals of the orders outside the group under
  cancel oldest, held at all ones past 32 bits.
* The pro-rata decision taken when a level becomes the current one agrees
  with the request sent while the level was ahead, because a level is
  requested ahead only past levels whose total the aggressor covers, which
  it then takes in both passes.
* In the uncross only the last executable level of the cut side can hold
  more than the volume left when its cursor reaches it. The price rule's
  preference for the smaller imbalance keeps the levels of that side better
  than it at or below V(P), and a full side never holds more than the volume
  left. The volume left is settled before any level read (``a_left_settled``).
* Every new control register is reset: the beat indices of the journal and
  the replay reader, the journal's display register, the emitter's moved
  flag, the uncross's chunk flags and pending trade, ``part_r``, and the
  context fields ``last``, ``hidden`` and ``dry_whole`` with the contexts.
  ``second_data_r``, ``rec_extra_r`` and ``moved_first_r`` are data, loaded
  before they are read.
* A plain order keeps its two-beat journal record, its 32-byte hash image,
  the replace rule and the fill rule. ``part_r`` is now kept through a level
  instead of being taken again at every step, and for a level of plain
  orders the two differ only after a lane is granted, when ``at_level``
  alone keeps the context on its unit.
* The deepest new chains read are two carry chains ahead of a select: the sum
  of D and the shown quantity with its compare in the fill rule, ahead of the
  shown candidates and the level record written, and the hidden quantity with
  its compare to D in an uncross order read, ahead of the cursor register.
  The crcs of the state hash grew from 256 to 320 bits of input and the
  journal's and the replay reader's check gained one of 752 bits, a level
  more of exclusive-or each. None of these was measured here.

After the comment and format changes ``make lint`` and ``make elab`` passed,
and ``make test`` passed the unit groups match, auction, prorata and hash (69
tests, with match_iceberg_wide and match_prorata_iceberg_wide, and
match_prorata_mixed run as its listed known issue), front, replay and alloc
(41 tests), and the 17 tests of ``TESTS='top_iceberg_*_small'``. Sixteen more
runs of the core's random test with icebergs (seeds 101 to 108 in both builds,
30% to 90% icebergs, 5,000 messages each) passed as a probe outside the test
lists. No other top-level test, mutant row, synthesis or layout was run for
this reading.


Stop orders read in full
========================

Every line that stop and stop-limit orders added to or changed in ``rtl/``
(28 files, about 1,660 lines added) was read within its surroundings, against
the Interface's section Stop orders, the Matching core's section Stop orders
and the house style. ``lme_match_stop``, ``lme_pretrade_divide`` and
``lme_crc64_zeros`` were read in full. In the other files the changed hunks
were read with the code around them, and the rest of those modules was not
read again. The reading worked concrete cases through the code and looked for
rules implemented differently, hazards between the steps of a cascade, unreset
control state, widths at the specification's limits, new depth on the
execute stage's fill path and on the issue path, dead or repeated logic and
missing assertions. No fault that changes behaviour against the
specification, corrupts data or hangs was found. Nothing was simulated,
synthesized or laid out for this reading. The timing figures quoted below
are those of the Matching core document (Limits).

The open findings of the earlier tables on files that the change touched were
checked again. None was closed by it. The split of ``lme_pretrade`` left it
at the limit, and the journal's and the replay reader's bare beat index, the
reader's unchecked third beat, its missing three-beat assertions and the hash
unit's sliced display field are unchanged. Their rows above give the present
lines and state.

.. list-table::
   :header-rows: 1
   :widths: 16 9 35 6 34

   * - file
     - line
     - finding
     - state
     - fix or reason
   * - lme_match_exec.sv
     - 574-586
     - For every step other than a walk step the trigger check is formed from
       the header that the step leaves, two subtractions of the base and a
       compare per side, behind the head step's header read or the entry's new
       best trigger (itself a subtraction and a compare), and it then gates
       the done, the busy bit and the step. A new stop level can never be
       triggered at that point, because the head step rejects a trigger that
       the last price has reached.
     - open
     - The check could be formed from the header read and the step's new last
       price alone, as the walk step's is formed from the context. The
       synthesis runs with stops meet the layout estimate (+76 ps equities,
       +58 ps futures) with their latest path elsewhere, so the change waits
       for the layouts to show it.
   * - lme_match_head.sv
     - 91-97, 141-152
     - The STOP_PRICE compare of a new stop and of a replace is taken from the
       header read data, two subtractions and a compare, and selects o_enter
       and o_done, which steer the execute stage's choice of the entry path.
     - open
     - Same reason as the row above. The compare could use the last price's
       position relative to the base, kept in the header, and save one
       subtraction.
   * - lme_match_exec.sv, lme_match_hash.sv
     - exec 609-611, hash 85, 118-130
     - o_last_change is zero unless the step writes the header, and a walk
       step's header write follows its fill decision, so the 64-bit compare
       of last_upd and the load enable of upd_r now sit behind the fill path,
       although the comment on upd_r says it is off that path.
     - open
     - The change could be registered in every valid cycle and tested for zero
       in the hash unit's first stage. The path is not among the latest of the
       synthesis runs with stops, and the update reaches the hash unit in the
       same cycle either way.
   * - lme_match_enter.sv, lme_match_exec.sv
     - enter 86-87, exec 429-430
     - The clip of the protection to LADDER_TICKS is written out twice, at the
       entry of a stop and in the in-place replace.
     - open
     - One function in lme_match_pkg would serve both. Style only, for the next
       change of the files after the layouts and the final CI run.
   * - lme_match_stop.sv, lme_match_exec.sv
     - stop 131-161, exec 224-230, 290-310
     - The removal of a stop level (the bucket way, the bitmap word cleared
       below the bit, stop_level_left and the level's count and head) is
       written once in the trigger step and again in the remove step.
     - open
     - Both copies were read against each other and agree. A shared function
       would keep them so. Style only, with the same reason as the row above.
   * - lme_match_exec.sv
     - 584-585
     - The side of the next trigger is selected twice, once for side and again
       inside the index of best_trigger, where next_context.side could be
       used.
     - open
     - Style only, no change in the logic. Waits with the rows above.
   * - lme_pretrade_divide.sv, lme_pretrade.sv
     - divide 30, pretrade 35-39
     - DIV_STEP is a local copy in the new module, while lme_pretrade sizes
       LOT_LATENCY, LAST and its check pipeline from its own copy. A change of
       one alone would misalign the dividers' results with check_r[LAST],
       which only a_lot_aligned would show in simulation.
     - open
     - DIV_STEP should be a parameter of lme_pretrade_divide set by its parent,
       or the module should give its latency. Both copies are 2 now. Waits
       for the layouts and the final CI run on the frozen RTL.
   * - lme_pretrade_divide.sv
     - 7-28
     - The module takes stage 1's tick size and the base index and window
       flag of the last stage from its parent's pipeline, and gives the
       window flag back into it, so its stage alignment is kept in
       lme_pretrade. An output stands between the inputs of the port list.
     - open
     - The module could carry its own copies of the three fields through its
       stages, at the cost of their registers. Style, with the reason of the
       row above.
   * - lme_pretrade_divide.sv
     - 34-36
     - The comment gives a slack of 12 ps without the run that measured it.
     - open
     - The figure belongs in the Implementation document with its make target.
       A comment change, after the layouts and the final CI run.
   * - lme_pretrade.sv, lme_dispatch_pkg.sv
     - pretrade 574, dispatch 8-12, 93, 136
     - trigger_pos is formed by the divider, carried through pre-trade's
       output and stored in every pending-buffer entry (with a spare bit),
       and no unit of the core reads it. lme_match_stop only clears it.
     - open
     - The field shares its bits with ref_shift in the pending buffer's union,
       so dropping it saves no RAM, and synthesis removes the unread registers.
       The Interface lists it on the core message, so it goes with the next
       interface change.
   * - lme_journal.sv
     - 244-302, 359-363
     - D and the trigger take a queue and an SRAM buffer of their own, moved
       by the record pair's handshakes, with their own ready, valid and counts
       unread. The two pairs agree only while lme_fifo and lme_fifo_sram behave
       the same at 96 and 512 bits, and a_buffers_in_step checks that in
       simulation alone. The buffer adds a 64 by 96 RAM.
     - open
     - Both FIFO types were written to the same handshake rules, and every
       simulation of the journal checks a_buffers_in_step. A single buffer
       would need a third macro column for every record, which the change
       avoided. Kept, and listed for the next change of the journal.
   * - lme_match_hash.sv
     - 67-71
     - A stop's image places its type by assigning a concatenation to the
       shown and display fields, where a packed type of the 48-byte stop image
       would name ord_type and the zero bytes.
     - open
     - The place follows the stop image of the Interface (State hash) and
       agrees with it. Style only, with the sliced field of lme_hash above.
   * - lme_hash.sv
     - 167-185
     - A direct update now goes through the image CRC with its images masked
       by !i_upd_direct, and no assertion states that a direct update carries
       no image, or that old_stop and new_stop imply old_valid and new_valid.
     - open
     - lme_match_hash clears both images on a direct update and sets the stop
       flags only with the valid bits, so the masks are never needed. The
       assertions go in with the next change of the file.

These checks found nothing wrong.

* Entry. A new stop is placed at its trigger with the book bit set from the
  start of its message, its head step reads the stop words and the bucket at
  the trigger, and a trigger at or below the last price (buy) or at or above
  it (sell) is rejected with STOP_PRICE in every phase, with its unlink. A new
  stop level lower (buy) or higher (sell) than the best trigger becomes the
  best, and the record keeps the type, trigger, signed limit offset, clipped
  protection and self-trade mode. No market data leaves the entry, the
  remove, the in-place replace or the walk of a stop level.
* Trigger. The check goes to the buy side first and to the best trigger of
  the side, and the lookup, level and trigger steps take the oldest stop of
  that level. The trigger step clears the live bit, removes the stop as a
  remove step does, moves the best trigger to the next bit of the word in
  order or seeks another word, and sends TRIGGERED with the trigger price,
  the order quantity and the remaining quantity. The run message is a
  gateway new order with the stop's handle, participant, client order ID,
  side, self-trade group, remaining quantity, protection and self-trade mode,
  a market IOC order for a stop and a day limit order at the trigger's
  position plus the offset for a stop limit. Its sequence number, late flag,
  port, instrument and minimum allocation are those of the message that
  started the cascade, and the event index goes on counting. The signed
  offset and the limit's position relative to the base are one and two bits
  wider than a position, enough for every ladder, and a limit outside the
  ladder gives PURGE after TRIGGERED, the unlink, and the check again.
* Cascade. The triggered flag keeps the run acknowledged, so NO_LIQUIDITY and
  a LEVELS_FULL remainder are unsolicited cancels and no ack is sent. Every
  message that ends in continuous trading checks again, a walker cancel that
  finds its order gone does not, and a cascade ends because every trigger
  removes a stop.
* Cancel and replace. A replace is checked for the handle, then FIELD when
  its type differs from the record's, then STOP_PRICE for a stop type, then
  REPLACE_FILLED, and FIELD and STOP_PRICE carry the message's side and
  leaves 0. A stop keeps its place when the trigger's circular index and the
  price are unchanged and the quantity goes down. Otherwise it is removed,
  sought when its removal emptied the best word, and inserted at the new
  trigger, and it never walks. A triggered stop limit that rests has type 0
  in its record, so only a replace of type 0 names it.
* Clearing walks. After the book's passes the sell stops are walked with the
  first pass's limit and direction and the buy stops with the second pass's,
  each pass only when its ladder holds stops. The finish step clears both best
  triggers and, after a purge, seeks each side that still holds stops in the
  new base before the check. A snapshot and an uncross never reach the stop
  book, and their keys carry the book bit 0.
* Last price. INSTR_REF sets it at its position in the moved base, or in the
  old base for a full purge, INSTR_TICK and an accepted INSTR_ENABLE at the
  reference position that pre-trade attaches, every filling walk step at the
  price and position of the walk queue's first level, and an uncross with
  volume at the auction price. The base moves only in whole words, so the
  word of a trigger and the bit order inside it match the order of ladder
  positions. The header sweep at reset clears the stop summaries, the best
  triggers and the last price.
* State hash. A stop's 48-byte image and a plain order's or an iceberg's
  shorter one share the one CRC behind leading zero bytes, the last price's
  change enters at bits 383:320, the top bytes of both the 48-byte input and
  the 40-byte instrument image, and pre-trade's instrument delta is now over
  40 bytes with the last price left zero. The trigger step removes the stop's
  image, and a stop limit that rests enters with a plain image.
* Journal and replay. The extended bit is set exactly for a gateway new
  order or replace with a nonzero D or a stop type, and the three-beat check
  is the two-beat CRC moved over 256 zero bits, XOR the CRC of the third beat.
  With the start value and final XOR of CRC-64/XZ both all ones, this equals
  the CRC of all 752 bits, and the replay unit testbench forms its expected
  checks by a direct CRC (read, not run). The replay reader's split release
  time adds the carry of the low half and the delta's sign to the high half,
  which gives the 64-bit sum.
* Ingress, sequencer and pre-trade. Ingress rejects a trigger on types 0 and
  1, a stop type without tif day or with a display quantity, a stop with a
  price, and a replace of type 1, as the Interface's field table asks. The
  sequencer keeps the window of each push beside the entry and forms the due
  time one cycle behind the head, and its ripe and late flags are held low
  while the head is new, so they never use an earlier head's due time.
  Pre-trade gives LADDER and then TICK for the price or the trigger in the
  Interface's order, after LOT, and takes the trigger's position from the
  display divider, whose quotient is below LADDER_TICKS for every trigger in
  the ladder.
* Every new control register is reset. ``trigger_diff_r`` and the
  sequencer's ``due_r`` are data, used only behind a reset valid flag.

Exact level totals read in full
===============================

The changes for exact level totals were read as differences against the tree
with stop orders, each within its module: ``lme_pkg``, ``lme_match_pkg`` (the
level record, the level sum functions and the two record makers),
``lme_match_enter``, ``lme_match_exec``, ``lme_match_walk``,
``lme_match_stop``, ``lme_price_time_fill``, ``lme_auction_read``,
``lme_auction``, ``lme_auction_fill``, ``lme_match_prorata``,
``lme_alloc_prorata`` and ``lme_alloc_prorata_scan``. The splits of
``lme_pretrade`` and ``lme_match`` were read as moves of whole blocks, not line
by line. The reading worked the carry and borrow cases of ``level_plus``,
``level_less`` and ``level_offset`` through, including the refresh of a divided
pass, whose change of leaves minus twice the fill reaches -(2\ :sup:`33` - 2)
and is the one user of the offset's -2 case. It checked that every write of a
level record goes through these functions or opens a level of one order, that
every level record of market data is made by ``make_level_md`` or
``make_trade_md``, that the wide forms are chosen from the updated quantity
alone, and that the fill-or-kill count compares the exact sum with the order's
quantity. Nothing was found that changes behaviour against the specification.
Nothing was simulated or synthesized for this reading, and the figures of the
units' documents were not measured again. The sections above describe the
tree of their own reading, so the 32-bit level sums and the count held at all
ones in Iceberg orders read in full are those of that tree.

.. list-table::
   :header-rows: 1
   :widths: 18 8 40 8 26

   * - file
     - lines
     - finding
     - state
     - fix or reason
   * - lme_div.sv
     - 
     - No instance in the product takes the carry-select option any more,
       since the allocation unit's dividers moved to two quotient bits a stage.
     - fixed
     - The option now also covers stages of two quotient bits, and the
       pro-rata share dividers take it again. common_div_select_share and
       common_div_select_half run it at their widths.
   * - lme_pretrade_access.sv, lme_match_book.sv
     - 
     - The two splits were not proved equal to the modules they came from.
       The equivalence runs of both did not finish.
     - open
     - The same tests pass before and after each split with the same seeds,
       the match tests with identical logs and cycle counts, and the split
       pre-trade holds the same registers by name and width. The layouts of
       both reduced builds ran on the split tree and prove its units against
       their RTL.
   * - lme_alloc_prorata_scan.sv
     - 
     - Two paths from the mirror's read data still carry more than a select
       before a register: the self-trade group compare that sets an order's
       kind, and the next link, which is the following read address.
     - open
     - Registering the next link would halve the scan's read rate. Both met
       the clock in the synthesis figures of the Pro-rata allocation unit
       document.
   * - dv/tb/tb_lme_mass.svh
     - 
     - The mass tests count walker records of md_type 2 and 3 only, so a walk
       over a level past 32 bits would be counted short.
     - open
     - Their books stay below 32 bits. The scoreboard checks every record of
       those runs against the model.

Sequencing and idle mends read in full
======================================

The mends of the disconnect marker's timestamp, the late and release windows,
the live number after a replay and STATUS.IDLE were read as differences
against the tree with exact level totals, each within its module:
``lme_seq``, ``lme_ingress``, ``lme_host``, ``lme_regs`` and the wiring in
``lme_top``. The reading worked the window registers through a raise, a fall,
a fall during the hold and a raise during it, checked that no adder or compare
follows ``i_time`` before a register, that the live number is loaded only on a
take by the handle allocator and that nothing is loaded into the sequencer's
output while CTRL.REPLAY is set, and followed each term of IDLE from the cycle
of a last beat, a link fall and a CMD write to the dispatcher's take. Nothing
was found that changes behaviour against the specification. Nothing was
simulated or synthesized for this reading beyond the tests named in the test
plan.

.. list-table::
   :header-rows: 1
   :widths: 18 8 40 8 26

   * - file
     - lines
     - finding
     - state
     - fix or reason
   * - lme_ingress.sv, lme_host.sv, lme_regs.sv
     - 
     - The first cycle of STATUS.IDLE is formed combinationally from the
       gateway inputs and from the AXI4-Lite write handshakes, through the
       host into the read data and CTRL.REPLAY registers of the register
       file.
     - open
     - The specification clears IDLE from the cycle of the last beat and of
       the CMD write. The register file's own layout times ``i_idle`` as an
       input at 20% of the period, which no longer describes this path, and
       the layouts of the shipped builds time it through.
   * - lme_seq.sv
     - 
     - The hold of W_R after a fall is not needed for ordering, because a
       message blocks every release from the cycle after its push, where its
       W_L is already the lower value.
     - open
     - The specification states the hold, and it delays releases by at most
       SEQ_W_FALL_CYCLES cycles after a fall.
   * - lme_seq.sv
     - 
     - A step of ``i_time`` of 2\ :sup:`14` ns or more in one cycle is taken
       as 16,383 ns, so W_L reaches HOLD_W at once.
     - open
     - Such a step is far past the step limit of the specification, under
       which the ordering holds.
