  // participant NG*k rests from port 0, participant 1 + NG*k aggresses from port 1
  function automatic int maker(int k);
    return NG * k;
  endfunction

  function automatic int taker(int k);
    return 1 % NG + NG * k;
  endfunction

  function automatic void rest_order(int instrument, int side, longint price, int qty, int stp = 0, int k = 0,
                                     longint clord = 0);
    send(0, new_order(side, maker(k), instrument, price, qty, TIF_DAY, stp, clord));
  endfunction

  function automatic void take_order(int instrument, int side, longint price, int qty, int tif = TIF_DAY,
                                     int stp = 0, int k = 0);
    send(1 % NG, new_order(side, taker(k), instrument, price, qty, tif, stp));
  endfunction

  task automatic settle();
    wait_sent();
    drain(200);
  endtask

  task automatic set_mode(int participant, int mode);
    admin(ADMIN_PART_CONFIG, 0, participant, 0, 0, 0, ((participant % NG) << 4) | (mode << 1) | 1);
  endtask

  // a level created behind a better guard order has no top order, and keeps none once the guard is cancelled
  task automatic level_without_top(int instrument, int side, longint price, int qty[$], int stp[$] = '{0});
    logic [31:0] guard;
    longint clord;
    clord = 'h9000_0000 + cycle;
    rest_order(instrument, side, side == SIDE_SELL ? price - 1 : price + 1, 1, 0, 0, clord);
    foreach (qty[i]) rest_order(instrument, side, price, qty[i], i < stp.size() ? stp[i] : 0, i % 4);
    handle_by_clord(clord, guard);
    send(0, cancel_order(maker(0), instrument, guard));
    settle();
  endtask

  // the first order on an empty side creates its level as the top order
  task automatic level_with_top(int instrument, int side, longint price, int qty[$], int stp[$] = '{0});
    foreach (qty[i]) rest_order(instrument, side, price, qty[i], i < stp.size() ? stp[i] : 0, i % 4);
    settle();
  endtask

  task automatic clear_book(int instrument);
    admin(ADMIN_INSTR_CANCEL, instrument);
    drain(200);
  endtask

  // top order first, then shares of the rest; a top order larger than the aggressor takes it all
  task automatic prorata_top_order();
    level_with_top(0, SIDE_SELL, 10, '{20, 30, 50});
    take_order(0, SIDE_BUY, 10, 60);
    settle();
    take_order(0, SIDE_BUY, 10, 8);
    settle();
    level_with_top(0, SIDE_SELL, 9, '{5, 100});
    take_order(0, SIDE_BUY, 9, 3);
    settle();
    rest_order(0, SIDE_SELL, 11, 40);
    settle();
    take_order(0, SIDE_BUY, 11, 200);
  endtask

  task automatic prorata_no_top();
    rest_order(0, SIDE_SELL, 20, 5);
    settle();
    rest_order(0, SIDE_SELL, 21, 10, 0, 1);
    rest_order(0, SIDE_SELL, 21, 20, 0, 2);
    rest_order(0, SIDE_SELL, 21, 30, 0, 3);
    settle();
    take_order(0, SIDE_BUY, 21, 35);
    settle();
    take_order(0, SIDE_BUY, 21, 7);
    settle();
    level_without_top(0, SIDE_BUY, -5, '{10, 10, 10});
    take_order(0, SIDE_SELL, -5, 10);
  endtask

  // every share below the minimum allocation, then a mix of shares above and below it
  task automatic prorata_min_alloc();
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, 4);
    level_without_top(0, SIDE_SELL, 30, '{10, 10, 10, 10, 10});
    take_order(0, SIDE_BUY, 30, 15);
    settle();
    take_order(0, SIDE_BUY, 30, 20);
    settle();
    clear_book(0);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, 1000);
    level_with_top(0, SIDE_SELL, 30, '{6, 200, 300, 500});
    take_order(0, SIDE_BUY, 30, 106);
  endtask

  // Q equal to T, then one below it
  task automatic prorata_q_equal_t();
    level_without_top(0, SIDE_SELL, 40, '{7, 11, 13, 19});
    take_order(0, SIDE_BUY, 40, 50);
    settle();
    level_without_top(0, SIDE_SELL, 40, '{7, 11, 13, 19});
    take_order(0, SIDE_BUY, 40, 49);
    settle();
    clear_book(0);
    level_with_top(0, SIDE_SELL, 40, '{4, 7, 11, 13, 19});
    take_order(0, SIDE_BUY, 40, 54);
    settle();
    level_with_top(0, SIDE_SELL, 40, '{4, 7, 11, 13, 19});
    take_order(0, SIDE_BUY, 40, 53);
  endtask

  // each self-trade mode inside a level with group orders between the others
  task automatic prorata_self_trade();
    int mode[3] = '{STP_CANCEL_OLDEST, STP_CANCEL_NEWEST, STP_CANCEL_BOTH};
    for (int k = 0; k < 3; k++) set_mode(taker(k), mode[k]);
    drain(100);
    foreach (mode[m]) begin
      level_without_top(0, SIDE_SELL, 50, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
      // filled completely among the orders ahead of the group: no self-trade cancel
      take_order(0, SIDE_BUY, 50, 4, TIF_DAY, 5, m);
      settle();
      take_order(0, SIDE_BUY, 50, 15, TIF_DAY, 5, m);
      settle();
      clear_book(0);
      // the top order is of the group
      level_with_top(0, SIDE_SELL, 50, '{8, 10, 12}, '{5, 0, 0});
      take_order(0, SIDE_BUY, 50, 9, TIF_DAY, 5, m);
      settle();
      clear_book(0);
    end
  endtask

  // FOK exactly equal to the quantity across three levels, one above it, and one that ends inside a level
  task automatic prorata_fok();
    level_with_top(0, SIDE_SELL, 60, '{10});
    rest_order(0, SIDE_SELL, 61, 5, 0, 1);
    rest_order(0, SIDE_SELL, 61, 6, 0, 2);
    rest_order(0, SIDE_SELL, 61, 7, 0, 3);
    rest_order(0, SIDE_SELL, 62, 4, 0, 1);
    rest_order(0, SIDE_SELL, 62, 4, 0, 2);
    settle();
    take_order(0, SIDE_BUY, 62, 38, TIF_FOK);
    settle();
    take_order(0, SIDE_BUY, 62, 37, TIF_FOK);
    settle();
    take_order(0, SIDE_BUY, 62, 1, TIF_FOK);
    settle();
    level_with_top(0, SIDE_SELL, 60, '{10});
    rest_order(0, SIDE_SELL, 61, 5, 0, 1);
    rest_order(0, SIDE_SELL, 61, 6, 0, 2);
    rest_order(0, SIDE_SELL, 61, 7, 0, 3);
    rest_order(0, SIDE_SELL, 62, 4, 0, 1);
    rest_order(0, SIDE_SELL, 62, 4, 0, 2);
    settle();
    take_order(0, SIDE_BUY, 62, 30, TIF_FOK);
  endtask

  task automatic prorata_ioc();
    level_without_top(0, SIDE_SELL, 70, '{10, 20, 30});
    take_order(0, SIDE_BUY, 70, 12, TIF_IOC);
    settle();
    take_order(0, SIDE_BUY, 71, 60, TIF_IOC);
  endtask

  // a market order under protection allocates at each level it reaches and cancels the rest
  task automatic prorata_market();
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 2, 0);
    level_with_top(0, SIDE_SELL, 80, '{5});
    rest_order(0, SIDE_SELL, 81, 10, 0, 1);
    rest_order(0, SIDE_SELL, 81, 14, 0, 2);
    rest_order(0, SIDE_SELL, 83, 10, 0, 3);
    settle();
    send(1 % NG, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(taker(0)), 0, 64'(cycle), 0, 17, 0, 0, 0, 0));
    settle();
    send(1 % NG, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(taker(0)), 0, 64'(cycle), 0, 40, 0, 0, 0, 0));
    settle();
    rest_order(0, SIDE_SELL, 81, 4, 0, 1);
    rest_order(0, SIDE_SELL, 81, 8, 0, 2);
    settle();
    send(1 % NG, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_FOK, 16'(taker(0)), 0, 64'(cycle), 0, 6, 0, 0, 0, 0));
  endtask

  // a cancel and a replace sequenced just before and just after the aggressor that allocates their level
  task automatic prorata_cancel_race();
    logic [31:0] middle;
    logic [31:0] last;
    longint unsigned ts;
    set_hold_w(2000);
    for (int round = 0; round < 4; round++) begin
      rest_order(0, SIDE_SELL, 90, 2, 0, 0, 'h9100 + 4 * round);
      settle();
      rest_order(0, SIDE_SELL, 91, 10, 0, 1);
      rest_order(0, SIDE_SELL, 91, 20, 0, 2, 'h9101 + 4 * round);
      rest_order(0, SIDE_SELL, 91, 30, 0, 3, 'h9102 + 4 * round);
      handle_by_clord('h9101 + 4 * round, middle);
      handle_by_clord('h9102 + 4 * round, last);
      settle();
      ts = sys.time_ns + 1000;
      send_at(1 % NG, new_order(SIDE_BUY, taker(0), 0, 91, 32), ts);
      // even rounds behind the aggressor, odd rounds ahead of it
      send_at(0, cancel_order(maker(2), 0, middle), round % 2 == 0 ? ts + 1 : ts - 2);
      send_at(0, replace_order(maker(3), 0, last, 91, round < 2 ? 24 : 40), round % 2 == 0 ? ts + 2 : ts - 1);
      settle();
      clear_book(0);
    end
  endtask

  // the top order leaves, keeps its place on a smaller replace, loses it on a larger one, or is filled
  task automatic prorata_top_leaves();
    logic [31:0] top;
    for (int round = 0; round < 4; round++) begin
      rest_order(0, SIDE_BUY, -10, 6, 0, 0, 'h9200 + round);
      rest_order(0, SIDE_BUY, -10, 20, 0, 1);
      rest_order(0, SIDE_BUY, -10, 40, 0, 2);
      handle_by_clord('h9200 + round, top);
      settle();
      case (round)
        0: send(0, cancel_order(maker(0), 0, top));
        1: send(0, replace_order(maker(0), 0, top, -10, 5));
        2: send(0, replace_order(maker(0), 0, top, -10, 9));
        default: take_order(0, SIDE_SELL, -10, 6);
      endcase
      settle();
      take_order(0, SIDE_SELL, -10, 12);
      settle();
      // once the level is deleted and created again its creator is the top order again
      clear_book(0);
      level_with_top(0, SIDE_BUY, -10, '{6, 20, 40});
      take_order(0, SIDE_SELL, -10, 12);
      settle();
      clear_book(0);
    end
  endtask

  // aggressors on several instruments with one timestamp, each allocating a level of its own
  task automatic prorata_many();
    int instruments;
    longint unsigned ts;
    instruments = NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < instruments; i++) begin
        level_without_top(i, SIDE_SELL, 100 + i, '{3 + i, 7, 11 + 2 * i, 13});
        rest_order(i, SIDE_SELL, 101 + i, 9);
        rest_order(i, SIDE_SELL, 101 + i, 5 + round, 0, 1);
      end
      settle();
      ts = sys.time_ns + 1000;
      for (int i = 0; i < instruments; i++)
        send_at((1 + i) % NG, new_order(SIDE_BUY, (1 + i) % NG + NG * (i / NG), i, 101 + i, 17 + 9 * round + i), ts);
      if (instruments == 1) send_at(0, new_order(SIDE_BUY, maker(1), 0, 101, 6), ts);
      settle();
      for (int i = 0; i < instruments; i++) clear_book(i);
    end
  endtask

  // a level total above 2^32 - 1, with and without a top order
  task automatic prorata_wide();
    level_without_top(0, SIDE_SELL, 120, '{32'd3_000_000_000, 32'd3_000_000_000, 32'd1_000_000_000});
    take_order(0, SIDE_BUY, 120, 32'd4_000_000_000);
    settle();
    clear_book(0);
    level_with_top(0, SIDE_SELL, 120, '{32'd500_000_000, 32'd4_000_000_000, 32'd4_294_967_295, 32'd7});
    take_order(0, SIDE_BUY, 120, 32'd4_294_967_295);
  endtask

  // one aggressor against `count` orders that each receive a share, rotated over the other ports
  task automatic prorata_sweep();
    int count;
    int other;
    int port;
    int resting;
    longint unsigned rest_first;
    longint unsigned rest_last;
    real spacing;
    other = 1 % NG;
    count = 1000;
    void'($value$plusargs("fills=%d", count));
    rest_order(0, SIDE_SELL, 9, 1, 0, 0, 'h9300);
    settle();
    port = 0;
    for (int k = 0; k < count; k++) begin
      if (port == other) port = (port + 1) % NG;
      send(port, new_order(SIDE_SELL, port, 0, 10, 10));
      port = (port + 1) % NG;
    end
    wait_sent();
    begin
      logic [31:0] guard;
      handle_by_clord('h9300, guard);
      send(0, cancel_order(maker(0), 0, guard));
    end
    settle();
    rest_first = 0;
    rest_last = 0;
    resting = 0;
    take_order(0, SIDE_BUY, 10, 5 * count);
    wait_sent();
    while (scoreboard.outstanding() != 0 || model.pending_inputs() != 0) begin
      @(posedge clk);
      foreach (gw_vif[p])
        if (p != other && gw_vif[p].tx_valid && gw_vif[p].tx_ready && gw_vif[p].tx_last) begin
          if (rest_first == 0) rest_first = cycle;
          rest_last = cycle;
          resting++;
        end
    end
    if (resting < 2) begin
      fail($sformatf("pro-rata sweep: %0d resting fill reports", resting));
      return;
    end
    spacing = real'(rest_last - rest_first) / (resting - 1);
    $display("pro-rata sweep: %0d resting fill reports over %0d cycles, %0.2f cycles a fill (target 2)", resting,
             rest_last - rest_first, spacing);
    if (spacing > 2.0) fail($sformatf("pro-rata fill cost %0.2f cycles, above 2", spacing));
  endtask

  // cycles from the aggressor's ack to the last output of its cause, on an otherwise idle engine
  task automatic cause_span(int depth, output longint unsigned span);
    longint unsigned first;
    longint unsigned last;
    int other;
    other = 1 % NG;
    rest_order(0, SIDE_SELL, 9, 1, 0, 0, 'h9400 + depth);
    settle();
    for (int k = 0; k < depth; k++) rest_order(0, SIDE_SELL, 10, 10, 0, k % 4);
    wait_sent();
    begin
      logic [31:0] guard;
      handle_by_clord('h9400 + depth, guard);
      send(0, cancel_order(maker(0), 0, guard));
    end
    settle();
    first = 0;
    last = 0;
    take_order(0, SIDE_BUY, 10, 20);
    wait_sent();
    while (scoreboard.outstanding() != 0 || model.pending_inputs() != 0) begin
      @(posedge clk);
      if (first == 0 && gw_vif[other].tx_valid && gw_vif[other].tx_ready) first = cycle;
      foreach (gw_vif[p]) if (gw_vif[p].tx_valid && gw_vif[p].tx_ready) last = cycle;
      if (md.valid && md.ready) last = cycle;
    end
    span = last - first;
    $display("pro-rata scan: level of %0d orders, %0d cycles from the ack to the last output", depth, span);
    clear_book(0);
  endtask

  // every share is zero, so two orders fill by time; the level depth alone changes the cost
  task automatic prorata_scan();
    longint unsigned shallow;
    longint unsigned deep;
    int depth;
    depth = 1000;
    void'($value$plusargs("depth=%d", depth));
    cause_span(100, shallow);
    cause_span(depth, deep);
    $display("pro-rata scan: %0.2f cycles an order on a level where most shares are zero",
             real'(longint'(deep) - longint'(shallow)) / (depth - 100));
  endtask

  task automatic test_prorata();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "top_order";
    setup(NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS, 4);
    set_hold_w(200);
    case (name)
      "top_order": prorata_top_order();
      "no_top": prorata_no_top();
      "min_alloc": prorata_min_alloc();
      "q_equal_t": prorata_q_equal_t();
      "self_trade": prorata_self_trade();
      "fok": prorata_fok();
      "ioc": prorata_ioc();
      "market": prorata_market();
      "cancel_race": prorata_cancel_race();
      "top_leaves": prorata_top_leaves();
      "many": prorata_many();
      "wide": prorata_wide();
      "sweep": prorata_sweep();
      "scan": prorata_scan();
      default: fail($sformatf("unknown pro-rata case %s", name));
    endcase
  endtask
