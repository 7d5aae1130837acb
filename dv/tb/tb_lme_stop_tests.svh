  localparam int TRIGGER_BYTE = 48;
  localparam longint HALF_LADDER = LADDER_TICKS / 2;

  function automatic msg_bits_t with_trigger(msg_bits_t bits, longint trigger);
    bits[8*TRIGGER_BYTE+:64] = 64'(trigger);
    return bits;
  endfunction

  // a stop has price 0, a stop limit carries its limit price
  function automatic msg_bits_t stop_order(int side, int participant, longint trigger, int qty, longint clord,
                                           bit limited = 0, longint limit = 0, int stp = 0);
    return with_trigger(order_image(MSG_NEW, 8'(side), limited ? 8'(ORD_STOP_LIMIT) : 8'(ORD_STOP), TIF_DAY,
                                    16'(participant), 0, 64'(clord), limited ? 64'(limit) : 64'(0), 32'(qty), 0,
                                    16'(stp), 0, 0), trigger);
  endfunction

  function automatic msg_bits_t stop_replace(int participant, logic [31:0] handle, int ord_type, longint price,
                                             longint trigger, int qty, longint clord, int display = 0);
    return with_trigger(order_image(MSG_REPLACE, 0, 8'(ord_type), 0, 16'(participant), 0, 64'(clord), 64'(price),
                                    32'(qty), handle, 0, 0, 0, 32'(display)), trigger);
  endfunction

  // stops come from participants of port 1, the aggressors that start a release from taker(0)
  function automatic int stopper(int k);
    return taker(2 + k % 2);
  endfunction

  function automatic void buy_stop(longint trigger, int qty, longint clord, int k = 0);
    send(1 % NG, stop_order(SIDE_BUY, stopper(k), trigger, qty, clord));
  endfunction

  function automatic void sell_stop(longint trigger, int qty, longint clord, int k = 0);
    send(1 % NG, stop_order(SIDE_SELL, stopper(k), trigger, qty, clord));
  endfunction

  function automatic void buy_stop_limit(longint trigger, longint limit, int qty, longint clord, int k = 0);
    send(1 % NG, stop_order(SIDE_BUY, stopper(k), trigger, qty, clord, 1, limit));
  endfunction

  function automatic void sell_stop_limit(longint trigger, longint limit, int qty, longint clord, int k = 0);
    send(1 % NG, stop_order(SIDE_SELL, stopper(k), trigger, qty, clord, 1, limit));
  endfunction

  // an empty book and stop book on instrument 0, with the last price set to 0
  task automatic fresh_book();
    clear_book(0);
    admin(ADMIN_INSTR_REF, 0, 0, 0);
    drain(100);
  endtask

  task automatic set_protection(int ticks);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, ticks, 0);
    drain(100);
  endtask

  // a trade at `price` between two makers, which sets the last price; the buy, `clord` + 1, is the aggressor
  task automatic trade_at(longint price, longint clord);
    send(0, sell_id(maker(0), price, 1, clord));
    send(0, buy_id(maker(1), price, 1, clord + 1));
    settle();
  endtask

  // the handle of an acknowledged order, from its ack at the port
  function automatic logic [31:0] ack_handle(longint clord);
    iceberg_report_q acks;
    acks = reports_for(clord, RPT_ACK);
    if (acks.size() != 1) begin
      iceberg_check(0, $sformatf("%0d acks of %0h, so its handle is unknown", acks.size(), clord));
      return 0;
    end
    return acks[0].image.handle;
  endfunction

  function automatic void expect_stop_ack(string label, longint clord, longint price, int qty);
    iceberg_report_q acks;
    acks = reports_for(clord, RPT_ACK);
    iceberg_check(acks.size() == 1 && acks[0].image.price == 64'(price) && acks[0].image.qty == 32'(qty) &&
                  acks[0].image.leaves == 32'(qty) && !acks[0].image.done,
                  $sformatf("%s: %0d acks of %0h, price %0d qty %0d, expected one with price %0d qty %0d", label,
                            acks.size(), clord, acks.size() == 0 ? 0 : $signed(acks[0].image.price),
                            acks.size() == 0 ? 0 : acks[0].image.qty, price, qty));
  endfunction

  function automatic void expect_none(string label, longint clord, int rpt_type);
    iceberg_check(reports_for(clord, rpt_type).size() == 0,
                  $sformatf("%s: %0h has %0d reports of type %0d, expected none", label, clord,
                            reports_for(clord, rpt_type).size(), rpt_type));
  endfunction

  // The triggered reports of the listed stops, which must share one cause and leave in the listed order, each
  // with its trigger and whole quantity. With a starter, the cause is the starter's message and every triggered
  // report follows the starter's own reports.
  function automatic void expect_release(string label, longint starter, longint clords[$], longint triggers[$],
                                         int qtys[$]);
    longint unsigned seq;
    longint unsigned last_index;
    iceberg_report_q found;
    string seen;
    seq = starter == 0 ? 0 : cause_of(starter);
    last_index = 0;
    if (starter != 0) begin
      if (seq == 0) begin
        iceberg_check(0, $sformatf("%s: no ack of the starter %0h", label, starter));
        return;
      end
      foreach (iceberg_reports[i])
        if (iceberg_reports[i].image.seq == seq && iceberg_reports[i].image.clord_id == 64'(starter) &&
            iceberg_reports[i].image.event_index > last_index)
          last_index = iceberg_reports[i].image.event_index;
    end
    seen = "";
    foreach (clords[k]) begin
      iceberg_report_q one;
      one = reports_for(clords[k], RPT_TRIGGERED);
      if (one.size() != 1) begin
        iceberg_check(0, $sformatf("%s: %0d triggered reports of %0h, expected one", label, one.size(), clords[k]));
        return;
      end
      found.push_back(one[0]);
      seen = {seen, $sformatf(" %0h:%0d", clords[k], one[0].image.event_index)};
    end
    $display("%s: released%s", label, seen);
    if (seq == 0 && found.size() > 0) seq = found[0].image.seq;
    foreach (found[k]) begin
      iceberg_check(found[k].image.seq == seq,
                    $sformatf("%s: %0h triggered under seq %0d, expected %0d", label, clords[k], found[k].image.seq,
                              seq));
      iceberg_check(found[k].image.price == 64'(triggers[k]) && found[k].image.qty == 32'(qtys[k]) &&
                    found[k].image.leaves == 32'(qtys[k]) && found[k].image.reason == 0 && !found[k].image.done &&
                    !found[k].image.aggressor,
                    $sformatf("%s: triggered report of %0h with price %0d qty %0d leaves %0d reason %0d, expected %0d and %0d",
                              label, clords[k], $signed(found[k].image.price), found[k].image.qty,
                              found[k].image.leaves, found[k].image.reason, triggers[k], qtys[k]));
      if (k == 0)
        iceberg_check(starter == 0 || found[k].image.event_index > last_index,
                      $sformatf("%s: %0h triggered at event %0d, ahead of the starter's event %0d", label, clords[k],
                                found[k].image.event_index, last_index));
      else
        iceberg_check(found[k].image.event_index > found[k-1].image.event_index,
                      $sformatf("%s: %0h released at event %0d, not after %0h at event %0d", label, clords[k],
                                found[k].image.event_index, clords[k-1], found[k-1].image.event_index));
    end
  endfunction

  // the own fills of a triggered stop in event order, under the cause of its triggered report
  function automatic void expect_stop_fills(string label, longint clord, longint prices[$], int qtys[$]);
    iceberg_report_q triggered;
    iceberg_report_q fills;
    string seen;
    triggered = reports_for(clord, RPT_TRIGGERED);
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.clord_id == 64'(clord) && iceberg_reports[i].image.rpt_type == RPT_FILL &&
          iceberg_reports[i].image.aggressor)
        fills.push_back(iceberg_reports[i]);
    fills.sort(x) with (x.image.event_index);
    seen = "";
    foreach (fills[k]) seen = {seen, $sformatf(" %0d@%0d", fills[k].image.qty, $signed(fills[k].image.price))};
    $display("%s: %0h filled%s", label, clord, seen);
    iceberg_check(fills.size() == prices.size(),
                  $sformatf("%s: %0h has %0d fills, worked out %0d", label, clord, fills.size(), prices.size()));
    foreach (fills[k]) begin
      if (k < prices.size())
        iceberg_check(fills[k].image.price == 64'(prices[k]) && fills[k].image.qty == 32'(qtys[k]),
                      $sformatf("%s: fill %0d of %0h is %0d at %0d, worked out %0d at %0d", label, k, clord,
                                fills[k].image.qty, $signed(fills[k].image.price), qtys[k], prices[k]));
      iceberg_check(triggered.size() == 1 && fills[k].image.seq == triggered[0].image.seq &&
                    fills[k].image.event_index > triggered[0].image.event_index,
                    $sformatf("%s: fill %0d of %0h is not after its triggered report under the same cause", label, k,
                              clord));
    end
  endfunction

  // unsolicited cancels of one reason in event order, which must share one cause
  function automatic void expect_cancel_order(string label, int reason, longint clords[$]);
    iceberg_report_q found;
    string seen;
    foreach (clords[k]) begin
      iceberg_report_q one;
      one = reports_for(clords[k], RPT_UNSOLICITED);
      if (one.size() != 1 || one[0].image.reason != 8'(reason)) begin
        iceberg_check(0, $sformatf("%s: %0d unsolicited cancels of %0h, expected one with reason %0d", label,
                                   one.size(), clords[k], reason));
        return;
      end
      found.push_back(one[0]);
    end
    seen = "";
    foreach (found[k]) seen = {seen, $sformatf(" %0h:%0d", clords[k], found[k].image.event_index)};
    $display("%s: cancelled%s", label, seen);
    for (int k = 1; k < found.size(); k++)
      iceberg_check(found[k].image.seq == found[0].image.seq &&
                    found[k].image.event_index > found[k-1].image.event_index,
                    $sformatf("%s: %0h cancelled at seq %0d event %0d, not after %0h at seq %0d event %0d", label,
                              clords[k], found[k].image.seq, found[k].image.event_index, clords[k-1],
                              found[k-1].image.seq, found[k-1].image.event_index));
  endfunction

  // a buy stop and a sell stop, each as stop and as stop limit, triggered by a fill

  task automatic stop_trigger();
    set_protection(2);

    // buy stop of 15 at 3, protection 2 at entry and 0 after it, so its limit is 5 + 2 and it takes 10 and 5
    fresh_book();
    send(0, sell_id(maker(0), 5, 10, 'h5100));
    send(0, sell_id(maker(1), 6, 10, 'h5101));
    send(0, sell_id(maker(0), 9, 10, 'h5102));
    send(0, sell_id(maker(1), 3, 1, 'h5103));
    settle();
    buy_stop(3, 15, 'h5110);
    buy_stop(8, 1, 'h5112);
    settle();
    expect_stop_ack("buy stop", 'h5110, 0, 15);
    set_protection(0);
    send(1 % NG, buy_id(taker(0), 3, 1, 'h5111));
    settle();
    expect_release("buy stop", 'h5111, '{'h5110}, '{3}, '{15});
    expect_stop_fills("buy stop", 'h5110, '{5, 6}, '{10, 5});
    expect_none("buy stop at 8 above the last fill", 'h5112, RPT_TRIGGERED);
    set_protection(2);

    // buy stop limit of 15 at 2 with limit 5: 10 filled at 5, and the rest of 5 rests and is filled later
    fresh_book();
    send(0, sell_id(maker(0), 5, 10, 'h5200));
    send(0, sell_id(maker(1), 6, 10, 'h5201));
    send(0, sell_id(maker(0), 2, 1, 'h5202));
    settle();
    buy_stop_limit(2, 5, 15, 'h5210);
    settle();
    expect_stop_ack("buy stop limit", 'h5210, 5, 15);
    send(1 % NG, buy_id(taker(0), 2, 1, 'h5211));
    settle();
    expect_release("buy stop limit", 'h5211, '{'h5210}, '{2}, '{15});
    expect_stop_fills("buy stop limit", 'h5210, '{5}, '{10});
    expect_none("buy stop limit", 'h5210, RPT_UNSOLICITED);
    send(0, sell_id(maker(0), 5, 5, 'h5212));
    settle();
    expect_fills("buy stop limit resting", 'h5212, '{'h5210}, '{5});

    // the mirror image for a sell stop
    fresh_book();
    send(0, buy_id(maker(0), -5, 10, 'h5300));
    send(0, buy_id(maker(1), -6, 10, 'h5301));
    send(0, buy_id(maker(0), -9, 10, 'h5302));
    send(0, buy_id(maker(1), -3, 1, 'h5303));
    settle();
    sell_stop(-3, 15, 'h5310);
    sell_stop(-8, 1, 'h5312);
    settle();
    expect_stop_ack("sell stop", 'h5310, 0, 15);
    set_protection(0);
    send(1 % NG, sell_id(taker(0), -3, 1, 'h5311));
    settle();
    expect_release("sell stop", 'h5311, '{'h5310}, '{-3}, '{15});
    expect_stop_fills("sell stop", 'h5310, '{-5, -6}, '{10, 5});
    expect_none("sell stop at -8 below the last fill", 'h5312, RPT_TRIGGERED);
    set_protection(2);

    fresh_book();
    send(0, buy_id(maker(0), -5, 10, 'h5400));
    send(0, buy_id(maker(1), -6, 10, 'h5401));
    send(0, buy_id(maker(0), -2, 1, 'h5402));
    settle();
    sell_stop_limit(-2, -5, 15, 'h5410);
    settle();
    expect_stop_ack("sell stop limit", 'h5410, -5, 15);
    send(1 % NG, sell_id(taker(0), -2, 1, 'h5411));
    settle();
    expect_release("sell stop limit", 'h5411, '{'h5410}, '{-2}, '{15});
    expect_stop_fills("sell stop limit", 'h5410, '{-5}, '{10});
    expect_none("sell stop limit", 'h5410, RPT_UNSOLICITED);
    send(0, buy_id(maker(0), -5, 5, 'h5412));
    settle();
    expect_fills("sell stop limit resting", 'h5412, '{'h5410}, '{5});

    // A buy stop of group 7 entered under cancel oldest, its participant then set to cancel newest. Released, it
    // must cancel the group's sell at 5 and go on to fill 5 at 6, as the mode of its entry says.
    fresh_book();
    set_mode(stopper(0), STP_CANCEL_OLDEST);
    drain(100);
    send(0, sell_id(maker(0), 5, 5, 'h5500, TIF_DAY, 7));
    send(0, sell_id(maker(1), 6, 5, 'h5501));
    settle();
    send(1 % NG, stop_order(SIDE_BUY, stopper(0), 2, 8, 'h5510, 0, 0, 7));
    settle();
    set_mode(stopper(0), STP_CANCEL_NEWEST);
    drain(100);
    trade_at(2, 'h5511);
    expect_release("self-trade mode of the entry", 'h5512, '{'h5510}, '{2}, '{8});
    expect_cancel("self-trade mode of the entry, the group's order", 'h5500, RSN_SELF_TRADE, 5);
    expect_stop_fills("self-trade mode of the entry", 'h5510, '{6}, '{5});
    expect_cancel("self-trade mode of the entry, the remainder", 'h5510, RSN_MARKET_REMAINDER, 3);
    fresh_book();
  endtask

  // a cascade in which each triggered stop's fill triggers the next

  // Buy stops X at 3, Y at 1, Z and W at 2, V at 7 and U at 9 of one lot each, sent over the ports, and one-lot
  // asks at 3 to 8. A buy at 3 triggers X, Y, Z and W at once: Y goes first, then Z and W in time order, then X,
  // whose fill at 7 triggers V; U stays. The sell side then runs B at 7, A at 6 and C at 5 from a sell at 6.
  task automatic stop_cascade();
    longint same[$];
    set_protection(0);
    fresh_book();
    for (int k = 0; k < 6; k++) send(0, sell_id(maker(k % 2), 3 + k, 1, 'h6000 + k));
    send(0, sell_id(maker(0), 20, 5, 'h6006));
    settle();
    send(0 % NG, stop_order(SIDE_BUY, 0 % NG + NG * 2, 3, 1, 'h6010));
    send(1 % NG, stop_order(SIDE_BUY, 1 % NG + NG * 2, 1, 1, 'h6011));
    send(2 % NG, stop_order(SIDE_BUY, 2 % NG + NG * 2, 2, 1, 'h6012));
    send(3 % NG, stop_order(SIDE_BUY, 3 % NG + NG * 2, 2, 1, 'h6013));
    send(4 % NG, stop_order(SIDE_BUY, 4 % NG + NG * 2, 7, 1, 'h6014));
    send(5 % NG, stop_order(SIDE_BUY, 5 % NG + NG * 2, 9, 1, 'h6015));
    settle();
    same = '{'h6012, 'h6013};
    by_sequence(same);
    send(1 % NG, buy_id(taker(0), 3, 1, 'h6020));
    settle();
    expect_release("buy cascade", 'h6020, '{'h6011, same[0], same[1], 'h6010, 'h6014}, '{1, 2, 2, 3, 7},
                   '{1, 1, 1, 1, 1});
    expect_stop_fills("buy cascade", 'h6011, '{4}, '{1});
    expect_stop_fills("buy cascade", same[0], '{5}, '{1});
    expect_stop_fills("buy cascade", same[1], '{6}, '{1});
    expect_stop_fills("buy cascade", 'h6010, '{7}, '{1});
    expect_stop_fills("buy cascade", 'h6014, '{8}, '{1});
    expect_none("buy cascade, U at 9", 'h6015, RPT_TRIGGERED);

    // last price 8; bids of one lot at 6 to 3
    for (int k = 0; k < 4; k++) send(0, buy_id(maker(k % 2), 6 - k, 1, 'h6030 + k));
    send(0, buy_id(maker(0), -20, 5, 'h6034));
    settle();
    sell_stop(6, 1, 'h6040);
    sell_stop(7, 1, 'h6041);
    sell_stop(5, 1, 'h6042);
    settle();
    send(1 % NG, sell_id(taker(0), 6, 1, 'h6043));
    settle();
    expect_release("sell cascade", 'h6043, '{'h6041, 'h6040, 'h6042}, '{7, 6, 5}, '{1, 1, 1});
    expect_stop_fills("sell cascade", 'h6041, '{5}, '{1});
    expect_stop_fills("sell cascade", 'h6040, '{4}, '{1});
    expect_stop_fills("sell cascade", 'h6042, '{3}, '{1});
    set_protection(2);
    fresh_book();
  endtask

  // stops at one trigger in time order, from every port

  task automatic stop_order_time();
    longint buys[$];
    longint sells[$];
    longint triggers[$];
    int qtys[$];
    int count;
    count = 2 * NG < 8 ? 8 : 2 * NG;
    set_protection(2);
    fresh_book();
    send(0, sell_id(maker(0), 4, 1, 'h6100));
    send(0, sell_id(maker(1), 5, 100, 'h6101));
    settle();
    for (int k = 0; k < count; k++) begin
      send(k % NG, stop_order(SIDE_BUY, k % NG + NG * 2, 4, 1 + k % 3, 'h6110 + k));
      buys.push_back('h6110 + k);
    end
    settle();
    by_sequence(buys);
    send(1 % NG, buy_id(taker(0), 4, 1, 'h6102));
    settle();
    foreach (buys[k]) begin
      triggers.push_back(4);
      qtys.push_back(1 + int'((buys[k] - 'h6110) % 3));
    end
    expect_release("buy stops at one trigger", 'h6102, buys, triggers, qtys);

    // the sell side from the last price 5
    triggers.delete();
    qtys.delete();
    send(0, buy_id(maker(0), 3, 1, 'h6103));
    send(0, buy_id(maker(1), 2, 100, 'h6104));
    settle();
    for (int k = 0; k < count; k++) begin
      send(k % NG, stop_order(SIDE_SELL, k % NG + NG * 2, 3, 1 + k % 2, 'h6140 + k));
      sells.push_back('h6140 + k);
    end
    settle();
    by_sequence(sells);
    send(1 % NG, sell_id(taker(0), 3, 1, 'h6105));
    settle();
    foreach (sells[k]) begin
      triggers.push_back(3);
      qtys.push_back(1 + int'((sells[k] - 'h6140) % 2));
    end
    expect_release("sell stops at one trigger", 'h6105, sells, triggers, qtys);
    fresh_book();
  endtask

  // STOP_PRICE at the last price, at entry and on replace, and the entry checks of stop types

  task automatic stop_entry();
    logic [31:0] handle;
    set_protection(2);
    fresh_book();

    // last price 0
    buy_stop(0, 3, 'h7100);
    buy_stop(-1, 3, 'h7101);
    buy_stop(1, 3, 'h7102);
    sell_stop(0, 2, 'h7103);
    sell_stop(1, 2, 'h7104);
    sell_stop(-1, 2, 'h7105);
    buy_stop_limit(0, 5, 4, 'h7106);
    buy_stop_limit(2, 5, 4, 'h7107);
    sell_stop_limit(0, -5, 3, 'h7108);
    sell_stop_limit(-2, -5, 3, 'h7109);
    settle();
    expect_reject("buy stop at the last price", 'h7100, RSN_STOP_PRICE);
    expect_reject("buy stop below the last price", 'h7101, RSN_STOP_PRICE);
    expect_stop_ack("buy stop above the last price", 'h7102, 0, 3);
    expect_reject("sell stop at the last price", 'h7103, RSN_STOP_PRICE);
    expect_reject("sell stop above the last price", 'h7104, RSN_STOP_PRICE);
    expect_stop_ack("sell stop below the last price", 'h7105, 0, 2);
    expect_reject("buy stop limit at the last price", 'h7106, RSN_STOP_PRICE);
    expect_stop_ack("buy stop limit above the last price", 'h7107, 5, 4);
    expect_reject("sell stop limit at the last price", 'h7108, RSN_STOP_PRICE);
    expect_stop_ack("sell stop limit below the last price", 'h7109, -5, 3);

    // replaces to a trigger already reached, each leaving its order unchanged
    send(1 % NG, stop_replace(stopper(0), ack_handle('h7102), ORD_STOP, 0, 0, 5, 'h7110));
    send(1 % NG, stop_replace(stopper(0), ack_handle('h7105), ORD_STOP, 0, 0, 5, 'h7111));
    send(1 % NG, stop_replace(stopper(0), ack_handle('h7107), ORD_STOP_LIMIT, 6, -3, 5, 'h7112));
    send(1 % NG, stop_replace(stopper(0), ack_handle('h7109), ORD_STOP_LIMIT, -6, 0, 5, 'h7113));
    settle();
    expect_reject("replace of a buy stop to the last price", 'h7110, RSN_STOP_PRICE);
    expect_reject("replace of a sell stop to the last price", 'h7111, RSN_STOP_PRICE);
    expect_reject("replace of a buy stop limit below the last price", 'h7112, RSN_STOP_PRICE);
    expect_reject("replace of a sell stop limit to the last price", 'h7113, RSN_STOP_PRICE);

    // a buy at 2 releases the two buy stops as entered: 3 at 3 (limit 5), then 4 at 5
    send(0, sell_id(maker(0), 2, 1, 'h7114));
    send(0, sell_id(maker(1), 3, 3, 'h7115));
    send(0, sell_id(maker(0), 5, 4, 'h7116));
    settle();
    send(1 % NG, buy_id(taker(0), 2, 1, 'h7117));
    settle();
    expect_release("buy stops after the refused replaces", 'h7117, '{'h7102, 'h7107}, '{1, 2}, '{3, 4});
    expect_stop_fills("buy stop after its refused replace", 'h7102, '{3}, '{3});
    expect_stop_fills("buy stop limit after its refused replace", 'h7107, '{5}, '{4});

    // last price 5; a sell at -1 releases the sell stop (2 at -3) and then the stop limit (3 at -5)
    send(0, buy_id(maker(0), -1, 1, 'h7118));
    send(0, buy_id(maker(1), -3, 2, 'h7119));
    send(0, buy_id(maker(0), -5, 3, 'h711A));
    settle();
    send(1 % NG, sell_id(taker(0), -1, 1, 'h711B));
    settle();
    expect_release("sell stops after the refused replaces", 'h711B, '{'h7105, 'h7109}, '{-1, -2}, '{2, 3});
    expect_stop_fills("sell stop after its refused replace", 'h7105, '{-3}, '{2});
    expect_stop_fills("sell stop limit after its refused replace", 'h7109, '{-5}, '{3});

    // the last price follows the last fill, now -5
    buy_stop(-5, 1, 'h7120);
    buy_stop(-4, 1, 'h7121);
    sell_stop(-5, 1, 'h7122);
    sell_stop(-6, 1, 'h7123);
    settle();
    expect_reject("buy stop at the last fill", 'h7120, RSN_STOP_PRICE);
    expect_stop_ack("buy stop above the last fill", 'h7121, 0, 1);
    expect_reject("sell stop at the last fill", 'h7122, RSN_STOP_PRICE);
    expect_stop_ack("sell stop below the last fill", 'h7123, 0, 1);
    handle = ack_handle('h7121);
    send(1 % NG, stop_replace(stopper(0), handle, ORD_STOP, 0, -5, 1, 'h7124));
    send(1 % NG, stop_replace(stopper(0), handle, ORD_STOP, 0, -3, 1, 'h7125));
    settle();
    expect_reject("replace of a buy stop to the last fill", 'h7124, RSN_STOP_PRICE);
    expect_replaced("replace of a buy stop above the last fill", 'h7125, 0, 1);
    fresh_book();

    // ingress and pre-trade checks of the stop types
    begin
      msg_bits_t bits;
      bits = stop_order(SIDE_BUY, stopper(0), 5, 1, 'h7130);
      bits[8*3+:8] = TIF_IOC;
      send(1 % NG, bits);
      bits = stop_order(SIDE_BUY, stopper(0), 5, 1, 'h7131);
      bits[8*16+:64] = 64'd7;
      send(1 % NG, bits);
      send(1 % NG, with_display(stop_order(SIDE_BUY, stopper(0), 5, 10, 'h7132), 2));
      send(1 % NG, with_display(stop_order(SIDE_BUY, stopper(0), 5, 10, 'h7133, 1, 7), 2));
      send(1 % NG, with_trigger(buy_id(stopper(0), -3, 1, 'h7134), 5));
      send(1 % NG, with_trigger(order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(stopper(0)), 0, 'h7135, 0, 1,
                                            0, 0, 0, 0), 5));
      send(1 % NG, stop_order(SIDE_BUY, stopper(0), 5, 1, 'h7136));
      settle();
      send(1 % NG, with_trigger(order_image(MSG_CANCEL, 0, 0, 0, 16'(stopper(0)), 0, 'h7137, 0, 0,
                                            ack_handle('h7136), 0, 0, 0), 5));
      send(1 % NG, stop_replace(stopper(0), ack_handle('h7136), ORD_MARKET, 0, 5, 1, 'h7138));
      send(1 % NG, stop_replace(stopper(0), ack_handle('h7136), ORD_STOP, 3, 5, 1, 'h7139));
      send(1 % NG, stop_replace(stopper(0), ack_handle('h7136), ORD_STOP, 0, 5, 2, 'h713A, 1));
      buy_stop(HALF_LADDER, 1, 'h713B);
      buy_stop_limit(5, HALF_LADDER, 1, 'h713C);
      sell_stop(-HALF_LADDER - 1, 1, 'h713D);
      settle();
      expect_reject("stop with tif IOC", 'h7130, RSN_FIELD);
      expect_reject("stop with a price", 'h7131, RSN_FIELD);
      expect_reject("stop with a display quantity", 'h7132, RSN_FIELD);
      expect_reject("stop limit with a display quantity", 'h7133, RSN_FIELD);
      expect_reject("limit order with a trigger", 'h7134, RSN_FIELD);
      expect_reject("market order with a trigger", 'h7135, RSN_FIELD);
      expect_reject("cancel with a trigger", 'h7137, RSN_FIELD);
      expect_reject("replace of ord_type 1", 'h7138, RSN_FIELD);
      expect_reject("stop replace with a price", 'h7139, RSN_FIELD);
      expect_reject("stop replace with a display quantity", 'h713A, RSN_FIELD);
      expect_reject("stop with its trigger above the ladder", 'h713B, RSN_LADDER);
      expect_reject("stop limit with its limit above the ladder", 'h713C, RSN_LADDER);
      expect_reject("stop with its trigger below the ladder", 'h713D, RSN_LADDER);
      expect_none("stop named by the refused cancel and replaces", 'h7136, RPT_CANCELED);
    end

    // the band applies to a stop limit's limit price and never to a trigger
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 10);
    drain(100);
    buy_stop_limit(3, 20, 1, 'h7140);
    buy_stop_limit(30, 8, 1, 'h7141);
    buy_stop(40, 1, 'h7142);
    sell_stop(-40, 1, 'h7143);
    settle();
    expect_reject("stop limit with its limit outside the band", 'h7140, RSN_BAND);
    expect_stop_ack("stop limit with its trigger outside the band", 'h7141, 8, 1);
    expect_stop_ack("buy stop with its trigger outside the band", 'h7142, 0, 1);
    expect_stop_ack("sell stop with its trigger outside the band", 'h7143, 0, 1);
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0);
    fresh_book();

    // TICK for a trigger or a limit off a tick of 2
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 2, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);
    buy_stop(3, 1, 'h7150);
    buy_stop(4, 1, 'h7151);
    buy_stop_limit(4, 7, 1, 'h7152);
    sell_stop(-4, 1, 'h7153);
    sell_stop_limit(-3, -6, 1, 'h7154);
    settle();
    expect_reject("stop with its trigger off the tick", 'h7150, RSN_TICK);
    expect_stop_ack("stop on the tick", 'h7151, 0, 1);
    expect_reject("stop limit with its limit off the tick", 'h7152, RSN_TICK);
    expect_stop_ack("sell stop on the tick", 'h7153, 0, 1);
    expect_reject("sell stop limit with its trigger off the tick", 'h7154, RSN_TICK);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 1, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    fresh_book();
  endtask

  // stops entered in the call phases, released after the uncross with the buy side first

  task automatic stop_call();
    lme_model::ref_uncross u;
    set_protection(2);
    fresh_book();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_HALTED);
    drain(100);
    buy_stop(3, 2, 'h7200);
    settle();
    expect_reject("stop while halted", 'h7200, RSN_PHASE);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    drain(100);

    // last price 0, then 8 from the reference, which must trigger nothing in the call phase
    buy_stop(3, 2, 'h7210);
    buy_stop(0, 2, 'h7211);
    settle();
    expect_stop_ack("buy stop in PRE_OPEN", 'h7210, 0, 2);
    expect_reject("buy stop at the last price in PRE_OPEN", 'h7211, RSN_STOP_PRICE);
    admin(ADMIN_INSTR_REF, 0, 0, 8);
    drain(100);
    expect_none("buy stop at 3 with the last price 8 in PRE_OPEN", 'h7210, RPT_TRIGGERED);
    sell_stop(6, 2, 'h7212);
    sell_stop(5, 1, 'h7213);
    sell_stop(8, 1, 'h7214);
    settle();
    expect_stop_ack("sell stop in PRE_OPEN", 'h7212, 0, 2);
    expect_stop_ack("sell stop in PRE_OPEN", 'h7213, 0, 1);
    expect_reject("sell stop at the last price in PRE_OPEN", 'h7214, RSN_STOP_PRICE);

    // the uncross trades 4 at 5; the asks at 6 and bids at 3 and 2 are left for the stops
    send(0, sell_id(maker(0), 5, 4, 'h7220));
    send(0, buy_id(maker(1), 5, 4, 'h7221));
    send(0, sell_id(maker(0), 6, 2, 'h7222));
    send(0, buy_id(maker(1), 3, 2, 'h7223));
    send(0, buy_id(maker(1), 2, 1, 'h7224));
    settle();
    uncross_timed(0, PHASE_CONTINUOUS, 0);
    settle();
    u = model.uncrosses[$];
    iceberg_check(u.price == 5 && u.volume == 4,
                  $sformatf("call phase: the model's uncross is %0d at %0d, worked out 4 at 5", u.volume, u.price));

    // at 5 both sides are triggered: the buy at 3 goes first and fills at 6, which leaves only the sell at 6
    // triggered; its fill at 3 then triggers the sell at 5
    expect_release("after the uncross", 0, '{'h7210, 'h7212, 'h7213}, '{3, 6, 5}, '{2, 2, 1});
    expect_stop_fills("after the uncross", 'h7210, '{6}, '{2});
    expect_stop_fills("after the uncross", 'h7212, '{3}, '{2});
    expect_stop_fills("after the uncross", 'h7213, '{2}, '{1});
    fresh_book();
  endtask

  // a triggered stop without liquidity, a remainder, a protection past the ladder and a limit off the ladder

  task automatic stop_liquidity();
    set_protection(2);
    fresh_book();

    // the buy at 3 takes the only ask, so the stop finds none; then the mirror image from the last price 3
    send(0, sell_id(maker(0), 3, 1, 'h7300));
    settle();
    buy_stop(2, 5, 'h7301);
    settle();
    send(1 % NG, buy_id(taker(0), 3, 1, 'h7302));
    settle();
    expect_release("buy stop without asks", 'h7302, '{'h7301}, '{2}, '{5});
    expect_cancel("buy stop without asks", 'h7301, RSN_NO_LIQUIDITY, 5);
    expect_none("buy stop without asks", 'h7301, RPT_FILL);
    send(0, buy_id(maker(0), 1, 1, 'h7303));
    settle();
    sell_stop(2, 4, 'h7304);
    settle();
    send(1 % NG, sell_id(taker(0), 1, 1, 'h7305));
    settle();
    expect_release("sell stop without bids", 'h7305, '{'h7304}, '{2}, '{4});
    expect_cancel("sell stop without bids", 'h7304, RSN_NO_LIQUIDITY, 4);

    // a buy stop of 10 against 3 at 4, 3 at 6 and 3 at 7 with protection 2: 6 filled, 4 cancelled
    fresh_book();
    send(0, sell_id(maker(0), 4, 3, 'h7310));
    send(0, sell_id(maker(1), 6, 3, 'h7311));
    send(0, sell_id(maker(0), 7, 3, 'h7312));
    settle();
    buy_stop(1, 10, 'h7313);
    settle();
    trade_at(1, 'h7314);
    expect_release("buy stop remainder", 'h7315, '{'h7313}, '{1}, '{10});
    expect_stop_fills("buy stop remainder", 'h7313, '{4, 6}, '{3, 3});
    expect_cancel("buy stop remainder", 'h7313, RSN_MARKET_REMAINDER, 4);

    // a sell stop at the foot of the ladder, whose limit two ticks below the best bid is clipped to the ladder
    send(0, buy_id(maker(0), -HALF_LADDER + 1, 2, 'h7320));
    send(0, buy_id(maker(1), -HALF_LADDER, 2, 'h7321));
    settle();
    sell_stop(-HALF_LADDER + 5, 6, 'h7322);
    settle();
    trade_at(-HALF_LADDER + 5, 'h7323);
    expect_release("sell stop at the foot of the ladder", 'h7324, '{'h7322}, '{-HALF_LADDER + 5}, '{6});
    expect_stop_fills("sell stop at the foot of the ladder", 'h7322, '{-HALF_LADDER + 1, -HALF_LADDER}, '{2, 2});
    expect_cancel("sell stop at the foot of the ladder", 'h7322, RSN_MARKET_REMAINDER, 2);

    // A buy stop limit at 100 with its limit near the foot of the ladder. A reference of 130 moves the ladder up
    // two words, so the limit leaves it while the trigger stays, and the move's trigger check releases the order
    // into a purge. Then the mirror image with a reference of -130, three words down.
    fresh_book();
    buy_stop_limit(100, -HALF_LADDER + 10, 3, 'h7330);
    buy_stop(120, 2, 'h7331);
    settle();
    admin(ADMIN_INSTR_REF, 0, 0, 130);
    drain(100);
    expect_release("buy stop limit off the ladder", 0, '{'h7330, 'h7331}, '{100, 120}, '{3, 2});
    expect_cancel("buy stop limit off the ladder", 'h7330, RSN_PURGE, 3);
    expect_none("buy stop limit off the ladder", 'h7330, RPT_FILL);
    expect_cancel("buy stop after the reference move", 'h7331, RSN_NO_LIQUIDITY, 2);
    fresh_book();
    sell_stop_limit(-100, HALF_LADDER - 10, 3, 'h7340);
    settle();
    admin(ADMIN_INSTR_REF, 0, 0, -130);
    drain(100);
    expect_release("sell stop limit off the ladder", 0, '{'h7340}, '{-100}, '{3});
    expect_cancel("sell stop limit off the ladder", 'h7340, RSN_PURGE, 3);
    fresh_book();
  endtask

  // replace keeping and losing priority, and both type mismatches of row L5

  task automatic stop_replaces();
    logic [31:0] handle;
    set_protection(2);

    // a lower quantity at the same trigger keeps priority, a higher one loses it
    for (int round = 0; round < 2; round++) begin
      longint base;
      base = 'h8000 + 'h10 * round;
      fresh_book();
      send(0, sell_id(maker(0), 5, 1, base + 8));
      send(0, sell_id(maker(1), 6, 30, base + 9));
      settle();
      buy_stop(5, 10, base);
      buy_stop(5, 10, base + 1);
      settle();
      send(1 % NG, stop_replace(stopper(0), ack_handle(base), ORD_STOP, 0, 5, round == 0 ? 8 : 12, base + 2));
      settle();
      expect_replaced(round == 0 ? "stop replaced smaller" : "stop replaced larger", base + 2, round == 0,
                      round == 0 ? 8 : 12);
      send(1 % NG, buy_id(taker(0), 5, 1, base + 3));
      settle();
      if (round == 0) begin
        expect_release("stop replaced smaller", base + 3, '{base + 2, base + 1}, '{5, 5}, '{8, 10});
        expect_stop_fills("stop replaced smaller", base + 2, '{6}, '{8});
      end else begin
        expect_release("stop replaced larger", base + 3, '{base + 1, base + 2}, '{5, 5}, '{10, 12});
        expect_stop_fills("stop replaced larger", base + 2, '{6}, '{12});
      end
      expect_none("replaced stop", base, RPT_TRIGGERED);
    end

    // stop limits: a lower quantity at the same limit keeps priority, a new limit with a lower quantity loses it
    for (int round = 0; round < 2; round++) begin
      longint base;
      base = 'h8020 + 'h10 * round;
      fresh_book();
      send(0, sell_id(maker(0), 5, 1, base + 8));
      send(0, sell_id(maker(1), 7, 30, base + 9));
      settle();
      buy_stop_limit(5, 9, 4, base);
      buy_stop_limit(5, 9, 4, base + 1);
      settle();
      send(1 % NG, stop_replace(stopper(0), ack_handle(base), ORD_STOP_LIMIT, round == 0 ? 9 : 8, 5, 3, base + 2));
      settle();
      expect_replaced(round == 0 ? "stop limit replaced smaller" : "stop limit with a new limit", base + 2,
                      round == 0, 3);
      send(1 % NG, buy_id(taker(0), 5, 1, base + 3));
      settle();
      if (round == 0) expect_release("stop limit replaced smaller", base + 3, '{base + 2, base + 1}, '{5, 5}, '{3, 4});
      else expect_release("stop limit with a new limit", base + 3, '{base + 1, base + 2}, '{5, 5}, '{4, 3});
      expect_stop_fills("replaced stop limit", base + 2, '{7}, '{3});
    end

    // a new trigger loses priority and moves the order: nothing at the old trigger, released at the new one
    fresh_book();
    send(0, sell_id(maker(0), 5, 1, 'h8040));
    send(0, sell_id(maker(1), 7, 1, 'h8041));
    send(0, sell_id(maker(0), 8, 10, 'h8042));
    settle();
    buy_stop(5, 2, 'h8043);
    buy_stop(6, 2, 'h8044);
    settle();
    send(1 % NG, stop_replace(stopper(0), ack_handle('h8043), ORD_STOP, 0, 7, 1, 'h8045));
    settle();
    expect_replaced("stop with a new trigger", 'h8045, 0, 1);
    send(1 % NG, buy_id(taker(0), 5, 1, 'h8046));
    settle();
    expect_none("stop moved from 5 to 7, at 5", 'h8045, RPT_TRIGGERED);
    expect_none("stop at 6, at 5", 'h8044, RPT_TRIGGERED);
    send(1 % NG, buy_id(taker(0), 7, 1, 'h8047));
    settle();
    expect_release("stop moved from 5 to 7, at 7", 'h8047, '{'h8044, 'h8045}, '{6, 7}, '{2, 1});
    expect_stop_fills("stop moved from 5 to 7", 'h8045, '{8}, '{1});

    // the sell side keeps priority too
    fresh_book();
    send(0, buy_id(maker(0), -5, 1, 'h8050));
    send(0, buy_id(maker(1), -6, 30, 'h8051));
    settle();
    sell_stop(-5, 10, 'h8052);
    sell_stop(-5, 10, 'h8053);
    settle();
    send(1 % NG, stop_replace(stopper(0), ack_handle('h8052), ORD_STOP, 0, -5, 9, 'h8054));
    settle();
    expect_replaced("sell stop replaced smaller", 'h8054, 1, 9);
    send(1 % NG, sell_id(taker(0), -5, 1, 'h8055));
    settle();
    expect_release("sell stop replaced smaller", 'h8055, '{'h8054, 'h8053}, '{-5, -5}, '{9, 10});

    // Row L5: a limit-type replace with D = 10 naming a stop limit, a stop-limit-type replace naming a limit order,
    // and the two other mismatches, each refused with FIELD and the order untouched. The orders then trade as
    // entered: the stop limit of 20 at 5 (limit 9) takes the 20 at 8, the stop of 5 at 6 the 5 at 9, and a buy at
    // 12 the limit order of 10.
    fresh_book();
    send(0, sell_id(maker(0), 5, 1, 'h8060));
    send(0, sell_id(maker(1), 8, 20, 'h8061));
    send(0, sell_id(maker(0), 9, 5, 'h8062));
    send(0, sell_id(maker(1), 12, 10, 'h8063));
    settle();
    buy_stop_limit(5, 9, 20, 'h8064);
    buy_stop(6, 5, 'h8065);
    settle();
    send(1 % NG, stop_replace(stopper(0), ack_handle('h8064), ORD_LIMIT, 9, 0, 16, 'h8066, 10));
    send(0, stop_replace(maker(1), ack_handle('h8063), ORD_STOP_LIMIT, 13, 11, 7, 'h8067));
    send(1 % NG, stop_replace(stopper(0), ack_handle('h8064), ORD_STOP, 0, 7, 16, 'h8068));
    send(1 % NG, stop_replace(stopper(0), ack_handle('h8065), ORD_LIMIT, 9, 0, 4, 'h8069));
    send(0, stop_replace(maker(1), ack_handle('h8063), ORD_STOP, 0, 11, 7, 'h806A));
    settle();
    expect_reject("row L5, a limit-type replace naming a stop limit", 'h8066, RSN_FIELD);
    expect_reject("row L5, a stop-limit-type replace naming a limit order", 'h8067, RSN_FIELD);
    expect_reject("a stop-type replace naming a stop limit", 'h8068, RSN_FIELD);
    expect_reject("a limit-type replace naming a stop", 'h8069, RSN_FIELD);
    expect_reject("a stop-type replace naming a limit order", 'h806A, RSN_FIELD);
    send(1 % NG, buy_id(taker(0), 5, 1, 'h806B));
    settle();
    expect_release("row L5, the orders as entered", 'h806B, '{'h8064, 'h8065}, '{5, 6}, '{20, 5});
    expect_stop_fills("row L5, the stop limit as entered", 'h8064, '{8}, '{20});
    expect_stop_fills("row L5, the stop as entered", 'h8065, '{9}, '{5});
    send(1 % NG, buy_id(taker(0), 12, 10, 'h806C));
    settle();
    expect_fills("row L5, the limit order as entered", 'h806C, '{'h8063}, '{10});

    // a triggered stop limit that rests is a limit order, named by a replace of type 0 only
    fresh_book();
    send(0, sell_id(maker(0), 5, 1, 'h8070));
    settle();
    buy_stop_limit(5, 6, 10, 'h8071);
    settle();
    send(1 % NG, buy_id(taker(0), 5, 1, 'h8072));
    settle();
    expect_release("stop limit resting after its release", 'h8072, '{'h8071}, '{5}, '{10});
    handle = ack_handle('h8071);
    send(1 % NG, stop_replace(stopper(0), handle, ORD_STOP_LIMIT, 6, 7, 8, 'h8073));
    send(1 % NG, stop_replace(stopper(0), handle, ORD_LIMIT, 6, 0, 8, 'h8074));
    settle();
    expect_reject("stop-limit-type replace of a released stop limit", 'h8073, RSN_FIELD);
    expect_replaced("limit-type replace of a released stop limit", 'h8074, 1, 8);
    send(0, sell_id(maker(0), 6, 8, 'h8075));
    settle();
    expect_fills("released stop limit after its replace", 'h8075, '{'h8074}, '{8});
    fresh_book();
  endtask

  // every cancel of a stop type

  // Book and stop book for the clearing order: sells at 10 and 11, buys at -10 and -11, sell stops s0 at -3, s1 at
  // -1, s2 at -3 and a stop limit s3 at -2, buy stops t0 at 3, t1 at 5, t2 at 3 and a stop limit t3 at 4.
  task automatic clearing_book(longint base);
    send(0, sell_id(maker(0), 10, 1, base));
    send(0, sell_id(maker(1), 11, 2, base + 1));
    send(0, buy_id(maker(0), -10, 3, base + 2));
    send(0, buy_id(maker(1), -11, 4, base + 3));
    settle();
    sell_stop(-3, 1, base + 4);
    sell_stop(-1, 2, base + 5);
    sell_stop(-3, 3, base + 6, 1);
    sell_stop_limit(-2, -6, 4, base + 7);
    buy_stop(3, 1, base + 8, 1);
    buy_stop(5, 2, base + 9);
    buy_stop(3, 3, base + 10);
    buy_stop_limit(4, 8, 4, base + 11, 1);
    settle();
  endtask

  task automatic stop_cancels();
    int down;
    set_protection(2);
    fresh_book();

    // cancel messages, then trades at both triggers that release nothing
    buy_stop(5, 3, 'h9000);
    buy_stop_limit(5, 7, 4, 'h9001);
    sell_stop(-5, 2, 'h9002);
    settle();
    send(1 % NG, cancel_order(stopper(0), 0, ack_handle('h9000)));
    send(1 % NG, cancel_order(stopper(0), 0, ack_handle('h9001)));
    send(1 % NG, cancel_order(stopper(0), 0, ack_handle('h9002)));
    settle();
    begin
      iceberg_report_q found[3];
      longint price[3] = '{0, 7, 0};
      int qty[3] = '{3, 4, 2};
      for (int k = 0; k < 3; k++) begin
        found[k] = reports_for('h9000 + k, RPT_CANCELED);
        iceberg_check(found[k].size() == 1 && found[k][0].image.price == 64'(price[k]) &&
                      found[k][0].image.qty == 32'(qty[k]) && found[k][0].image.leaves == 0,
                      $sformatf("cancel of a stop type: %0d cancelled reports of %0h, expected one at %0d of %0d",
                                found[k].size(), 'h9000 + k, price[k], qty[k]));
      end
    end
    trade_at(5, 'h9003);
    trade_at(-5, 'h9005);
    for (int k = 0; k < 3; k++) expect_none("cancelled stop", 'h9000 + k, RPT_TRIGGERED);

    // a participant mass cancel and a PART_CANCEL of one instrument, with stops and a resting order
    fresh_book();
    buy_stop(5, 1, 'h9010);
    sell_stop(-5, 1, 'h9011);
    buy_stop_limit(6, 8, 1, 'h9012);
    sell_stop_limit(-6, -8, 1, 'h9013);
    send(1 % NG, buy_id(stopper(0), -20, 1, 'h9014));
    buy_stop(5, 1, 'h9015, 1);
    sell_stop_limit(-6, -8, 1, 'h9016, 1);
    settle();
    send(1 % NG, mass_cancel(stopper(0)));
    admin(ADMIN_PART_CANCEL, 0, stopper(1), 0, 0, 0, SCOPE_PART_INSTR);
    settle();
    expect_mass_done("participant mass cancel with stops", stopper(0), 5);
    expect_mass_done("PART_CANCEL with stops", stopper(1), 2);
    trade_at(6, 'h9017);
    trade_at(-6, 'h9019);
    for (int k = 0; k < 7; k++) expect_none("stop after its mass cancel", 'h9010 + k, RPT_TRIGGERED);

    // INSTR_CANCEL and expiry clear the book, then the sell stops from the lowest trigger, then the buy stops from
    // the highest, in time order within a trigger; a buy stop entered in CLOSING expires with them
    fresh_book();
    clearing_book('h9020);
    admin(ADMIN_INSTR_CANCEL, 0);
    drain(200);
    expect_cancel_order("INSTR_CANCEL", RSN_INSTR_CANCEL,
                        '{'h9020, 'h9021, 'h9022, 'h9023, 'h9024, 'h9026, 'h9027, 'h9025, 'h9029, 'h902B, 'h9028,
                          'h902A});
    fresh_book();
    clearing_book('h9040);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    drain(100);
    buy_stop(6, 1, 'h904C);
    settle();
    expect_stop_ack("buy stop in CLOSING", 'h904C, 0, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    drain(200);
    expect_cancel_order("expiry at close", RSN_EXPIRY,
                        '{'h9040, 'h9041, 'h9042, 'h9043, 'h9044, 'h9046, 'h9047, 'h9045, 'h904C, 'h9049, 'h904B,
                          'h9048, 'h904A});
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);

    // A reference of 130 moves the ladder up two words: the buy near its foot and the sell stop at -h + 20 are
    // purged, the book's order first, and the sell stop limit whose limit left the ladder stays. A reference
    // ten ladders away then purges every stop, the sell stops first.
    fresh_book();
    send(0, buy_id(maker(0), -HALF_LADDER + 5, 1, 'h9060));
    settle();
    buy_stop(HALF_LADDER - 20, 1, 'h9061);
    buy_stop(150, 2, 'h9062);
    sell_stop(-HALF_LADDER + 20, 3, 'h9063);
    sell_stop(-10, 4, 'h9064);
    sell_stop_limit(-50, -HALF_LADDER + 5, 5, 'h9065);
    settle();
    admin(ADMIN_INSTR_REF, 0, 0, 130);
    drain(200);
    expect_cancel_order("purge by a reference move", RSN_PURGE, '{'h9060, 'h9063});
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.clord_id inside {'h9061, 'h9062, 'h9064, 'h9065} &&
          iceberg_reports[i].image.rpt_type inside {RPT_UNSOLICITED, RPT_TRIGGERED})
        iceberg_check(0, $sformatf("purge by a reference move: %0h got report type %0d, expected it to stay",
                                   iceberg_reports[i].image.clord_id, iceberg_reports[i].image.rpt_type));
    admin(ADMIN_INSTR_REF, 0, 0, 10 * LADDER_TICKS);
    drain(200);
    begin
      longint left[4] = '{'h9064, 'h9065, 'h9061, 'h9062};
      iceberg_report_q found;
      foreach (left[k]) begin
        iceberg_report_q one;
        one = reports_for(left[k], RPT_UNSOLICITED);
        iceberg_check(one.size() == 1 && one[0].image.reason == RSN_PURGE,
                      $sformatf("full purge: %0d unsolicited cancels of %0h, expected one PURGE", one.size(),
                                left[k]));
        if (one.size() == 1) found.push_back(one[0]);
      end
      if (found.size() == 4)
        iceberg_check(found[0].image.event_index < found[2].image.event_index &&
                      found[0].image.event_index < found[3].image.event_index &&
                      found[1].image.event_index < found[2].image.event_index &&
                      found[1].image.event_index < found[3].image.event_index,
                      "full purge: a buy stop was purged before a sell stop");
    end
    fresh_book();

    // a disconnect of port 1 with stops of three of its participants resting, then trades at their triggers
    down = 1 % NG;
    buy_stop(3, 1, 'h9070);
    sell_stop(-3, 1, 'h9071, 1);
    send(down, stop_order(SIDE_BUY, taker(0), 4, 1, 'h9072, 1, 6));
    settle();
    scoreboard.lossy_port[down] = 1;
    link_ctl[down] <= 1'b0;
    repeat (2000) @(posedge clk);
    link_ctl[down] <= 1'b1;
    repeat (100) @(posedge clk);
    settle();
    trade_at(4, 'h9073);
    trade_at(-3, 'h9075);
    for (int k = 0; k < 3; k++) expect_none("stop after the disconnect", 'h9070 + k, RPT_TRIGGERED);
    fresh_book();
  endtask

  // full level buckets, from the level hash of the interface specification

  localparam int BUCKET_BITS = $clog2(NUM_LEVELS / 8);
  localparam int BUCKET_WAYS = 4;

  int bucket_used[2][int];
  int level_ram[longint unsigned];
  int level_bucket[longint unsigned];

  // instrument 0 with tick 1 and the base index at 0, so the circular index is the ladder position
  function automatic longint unsigned level_key(bit stop_book, int side, longint price);
    return (longint'(stop_book) << 30) | (longint'(side) << 13) | longint'((price + HALF_LADDER) % LADDER_TICKS);
  endfunction

  function automatic int bucket_of(int ram, longint unsigned key);
    logic [63:0] product;
    product = key * (ram == 0 ? 64'h9E37_79B1 : 64'h85EB_CA6B);
    return int'(product[31:0] >> (32 - BUCKET_BITS));
  endfunction

  function automatic int ways_used(int ram, int bucket);
    return bucket_used[ram].exists(bucket) ? bucket_used[ram][bucket] : 0;
  endfunction

  function automatic bit buckets_full(longint unsigned key);
    return ways_used(0, bucket_of(0, key)) >= BUCKET_WAYS && ways_used(1, bucket_of(1, key)) >= BUCKET_WAYS;
  endfunction

  // the fewer used candidate, bucket RAM 0 on a tie; 0 when both are full
  function automatic bit level_insert(longint unsigned key);
    int ram;
    int bucket;
    if (buckets_full(key)) return 0;
    ram = ways_used(0, bucket_of(0, key)) <= ways_used(1, bucket_of(1, key)) ? 0 : 1;
    bucket = bucket_of(ram, key);
    bucket_used[ram][bucket] = ways_used(ram, bucket) + 1;
    level_ram[key] = ram;
    level_bucket[key] = bucket;
    return 1;
  endfunction

  function automatic void level_free(longint unsigned key);
    if (!level_ram.exists(key)) return;
    bucket_used[level_ram[key]][level_bucket[key]]--;
    level_ram.delete(key);
    level_bucket.delete(key);
  endfunction

  // One order a level from port 0 over the whole ladder but for reserved keys: every sixth bid price, buy stop
  // triggers 60 to 99 and sell stop triggers -60 to -21. That fills about seven eighths of the ways at the
  // smallest point. A buy stop limit S at 1 comes first. Worked out with the level hash: a buy stop whose two
  // buckets are full is refused, a sell stop replaced to such a trigger gets its replaced report and LEVELS_FULL,
  // and an INSTR_REF to 1 releases S, whose rest at a reserved bid price with both buckets full is cancelled with
  // LEVELS_FULL.
  task automatic stop_levels();
    int sides[$];
    bit stop_books[$];
    longint prices[$];
    int refused;
    longint new_trigger;
    longint moved_trigger;
    longint moved_from;
    longint limit;
    fresh_book();
    foreach (bucket_used[r]) bucket_used[r].delete();
    level_ram.delete();
    level_bucket.delete();

    // the levels in sequence order, S's stop level first
    stop_books.push_back(1);
    sides.push_back(SIDE_BUY);
    prices.push_back(1);
    for (longint p = -HALF_LADDER; p < 0; p++)
      if ((p + HALF_LADDER) % 6 != 0) begin
        stop_books.push_back(0);
        sides.push_back(SIDE_BUY);
        prices.push_back(p);
      end
    for (longint p = 1; p < HALF_LADDER; p++) begin
      stop_books.push_back(0);
      sides.push_back(SIDE_SELL);
      prices.push_back(p);
    end
    for (longint p = 2; p < HALF_LADDER; p++)
      if (p < 60 || p > 99) begin
        stop_books.push_back(1);
        sides.push_back(SIDE_BUY);
        prices.push_back(p);
      end
    for (longint p = -HALF_LADDER; p < 0; p++)
      if (p < -60 || p > -21) begin
        stop_books.push_back(1);
        sides.push_back(SIDE_SELL);
        prices.push_back(p);
      end
    refused = 0;
    foreach (prices[k]) if (!level_insert(level_key(stop_books[k], sides[k], prices[k]))) refused++;

    // the refused buy stop, and a sell stop moved to a full pair that shares no bucket with its own level
    new_trigger = 0;
    for (longint t = 60; t <= 99 && new_trigger == 0; t++)
      if (buckets_full(level_key(1, SIDE_BUY, t))) new_trigger = t;
    moved_trigger = 0;
    moved_from = 0;
    for (longint t = -60; t <= -21 && moved_trigger == 0; t++)
      if (buckets_full(level_key(1, SIDE_SELL, t))) moved_trigger = t;
    if (moved_trigger != 0)
      for (longint p = -100; p > -HALF_LADDER && moved_from == 0; p--)
        if (level_ram.exists(level_key(1, SIDE_SELL, p))) begin
          longint unsigned key;
          key = level_key(1, SIDE_SELL, p);
          if (level_bucket[key] != bucket_of(level_ram[key], level_key(1, SIDE_SELL, moved_trigger))) moved_from = p;
        end
    if (moved_from != 0) level_free(level_key(1, SIDE_SELL, moved_from));

    // the release frees S's stop level before S rests
    level_free(level_key(1, SIDE_BUY, 1));
    limit = 0;
    for (longint p = -HALF_LADDER; p < 0 && limit == 0; p++)
      if ((p + HALF_LADDER) % 6 == 0 && buckets_full(level_key(0, SIDE_BUY, p))) limit = p;
    $display("full buckets: %0d levels in %0d ways, %0d refused by the hash, buy stop at %0d, sell stop moved from %0d to %0d, S resting at %0d",
             prices.size() - refused, NUM_LEVELS, refused, new_trigger, moved_from, moved_trigger, limit);
    if (new_trigger == 0 || moved_from == 0 || limit == 0) begin
      iceberg_check(0, "full buckets: this point leaves no key with both buckets full");
      return;
    end

    send(0, stop_order(SIDE_BUY, maker(2), 1, 3, 'hB000, 1, limit));
    for (int k = 1; k < prices.size(); k++)
      if (stop_books[k]) send(0, stop_order(sides[k], maker(2 + k % 2), prices[k], 1, 'hB100 + k));
      else send(0, new_order(sides[k], maker(k % 2), 0, prices[k], 1, TIF_DAY, 0, 'hB100 + k));
    settle();
    send(0, stop_order(SIDE_BUY, maker(2), new_trigger, 1, 'hB001));
    foreach (prices[k])
      if (stop_books[k] && sides[k] == SIDE_SELL && prices[k] == moved_from)
        send(0, stop_replace(maker(2 + k % 2), ack_handle('hB100 + k), ORD_STOP, 0, moved_trigger, 1, 'hB002));
    settle();
    expect_reject("buy stop with both buckets full", 'hB001, RSN_LEVELS_FULL);
    expect_replaced("sell stop moved to both buckets full", 'hB002, 0, 1);
    expect_cancel("sell stop moved to both buckets full", 'hB002, RSN_LEVELS_FULL, 1);
    admin(ADMIN_INSTR_REF, 0, 0, 1);
    drain(200);
    expect_release("stop limit resting into both buckets full", 0, '{'hB000}, '{1}, '{3});
    expect_cancel("stop limit resting into both buckets full", 'hB000, RSN_LEVELS_FULL, 3);
    fresh_book();
  endtask

  // the state hash with resting stop types and a moving last price

  // the 48-byte image of a resting stop type, or the 32-byte image of a plain order when ord_type is 0
  function automatic void stop_term(longint clord, int participant, int side, int ord_type, longint price,
                                    longint trigger, longint unsigned qty, longint unsigned leaves, int stp,
                                    inout logic [63:0] hash);
    logic [383:0] image;
    image = {64'(trigger), 56'd0, 8'(ord_type), 32'(leaves), 32'(qty), 64'(clord), 64'(price), 16'(stp), 1'(side),
             15'(participant), ack_handle(clord)};
    hash ^= image_crc(image, ord_type == 0 ? 32 : 48);
  endfunction

  function automatic logic [63:0] instrument_term(longint last);
    return image_crc(instrument_image(0, 1, PHASE_CONTINUOUS, last), 40) ^
        image_crc(instrument_image(0, 0, PHASE_CLOSED), 40);
  endfunction

  task automatic stop_hash();
    logic [63:0] worked;
    buy_stop(5, 7, 'hA000);
    send(1 % NG, stop_order(SIDE_SELL, stopper(1), -4, 3, 'hA001, 1, -6, 2));
    settle();
    worked = instrument_term(0);
    stop_term('hA000, stopper(0), SIDE_BUY, ORD_STOP, 0, 5, 7, 7, 0, worked);
    stop_term('hA001, stopper(1), SIDE_SELL, ORD_STOP_LIMIT, -6, -4, 3, 3, 2, worked);
    hash_check("hash of two resting stop types", 1, worked);

    // a trade moves the last price to 2 and releases nothing
    trade_at(2, 'hA002);
    worked = instrument_term(2);
    stop_term('hA000, stopper(0), SIDE_BUY, ORD_STOP, 0, 5, 7, 7, 0, worked);
    stop_term('hA001, stopper(1), SIDE_SELL, ORD_STOP_LIMIT, -6, -4, 3, 3, 2, worked);
    hash_check("hash after the last price moved", 2, worked);

    // the buy stop replaced to 6, and a stop limit released at 3 that rests at 1 with the plain order's image
    send(1 % NG, stop_replace(stopper(0), ack_handle('hA000), ORD_STOP, 0, 6, 5, 'hA004));
    buy_stop_limit(3, 1, 4, 'hA005);
    settle();
    expect_replaced("hash, stop replaced", 'hA004, 0, 5);
    trade_at(3, 'hA006);
    expect_release("hash, stop limit released", 'hA007, '{'hA005}, '{3}, '{4});
    worked = instrument_term(3);
    stop_term('hA001, stopper(1), SIDE_SELL, ORD_STOP_LIMIT, -6, -4, 3, 3, 2, worked);
    begin
      logic [383:0] image;
      image = {64'd6, 56'd0, 8'(ORD_STOP), 32'd5, 32'd5, 64'hA004, 64'd0, 16'd0, 1'(SIDE_BUY), 15'(stopper(0)),
               ack_handle('hA000)};
      worked ^= image_crc(image, 48);
    end
    stop_term('hA005, stopper(0), SIDE_BUY, 0, 1, 0, 4, 4, 0, worked);
    hash_check("hash after a replace and a stop limit come to rest", 3, worked);
    clear_book(0);
  endtask

  // random traffic with stops and icebergs

  // stop types at the ports and triggered reports leaving them
  longint unsigned stops_sent = 0;
  longint unsigned stops_triggered = 0;

  task automatic stop_random();
    longint unsigned messages;
    longint unsigned span;
    messages = 2000;
    void'($value$plusargs("messages=%d", messages));
    test_random();
    drain();
    span = jnl_out.last_record_cycle - random_start;
    $display("stop random: %0d messages in %0d cycles, %0.3f cycles a message with %0d%% gaps and %0d%% ready, printed and not judged",
             messages, span, real'(span) / real'(messages), random_gap, random_ready);
    $display("stop random: %0d stop types sent, %0d triggered reports, %0d messages with a display quantity",
             stops_sent, stops_triggered, display_sent);
    iceberg_check(stops_sent != 0, "random traffic with stops sent no stop type");
    iceberg_check(stops_triggered != 0, "random traffic with stops triggered no stop");
  endtask

  // A live run that opens with the cascade of stop_cascade's buy side on instrument 0, then rounds of random
  // traffic with stops and icebergs, call phases whose uncross releases stops, reference moves and checkpoints,
  // replayed from reset as in the replay test.
  task automatic stop_replay();
    int percent;
    int iceberg_percent;
    int per_round;
    int cascades;
    int triggered_of[longint unsigned];
    longint mids[];
    percent = 20;
    iceberg_percent = 10;
    void'($value$plusargs("stop_pct=%d", percent));
    void'($value$plusargs("iceberg_pct=%d", iceberg_percent));
    replay_options();
    replay_live_start(0);
    for (int i = 0; i < replay_instruments; i++) admin(ADMIN_INSTR_PROTECT, i, 0, 0, 3, ALLOC_MODE == ALLOC_PRO_RATA ? 2 : 0);
    set_hold_w(1000);
    live_checkpoint();

    for (int k = 0; k < 6; k++) send(0, sell_id(maker(k % 2), 3 + k, 1, 'h6A00 + k));
    replay_drain();
    for (int k = 0; k < 6; k++) send(k % NG, stop_order(SIDE_BUY, k % NG + NG * 2, 1 + k, 1, 'h6A10 + k));
    replay_drain();
    live_checkpoint();
    send(1 % NG, buy_id(taker(0), 3, 1, 'h6A20));
    replay_drain();
    live_checkpoint();

    per_round = int'(replay_messages / replay_rounds);
    mids = new[replay_instruments];
    foreach (mids[i]) mids[i] = 0;
    for (int round = 0; round < replay_rounds; round++) begin
      int call_instrument;
      bit closing;
      call_instrument = round % replay_instruments;
      closing = round % 2 == 1;
      live_call_start(call_instrument, closing);
      run_random(per_round, replay_instruments, 20, 70);
      traffic.mid = mids;
      traffic.bad_percent = 3;
      traffic.mass_percent = 0;
      traffic.iceberg_percent = iceberg_percent;
      traffic.stop_percent = percent;
      repeat (per_round / 4) @(posedge clk);
      live_checkpoint();
      wait_sent();
      replay_drain();
      live_call_end(call_instrument, closing);
      replay_drain();
      if (round % 2 == 1) live_ref_move(0);
      live_checkpoint();
      mids = traffic.mid;
    end
    replay_drain();
    live_checkpoint();
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0);
    replay_drain();
    replay_live_end();

    // the live run must hold a cascade, a cause with two triggered reports or more
    cascades = 0;
    foreach (live_reports[p])
      foreach (live_reports[p][i]) begin
        report_wire_t r;
        r = report_wire_t'(live_reports[p][i]);
        if (r.rpt_type != RPT_TRIGGERED) continue;
        if (triggered_of.exists(r.seq)) triggered_of[r.seq]++;
        else triggered_of[r.seq] = 1;
      end
    foreach (triggered_of[s]) if (triggered_of[s] > 1) cascades++;
    $display("note: the live run has %0d triggered reports under %0d causes, %0d of them cascades, and %0d stop types sent",
             stops_triggered, triggered_of.num(), cascades, stops_sent);
    iceberg_check(cascades != 0, "the live run held no cascade");

    replay_begin(25, 2);
    replay_feed();
    replay_close();
  endtask

  // cases

  task automatic test_stop();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "trigger";
    if (name == "random") begin
      stop_random();
      return;
    end
    if (name == "replay") begin
      stop_replay();
      return;
    end
    setup(NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS, 4);
    set_hold_w(200);
    iceberg_watch_start();
    // every case in one run saves the initialization sweeps of the largest point; the hash case reads the first
    // checkpoints, and the cancels case takes a port down, so they go first and last
    if (name == "all") begin
      string names[$] = '{"hash", "trigger", "cascade", "order", "entry", "call", "liquidity", "replace", "cancels"};
      foreach (names[k]) begin
        $display("note: stop case %s from cycle %0d", names[k], cycle);
        stop_case(names[k]);
      end
    end else begin
      stop_case(name);
    end
    iceberg_watch_stop();
  endtask

  task automatic stop_case(string name);
    case (name)
      "trigger": `LME_TEST_PROCESS(stop_trigger())
      "cascade": `LME_TEST_PROCESS(stop_cascade())
      "order": `LME_TEST_PROCESS(stop_order_time())
      "entry": `LME_TEST_PROCESS(stop_entry())
      "call": `LME_TEST_PROCESS(stop_call())
      "liquidity": `LME_TEST_PROCESS(stop_liquidity())
      "replace": `LME_TEST_PROCESS(stop_replaces())
      "cancels": `LME_TEST_PROCESS(stop_cancels())
      "hash": `LME_TEST_PROCESS(stop_hash())
      "levels": `LME_TEST_PROCESS(stop_levels())
      default: fail($sformatf("unknown stop case %s", name));
    endcase
  endtask

  // The throughput runs keep the requirements' mix, so none of their messages may be a stop type. Byte 2 of the
  // first beat is the ord_type, byte 0 the msg_type. This block stays last in the module, so that the processes
  // above keep their random seeds.
  int stop_rx_beat[NG];
  int stop_tx_beat[NG];
  always @(posedge clk)
    if (!sys.rst_n) begin
      foreach (stop_rx_beat[p]) begin
        stop_rx_beat[p] = 0;
        stop_tx_beat[p] = 0;
      end
    end else begin
      foreach (gw_vif[p]) begin
        if (gw_vif[p].rx_valid && gw_vif[p].rx_ready) begin
          if (stop_rx_beat[p] == 0 && gw_vif[p].rx_data[7:0] inside {MSG_NEW, MSG_REPLACE} &&
              gw_vif[p].rx_data[23:16] inside {ORD_STOP, ORD_STOP_LIMIT}) begin
            stops_sent++;
            if (test_name inside {"throughput", "mass_rate", "mass_walk", "mass_instr"})
              iceberg_check(0, $sformatf("%s: port %0d sent a stop type in the throughput mix", test_name, p));
          end
          stop_rx_beat[p] = gw_vif[p].rx_last ? 0 : stop_rx_beat[p] + 1;
        end
        if (!gw_vif[p].link_up) stop_tx_beat[p] = 0;
        else if (gw_vif[p].tx_valid && gw_vif[p].tx_ready) begin
          if (stop_tx_beat[p] == 0 && gw_vif[p].tx_data[7:0] == RPT_TRIGGERED) stops_triggered++;
          stop_tx_beat[p] = gw_vif[p].tx_last ? 0 : stop_tx_beat[p] + 1;
        end
      end
    end
