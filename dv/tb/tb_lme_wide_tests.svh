  // levels past 32 bits, with fills and records worked out by hand beside the model's judgement

  localparam longint unsigned WIDE_MAX = 64'hFFFF_FFFF;
  localparam longint unsigned WIDE_2_32 = 64'h1_0000_0000;

  function automatic msg_bits_t wide_order(int side, int participant, int instrument, longint price,
                                           longint unsigned qty, longint clord, int tif = TIF_DAY, int stp = 0);
    return new_order(side, participant, instrument, price, int'(32'(qty)), tif, stp, clord);
  endfunction

  function automatic void wide_rest(int instrument, int side, longint price, longint unsigned qty, longint clord,
                                    int k = 0, int stp = 0);
    send(0, wide_order(side, maker(k), instrument, price, qty, clord, TIF_DAY, stp));
  endfunction

  function automatic void wide_take(int instrument, int side, longint price, longint unsigned qty, longint clord,
                                    int tif = TIF_DAY, int stp = 0);
    send(1 % NG, wide_order(side, taker(0), instrument, price, qty, clord, tif, stp));
  endfunction

  function automatic msg_bits_t wide_replace(int participant, int instrument, logic [31:0] handle, longint price,
                                             longint unsigned qty, longint clord);
    msg_bits_t bits;
    bits = replace_order(participant, instrument, handle, price, int'(32'(qty)));
    bits[8*8+:64] = 64'(clord);
    return bits;
  endfunction

  // the last record with this type, side and price, of one cause or, with seq 0, of any
  function automatic int wide_find(longint unsigned seq, int md_type, int side, longint price);
    int found;
    found = -1;
    foreach (iceberg_md[i])
      if ((seq == 0 || iceberg_md[i].image.seq == seq) && iceberg_md[i].image.md_type == 8'(md_type) &&
          iceberg_md[i].image.side == 8'(side) && iceberg_md[i].image.price == 64'(price))
        found = i;
    return found;
  endfunction

  // the sequence number of the last record of a type, for the causes that are admin commands
  function automatic longint unsigned wide_last_seq(int md_type);
    longint unsigned seq;
    seq = 0;
    foreach (iceberg_md[i]) if (iceberg_md[i].image.md_type == 8'(md_type)) seq = iceberg_md[i].image.seq;
    return seq;
  endfunction

  function automatic void wide_words(string label, longint unsigned seq, int md_type, int side, longint price,
                                     logic [31:0] words[6]);
    int found;
    bit same;
    md_wire_t image;
    logic [31:0] seen[6];
    found = wide_find(seq, md_type, side, price);
    if (found < 0) begin
      iceberg_check(0, $sformatf("%s: no record of type %0d side %0d at %0d for seq %0d", label, md_type, side,
                                 price, seq));
      return;
    end
    image = iceberg_md[found].image;
    seen = '{image.word_a, image.word_b, image.word_c, image.word_d, image.word_e, image.word_f};
    same = 1;
    foreach (seen[k]) if (seen[k] !== words[k]) same = 0;
    iceberg_check(same,
                  $sformatf("%s: record of type %0d at %0d has words %0d %0d %0d %0d %0d %0d, worked out %0d %0d %0d %0d %0d %0d",
                            label, md_type, price, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], words[0],
                            words[1], words[2], words[3], words[4], words[5]));
  endfunction

  // A level record in the layout of Market data. An add carries one order's quantity and a delete nothing, and
  // a change or snapshot level past 32 bits takes its wide form with the high word in word c.
  function automatic void wide_level(string label, longint unsigned seq, int md_type, int side, longint price,
                                     longint unsigned qty, int count);
    case (md_type)
      MD_LEVEL_ADD: wide_words(label, seq, md_type, side, price, '{qty[31:0], 32'(count), 0, 0, 0, 0});
      MD_LEVEL_DELETE: wide_words(label, seq, md_type, side, price, '{0, 0, 0, 0, 0, 0});
      default: begin
        if (qty > WIDE_MAX) md_type = md_type == MD_SNAPSHOT_LEVEL ? MD_SNAPSHOT_LEVEL_WIDE : MD_LEVEL_CHANGE_WIDE;
        wide_words(label, seq, md_type, side, price, '{qty[31:0], 32'(count), qty[63:32], 0, 0, 0});
      end
    endcase
  endfunction

  function automatic void wide_trade(string label, longint aggressor, int side, longint price,
                                     longint unsigned traded, int orders, longint unsigned after, int count);
    wide_words(label, cause_of(aggressor), MD_TRADE, side, price,
               '{traded[31:0], 32'(orders), after[31:0], 32'(count), after[63:32], 0});
  endfunction

  // uncross

  // Buys of 3,000,000,000 and 2^32 - 1 at 20 and 2^32 - 1 at 21, sells of 2,000,000,000 and 2^32 - 1 at 20
  // and 2,000,000,000 at 21. B(20) = 11,589,934,590 and S(20) = 6,294,967,295 give the most volume, while
  // B(21) = 4,294,967,295 and S(21) = 8,294,967,295 give less; with the levels at 20 cut to 32 bits, 21 would
  // win. The sells are full and the buys are cut at 20, where the first buy takes the 2,000,000,000 left.
  task automatic wide_uncross_book(int instrument, longint base);
    wide_rest(instrument, SIDE_BUY, 20, 3_000_000_000, base, 0);
    wide_rest(instrument, SIDE_BUY, 20, WIDE_MAX, base + 1, 1);
    wide_rest(instrument, SIDE_BUY, 21, WIDE_MAX, base + 2, 2);
    wide_rest(instrument, SIDE_SELL, 20, 2_000_000_000, base + 3, 3);
    wide_rest(instrument, SIDE_SELL, 20, WIDE_MAX, base + 4, 0);
    wide_rest(instrument, SIDE_SELL, 21, 2_000_000_000, base + 5, 1);
    settle();
  endtask

  task automatic wide_uncross_check(int instrument, longint base);
    longint unsigned seq;
    expect_auction(20, 6_294_967_295, 5_294_967_295, 0);
    seq = model.uncrosses[$].seq;
    wide_words("uncross at 20", seq, MD_AUCTION, 0, 20, '{1_999_999_999, 999_999_999, 0, 0, 1, 1});
    expect_uncross("uncross at 20", base, '{2_000_000_000}, 1_000_000_000);
    iceberg_check(reports_for(base + 1, RPT_FILL).size() == 0, "uncross at 20: the second buy at 20 filled");
    expect_uncross("uncross at 20", base + 2, '{2_000_000_000, 2_294_967_295}, 0);
    expect_uncross("uncross at 20", base + 3, '{2_000_000_000}, 0);
    expect_uncross("uncross at 20", base + 4, '{2_294_967_295, 2_000_000_000}, 0);
    iceberg_check(reports_for(base + 5, RPT_FILL).size() == 0, "uncross at 20: the sell at 21 filled");
    wide_level("uncross at 20, buys at 21", seq, MD_LEVEL_DELETE, SIDE_BUY, 21, 0, 0);
    wide_level("uncross at 20, buys at 20", seq, MD_LEVEL_CHANGE, SIDE_BUY, 20, 5_294_967_295, 2);
    wide_level("uncross at 20, sells at 20", seq, MD_LEVEL_DELETE, SIDE_SELL, 20, 0, 0);
  endtask

  // after the uncross a sell of 1 trades against the buys left at 20
  task automatic wide_uncross_after(int instrument, longint base);
    wide_take(instrument, SIDE_SELL, 20, 1, base + 6, TIF_IOC);
    settle();
    expect_fills("sell of 1 after the uncross", base + 6, '{base}, '{1});
    wide_trade("sell of 1 after the uncross", base + 6, SIDE_SELL, 20, 1, 1, 5_294_967_294, 2);
  endtask

  task automatic wide_uncross();
    wide_uncross_book(0, 'hB100);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    settle();
    wide_uncross_check(0, 'hB100);
    wide_uncross_after(0, 'hB100);
    clear_book(0);
  endtask

  // market data of a wide level

  task automatic wide_records_run(int instrument, longint base);
    logic [31:0] handle;
    longint unsigned seq;

    // 2^32 - 1, then 2^33 - 2 and 2^33 exactly, and a buy for the snapshot
    wide_rest(instrument, SIDE_SELL, 30, WIDE_MAX, base, 0);
    settle();
    wide_rest(instrument, SIDE_SELL, 30, WIDE_MAX, base + 1, 1);
    settle();
    wide_rest(instrument, SIDE_SELL, 30, 2, base + 2, 2);
    wide_rest(instrument, SIDE_BUY, 10, 5, base + 3, 3);
    settle();
    wide_level("first order", cause_of(base), MD_LEVEL_ADD, SIDE_SELL, 30, WIDE_MAX, 1);
    wide_level("second order", cause_of(base + 1), MD_LEVEL_CHANGE, SIDE_SELL, 30, 8_589_934_590, 2);
    wide_level("third order", cause_of(base + 2), MD_LEVEL_CHANGE, SIDE_SELL, 30, 8_589_934_592, 3);
    admin(ADMIN_SNAPSHOT, instrument);
    settle();
    seq = wide_last_seq(MD_SNAPSHOT_BEGIN);
    wide_level("snapshot", seq, MD_SNAPSHOT_LEVEL, SIDE_BUY, 10, 5, 1);
    wide_level("snapshot", seq, MD_SNAPSHOT_LEVEL, SIDE_SELL, 30, 8_589_934_592, 3);

    // trades that leave 2^33 - 3, then 2^32 exactly
    wide_take(instrument, SIDE_BUY, 30, 3, base + 4, TIF_IOC);
    settle();
    expect_fills("buy of 3", base + 4, '{base}, '{3});
    wide_trade("buy of 3", base + 4, SIDE_BUY, 30, 3, 1, 8_589_934_589, 3);
    wide_take(instrument, SIDE_BUY, 30, 4_294_967_293, base + 5, TIF_IOC);
    settle();
    expect_fills("buy of 2^32 - 3", base + 5, '{base, base + 1}, '{4_294_967_292, 1});
    wide_trade("buy of 2^32 - 3", base + 5, SIDE_BUY, 30, 4_294_967_293, 2, WIDE_2_32, 2);

    // a join to 2^33 - 1, a replace that keeps its place, and cancels down to an empty level
    wide_rest(instrument, SIDE_SELL, 30, WIDE_MAX, base + 6, 3);
    settle();
    wide_level("join", cause_of(base + 6), MD_LEVEL_CHANGE, SIDE_SELL, 30, 8_589_934_591, 3);
    handle_by_clord(base + 1, handle);
    send(0, wide_replace(maker(1), instrument, handle, 30, WIDE_MAX - 1000, base + 12));
    settle();
    wide_level("replace that keeps its place", cause_of(base + 12), MD_LEVEL_CHANGE, SIDE_SELL, 30, 8_589_933_591,
               3);
    handle_by_clord(base + 6, handle);
    send(0, cancel_order(maker(3), instrument, handle));
    settle();
    wide_level("cancel", 0, MD_LEVEL_CHANGE, SIDE_SELL, 30, 4_294_966_296, 2);
    handle_by_clord(base + 2, handle);
    send(0, cancel_order(maker(2), instrument, handle));
    settle();
    wide_level("cancel", 0, MD_LEVEL_CHANGE, SIDE_SELL, 30, 4_294_966_294, 1);
    handle_by_clord(base + 12, handle);
    send(0, cancel_order(maker(1), instrument, handle));
    settle();
    wide_level("cancel", 0, MD_LEVEL_DELETE, SIDE_SELL, 30, 0, 0);

    // icebergs of 2^32 - 1 showing 1,000,000 each publish their shown aggregate only
    send(0, with_display(wide_order(SIDE_SELL, maker(0), instrument, 40, WIDE_MAX, base + 7), 1_000_000));
    settle();
    send(0, with_display(wide_order(SIDE_SELL, maker(1), instrument, 40, WIDE_MAX, base + 8), 1_000_000));
    settle();
    wide_level("first iceberg", cause_of(base + 7), MD_LEVEL_ADD, SIDE_SELL, 40, 1_000_000, 1);
    wide_level("second iceberg", cause_of(base + 8), MD_LEVEL_CHANGE, SIDE_SELL, 40, 2_000_000, 2);
    wide_take(instrument, SIDE_BUY, 40, 2_500_000, base + 9, TIF_IOC);
    settle();
    expect_fills("buy of 2,500,000 over icebergs", base + 9, '{base + 7, base + 8, base + 7},
                 '{1_000_000, 1_000_000, 500_000});
    wide_trade("buy of 2,500,000 over icebergs", base + 9, SIDE_BUY, 40, 2_500_000, 2, 2_000_000, 2);

    // an instrument mass cancel of a level of 2^33 - 2
    wide_rest(instrument, SIDE_SELL, 31, WIDE_MAX, base + 10, 0);
    wide_rest(instrument, SIDE_SELL, 31, WIDE_MAX, base + 11, 1);
    settle();
    clear_book(instrument);
    settle();
    wide_level("instrument mass cancel", 0, MD_LEVEL_CHANGE, SIDE_SELL, 31, WIDE_MAX, 1);
    wide_level("instrument mass cancel", 0, MD_LEVEL_DELETE, SIDE_SELL, 31, 0, 0);
  endtask

  task automatic wide_records();
    wide_records_run(0, 'hB200);
  endtask

  // FOK

  task automatic wide_fok();
    // a level of exactly 2^32, which cut to 32 bits would count nothing
    wide_rest(0, SIDE_SELL, 30, WIDE_MAX, 'hB300, 0);
    wide_rest(0, SIDE_SELL, 30, 1, 'hB301, 1);
    settle();
    wide_level("level of 2^32", cause_of('hB301), MD_LEVEL_CHANGE, SIDE_SELL, 30, WIDE_2_32, 2);
    wide_take(0, SIDE_BUY, 30, WIDE_MAX, 'hB302, TIF_FOK);
    settle();
    expect_fok_whole("FOK against a level of 2^32", 'hB302, WIDE_MAX);
    expect_fills("FOK against a level of 2^32", 'hB302, '{'hB300}, '{WIDE_MAX});
    wide_trade("FOK against a level of 2^32", 'hB302, SIDE_BUY, 30, WIDE_MAX, 1, 1, 1);
    clear_book(0);

    // Cancel oldest leaves the group's order of 2^32 - 1 out of a level of 8,294,967,294, so the count is
    // 294,967,295 + 3,999,999,999 = 2^32 - 2.
    set_mode(taker(0), STP_CANCEL_OLDEST);
    wide_rest(0, SIDE_SELL, 29, 294_967_295, 'hB310, 0);
    wide_rest(0, SIDE_SELL, 30, WIDE_MAX, 'hB311, 1, 7);
    wide_rest(0, SIDE_SELL, 30, 3_999_999_999, 'hB312, 2);
    settle();
    wide_take(0, SIDE_BUY, 30, WIDE_MAX, 'hB313, TIF_FOK, 7);
    settle();
    expect_reject("FOK one lot above the count, cancel oldest", 'hB313, RSN_FOK_UNFILLABLE);
    wide_take(0, SIDE_BUY, 30, WIDE_MAX - 1, 'hB314, TIF_FOK, 7);
    settle();
    expect_fok_whole("FOK equal to the count, cancel oldest", 'hB314, WIDE_MAX - 1);
    expect_fills("FOK equal to the count, cancel oldest", 'hB314, '{'hB310, 'hB312}, '{294_967_295, 3_999_999_999});
    expect_cancel("FOK equal to the count, cancel oldest", 'hB311, RSN_SELF_TRADE, WIDE_MAX);
    clear_book(0);

    // Cancel newest stops the count at the group's order, inside a level of 12,589,934,590, so the count is
    // 294,967,294 + 4,000,000,000 = 2^32 - 2.
    set_mode(taker(0), STP_CANCEL_NEWEST);
    wide_rest(0, SIDE_SELL, 29, 294_967_294, 'hB320, 0);
    wide_rest(0, SIDE_SELL, 30, 4_000_000_000, 'hB321, 1);
    wide_rest(0, SIDE_SELL, 30, WIDE_MAX, 'hB322, 2, 7);
    wide_rest(0, SIDE_SELL, 30, WIDE_MAX, 'hB323, 3);
    settle();
    wide_take(0, SIDE_BUY, 30, WIDE_MAX, 'hB324, TIF_FOK, 7);
    settle();
    expect_reject("FOK one lot above the count, cancel newest", 'hB324, RSN_FOK_UNFILLABLE);
    wide_take(0, SIDE_BUY, 30, WIDE_MAX - 1, 'hB325, TIF_FOK, 7);
    settle();
    expect_fok_whole("FOK equal to the count, cancel newest", 'hB325, WIDE_MAX - 1);
    expect_fills("FOK equal to the count, cancel newest", 'hB325, '{'hB320, 'hB321}, '{294_967_294, 4_000_000_000});
    iceberg_check(reports_for('hB325, RPT_UNSOLICITED).size() == 0 && reports_for('hB322, RPT_UNSOLICITED).size() == 0,
                  "FOK equal to the count, cancel newest: a self-trade cancel");
    wide_trade("FOK equal to the count, cancel newest", 'hB325, SIDE_BUY, 30, 4_000_000_000, 1, 8_589_934_590, 2);
    clear_book(0);
  endtask

  // pro-rata levels past 32 bits

  task automatic wide_prorata();
    // no top order, T = 7,000,000,000 and Q = 1,000,000,000: shares 428,571,428, 428,571,428 and 142,857,142,
    // and the first order in time order takes the 2 left
    level_without_top(0, SIDE_SELL, 60, '{32'd3_000_000_000, 32'd3_000_000_000, 32'd1_000_000_000});
    wide_take(0, SIDE_BUY, 60, 1_000_000_000, 'hB400, TIF_IOC);
    settle();
    wide_trade("divided level of 7,000,000,000", 'hB400, SIDE_BUY, 60, 1_000_000_000, 3, 6_000_000_000, 3);
    begin
      iceberg_report_q fills;
      fills = reports_of(cause_of('hB400), RPT_FILL, 1);
      iceberg_check(fills.size() == 3 && fills[0].image.qty == 428_571_430 && fills[1].image.qty == 428_571_428 &&
                    fills[2].image.qty == 142_857_142,
                    $sformatf("divided level of 7,000,000,000: fills %0d, %0d and %0d, worked out 428,571,430, 428,571,428 and 142,857,142",
                              fills.size() > 0 ? fills[0].image.qty : 0, fills.size() > 1 ? fills[1].image.qty : 0,
                              fills.size() > 2 ? fills[2].image.qty : 0));
    end
    clear_book(0);

    // a top order of 1 and two of 2^32 - 1: Q' = 2^32 - 2 and each share is (2^32 - 2) (2^32 - 1) / (2^33 - 2),
    // a product past 2^63
    wide_rest(0, SIDE_SELL, 61, 1, 'hB410, 0);
    wide_rest(0, SIDE_SELL, 61, WIDE_MAX, 'hB411, 1);
    wide_rest(0, SIDE_SELL, 61, WIDE_MAX, 'hB412, 2);
    settle();
    wide_take(0, SIDE_BUY, 61, WIDE_MAX, 'hB413, TIF_IOC);
    settle();
    expect_fills("divided level behind a top order", 'hB413, '{'hB410, 'hB411, 'hB412},
                 '{1, 2_147_483_647, 2_147_483_647});
    wide_trade("divided level behind a top order", 'hB413, SIDE_BUY, 61, WIDE_MAX, 3, WIDE_2_32, 2);
    clear_book(0);

    // Icebergs of 2^32 - 1 showing 1,000,000 and 3,000,000 get shares of their shown quantities. A guard at 61
    // leaves their level without a top order.
    wide_rest(0, SIDE_SELL, 61, 1, 'hB42F, 3);
    settle();
    send(0, with_display(wide_order(SIDE_SELL, maker(0), 0, 62, WIDE_MAX, 'hB420), 1_000_000));
    send(0, with_display(wide_order(SIDE_SELL, maker(1), 0, 62, WIDE_MAX, 'hB421), 3_000_000));
    settle();
    begin
      logic [31:0] guard;
      handle_by_clord('hB42F, guard);
      send(0, cancel_order(maker(3), 0, guard));
      settle();
    end
    wide_take(0, SIDE_BUY, 62, 2_000_000, 'hB422, TIF_IOC);
    settle();
    expect_fills("divided level of icebergs", 'hB422, '{'hB420, 'hB421}, '{500_000, 1_500_000});
    wide_trade("divided level of icebergs", 'hB422, SIDE_BUY, 62, 2_000_000, 2, 2_000_000, 2);

    // the same level taken whole: both refresh, and the first takes 500,000 in the hidden pass
    wide_take(0, SIDE_BUY, 62, 2_500_000, 'hB423, TIF_IOC);
    settle();
    expect_fills("level of icebergs taken whole", 'hB423, '{'hB420, 'hB421, 'hB420}, '{500_000, 1_500_000, 500_000});
    wide_trade("level of icebergs taken whole", 'hB423, SIDE_BUY, 62, 2_500_000, 2, 4_000_000, 2);
    clear_book(0);
  endtask

  // replay of a run with wide levels: the records, an uncross and a trade after it, then every stream and the
  // hashes of the replay against the live run's
  task automatic wide_replay();
    int call_instrument;
    replay_options();
    replay_instruments = NUM_INSTRUMENTS >= 2 ? 2 : 1;
    call_instrument = replay_instruments - 1;
    replay_live_start(1);
    set_hold_w(200);
    iceberg_watch_start();
    wide_records_run(0, 'hB500);
    live_checkpoint();
    live_call_start(call_instrument, 0);
    drain(200);
    wide_uncross_book(call_instrument, 'hB600);
    live_call_end(call_instrument, 0);
    settle();
    wide_uncross_check(call_instrument, 'hB600);
    wide_uncross_after(call_instrument, 'hB600);
    live_checkpoint();
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0);
    replay_drain();
    iceberg_watch_stop();
    replay_live_end();
    replay_begin(25, 2);
    replay_feed();
    replay_close();
  endtask

  // only the participants the cases use, so that the sixteen-gateway runs skip most of the set-up
  task automatic wide_setup(int phase);
    int used[$];
    used = '{maker(0), maker(1), maker(2), maker(3), taker(0)};
    foreach (used[k]) admin(ADMIN_PART_CONFIG, 0, used[k], 0, 0, 0, ((used[k] % NG) << 4) | (STP_CANCEL_NEWEST << 1) | 1);
    admin(ADMIN_INSTR_ENABLE, 0, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, phase);
    repeat (20) @(posedge clk);
  endtask

  task automatic test_wide();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "records";
    if (name == "replay") begin
      wide_replay();
      return;
    end
    if (name == "prorata" && ALLOC_MODE != ALLOC_PRO_RATA) begin
      fail("the wide pro-rata case runs in the pro-rata build only");
      return;
    end
    wide_setup(name == "uncross" ? PHASE_PRE_OPEN : PHASE_CONTINUOUS);
    set_hold_w(200);
    iceberg_watch_start();
    case (name)
      "uncross": `LME_TEST_PROCESS(wide_uncross())
      "records": `LME_TEST_PROCESS(wide_records())
      "fok": `LME_TEST_PROCESS(wide_fok())
      "prorata": `LME_TEST_PROCESS(wide_prorata())
      default: fail($sformatf("unknown wide case %s", name));
    endcase
    iceberg_watch_stop();
    $display("note: wide case %s done at cycle %0d", name, cycle);
  endtask
