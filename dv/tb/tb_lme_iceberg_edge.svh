  // corner cases of iceberg orders, with fills and records worked out by hand beside the model's judgement

  function automatic msg_bits_t sell_id(int participant, longint price, int qty, longint clord, int tif = TIF_DAY,
                                        int stp = 0);
    return new_order(SIDE_SELL, participant, 0, price, qty, tif, stp, clord);
  endfunction

  function automatic msg_bits_t edge_market(int side, int participant, int qty, int tif, longint clord);
    return order_image(MSG_NEW, 8'(side), ORD_MARKET, 8'(tif), 16'(participant), 0, 64'(clord), 0, 32'(qty), 0, 0, 0,
                       0);
  endfunction

  // The last record of a type at a side and price sent for the order's message, with its level qty and count.
  // A level change past 32 bits is looked for in its wide form, whose word c holds the high word.
  function automatic void expect_level(string label, longint clord, int md_type, int side, longint price,
                                       longint unsigned level_qty, int orders);
    longint unsigned seq;
    int found;
    if (md_type == MD_LEVEL_CHANGE && level_qty > 64'hFFFF_FFFF) md_type = MD_LEVEL_CHANGE_WIDE;
    seq = cause_of(clord);
    found = -1;
    foreach (iceberg_md[i])
      if (iceberg_md[i].image.md_type == 8'(md_type) && iceberg_md[i].image.seq == seq &&
          iceberg_md[i].image.side == 8'(side) && iceberg_md[i].image.price == 64'(price))
        found = i;
    if (found < 0) begin
      iceberg_check(0, $sformatf("%s: no record of type %0d at %0d for %0h", label, md_type, price, clord));
      return;
    end
    iceberg_check(iceberg_md[found].image.word_a == level_qty[31:0] && iceberg_md[found].image.word_b == 32'(orders) &&
                  iceberg_md[found].image.word_c == (md_type == MD_LEVEL_CHANGE_WIDE ? level_qty[63:32] : 32'd0),
                  $sformatf("%s: record of type %0d at %0d shows %0d (high word %0d) in %0d orders, worked out %0d in %0d",
                            label, md_type, price, iceberg_md[found].image.word_a, iceberg_md[found].image.word_c,
                            iceberg_md[found].image.word_b, level_qty, orders));
  endfunction

  // traded quantity and orders filled of the aggressor's trade record at a price
  function automatic void expect_traded(string label, longint aggressor, longint price, longint unsigned traded,
                                        int orders);
    longint unsigned seq;
    int found;
    seq = cause_of(aggressor);
    found = -1;
    foreach (iceberg_md[i])
      if (iceberg_md[i].image.md_type == MD_TRADE && iceberg_md[i].image.seq == seq &&
          iceberg_md[i].image.price == 64'(price))
        found = i;
    if (found < 0) begin
      iceberg_check(0, $sformatf("%s: no trade record at %0d", label, price));
      return;
    end
    iceberg_check(iceberg_md[found].image.word_a == 32'(traded) && traded <= 64'hFFFF_FFFF &&
                  iceberg_md[found].image.word_b == 32'(orders),
                  $sformatf("%s: trade record at %0d trades %0d over %0d orders, worked out %0d over %0d", label,
                            price, iceberg_md[found].image.word_a, iceberg_md[found].image.word_b, traded, orders));
  endfunction

  // the levels of the last snapshot, in the order sent
  function automatic void expect_snapshot(string label, int sides[$], longint prices[$], longint unsigned qtys[$],
                                          int counts[$]);
    int begin_at;
    int n;
    begin_at = -1;
    foreach (iceberg_md[i]) if (iceberg_md[i].image.md_type == MD_SNAPSHOT_BEGIN) begin_at = i;
    if (begin_at < 0) begin
      iceberg_check(0, $sformatf("%s: no snapshot", label));
      return;
    end
    n = 0;
    for (int i = begin_at + 1; i < iceberg_md.size(); i++) begin
      md_wire_t image;
      image = iceberg_md[i].image;
      if (image.seq != iceberg_md[begin_at].image.seq) continue;
      if (image.md_type == MD_SNAPSHOT_END) break;
      if (!(image.md_type inside {MD_SNAPSHOT_LEVEL, MD_SNAPSHOT_LEVEL_WIDE})) continue;
      if (n < prices.size())
        iceberg_check(image.side == 8'(sides[n]) && image.price == 64'(prices[n]) &&
                      {image.md_type == MD_SNAPSHOT_LEVEL_WIDE ? image.word_c : 32'd0, image.word_a} == qtys[n] &&
                      (image.md_type == MD_SNAPSHOT_LEVEL_WIDE) == (qtys[n] > 64'hFFFF_FFFF) &&
                      image.word_b == 32'(counts[n]),
                      $sformatf("%s: snapshot level %0d is side %0d at %0d with %0d in %0d orders, worked out side %0d at %0d with %0d in %0d",
                                label, n, image.side, $signed(image.price), image.word_a, image.word_b, sides[n],
                                prices[n], qtys[n], counts[n]));
      n++;
    end
    iceberg_check(n == prices.size(), $sformatf("%s: %0d snapshot levels, worked out %0d", label, n, prices.size()));
  endfunction

  function automatic void expect_no_fill(string label, longint clord);
    iceberg_check(reports_for(clord, RPT_FILL).size() == 0 && reports_for(clord, RPT_UNSOLICITED).size() == 0,
                  $sformatf("%s: %0h was filled or cancelled", label, clord));
  endfunction

  // an aggressor that fills in part and rests

  task automatic edge_aggressor();
    // an iceberg buy of 100 shown 30 takes a plain sell and both passes of a lone iceberg, then rests 50 shown 30
    send(0, sell_id(maker(0), 10, 20, 'h7000));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 11, 30, 6, 0, 'h7001));
    settle();
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 11, 100, 30, 0, 'h7002));
    settle();
    expect_fills("iceberg aggressor", 'h7002, '{'h7000, 'h7001, 'h7001}, '{20, 6, 24});
    expect_traded("iceberg aggressor, lone iceberg", 'h7002, 11, 30, 1);
    expect_level("iceberg aggressor rests", 'h7002, MD_LEVEL_ADD, SIDE_BUY, 11, 30, 1);

    // a sell of 40 takes its shown 30, and the refresh of 20 in place gives 10 in the hidden pass
    send(0, sell_id(maker(0), 11, 40, 'h7003));
    settle();
    expect_fills("rested iceberg aggressor", 'h7003, '{'h7002, 'h7002}, '{30, 10});
    expect_trade("rested iceberg aggressor", 'h7003, 11, 10, 1);

    // an iceberg of 50 shown 40 that fills 20 rests with all of its 30 shown, and a sell of 35 fills it out
    // with no refresh and leaves the first iceberg 5
    send(0, sell_id(maker(2), 12, 20, 'h7004));
    settle();
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, 12, 50, 40, 0, 'h7005));
    settle();
    expect_fills("iceberg aggressor below its display", 'h7005, '{'h7004}, '{20});
    expect_level("iceberg aggressor below its display", 'h7005, MD_LEVEL_ADD, SIDE_BUY, 12, 30, 1);
    send(0, sell_id(maker(0), 11, 35, 'h7006));
    settle();
    expect_fills("iceberg shown whole", 'h7006, '{'h7005, 'h7002}, '{30, 5});
    expect_trade("iceberg shown whole", 'h7006, 12, 0, 0);
    expect_trade("iceberg shown whole", 'h7006, 11, 5, 1);
    clear_book(0);
  endtask

  // an iceberg alone at its level

  task automatic edge_alone();
    send(0, iceberg(SIDE_SELL, maker(0), 0, 20, 100, 10, 0, 'h7100));
    settle();

    // both passes, then a buy of exactly the shown quantity, which refreshes in place and stops
    send(1 % NG, buy_id(taker(0), 20, 15, 'h7101));
    settle();
    expect_fills("lone iceberg, both passes", 'h7101, '{'h7100, 'h7100}, '{10, 5});
    expect_trade("lone iceberg, both passes", 'h7101, 20, 10, 1);
    send(1 % NG, buy_id(taker(0), 20, 10, 'h7102));
    settle();
    expect_fills("lone iceberg, the shown quantity exactly", 'h7102, '{'h7100}, '{10});
    expect_trade("lone iceberg, the shown quantity exactly", 'h7102, 20, 10, 1);

    // part of the shown quantity, then the last of it, a refresh and the whole hidden rest
    send(1 % NG, buy_id(taker(0), 20, 7, 'h7103));
    settle();
    expect_fills("lone iceberg, part of the shown quantity", 'h7103, '{'h7100}, '{7});
    expect_trade("lone iceberg, part of the shown quantity", 'h7103, 20, 3, 1);
    send(1 % NG, buy_id(taker(0), 20, 73, 'h7104));
    settle();
    expect_fills("lone iceberg filled out", 'h7104, '{'h7100, 'h7100}, '{3, 65});
    expect_trade("lone iceberg filled out", 'h7104, 20, 0, 0);
    expect_level("lone iceberg filled out, the rest of the buy", 'h7104, MD_LEVEL_ADD, SIDE_BUY, 20, 5, 1);

    // an iceberg of 7 shown 5 refreshes to the 2 it has left
    send(0, iceberg(SIDE_SELL, maker(1), 0, 25, 7, 5, 0, 'h7105));
    settle();
    send(1 % NG, buy_id(taker(1), 25, 5, 'h7106));
    settle();
    expect_fills("refresh below the display", 'h7106, '{'h7105}, '{5});
    expect_trade("refresh below the display", 'h7106, 25, 2, 1);
    send(1 % NG, buy_id(taker(1), 25, 3, 'h7107));
    settle();
    expect_fills("refresh below the display, filled out", 'h7107, '{'h7105}, '{2});
    expect_level("refresh below the display, the rest of the buy", 'h7107, MD_LEVEL_ADD, SIDE_BUY, 25, 1, 1);
    clear_book(0);
  endtask

  // several icebergs of one level and the order of their refreshes

  task automatic edge_order();
    bit divided;
    divided = ALLOC_MODE == ALLOC_PRO_RATA;

    // I0, I1 and I2 of 20 shown 4 and a plain P of 6 between I1 and I2: a buy of 30 refreshes the three in
    // turn and ends in the hidden pass at I0
    send(0, iceberg(SIDE_SELL, maker(0), 0, 30, 20, 4, 0, 'h7200));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 30, 20, 4, 0, 'h7201));
    send(0, sell_id(maker(2), 30, 6, 'h7202));
    send(0, iceberg(SIDE_SELL, maker(3), 0, 30, 20, 4, 0, 'h7203));
    settle();
    send(1 % NG, buy_id(taker(0), 30, 30, 'h7204));
    settle();
    expect_fills("one sweep of three icebergs", 'h7204, '{'h7200, 'h7201, 'h7202, 'h7203, 'h7200},
                 '{4, 4, 6, 4, 12});
    expect_traded("one sweep of three icebergs", 'h7204, 30, 30, 4);
    expect_trade("one sweep of three icebergs", 'h7204, 30, 12, 3);

    // the next buys meet them in the order of their refreshes
    send(1 % NG, buy_id(taker(0), 30, 14, 'h7205));
    settle();
    expect_fills("after the sweep", 'h7205, '{'h7200, 'h7201, 'h7203, 'h7201}, '{4, 4, 4, 2});
    send(1 % NG, buy_id(taker(0), 30, 100, 'h7206));
    settle();
    expect_fills("the last two icebergs", 'h7206, '{'h7201, 'h7203, 'h7201, 'h7203}, '{4, 4, 6, 8});
    expect_trade("the last two icebergs", 'h7206, 30, 0, 0);
    expect_level("the last two icebergs, the rest of the buy", 'h7206, MD_LEVEL_ADD, SIDE_BUY, 30, 78, 1);
    clear_book(0);

    // J0, J1 and J2 of 12 shown 3: a buy of 5 stops in the shown pass after J0 refreshed, and a buy of 9 then
    // refreshes J1, J2 and J0 in that order and fills J1 again. The pro-rata build divides the buy of 5 with
    // J0 as the top order.
    send(0, iceberg(SIDE_SELL, maker(0), 0, 40, 12, 3, 0, 'h7210));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 40, 12, 3, 0, 'h7211));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 40, 12, 3, 0, 'h7212));
    settle();
    send(1 % NG, buy_id(taker(0), 40, 5, 'h7213));
    settle();
    if (divided) expect_fills("stopped in the shown pass", 'h7213, '{'h7210, 'h7211, 'h7212}, '{3, 1, 1});
    else expect_fills("stopped in the shown pass", 'h7213, '{'h7210, 'h7211}, '{3, 2});
    send(1 % NG, buy_id(taker(0), 40, 9, 'h7214));
    settle();
    if (divided) expect_fills("refresh order after a stop", 'h7214, '{'h7211, 'h7212, 'h7210, 'h7211}, '{2, 2, 3, 2});
    else expect_fills("refresh order after a stop", 'h7214, '{'h7211, 'h7212, 'h7210, 'h7211}, '{1, 3, 3, 2});
    clear_book(0);
  endtask

  // an aggressor that ends exactly at a refresh or exactly with an order of the hidden pass

  task automatic edge_exact();
    bit divided;
    divided = ALLOC_MODE == ALLOC_PRO_RATA;

    // K (20 shown 5) ahead of P (5): a buy of 5 ends at K's refresh, which puts K behind P
    send(0, iceberg(SIDE_SELL, maker(0), 0, 50, 20, 5, 0, 'h7300));
    send(0, sell_id(maker(1), 50, 5, 'h7301));
    settle();
    send(1 % NG, buy_id(taker(0), 50, 5, 'h7302));
    settle();
    expect_fills("ends at a refresh", 'h7302, '{'h7300}, '{5});
    expect_trade("ends at a refresh", 'h7302, 50, 10, 2);
    send(1 % NG, buy_id(taker(0), 50, 5, 'h7303));
    settle();
    if (divided) expect_fills("after the refresh", 'h7303, '{'h7301, 'h7300}, '{3, 2});
    else expect_fills("after the refresh", 'h7303, '{'h7301}, '{5});
    clear_book(0);

    // L0 and L1 of 12 shown 4: a buy of 16 ends with L0 filled out in the hidden pass, and a buy of 8 takes
    // L1 in both passes
    send(0, iceberg(SIDE_SELL, maker(0), 0, 51, 12, 4, 0, 'h7310));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 51, 12, 4, 0, 'h7311));
    settle();
    send(1 % NG, buy_id(taker(0), 51, 16, 'h7312));
    settle();
    expect_fills("ends with an order of the hidden pass", 'h7312, '{'h7310, 'h7311, 'h7310}, '{4, 4, 8});
    expect_traded("ends with an order of the hidden pass", 'h7312, 51, 16, 2);
    expect_trade("ends with an order of the hidden pass", 'h7312, 51, 4, 1);
    send(1 % NG, buy_id(taker(0), 51, 8, 'h7313));
    settle();
    expect_fills("the second iceberg", 'h7313, '{'h7311, 'h7311}, '{4, 4});
    expect_trade("the second iceberg", 'h7313, 51, 0, 0);

    // a buy that ends exactly at the end of the shown pass of two icebergs refreshes both and fills no hidden
    send(0, iceberg(SIDE_SELL, maker(0), 0, 52, 9, 3, 0, 'h7320));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 52, 9, 3, 0, 'h7321));
    settle();
    send(1 % NG, buy_id(taker(0), 52, 6, 'h7322));
    settle();
    expect_fills("ends at the tail's refresh", 'h7322, '{'h7320, 'h7321}, '{3, 3});
    expect_trade("ends at the tail's refresh", 'h7322, 52, 6, 2);
    send(1 % NG, buy_id(taker(0), 52, 7, 'h7323));
    settle();
    expect_fills("after the tail's refresh", 'h7323, '{'h7320, 'h7321, 'h7320}, '{3, 3, 1});
    clear_book(0);
  endtask

  // replace of an iceberg

  task automatic edge_replace();
    logic [31:0] handle;

    // A (50 shown 10) filled 14 in both passes and then 3 shows 7 of 33. Cut to 20 it keeps its place ahead of
    // P with 3 left, all of it shown.
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 50, 10, 0, 'h7400));
    settle();
    send(1 % NG, buy_id(taker(0), 10, 14, 'h7402));
    settle();
    send(1 % NG, buy_id(taker(0), 10, 3, 'h7404));
    settle();
    expect_fills("before the replace", 'h7402, '{'h7400, 'h7400}, '{10, 4});
    expect_fills("before the replace", 'h7404, '{'h7400}, '{3});
    send(0, sell_id(maker(1), 10, 10, 'h7401));
    settle();
    handle_by_clord('h7400, handle);
    send(0, replace_display(maker(0), 0, handle, 10, 20, 10, 'h7403));
    settle();
    expect_replaced("replace below the shown quantity left", 'h7403, 1, 3);
    expect_level("replace below the shown quantity left", 'h7403, MD_LEVEL_CHANGE, SIDE_SELL, 10, 13, 2);
    send(1 % NG, buy_id(taker(0), 10, 6, 'h7405));
    settle();
    if (ALLOC_MODE == ALLOC_PRO_RATA)
      expect_fills("replace below the shown quantity left", 'h7405, '{'h7403, 'h7401}, '{2, 4});
    else expect_fills("replace below the shown quantity left", 'h7405, '{'h7403, 'h7401}, '{3, 3});
    clear_book(0);

    // B (40 shown 5) filled 12 in both passes: a total of 12 is REPLACE_FILLED, one of 13 keeps the place with 1
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 40, 5, 0, 'h7410));
    settle();
    send(1 % NG, buy_id(taker(0), 10, 12, 'h7411));
    settle();
    expect_fills("before the replace", 'h7411, '{'h7410, 'h7410}, '{5, 7});
    handle_by_clord('h7410, handle);
    send(0, replace_display(maker(0), 0, handle, 10, 12, 5, 'h7412));
    settle();
    expect_reject("replace to the filled quantity", 'h7412, RSN_REPLACE_FILLED);
    begin
      iceberg_report_q found;
      found = reports_for('h7412, RPT_REJECT);
      iceberg_check(found.size() == 1 && found[0].image.leaves == 28 && found[0].image.side == 8'(SIDE_SELL),
                    "replace to the filled quantity: the reject does not carry leaves 28 and the order's side");
    end
    send(0, replace_display(maker(0), 0, handle, 10, 13, 5, 'h7413));
    settle();
    expect_replaced("replace to one above the filled quantity", 'h7413, 1, 1);
    expect_level("replace to one above the filled quantity", 'h7413, MD_LEVEL_CHANGE, SIDE_SELL, 10, 1, 1);
    clear_book(0);

    // C (30 shown 6) replaced to a price that crosses a lone buy iceberg takes it in both passes and rests 10
    // shown 6
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 9, 20, 4, 0, 'h7420));
    send(0, iceberg(SIDE_SELL, maker(0), 0, 12, 30, 6, 0, 'h7421));
    settle();
    handle_by_clord('h7421, handle);
    send(0, replace_display(maker(0), 0, handle, 9, 30, 6, 'h7422));
    settle();
    expect_replaced("replace to a crossing price", 'h7422, 0, 30);
    expect_fills("replace to a crossing price", 'h7422, '{'h7420, 'h7420}, '{4, 16});
    expect_level("replace to a crossing price, the rest", 'h7422, MD_LEVEL_ADD, SIDE_SELL, 9, 6, 1);
    send(1 % NG, buy_id(taker(0), 9, 10, 'h7423));
    settle();
    expect_fills("after the replace to a crossing price", 'h7423, '{'h7422, 'h7422}, '{6, 4});

    // a replace to another price that does not cross, with a new display, rests behind the orders there
    send(0, sell_id(maker(1), 14, 5, 'h7430));
    send(0, iceberg(SIDE_SELL, maker(0), 0, 13, 30, 6, 0, 'h7431));
    settle();
    handle_by_clord('h7431, handle);
    send(0, replace_display(maker(0), 0, handle, 14, 25, 4, 'h7432));
    settle();
    expect_replaced("replace to another price", 'h7432, 0, 25);
    expect_level("replace to another price, the old level", 'h7432, MD_LEVEL_DELETE, SIDE_SELL, 13, 0, 0);
    expect_level("replace to another price, the new level", 'h7432, MD_LEVEL_CHANGE, SIDE_SELL, 14, 9, 2);
    send(1 % NG, buy_id(taker(0), 14, 12, 'h7433));
    settle();
    expect_fills("after the replace to another price", 'h7433, '{'h7430, 'h7432, 'h7432}, '{5, 4, 3});
    clear_book(0);

    // a lone iceberg that loses its place at its own price leaves its level and enters it again
    send(0, iceberg(SIDE_SELL, maker(0), 0, 15, 20, 5, 0, 'h7440));
    settle();
    handle_by_clord('h7440, handle);
    send(0, replace_display(maker(0), 0, handle, 15, 25, 5, 'h7441));
    settle();
    expect_replaced("lone iceberg raised in place", 'h7441, 0, 25);
    expect_level("lone iceberg raised in place", 'h7441, MD_LEVEL_ADD, SIDE_SELL, 15, 5, 1);
    send(1 % NG, buy_id(taker(0), 15, 8, 'h7442));
    settle();
    expect_fills("lone iceberg raised in place", 'h7442, '{'h7441, 'h7441}, '{5, 3});
    clear_book(0);
  endtask

  // IOC and market aggressors across levels

  task automatic edge_ioc();
    // an IOC buy of 50 to 12 takes both passes at 10 and 11 and P at 12, and leaves the iceberg at 14
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 20, 5, 0, 'h7500));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 11, 15, 3, 0, 'h7501));
    send(0, sell_id(maker(2), 12, 4, 'h7502));
    send(0, iceberg(SIDE_SELL, maker(3), 0, 14, 50, 5, 0, 'h7503));
    settle();
    send(1 % NG, buy_id(taker(0), 12, 50, 'h7504, TIF_IOC));
    settle();
    expect_fills("IOC across levels", 'h7504, '{'h7500, 'h7500, 'h7501, 'h7501, 'h7502}, '{5, 15, 3, 12, 4});
    expect_cancel("IOC across levels", 'h7504, RSN_IOC_REMAINDER, 11);
    expect_traded("IOC across levels, first level", 'h7504, 10, 20, 1);
    expect_no_fill("IOC across levels", 'h7503);
    clear_book(0);

    // market orders with a protection of 3 ticks, so that the limit is 23 and the iceberg at 25 is out of reach
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 3, 0);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 20, 20, 5, 0, 'h7510));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 22, 30, 5, 0, 'h7511));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 25, 30, 5, 0, 'h7512));
    settle();
    send(1 % NG, edge_market(SIDE_BUY, taker(0), 51, TIF_FOK, 'h7513));
    settle();
    expect_reject("market FOK one above the quantity within protection", 'h7513, RSN_FOK_UNFILLABLE);
    send(1 % NG, edge_market(SIDE_BUY, taker(0), 60, TIF_IOC, 'h7514));
    settle();
    expect_fills("market IOC across levels", 'h7514, '{'h7510, 'h7510, 'h7511, 'h7511}, '{5, 15, 5, 25});
    expect_cancel("market IOC across levels", 'h7514, RSN_MARKET_REMAINDER, 10);
    expect_no_fill("market IOC across levels", 'h7512);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 26, 12, 4, 0, 'h7515));
    settle();
    send(1 % NG, edge_market(SIDE_BUY, taker(0), 42, TIF_FOK, 'h7516));
    settle();
    expect_fills("market FOK to the quantity within protection", 'h7516, '{'h7512, 'h7512, 'h7515, 'h7515},
                 '{5, 25, 4, 8});
    expect_fok_whole("market FOK to the quantity within protection", 'h7516, 42);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, 0);
    clear_book(0);

    // an IOC sell that ends in the hidden pass of a buy iceberg has no remainder
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, -5, 20, 5, 0, 'h7520));
    settle();
    send(0, sell_id(maker(0), -5, 8, 'h7521, TIF_IOC));
    settle();
    expect_fills("IOC sell into the hidden pass", 'h7521, '{'h7520, 'h7520}, '{5, 3});
    iceberg_check(reports_for('h7521, RPT_UNSOLICITED).size() == 0, "IOC sell into the hidden pass: a remainder cancel");
    clear_book(0);
  endtask

  // self-trade prevention with icebergs

  // X (20 shown 4), G (100 shown 50) of group 7 and Y (20 shown 4) at 30, Z (10) at 31. G's shown quantity
  // is above every aggressor here, so the pro-rata build divides the shown pass of 30.
  task automatic stp_book(longint base);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 30, 20, 4, 0, base));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 30, 100, 50, 7, base + 1));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 30, 20, 4, 0, base + 2));
    send(0, sell_id(maker(3), 31, 10, base + 3));
    settle();
  endtask

  task automatic edge_stp();
    int modes[3] = '{STP_CANCEL_NEWEST, STP_CANCEL_BOTH, STP_CANCEL_OLDEST};
    foreach (modes[k]) set_mode(taker(k), modes[k]);
    drain(100);

    // cancel newest: X refreshes behind Y, and the aggressor stops at G
    stp_book('h7600);
    send(1 % NG, buy_id(taker(0), 31, 40, 'h7604, TIF_DAY, 7));
    settle();
    expect_fills("self-trade, cancel newest", 'h7604, '{'h7600}, '{4});
    expect_cancel("self-trade, cancel newest", 'h7604, RSN_SELF_TRADE, 36);
    expect_trade("self-trade, cancel newest", 'h7604, 30, 58, 3);
    expect_no_fill("self-trade, cancel newest", 'h7601);
    send(1 % NG, buy_id(taker(0), 30, 13, 'h7605));
    settle();
    expect_fills("after cancel newest, G at the head", 'h7605, '{'h7601}, '{13});
    clear_book(0);

    // cancel both: G is cancelled whole, hidden quantity included, ahead of the aggressor's cancel
    stp_book('h7610);
    send(1 % NG, buy_id(taker(1), 31, 40, 'h7614, TIF_DAY, 7));
    settle();
    expect_fills("self-trade, cancel both", 'h7614, '{'h7610}, '{4});
    expect_cancel("self-trade, cancel both", 'h7611, RSN_SELF_TRADE, 100);
    expect_cancel("self-trade, cancel both", 'h7614, RSN_SELF_TRADE, 36);
    begin
      iceberg_report_q resting;
      iceberg_report_q own;
      resting = reports_for('h7611, RPT_UNSOLICITED);
      own = reports_for('h7614, RPT_UNSOLICITED);
      if (resting.size() == 1 && own.size() == 1)
        iceberg_check(resting[0].image.event_index < own[0].image.event_index,
                      "self-trade, cancel both: the aggressor's cancel came before the resting order's");
    end
    clear_book(0);

    // cancel oldest: G is cancelled whole, X and Y refresh and fill again in the hidden pass, and the aggressor
    // goes on to Z. In the pro-rata build this is the divided pass that covers every other order.
    stp_book('h7620);
    send(1 % NG, buy_id(taker(2), 31, 45, 'h7624, TIF_DAY, 7));
    settle();
    expect_fills("self-trade, cancel oldest", 'h7624, '{'h7620, 'h7622, 'h7620, 'h7622, 'h7623}, '{4, 4, 16, 16, 5});
    expect_cancel("self-trade, cancel oldest", 'h7621, RSN_SELF_TRADE, 100);
    expect_traded("self-trade, cancel oldest", 'h7624, 30, 40, 2);
    expect_trade("self-trade, cancel oldest", 'h7624, 31, 5, 1);
    clear_book(0);

    // FOK under cancel oldest skips G whole: 50 is X, Y and Z, hidden quantity included
    stp_book('h7630);
    send(1 % NG, buy_id(taker(2), 31, 51, 'h7634, TIF_FOK, 7));
    settle();
    expect_reject("FOK, cancel oldest, one above", 'h7634, RSN_FOK_UNFILLABLE);
    expect_no_fill("FOK, cancel oldest, one above", 'h7631);
    send(1 % NG, buy_id(taker(2), 31, 50, 'h7635, TIF_FOK, 7));
    settle();
    expect_fills("FOK, cancel oldest, exact", 'h7635, '{'h7630, 'h7632, 'h7630, 'h7632, 'h7633}, '{4, 4, 16, 16, 10});
    expect_cancel("FOK, cancel oldest, exact", 'h7631, RSN_SELF_TRADE, 100);
    expect_fok_whole("FOK, cancel oldest, exact", 'h7635, 50);

    clear_book(0);

    // a level that holds only an iceberg of the group is cancelled whole with a level delete record, and the
    // aggressor goes on to the next level
    send(0, iceberg(SIDE_SELL, maker(0), 0, 28, 30, 5, 7, 'h7640));
    send(0, sell_id(maker(1), 29, 6, 'h7641));
    settle();
    send(1 % NG, buy_id(taker(2), 29, 10, 'h7642, TIF_DAY, 7));
    settle();
    expect_cancel("self-trade, cancel oldest, a level of the group", 'h7640, RSN_SELF_TRADE, 30);
    expect_level("self-trade, cancel oldest, a level of the group", 'h7642, MD_LEVEL_DELETE, SIDE_SELL, 28, 0, 0);
    expect_fills("self-trade, cancel oldest, a level of the group", 'h7642, '{'h7641}, '{6});
    expect_level("self-trade, cancel oldest, a level of the group", 'h7642, MD_LEVEL_ADD, SIDE_BUY, 29, 4, 1);

    clear_book(0);

    // aggressors filled out by X, which is ahead of the group's order, stop with no self-trade cancel, the
    // second at X's refresh
    stp_book('h7650);
    send(1 % NG, buy_id(taker(0), 31, 3, 'h7654, TIF_DAY, 7));
    send(1 % NG, buy_id(taker(1), 31, 1, 'h7655, TIF_DAY, 7));
    settle();
    expect_fills("cancel newest, filled ahead of the group", 'h7654, '{'h7650}, '{3});
    expect_fills("cancel both, filled ahead of the group", 'h7655, '{'h7650}, '{1});
    expect_trade("cancel both, filled ahead of the group", 'h7655, 30, 58, 3);
    iceberg_check(reports_for('h7654, RPT_UNSOLICITED).size() == 0 && reports_for('h7655, RPT_UNSOLICITED).size() == 0 &&
                  reports_for('h7651, RPT_UNSOLICITED).size() == 0,
                  "filled ahead of the group: a self-trade cancel");
    clear_book(0);

    // Under cancel oldest a buy of 3 is filled out by X. The price-time walk stops there and leaves G, and the
    // pro-rata build cancels every order of the group in the level, G after the last fill included.
    stp_book('h7660);
    send(1 % NG, buy_id(taker(2), 31, 3, 'h7664, TIF_DAY, 7));
    settle();
    expect_fills("cancel oldest, filled out ahead of the group", 'h7664, '{'h7660}, '{3});
    if (ALLOC_MODE == ALLOC_PRO_RATA) expect_cancel("cancel oldest, the group after the last fill", 'h7661,
                                                    RSN_SELF_TRADE, 100);
    else iceberg_check(reports_for('h7661, RPT_UNSOLICITED).size() == 0, "cancel oldest: G cancelled after the last fill");

    clear_book(0);

    // an iceberg aggressor of the group under cancel oldest cancels G, fills X and rests 26 shown 5
    send(0, sell_id(maker(0), 30, 10, 'h7670, TIF_DAY, 7));
    send(0, sell_id(maker(1), 30, 4, 'h7671));
    settle();
    send(1 % NG, iceberg(SIDE_BUY, taker(2), 0, 30, 30, 5, 7, 'h7672));
    settle();
    expect_cancel("iceberg aggressor, cancel oldest", 'h7670, RSN_SELF_TRADE, 10);
    expect_fills("iceberg aggressor, cancel oldest", 'h7672, '{'h7671}, '{4});
    expect_level("iceberg aggressor, cancel oldest, the rest", 'h7672, MD_LEVEL_ADD, SIDE_BUY, 30, 5, 1);

    foreach (modes[k]) set_mode(taker(k), STP_CANCEL_NEWEST);
    clear_book(0);
  endtask

  // snapshots, level records and the state hash

  // the order's term of the state hash from its fields as worked out here
  task automatic order_term(longint clord, int participant, int side, longint price, longint unsigned qty,
                            longint unsigned leaves, longint unsigned display, longint unsigned shown,
                            inout logic [63:0] hash);
    logic [31:0] handle;
    logic [319:0] image;
    handle_by_clord(clord, handle);
    image = {32'(shown), 32'(display), 32'(leaves), 32'(qty), 64'(clord), 64'(price), 16'd0, 1'(side),
             15'(participant), handle};
    hash ^= image_crc(image, display == 0 ? 32 : 40);
  endtask

  task automatic hash_check(string label, int epoch, logic [63:0] worked);
    logic [63:0] value;
    int waited;
    read_hash(0, epoch, value);
    waited = 0;
    while (model.hash_epoch < epoch && waited < 10_000) begin
      @(posedge clk);
      waited++;
    end
    $display("%s: state hash %016h, model %016h, worked out %016h", label, value, model.hash_of(epoch, 0), worked);
    iceberg_check(value == model.hash_of(epoch, 0), $sformatf("%s: state hash %016h, model %016h", label, value,
                                                              model.hash_of(epoch, 0)));
    iceberg_check(value == worked, $sformatf("%s: state hash %016h, worked out %016h", label, value, worked));
  endtask

  task automatic edge_snapshot();
    logic [63:0] instrument_term;
    logic [63:0] worked;
    instrument_term = image_crc(instrument_image(0, 1, PHASE_CONTINUOUS), 40) ^
        image_crc(instrument_image(0, 0, PHASE_CLOSED), 40);

    send(0, iceberg(SIDE_SELL, maker(0), 0, 20, 50, 5, 0, 'h7700));
    send(0, sell_id(maker(1), 20, 7, 'h7701));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 21, 40, 8, 0, 'h7702));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 15, 30, 3, 0, 'h7703));
    settle();
    send(1 % NG, buy_id(taker(1), 15, 4, 'h7704));
    settle();
    expect_level("first iceberg of a level", 'h7700, MD_LEVEL_ADD, SIDE_SELL, 20, 5, 1);
    expect_level("plain order behind an iceberg", 'h7701, MD_LEVEL_CHANGE, SIDE_SELL, 20, 12, 2);
    expect_level("iceberg buy", 'h7703, MD_LEVEL_ADD, SIDE_BUY, 15, 3, 1);
    admin(ADMIN_SNAPSHOT, 0);
    settle();
    expect_snapshot("snapshot with icebergs", '{SIDE_BUY, SIDE_SELL, SIDE_SELL}, '{15, 20, 21}, '{7, 12, 8},
                    '{2, 2, 1});
    worked = instrument_term;
    order_term('h7700, maker(0), SIDE_SELL, 20, 50, 50, 5, 5, worked);
    order_term('h7701, maker(1), SIDE_SELL, 20, 7, 7, 0, 7, worked);
    order_term('h7702, maker(2), SIDE_SELL, 21, 40, 40, 8, 8, worked);
    order_term('h7703, taker(0), SIDE_BUY, 15, 30, 30, 3, 3, worked);
    order_term('h7704, taker(1), SIDE_BUY, 15, 4, 4, 0, 4, worked);
    hash_check("hash of a book with icebergs", 1, worked);

    // a buy of 10 refreshes the iceberg at 20 behind the plain order and leaves it 2
    send(1 % NG, buy_id(taker(1), 20, 10, 'h7705));
    settle();
    expect_fills("buy of 10 at 20", 'h7705, '{'h7700, 'h7701}, '{5, 5});
    expect_trade("buy of 10 at 20", 'h7705, 20, 7, 2);

    // a buy of 60 to 21 fills P out and the iceberg at 20 in both passes, then the lone iceberg at 21 in both
    // passes, which leaves it 27 shown 8
    send(1 % NG, buy_id(taker(1), 21, 60, 'h7706));
    settle();
    expect_fills("buy of 60 to 21", 'h7706, '{'h7701, 'h7700, 'h7700, 'h7702, 'h7702}, '{2, 5, 40, 8, 5});
    expect_traded("buy of 60 to 21, first level", 'h7706, 20, 47, 2);
    expect_trade("buy of 60 to 21, first level", 'h7706, 20, 0, 0);
    expect_trade("buy of 60 to 21, second level", 'h7706, 21, 8, 1);
    admin(ADMIN_SNAPSHOT, 0);
    settle();
    expect_snapshot("snapshot after refreshes and hidden fills", '{SIDE_BUY, SIDE_SELL}, '{15, 21}, '{7, 8}, '{2, 1});

    // the buy of 60 last filled at 21, which is now the last price
    instrument_term = image_crc(instrument_image(0, 1, PHASE_CONTINUOUS, 21), 40) ^
        image_crc(instrument_image(0, 0, PHASE_CLOSED), 40);
    worked = instrument_term;
    order_term('h7702, maker(2), SIDE_SELL, 21, 40, 27, 8, 8, worked);
    order_term('h7703, taker(0), SIDE_BUY, 15, 30, 30, 3, 3, worked);
    order_term('h7704, taker(1), SIDE_BUY, 15, 4, 4, 0, 4, worked);
    hash_check("hash after refreshes and hidden fills", 2, worked);

    // a replace to a plain order takes the 32-byte image, and a plain order replaced to an iceberg the 40-byte one
    begin
      logic [31:0] handle;
      handle_by_clord('h7702, handle);
      send(0, replace_display(maker(2), 0, handle, 21, 30, 0, 'h7707));
      handle_by_clord('h7704, handle);
      send(1 % NG, replace_display(taker(1), 0, handle, 15, 10, 3, 'h7708));
      settle();
    end
    expect_replaced("iceberg replaced to a plain order", 'h7707, 0, 17);
    expect_replaced("plain order replaced to an iceberg", 'h7708, 0, 10);
    expect_level("iceberg replaced to a plain order", 'h7707, MD_LEVEL_ADD, SIDE_SELL, 21, 17, 1);
    expect_level("plain order replaced to an iceberg", 'h7708, MD_LEVEL_CHANGE, SIDE_BUY, 15, 6, 2);
    worked = instrument_term;
    order_term('h7707, maker(2), SIDE_SELL, 21, 30, 17, 0, 17, worked);
    order_term('h7703, taker(0), SIDE_BUY, 15, 30, 30, 3, 3, worked);
    order_term('h7708, taker(1), SIDE_BUY, 15, 10, 10, 3, 3, worked);
    hash_check("hash after replaces that change the display", 3, worked);
    clear_book(0);
  endtask

  // closing uncross and expiry

  task automatic edge_close();
    logic [31:0] handle;

    // X (50 shown 5) sells at 12 and Y (40 shown 4) buys at 8 from continuous trading
    send(0, iceberg(SIDE_SELL, maker(0), 0, 12, 50, 5, 0, 'h7800));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 8, 40, 4, 0, 'h7801));
    settle();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    drain(100);

    // in the call phase a buy B of 30 at 12 and two sell icebergs at 10 rest crossed, and X moves to 13
    send(1 % NG, buy_id(taker(1), 12, 30, 'h7802));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 10, 60, 10, 0, 'h7803));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 10, 20, 5, 0, 'h7804));
    settle();
    handle_by_clord('h7800, handle);
    send(0, replace_display(maker(0), 0, handle, 13, 50, 5, 'h7805));
    settle();
    expect_replaced("replace in the closing call", 'h7805, 0, 50);
    expect_level("replace in the closing call", 'h7805, MD_LEVEL_ADD, SIDE_SELL, 13, 5, 1);
    expect_level("sell icebergs in the closing call", 'h7804, MD_LEVEL_CHANGE, SIDE_SELL, 10, 15, 2);

    // V is 30 at 10 and at 12 with imbalance 50, and 10 is nearer the reference. The buys are full, and the
    // sells are cut at 10, where both icebergs refresh and the first fills 15 more in the hidden pass.
    uncross_timed(0, PHASE_CLOSED);
    settle();
    expect_auction(10, 30, 50, 1);
    expect_uncross("closing uncross", 'h7802, '{10, 5, 15}, 0);
    expect_uncross("closing uncross", 'h7803, '{10, 15}, 35);
    expect_uncross("closing uncross", 'h7804, '{5}, 15);
    iceberg_check(reports_for('h7801, RPT_FILL).size() == 0, "closing uncross: the buy below the price filled");
    expect_cancel("expiry after the closing uncross", 'h7805, RSN_EXPIRY, 50);
    expect_cancel("expiry after the closing uncross", 'h7801, RSN_EXPIRY, 40);
    expect_cancel("expiry after the closing uncross", 'h7803, RSN_EXPIRY, 35);
    expect_cancel("expiry after the closing uncross", 'h7804, RSN_EXPIRY, 15);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    drain(100);

    // Buys of 30 at 12 and an iceberg of 20 shown 5 at 10, sells of 30 at 10 and 30 at 11. The imbalance is
    // smallest at 10, where the sells are full and the buys are cut at 10 with nothing left for that level,
    // so the iceberg neither fills nor refreshes.
    send(1 % NG, buy_id(taker(0), 12, 30, 'h7810));
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, 10, 20, 5, 0, 'h7811));
    send(0, sell_id(maker(0), 10, 30, 'h7812));
    send(0, sell_id(maker(1), 11, 30, 'h7813));
    settle();
    uncross_timed(0, PHASE_CLOSED);
    settle();
    expect_auction(10, 30, 20, 0);
    expect_uncross("closing uncross, nothing left for the cut level", 'h7810, '{30}, 0);
    expect_uncross("closing uncross, nothing left for the cut level", 'h7812, '{30}, 0);
    iceberg_check(reports_for('h7813, RPT_FILL).size() == 0, "closing uncross: the sell above the price filled");
    iceberg_check(reports_for('h7811, RPT_FILL).size() == 0, "closing uncross: the iceberg of the cut level filled");
    expect_cancel("expiry after the closing uncross", 'h7811, RSN_EXPIRY, 20);
    expect_cancel("expiry after the closing uncross", 'h7813, RSN_EXPIRY, 30);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);
  endtask

  // opening uncross cut at a level better than the price, and expiry from the call phase

  task automatic edge_open();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    drain(100);

    // A buy iceberg of 60 shown 10 at 12 against sells of 20 at 10 and 20 at 11. V is 40 at 11 and 12 with
    // imbalance 20, and 11 is nearer the reference. The sells are full, and the buys are cut at 12, the only
    // buy level at or above the price, where the iceberg fills 10 shown, refreshes in place and fills 30 hidden.
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 12, 60, 10, 0, 'h7D00));
    send(0, sell_id(maker(0), 10, 20, 'h7D01));
    send(0, sell_id(maker(1), 11, 20, 'h7D02));
    settle();
    uncross_timed(0, PHASE_CONTINUOUS);
    settle();
    expect_auction(11, 40, 20, 0);
    expect_uncross("opening uncross cut above the price", 'h7D00, '{10, 10, 20}, 20);
    expect_uncross("opening uncross cut above the price", 'h7D01, '{10, 10}, 0);
    expect_uncross("opening uncross cut above the price", 'h7D02, '{20}, 0);

    // the iceberg rests 20 shown 10, so a sell of 25 takes both passes and rests 5
    send(0, sell_id(maker(0), 12, 25, 'h7D03));
    settle();
    expect_fills("after the opening uncross", 'h7D03, '{'h7D00, 'h7D00}, '{10, 10});
    expect_level("after the opening uncross, the rest of the sell", 'h7D03, MD_LEVEL_ADD, SIDE_SELL, 12, 5, 1);

    // icebergs that rest in the call phase expire whole when it closes without an uncross
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    settle();
    expect_cancel("expiry from continuous trading", 'h7D03, RSN_EXPIRY, 5);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    drain(100);
    send(0, iceberg(SIDE_SELL, maker(1), 0, 15, 40, 8, 0, 'h7D10));
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, 16, 30, 6, 0, 'h7D11));
    settle();
    expect_level("iceberg resting crossed in the call phase", 'h7D11, MD_LEVEL_ADD, SIDE_BUY, 16, 6, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    settle();
    expect_cancel("expiry from the call phase", 'h7D10, RSN_EXPIRY, 40);
    expect_cancel("expiry from the call phase", 'h7D11, RSN_EXPIRY, 30);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);
  endtask

  // pro-rata passes over icebergs, with and without a top order

  task automatic edge_prorata();
    logic [31:0] handle;
    if (ALLOC_MODE != ALLOC_PRO_RATA) begin
      iceberg_check(0, "the pro-rata edge case needs the pro-rata build");
      return;
    end
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, 3);

    // T (40 shown 10) creates the level as its top order, then A (10), B (30 shown 6) and C (4). A buy of 22
    // fills T's shown 10 first, and Q' = 12 against T = 20 gives A 6, B 3 and C 2, which is below the minimum
    // allocation of 3; the rest of 3 goes to A. T refreshes to the tail and is no longer the top order.
    send(0, iceberg(SIDE_SELL, maker(0), 0, 50, 40, 10, 0, 'h7900));
    send(0, sell_id(maker(1), 50, 10, 'h7901));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 50, 30, 6, 0, 'h7902));
    send(0, sell_id(maker(3), 50, 4, 'h7903));
    settle();
    send(1 % NG, buy_id(taker(0), 50, 22, 'h7904));
    settle();
    expect_fills("divided pass, top iceberg refreshed", 'h7904, '{'h7900, 'h7901, 'h7902}, '{10, 9, 3});
    expect_traded("divided pass, top iceberg refreshed", 'h7904, 50, 22, 3);
    expect_trade("divided pass, top iceberg refreshed", 'h7904, 50, 18, 4);

    // a buy of exactly the shown aggregate 18 takes the shown pass whole, refreshes B and T, and has nothing
    // for the hidden pass
    send(1 % NG, buy_id(taker(0), 50, 18, 'h7905));
    settle();
    expect_fills("shown pass taken whole exactly", 'h7905, '{'h7901, 'h7902, 'h7903, 'h7900}, '{1, 3, 4, 10});
    expect_trade("shown pass taken whole exactly", 'h7905, 50, 16, 2);

    // a buy of 30 takes B and T whole and B again in the hidden pass, leaving B 4 and T 10
    send(1 % NG, buy_id(taker(0), 50, 30, 'h7906));
    settle();
    expect_fills("shown pass taken whole, then the hidden pass", 'h7906, '{'h7902, 'h7900, 'h7902}, '{6, 10, 14});

    // with no top order a buy of 7 against 14 gives B 2, below the minimum, and T 5; the rest of 2 goes to B
    send(1 % NG, buy_id(taker(0), 50, 7, 'h7907));
    settle();
    expect_fills("divided pass without a top order", 'h7907, '{'h7902, 'h7900}, '{2, 5});
    expect_trade("divided pass without a top order", 'h7907, 50, 7, 2);
    clear_book(0);

    // a top iceberg cut by a replace that keeps its place stays the top order and is filled first
    send(0, iceberg(SIDE_SELL, maker(0), 0, 50, 40, 10, 0, 'h7910));
    send(0, sell_id(maker(1), 50, 10, 'h7911));
    settle();
    handle_by_clord('h7910, handle);
    send(0, replace_display(maker(0), 0, handle, 50, 30, 10, 'h7912));
    settle();
    expect_replaced("top iceberg cut in place", 'h7912, 1, 30);
    send(1 % NG, buy_id(taker(0), 50, 12, 'h7913));
    settle();
    expect_fills("top iceberg cut in place", 'h7913, '{'h7912, 'h7911}, '{10, 2});
    clear_book(0);

    // A level taken whole through both passes, then a divided level with no top order, where the aggressor
    // ends. Q' = 10 against 15 gives W0 3 and W1 6, and the rest of 1 goes to W0.
    send(0, iceberg(SIDE_SELL, maker(0), 0, 60, 20, 4, 0, 'h7920));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 61, 10, 5, 0, 'h7921));
    send(0, sell_id(maker(2), 61, 10, 'h7922));
    settle();
    send(1 % NG, buy_id(taker(0), 61, 30, 'h7923));
    settle();
    expect_fills("whole level, then a divided one", 'h7923, '{'h7920, 'h7920, 'h7921, 'h7922}, '{4, 16, 4, 6});
    expect_trade("whole level, then a divided one", 'h7923, 61, 5, 2);
    clear_book(0);

    // Two icebergs of 8 shown 2 ahead of P (30), with no top order. A buy of 28 gives P 24 and both icebergs
    // shares below the minimum, so the rest of 4 fills their shown quantities and both refresh to the tail in
    // time order, which the next buys then meet.
    send(0, sell_id(maker(3), 69, 1, 'h79FF));
    settle();
    send(0, iceberg(SIDE_SELL, maker(0), 0, 70, 8, 2, 0, 'h7930));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 70, 8, 2, 0, 'h7931));
    send(0, sell_id(maker(2), 70, 30, 'h7932));
    settle();
    handle_by_clord('h79FF, handle);
    send(0, cancel_order(maker(3), 0, handle));
    settle();
    send(1 % NG, buy_id(taker(0), 70, 28, 'h7933));
    settle();
    expect_fills("two refreshes in a divided pass", 'h7933, '{'h7930, 'h7931, 'h7932}, '{2, 2, 24});
    expect_trade("two refreshes in a divided pass", 'h7933, 70, 10, 3);
    send(1 % NG, buy_id(taker(0), 70, 10, 'h7934));
    settle();
    expect_fills("after two refreshes in a divided pass", 'h7934, '{'h7932, 'h7930, 'h7931}, '{6, 2, 2});
    send(1 % NG, buy_id(taker(0), 70, 8, 'h7935));
    settle();
    expect_fills("the two icebergs in both passes", 'h7935, '{'h7930, 'h7931, 'h7930, 'h7931}, '{2, 2, 2, 2});
    expect_trade("the two icebergs in both passes", 'h7935, 70, 0, 0);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, 0);
    clear_book(0);
  endtask

  // quantities past 32 bits

  // Under cancel newest the FOK count at the level of the group's order is the shown quantity ahead of it,
  // here 4,500,000,000, and without a group it is the level's total. In the pro-rata build a shown aggregate
  // past 32 bits must still divide the pass.
  task automatic edge_wide();
    logic [31:0] handle;
    bit divided;
    divided = ALLOC_MODE == ALLOC_PRO_RATA;

    for (int k = 0; k < 3; k++)
      send(0, iceberg(SIDE_SELL, maker(k), 0, 30, 64'd2_500_000_000, 1_500_000_000, 0, 'h7A00 + k));
    send(0, sell_id(maker(3), 30, 1, 'h7A03, TIF_DAY, 7));
    settle();
    send(1 % NG, buy_id(taker(0), 30, int'(32'd4_200_000_000), 'h7A04, TIF_FOK, 7));
    settle();
    expect_fok_whole("FOK on shown quantity past 32 bits", 'h7A04, 64'd4_200_000_000);
    if (divided)
      expect_fills("FOK on shown quantity past 32 bits", 'h7A04, '{'h7A00, 'h7A01, 'h7A02},
                   '{1_500_000_000, 1_350_000_000, 1_350_000_000});
    else
      expect_fills("FOK on shown quantity past 32 bits", 'h7A04, '{'h7A00, 'h7A01, 'h7A02},
                   '{1_500_000_000, 1_500_000_000, 1_200_000_000});
    clear_book(0);

    send(0, iceberg(SIDE_SELL, maker(0), 0, 30, 64'd3_000_000_000, 2_000_000_000, 0, 'h7A10));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 30, 64'd3_000_000_000, 2_000_000_000, 0, 'h7A11));
    settle();
    send(1 % NG, buy_id(taker(0), 30, int'(32'hFFFF_FFFF), 'h7A12, TIF_FOK));
    settle();
    expect_fok_whole("FOK on a level total past 32 bits", 'h7A12, 32'hFFFF_FFFF);
    expect_fills("FOK on a level total past 32 bits", 'h7A12, '{'h7A10, 'h7A11, 'h7A10},
                 '{2_000_000_000, 2_000_000_000, 294_967_295});
    clear_book(0);

    // three icebergs showing 1,500,000,000 each at a level with no top order, and a buy of 1,000,000,000
    send(0, sell_id(maker(3), 39, 1, 'h7A2F));
    settle();
    for (int k = 0; k < 3; k++)
      send(0, iceberg(SIDE_SELL, maker(k), 0, 40, 64'd2_500_000_000, 1_500_000_000, 0, 'h7A20 + k));
    settle();
    handle_by_clord('h7A2F, handle);
    send(0, cancel_order(maker(3), 0, handle));
    settle();
    send(1 % NG, buy_id(taker(0), 40, 1_000_000_000, 'h7A24));
    settle();
    if (divided)
      expect_fills("shown aggregate past 32 bits", 'h7A24, '{'h7A20, 'h7A21, 'h7A22},
                   '{333_333_334, 333_333_333, 333_333_333});
    else expect_fills("shown aggregate past 32 bits", 'h7A24, '{'h7A20}, '{1_000_000_000});
    clear_book(0);
  endtask

  // back-to-back messages

  task automatic edge_burst();
    int instruments;
    logic [31:0] first;
    logic [31:0] second;
    bit divided;
    divided = ALLOC_MODE == ALLOC_PRO_RATA;
    instruments = NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS;

    // the book of the order case on every instrument, then its three buys sent back to back and interleaved
    // over the instruments, so that their walks run in parallel contexts
    for (int i = 0; i < instruments; i++) begin
      longint base;
      base = 'h7B000 + 'h100 * i;
      send(0, with_display(new_order(SIDE_SELL, maker(0), i, 30, 20, TIF_DAY, 0, base), 4));
      send(0, with_display(new_order(SIDE_SELL, maker(1), i, 30, 20, TIF_DAY, 0, base + 1), 4));
      send(0, new_order(SIDE_SELL, maker(2), i, 30, 6, TIF_DAY, 0, base + 2));
      send(0, with_display(new_order(SIDE_SELL, maker(3), i, 30, 20, TIF_DAY, 0, base + 3), 4));
    end
    settle();
    for (int round = 0; round < 3; round++)
      for (int i = 0; i < instruments; i++) begin
        int qty[3] = '{30, 14, 100};
        send(1 % NG, new_order(SIDE_BUY, taker(0), i, 30, qty[round], TIF_DAY, 0, 'h7B000 + 'h100 * i + 4 + round));
      end
    settle();
    for (int i = 0; i < instruments; i++) begin
      longint base;
      string label;
      base = 'h7B000 + 'h100 * i;
      label = $sformatf("instrument %0d, burst", i);
      expect_fills(label, base + 4, '{base, base + 1, base + 2, base + 3, base}, '{4, 4, 6, 4, 12});
      expect_fills(label, base + 5, '{base, base + 1, base + 3, base + 1}, '{4, 4, 4, 2});
      expect_fills(label, base + 6, '{base + 1, base + 3, base + 1, base + 3}, '{4, 4, 6, 8});
    end

    // the divided pass of the order case on every instrument at once, so that at the points with four
    // instruments the pro-rata build has more levels to divide than allocation units
    for (int i = 0; i < instruments; i++) begin
      longint base;
      base = 'h7B080 + 'h100 * i;
      for (int k = 0; k < 3; k++)
        send(0, with_display(new_order(SIDE_SELL, maker(k), i, 40, 12, TIF_DAY, 0, base + k), 3));
    end
    settle();
    for (int round = 0; round < 2; round++)
      for (int i = 0; i < instruments; i++)
        send(1 % NG, new_order(SIDE_BUY, taker(0), i, 40, round == 0 ? 5 : 9, TIF_DAY, 0, 'h7B080 + 'h100 * i + 4 + round));
    settle();
    for (int i = 0; i < instruments; i++) begin
      longint base;
      string label;
      base = 'h7B080 + 'h100 * i;
      label = $sformatf("instrument %0d, divided burst", i);
      if (divided) begin
        expect_fills(label, base + 4, '{base, base + 1, base + 2}, '{3, 1, 1});
        expect_fills(label, base + 5, '{base + 1, base + 2, base, base + 1}, '{2, 2, 3, 2});
      end else begin
        expect_fills(label, base + 4, '{base, base + 1}, '{3, 2});
        expect_fills(label, base + 5, '{base + 1, base + 2, base, base + 1}, '{1, 3, 3, 2});
      end
    end
    for (int i = 0; i < instruments; i++) clear_book(i);

    // Every message from one port, so that their order is fixed: a buy refreshes S0, a replace cuts S0 in
    // place at once, the next buy refreshes both and fills S1 in the hidden pass, and S1 is cancelled at once.
    send(1 % NG, iceberg(SIDE_SELL, taker(1), 0, 30, 20, 5, 0, 'h7BF00));
    send(1 % NG, iceberg(SIDE_SELL, taker(2), 0, 30, 20, 5, 0, 'h7BF01));
    settle();
    handle_by_clord('h7BF00, first);
    handle_by_clord('h7BF01, second);
    send(1 % NG, buy_id(taker(0), 30, 7, 'h7BF02));
    send(1 % NG, replace_display(taker(1), 0, first, 30, 12, 5, 'h7BF03));
    send(1 % NG, buy_id(taker(0), 30, 10, 'h7BF04));
    send(1 % NG, cancel_order(taker(2), 0, second));
    send(1 % NG, buy_id(taker(0), 30, 5, 'h7BF05));
    settle();
    expect_fills("one port, first buy", 'h7BF02, '{'h7BF00, 'h7BF01}, '{5, 2});
    expect_replaced("one port, replace after a refresh", 'h7BF03, 1, 7);
    expect_fills("one port, second buy", 'h7BF04, '{'h7BF01, 'h7BF03, 'h7BF01}, '{3, 5, 2});
    begin
      iceberg_report_q found;
      found = reports_for('h7BF01, RPT_CANCELED);
      iceberg_check(found.size() == 1 && found[0].image.qty == 13,
                    $sformatf("one port, cancel after a hidden fill: %0d cancelled reports, qty %0d, expected one of 13",
                              found.size(), found.size() == 0 ? 0 : found[0].image.qty));
    end
    expect_fills("one port, third buy", 'h7BF05, '{'h7BF03}, '{2});
    expect_level("one port, the rest of the third buy", 'h7BF05, MD_LEVEL_ADD, SIDE_BUY, 30, 3, 1);
    clear_book(0);
  endtask

  // Shown quantities changed by a hidden fill and by a replace, each met at once by a divided pass on every
  // instrument, so that in the pro-rata build the allocation units read the changed shown quantities from
  // their mirrors. Every message comes from one port, so that their order is fixed.
  task automatic edge_mirror();
    int instruments;
    bit divided;
    logic [31:0] guard[4];
    logic [31:0] second[4];
    divided = ALLOC_MODE == ALLOC_PRO_RATA;
    instruments = NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS;

    // B0 (30 shown 6), P (12) and B1 (30 shown 6) at 50 behind a guard at 49 that is then cancelled
    for (int i = 0; i < instruments; i++) begin
      longint base;
      base = 'h7E000 + 'h100 * i;
      send(1 % NG, new_order(SIDE_SELL, taker(3), i, 49, 1, TIF_DAY, 0, base + 'hFF));
      send(1 % NG, with_display(new_order(SIDE_SELL, taker(1), i, 50, 30, TIF_DAY, 0, base), 6));
      send(1 % NG, new_order(SIDE_SELL, taker(2), i, 50, 12, TIF_DAY, 0, base + 1));
      send(1 % NG, with_display(new_order(SIDE_SELL, taker(2), i, 50, 30, TIF_DAY, 0, base + 2), 6));
    end
    settle();
    for (int i = 0; i < instruments; i++) begin
      handle_by_clord('h7E000 + 'h100 * i + 'hFF, guard[i]);
      handle_by_clord('h7E000 + 'h100 * i + 2, second[i]);
      send(1 % NG, cancel_order(taker(3), i, guard[i]));
    end
    settle();

    // A buy of 44 takes the shown pass whole and B0 for 20 in the hidden pass, which leaves it 4 shown 4. A
    // buy of 5 then divides 4 and 6, or fills B0 out and B1 1 in the price-time build.
    for (int i = 0; i < instruments; i++)
      send(1 % NG, new_order(SIDE_BUY, taker(0), i, 50, 44, TIF_DAY, 0, 'h7E000 + 'h100 * i + 4));
    for (int i = 0; i < instruments; i++)
      send(1 % NG, new_order(SIDE_BUY, taker(0), i, 50, 5, TIF_DAY, 0, 'h7E000 + 'h100 * i + 5));

    // B1 cut in place to leave 1, so that it shows 1, then a buy of 2
    for (int i = 0; i < instruments; i++)
      send(1 % NG, replace_display(taker(2), i, second[i], 50, divided ? 10 : 8, 6, 'h7E000 + 'h100 * i + 6));
    for (int i = 0; i < instruments; i++)
      send(1 % NG, new_order(SIDE_BUY, taker(0), i, 50, 2, TIF_DAY, 0, 'h7E000 + 'h100 * i + 7));
    settle();

    for (int i = 0; i < instruments; i++) begin
      longint base;
      string label;
      base = 'h7E000 + 'h100 * i;
      label = $sformatf("instrument %0d, mirrors", i);
      expect_fills({label, ", shown pass whole and the hidden pass"}, base + 4, '{base, base + 1, base + 2, base},
                   '{6, 12, 6, 20});
      if (divided) begin
        expect_fills({label, ", divided after a hidden fill"}, base + 5, '{base, base + 2}, '{2, 3});
        expect_replaced({label, ", replace in place"}, base + 6, 1, 1);
        expect_fills({label, ", divided after a replace"}, base + 7, '{base}, '{2});
      end else begin
        expect_fills({label, ", after a hidden fill"}, base + 5, '{base, base + 2}, '{4, 1});
        expect_replaced({label, ", replace in place"}, base + 6, 1, 1);
        expect_fills({label, ", after a replace"}, base + 7, '{base + 6}, '{1});
      end
    end
    for (int i = 0; i < instruments; i++) clear_book(i);
  endtask

  // a participant mass cancel of icebergs that aggressors on another port are sweeping at the same time

  task automatic edge_walk();
    int count;
    int ended;
    iceberg_report_q acks;
    count = 24;
    for (int k = 0; k < count; k++) send(0, iceberg(SIDE_SELL, maker(0), 0, 20 + k % 3, 30, 4, 0, 'h7C00 + k));
    settle();
    send(0, mass_cancel(maker(0)));
    for (int k = 0; k < 6; k++) send(1 % NG, buy_id(taker(0), 22, 25, 'h7C80 + k));
    settle();
    ended = 0;
    for (int k = 0; k < count; k++) begin
      iceberg_report_q fills;
      fills = reports_for('h7C00 + k, RPT_FILL);
      if (fills.size() > 0 && fills[$].image.done) ended++;
    end
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.rpt_type == RPT_MASS_ACK && iceberg_reports[i].image.done) acks.push_back(iceberg_reports[i]);
    iceberg_check(acks.size() == 1, $sformatf("mass cancel during sweeps: %0d closing acks", acks.size()));
    if (acks.size() == 1)
      iceberg_check(acks[0].image.qty + ended == count,
                    $sformatf("mass cancel during sweeps: %0d cancelled by the walker and %0d filled out, of %0d",
                              acks[0].image.qty, ended, count));
    $display("mass cancel during sweeps: %0d icebergs cancelled by the walker, %0d filled out", acks.size() == 1 ?
             acks[0].image.qty : 0, ended);
    clear_book(0);
  endtask

  task automatic test_iceberg_edge();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "aggressor";
    setup(NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS, 4);
    set_hold_w(200);
    iceberg_watch_start();
    case (name)
      "aggressor": `LME_TEST_PROCESS(edge_aggressor())
      "alone": `LME_TEST_PROCESS(edge_alone())
      "order": `LME_TEST_PROCESS(edge_order())
      "exact": `LME_TEST_PROCESS(edge_exact())
      "replace": `LME_TEST_PROCESS(edge_replace())
      "ioc": `LME_TEST_PROCESS(edge_ioc())
      "stp": `LME_TEST_PROCESS(edge_stp())
      "snapshot": `LME_TEST_PROCESS(edge_snapshot())
      "close": `LME_TEST_PROCESS(edge_close())
      "open": `LME_TEST_PROCESS(edge_open())
      "prorata": `LME_TEST_PROCESS(edge_prorata())
      "wide": `LME_TEST_PROCESS(edge_wide())
      "burst": `LME_TEST_PROCESS(edge_burst())
      "mirror": `LME_TEST_PROCESS(edge_mirror())
      "walk": `LME_TEST_PROCESS(edge_walk())
      default: fail($sformatf("unknown iceberg edge case %s", name));
    endcase
    iceberg_watch_stop();
  endtask
