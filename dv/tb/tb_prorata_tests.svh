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

  // `count` sells of `qty` at `price`, rotated over the ports not listed in `skip`
  function automatic void rest_rotated(int instrument, longint price, int qty, int count, int skip[$]);
    int port;
    port = 0;
    for (int k = 0; k < count; k++) begin
      while (port inside {skip}) port = (port + 1) % NG;
      send(port, new_order(SIDE_SELL, port, instrument, price, qty));
      port = (port + 1) % NG;
    end
  endfunction

  // the same behind a better guard order, which is cancelled, so the level has no top order
  task automatic rest_without_top(int instrument, longint price, int qty, int count, int skip[$]);
    logic [31:0] guard;
    longint clord;
    clord = 'h9500_0000 + cycle;
    rest_order(instrument, SIDE_SELL, price - 1, 1, 0, 0, clord);
    settle();
    rest_rotated(instrument, price, qty, count, skip);
    wait_sent();
    handle_by_clord(clord, guard);
    send(0, cancel_order(maker(0), instrument, guard));
    settle();
  endtask

  // spacing of the resting fill reports, judged only where the resting ports can carry one every 2 cycles
  task automatic resting_fill_cost(string label, int skip[$]);
    int resting;
    longint unsigned first;
    longint unsigned last;
    real spacing;
    resting = 0;
    first = 0;
    last = 0;
    while (scoreboard.outstanding() != 0 || model.pending_inputs() != 0) begin
      @(posedge clk);
      foreach (gw_vif[p])
        if (!(p inside {skip}) && gw_vif[p].tx_valid && gw_vif[p].tx_ready && gw_vif[p].tx_last) begin
          if (first == 0) first = cycle;
          last = cycle;
          resting++;
        end
    end
    if (resting < 2) begin
      fail($sformatf("%s: %0d resting fill reports", label, resting));
      return;
    end
    spacing = real'(last - first) / (resting - 1);
    $display("%s: %0d resting fill reports over %0d cycles, %0.2f cycles a fill (target 2)", label, resting,
             last - first, spacing);
    if ((NG - skip.size()) * 2 < RPT_BEATS)
      $display("note: %s: fill cost not judged, as the resting ports (%0d) carry one report every %0.2f cycles at most",
               label, NG - skip.size(), real'(RPT_BEATS) / (NG - skip.size()));
    else if (spacing > 2.0) fail($sformatf("%s: fill cost %0.2f cycles, above 2", label, spacing));
  endtask

  // one aggressor against `count` orders that each receive a share, rotated over the other ports
  task automatic prorata_sweep();
    int count;
    count = 1000;
    void'($value$plusargs("fills=%d", count));
    rest_without_top(0, 10, 10, count, '{1 % NG});
    take_order(0, SIDE_BUY, 10, 5 * count);
    wait_sent();
    resting_fill_cost("pro-rata sweep", '{1 % NG});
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

  // every share is zero, so the whole quantity goes by time: count + 1 orders of 1 against an aggressor of count
  task automatic prorata_zero_shares();
    int count;
    count = 1000;
    void'($value$plusargs("fills=%d", count));
    rest_without_top(0, 10, 1, count + 1, '{1 % NG});
    take_order(0, SIDE_BUY, 10, count);
    wait_sent();
    resting_fill_cost("pro-rata zero shares", '{1 % NG});
  endtask

  // levels taken whole, then one divided; each level is created better than the last, so each has a top order
  task automatic prorata_mixed();
    int per_level;
    int whole;
    per_level = 200;
    whole = 4;
    void'($value$plusargs("per_level=%d", per_level));
    void'($value$plusargs("whole=%d", whole));
    for (int level = whole; level >= 0; level--) begin
      rest_rotated(0, 10 + level, 10, per_level, '{1 % NG});
      settle();
    end
    start_watch();
    take_order(0, SIDE_BUY, 10 + whole, whole * per_level * 10 + per_level * 5);
    wait_sent();
    resting_fill_cost($sformatf("pro-rata mixed sweep of %0d whole levels and one divided", whole), '{1 % NG});
    stop_watch();
    level_spans(whole + 1);
  endtask

  // resting fills of each level of the sweep at prices 10 and up: count, span, and gap after the level before
  function automatic void level_spans(int levels);
    longint unsigned first[$];
    longint unsigned last[$];
    int fills[$];
    for (int level = 0; level < levels; level++) begin
      first.push_back(0);
      last.push_back(0);
      fills.push_back(0);
    end
    foreach (egress_log[i]) begin
      int level;
      level = int'($signed(egress_log[i].image.price)) - 10;
      if (egress_log[i].image.rpt_type != RPT_FILL || egress_log[i].image.aggressor || level < 0 || level >= levels)
        continue;
      if (fills[level] == 0) first[level] = egress_log[i].cycle;
      last[level] = egress_log[i].cycle;
      fills[level]++;
    end
    foreach (fills[level])
      $display("pro-rata mixed sweep: level %0d, %0d resting fills over %0d cycles, %0d cycles after the level before",
               10 + level, fills[level], last[level] - first[level],
               level == 0 ? 0 : longint'(first[level]) - longint'(last[level - 1]));
  endfunction

  // reports at the ports by first beat, and the cycles of the last ingress beats
  typedef struct {
    longint unsigned cycle;
    int port;
    report_wire_t image;
  } egress_report_t;

  egress_report_t egress_log[$];
  longint unsigned ingress_end[NG][$];
  int egress_count[NG];
  bit egress_on = 0;

  task automatic watch_ports();
    rpt_bits_t bits[NG];
    int beat[NG];
    longint unsigned start[NG];
    egress_log.delete();
    foreach (beat[p]) begin
      beat[p] = 0;
      egress_count[p] = 0;
      ingress_end[p].delete();
    end
    while (egress_on) begin
      @(posedge clk);
      foreach (gw_vif[p]) begin
        if (gw_vif[p].rx_valid && gw_vif[p].rx_ready && gw_vif[p].rx_last) ingress_end[p].push_back(cycle);
        if (gw_vif[p].tx_valid && gw_vif[p].tx_ready) begin
          if (beat[p] == 0) start[p] = cycle;
          bits[p][64*beat[p]+:64] = gw_vif[p].tx_data;
          beat[p]++;
          if (gw_vif[p].tx_last) begin
            egress_log.push_back(egress_report_t'{start[p], p, report_wire_t'(bits[p])});
            egress_count[p]++;
            beat[p] = 0;
          end
        end
      end
    end
  endtask

  task automatic start_watch();
    egress_on = 1;
    fork
      watch_ports();
    join_none
    @(posedge clk);
  endtask

  task automatic stop_watch();
    wait_sent();
    while (scoreboard.outstanding() != 0 || model.pending_inputs() != 0) @(posedge clk);
    egress_on = 0;
    @(posedge clk);
  endtask

  // first report of a type at any port, and of an instrument, or 0
  function automatic longint unsigned first_report(int rpt_type, int instrument = -1, int port = -1,
                                                   bit resting = 0);
    foreach (egress_log[i])
      if (egress_log[i].image.rpt_type == rpt_type && (instrument < 0 || egress_log[i].image.instrument == instrument) &&
          (port < 0 || egress_log[i].port == port) && (!resting || !egress_log[i].image.aggressor))
        return egress_log[i].cycle;
    return 0;
  endfunction

  function automatic longint unsigned last_resting_fill(int instrument);
    longint unsigned last;
    last = 0;
    foreach (egress_log[i])
      if (egress_log[i].image.rpt_type == RPT_FILL && egress_log[i].image.instrument == instrument &&
          !egress_log[i].image.aggressor)
        last = egress_log[i].cycle;
    return last;
  endfunction

  // one aggressor on a level of `depth` orders of 10 without a top order, measured from its ports
  task automatic first_fill_on(string label, int depth, int quantity);
    int other;
    longint unsigned last_beat;
    longint unsigned ack;
    longint unsigned fill;
    longint unsigned own;
    other = 1 % NG;
    rest_without_top(0, 10, 10, depth, '{other});
    start_watch();
    take_order(0, SIDE_BUY, 10, quantity);
    stop_watch();
    last_beat = ingress_end[other].size() == 1 ? ingress_end[other][0] : 0;
    ack = first_report(RPT_ACK, 0, other);
    fill = first_report(RPT_FILL, 0);
    own = first_report(RPT_FILL, 0, other);
    if (last_beat == 0 || ack == 0 || fill == 0 || own == 0) begin
      fail($sformatf("pro-rata first fill, %s: ingress end %0d, ack %0d, fill %0d", label, last_beat, ack, fill));
      return;
    end
    $display("pro-rata first fill, %s, %0d orders: %0d cycles from the aggressor's last ingress beat and %0d from its ack to the first fill report (%0d and %0d to the aggressor's own)",
             label, depth, fill - last_beat, longint'(fill) - longint'(ack), own - last_beat, own - ack);
    clear_book(0);
  endtask

  // no limit: printed beside the same level taken whole
  task automatic prorata_first_fill();
    int depth;
    depth = 100;
    void'($value$plusargs("depth=%d", depth));
    set_hold_w(0);
    first_fill_on("level that needs shares", depth, 5 * depth);
    first_fill_on("level taken whole", depth, 10 * depth);
  endtask

  // aggressors dividing levels on instruments 0 and up, entered back to back from ports 1 and up, while the next
  // instrument takes one order at a time from the next port; none may wait for the first to end
  task automatic prorata_books();
    int books;
    int depth;
    int orders;
    int traffic;
    int skip[$];
    longint unsigned latency[$];
    longint unsigned first_end;
    longint unsigned last_end;
    longint unsigned worst;
    longint unsigned sum;
    int during;
    books = 2;
    depth = 1000;
    orders = 100;
    void'($value$plusargs("books=%d", books));
    void'($value$plusargs("depth=%d", depth));
    void'($value$plusargs("orders=%d", orders));
    traffic = books + 1;
    if (books < 2 || NG < books + 3 || NUM_INSTRUMENTS < 4 || books > 3) begin
      fail($sformatf("pro-rata books: %0d books need %0d ports and %0d instruments, and at most 3", books, books + 3,
                     books + 1));
      return;
    end
    for (int port = 1; port <= traffic; port++) skip.push_back(port);
    for (int book = 0; book < books; book++) rest_without_top(book, 10, 10, depth, skip);
    set_hold_w(0);
    start_watch();
    fork
      for (int k = 0; k < orders; k++) begin
        send(traffic, new_order(SIDE_BUY, traffic, books, -10, 1));
        while (egress_count[traffic] <= k) @(posedge clk);
        repeat (8) @(posedge clk);
      end
      for (int book = 0; book < books; book++) begin
        send(1 + book, new_order(SIDE_BUY, 1 + book, book, 10, 5 * depth));
        while (ingress_end[1 + book].size() == 0) @(posedge clk);
      end
    join
    stop_watch();

    first_end = last_resting_fill(0);
    last_end = 0;
    for (int book = 0; book < books; book++) begin
      longint unsigned first;
      longint unsigned last;
      first = first_report(RPT_FILL, book, -1, 1);
      last = last_resting_fill(book);
      if (ingress_end[1 + book].size() != 1 || first == 0) begin
        fail($sformatf("pro-rata books: aggressor %0d or its fills missing at the ports", book));
        return;
      end
      if (last > last_end) last_end = last;
      $display("pro-rata books: aggressor %0d waits %0d cycles from its last ingress beat to its first resting fill report, %0d to its last",
               book, first - ingress_end[1 + book][0], last - ingress_end[1 + book][0]);
      // two aggressors divide at once, and a later one may wait for either of them to finish its level
      if (book == 1 && first > first_end)
        fail($sformatf("pro-rata books: aggressor %0d's first fill %0d cycles after the last of aggressor 0",
                       book, first - first_end));
    end

    // ack latency of the traffic, from each order's last ingress beat
    if (ingress_end[traffic].size() != orders) begin
      fail($sformatf("pro-rata books: %0d of %0d orders of instrument %0d seen", ingress_end[traffic].size(), orders,
                     books));
      return;
    end
    foreach (egress_log[i])
      if (egress_log[i].port == traffic && egress_log[i].image.rpt_type == RPT_ACK)
        latency.push_back(egress_log[i].cycle - ingress_end[traffic][latency.size()]);
    worst = 0;
    sum = 0;
    during = 0;
    foreach (latency[k]) begin
      if (latency[k] > worst) worst = latency[k];
      sum += latency[k];
      if (ingress_end[traffic][k] < last_end) during++;
    end
    $display("pro-rata books: instrument %0d ack latency %0.1f cycles on average and %0d at most over %0d orders, %0d of them entered before the last fill",
             books, real'(sum) / latency.size(), worst, latency.size(), during);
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
      "zero_shares": prorata_zero_shares();
      "mixed": prorata_mixed();
      "first_fill": prorata_first_fill();
      "books": prorata_books();
      "arith_min": prorata_arith_min();
      "arith_rest": prorata_arith_rest();
      "arith_range": prorata_arith_range();
      "arith_div": prorata_arith_div();
      default: fail($sformatf("unknown pro-rata case %s", name));
    endcase
  endtask
