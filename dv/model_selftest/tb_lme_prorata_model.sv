module tb_lme_prorata_model;

  import lme_pkg::*;
  import lme_ref_pkg::*;

  int checks = 0;
  int failures = 0;

  function automatic void level_of(longint unsigned qty[$], int group[$], ref ref_order orders[$]);
    orders.delete();
    foreach (qty[i]) begin
      ref_order o;
      o = new();
      o.remaining = qty[i];
      o.stp_group = i < group.size() ? 16'(group[i]) : 16'd0;
      o.time_priority = i + 1;
      orders.push_back(o);
    end
  endfunction

  // one allocation against fills, cancels and the stop flag worked out by hand
  function automatic void expect_level(string name, longint unsigned qty[$], int group[$], bit top,
                                       longint unsigned quantity, int stp_group, int mode,
                                       longint unsigned min_alloc, longint unsigned want[$],
                                       bit want_cancel[$], bit want_stop);
    ref_order orders[$];
    longint unsigned fill[$];
    bit cancel[$];
    bit stop;
    level_of(qty, group, orders);
    ref_prorata::allocate(orders, top, quantity, 16'(stp_group), mode, min_alloc, fill, cancel, stop);
    checks++;
    foreach (want[i]) begin
      bit cancelled;
      cancelled = i < want_cancel.size() ? want_cancel[i] : 1'b0;
      if (fill[i] != want[i] || cancel[i] != cancelled) begin
        failures++;
        $display("ERROR: %s: order %0d fill %0d cancel %0d, expected %0d and %0d", name, i, fill[i], cancel[i],
                 want[i], cancelled);
      end
    end
    if (stop != want_stop) begin
      failures++;
      $display("ERROR: %s: stop %0d, expected %0d", name, stop, want_stop);
    end
  endfunction


  lme_model model;
  int next_order;

  // a resting sell level, its orders in time order and its top order set by hand
  function automatic void sell_level(longint price, longint unsigned qty[$], int group[$] = '{0}, bit top = 0);
    ref_level level;
    foreach (qty[i]) begin
      ref_order r;
      r = new();
      r.index = next_order;
      r.handle = 32'(next_order);
      r.participant = 1;
      r.instrument = 0;
      r.side = SIDE_SELL;
      r.ord_type = ORD_LIMIT;
      r.tif = TIF_DAY;
      r.price = price;
      r.total = qty[i];
      r.filled = 0;
      r.remaining = qty[i];
      r.clord_id = 64'(next_order);
      r.stp_group = i < group.size() ? 16'(group[i]) : 16'd0;
      r.time_priority = next_order + 1;
      model.orders[next_order] = r;
      next_order++;
      void'(model.rest(r));
    end
    level = model.find_level(model.instr[0], SIDE_SELL, price);
    level.has_top = top;
    level.top_priority = level.orders[0].time_priority;
  endfunction

  function automatic string trace_report(ref_report x, logic [31:0] aggressor);
    string who;
    string kind;
    who = x.image.handle == aggressor ? "A" : $sformatf("R%0d", x.image.handle);
    case (x.image.rpt_type)
      RPT_ACK: kind = "ack";
      RPT_FILL: kind = "fill";
      RPT_UNSOLICITED:
      case (x.image.reason)
        RSN_SELF_TRADE: kind = "stp";
        RSN_IOC_REMAINDER: kind = "ioc";
        default: kind = $sformatf("cancel%0d", x.image.reason);
      endcase
      default: kind = $sformatf("type%0d", x.image.rpt_type);
    endcase
    return $sformatf("%s %s %0d", who, kind, x.image.qty);
  endfunction

  function automatic string trace_md(ref_md x);
    string kind;
    case (x.image.md_type)
      MD_TRADE: kind = "trade";
      MD_LEVEL_CHANGE, MD_LEVEL_DELETE: kind = "level";
      default: kind = $sformatf("md%0d", x.image.md_type);
    endcase
    return $sformatf("%s %0d %0d %0d", kind, $signed(x.image.price), x.image.word_a, x.image.word_b);
  endfunction

  // a buy IOC against the book, its reports and market data records against a hand-worked trace, and the
  // number of levels taken whole and divided
  function automatic void expect_walk(string name, longint limit, longint unsigned quantity, int stp_group,
                                      int mode, string want, int want_whole, int want_divided);
    ref_msg m;
    ref_order o;
    string seen;
    int whole;
    int divided;
    m = new();
    o = new();
    o.index = next_order;
    o.handle = 32'h1000;
    o.participant = 2;
    o.instrument = 0;
    o.side = SIDE_BUY;
    o.ord_type = ORD_LIMIT;
    o.tif = TIF_IOC;
    o.price = limit;
    o.total = quantity;
    o.filled = 0;
    o.remaining = quantity;
    o.clord_id = 64'h1000;
    o.stp_group = 16'(stp_group);
    o.time_priority = next_order + 1;
    model.part[2].mode = mode;
    model.out_reports.delete();
    model.out_md.delete();
    whole = ref_prorata::whole_levels;
    divided = ref_prorata::divided_levels;
    model.aggress(m, o, 0);
    seen = "";
    foreach (model.out_reports[i])
      seen = {seen, i == 0 ? "" : ", ", trace_report(model.out_reports[i], o.handle)};
    seen = {seen, " /"};
    foreach (model.out_md[i]) seen = {seen, i == 0 ? " " : ", ", trace_md(model.out_md[i])};
    whole = ref_prorata::whole_levels - whole;
    divided = ref_prorata::divided_levels - divided;
    checks++;
    if (seen != want || whole != want_whole || divided != want_divided) begin
      failures++;
      $display("ERROR: %s:\n  seen     %s, %0d whole, %0d divided\n  expected %s, %0d whole, %0d divided", name,
               seen, whole, divided, want, want_whole, want_divided);
    end
    model.reset();
    next_order = 0;
  endfunction

  initial begin
    // top order, shares, rest by time
    expect_level("top order first", '{20, 30, 50}, '{0}, 1, 60, 0, STP_CANCEL_NEWEST, 0, '{20, 15, 25}, '{0}, 0);
    expect_level("top order takes all", '{5, 100}, '{0}, 1, 3, 0, STP_CANCEL_NEWEST, 0, '{3, 0}, '{0}, 0);
    expect_level("exact shares", '{15, 25}, '{0}, 0, 8, 0, STP_CANCEL_NEWEST, 0, '{3, 5}, '{0}, 0);
    expect_level("no top order", '{10, 20, 30}, '{0}, 0, 30, 0, STP_CANCEL_NEWEST, 0, '{5, 10, 15}, '{0}, 0);
    expect_level("rest to the oldest", '{5, 10, 15}, '{0}, 0, 7, 0, STP_CANCEL_NEWEST, 0, '{2, 2, 3}, '{0}, 0);
    expect_level("rest of one", '{10, 10, 10}, '{0}, 0, 10, 0, STP_CANCEL_NEWEST, 0, '{4, 3, 3}, '{0}, 0);

    // minimum allocation
    expect_level("every share below the minimum", '{10, 10, 10, 10, 10}, '{0}, 0, 15, 0, STP_CANCEL_NEWEST, 4,
                 '{10, 5, 0, 0, 0}, '{0}, 0);
    expect_level("some shares below the minimum", '{5, 10, 10, 10}, '{0}, 0, 20, 0, STP_CANCEL_NEWEST, 4,
                 '{5, 5, 5, 5}, '{0}, 0);
    expect_level("minimum above every share", '{6, 200, 300, 500}, '{0}, 1, 106, 0, STP_CANCEL_NEWEST, 1000,
                 '{6, 100, 0, 0}, '{0}, 0);

    // Q against T
    expect_level("Q equal to T", '{7, 11, 13, 19}, '{0}, 0, 50, 0, STP_CANCEL_NEWEST, 0, '{7, 11, 13, 19}, '{0}, 0);
    expect_level("Q one below T", '{7, 11, 13, 19}, '{0}, 0, 49, 0, STP_CANCEL_NEWEST, 0, '{7, 11, 13, 18}, '{0}, 0);
    expect_level("Q' one below T", '{4, 7, 11, 13, 19}, '{0}, 1, 53, 0, STP_CANCEL_NEWEST, 0, '{4, 7, 11, 13, 18},
                 '{0}, 0);
    expect_level("nothing left after the top order", '{9, 3, 3}, '{0}, 1, 9, 0, STP_CANCEL_NEWEST, 0, '{9, 0, 0},
                 '{0}, 0);

    // self-trade prevention
    expect_level("cancel oldest", '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0}, 0, 4, 5, STP_CANCEL_OLDEST, 0,
                 '{2, 0, 1, 0, 1}, '{0, 1, 0, 1, 0}, 0);
    expect_level("cancel newest within the eligible", '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0}, 0, 4, 5,
                 STP_CANCEL_NEWEST, 0, '{4, 0, 0, 0, 0}, '{0}, 0);
    expect_level("cancel newest stops", '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0}, 0, 15, 5, STP_CANCEL_NEWEST, 0,
                 '{10, 0, 0, 0, 0}, '{0}, 1);
    expect_level("cancel both within the eligible", '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0}, 0, 4, 5,
                 STP_CANCEL_BOTH, 0, '{4, 0, 0, 0, 0}, '{0}, 0);
    expect_level("cancel both stops", '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0}, 0, 15, 5, STP_CANCEL_BOTH, 0,
                 '{10, 0, 0, 0, 0}, '{0, 1, 0, 0, 0}, 1);
    expect_level("top order of the group, oldest", '{8, 10, 12}, '{5, 0, 0}, 1, 9, 5, STP_CANCEL_OLDEST, 0,
                 '{0, 5, 4}, '{1, 0, 0}, 0);
    expect_level("top order of the group, newest", '{8, 10, 12}, '{5, 0, 0}, 1, 9, 5, STP_CANCEL_NEWEST, 0,
                 '{0, 0, 0}, '{0}, 1);
    expect_level("top order of the group, both", '{8, 10, 12}, '{5, 0, 0}, 1, 9, 5, STP_CANCEL_BOTH, 0,
                 '{0, 0, 0}, '{1, 0, 0}, 1);
    expect_level("other group", '{10, 10}, '{6, 6}, 0, 4, 5, STP_CANCEL_NEWEST, 0, '{2, 2}, '{0}, 0);

    // level totals above 2^32 - 1
    expect_level("wide level", '{64'd3_000_000_000, 64'd3_000_000_000, 64'd1_000_000_000}, '{0}, 0, 64'd4_000_000_000, 0,
                 STP_CANCEL_NEWEST, 0, '{64'd1_714_285_715, 64'd1_714_285_714, 64'd571_428_571}, '{0}, 0);
    expect_level("wide level with a top order", '{64'd500_000_000, 64'd4_000_000_000, 64'd4_294_967_295, 7}, '{0}, 1,
                 64'd4_294_967_295, 0, STP_CANCEL_NEWEST, 0, '{64'd500_000_000, 64'd1_830_009_527, 64'd1_964_957_765, 3}, '{0}, 0);


    // levels taken whole go through the price-time walk, only a level taken in part is divided
    model = new(4, 1, 1024, 1024, 512, 16, ALLOC_PRO_RATA);
    next_order = 0;
    sell_level(10, '{10, 20, 30});
    expect_walk("whole, Q equal to the level total", 10, 60, 0, STP_CANCEL_NEWEST,
                "A ack 60, A fill 10, R0 fill 10, A fill 20, R1 fill 20, A fill 30, R2 fill 30 / trade 10 60 3", 1, 0);
    sell_level(10, '{10, 20, 30});
    expect_walk("divided, Q one below the level total", 10, 59, 0, STP_CANCEL_NEWEST,
                "A ack 59, A fill 10, R0 fill 10, A fill 20, R1 fill 20, A fill 29, R2 fill 29 / trade 10 59 3", 0, 1);
    sell_level(10, '{4, 10, 20}, '{0}, 1);
    expect_walk("whole, with a top order", 10, 34, 0, STP_CANCEL_NEWEST,
                "A ack 34, A fill 4, R0 fill 4, A fill 10, R1 fill 10, A fill 20, R2 fill 20 / trade 10 34 3", 1, 0);
    sell_level(10, '{4, 10, 20}, '{0}, 1);
    expect_walk("divided, with a top order", 10, 33, 0, STP_CANCEL_NEWEST,
                "A ack 33, A fill 4, R0 fill 4, A fill 10, R1 fill 10, A fill 19, R2 fill 19 / trade 10 33 3", 0, 1);

    // taken whole under each self-trade mode: group 5 second and fourth
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("whole, no group", 10, 60, 0, STP_CANCEL_NEWEST,
                {"A ack 60, A fill 10, R0 fill 10, A fill 10, R1 fill 10, A fill 10, R2 fill 10, A fill 10, R3 fill 10, ",
                 "A fill 10, R4 fill 10, A ioc 10 / trade 10 50 5"}, 1, 0);
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("whole, cancel oldest", 10, 60, 5, STP_CANCEL_OLDEST,
                {"A ack 60, A fill 10, R0 fill 10, R1 stp 10, A fill 10, R2 fill 10, R3 stp 10, A fill 10, R4 fill 10, ",
                 "A ioc 30 / trade 10 30 3"}, 1, 0);
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("whole, cancel newest", 10, 60, 5, STP_CANCEL_NEWEST,
                "A ack 60, A fill 10, R0 fill 10, A stp 50 / trade 10 10 1", 1, 0);
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("whole, cancel both", 10, 60, 5, STP_CANCEL_BOTH,
                "A ack 60, A fill 10, R0 fill 10, R1 stp 10, A stp 50 / trade 10 10 1", 1, 0);
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("whole, cancel oldest, Q equal to the level total", 10, 50, 5, STP_CANCEL_OLDEST,
                {"A ack 50, A fill 10, R0 fill 10, R1 stp 10, A fill 10, R2 fill 10, R3 stp 10, A fill 10, R4 fill 10, ",
                 "A ioc 20 / trade 10 30 3"}, 1, 0);
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    expect_walk("divided, cancel oldest, Q one below the level total", 10, 49, 5, STP_CANCEL_OLDEST,
                {"A ack 49, A fill 10, R0 fill 10, R1 stp 10, A fill 10, R2 fill 10, R3 stp 10, A fill 10, R4 fill 10, ",
                 "A ioc 19 / trade 10 30 3"}, 0, 1);

    // under cancel oldest a level not taken whole can still leave quantity for the next level: 19 goes on, and
    // against 20 gets shares of 9 and 9 and a rest of 1
    sell_level(10, '{10, 10, 10, 10, 10}, '{0, 5, 0, 5, 0});
    sell_level(11, '{10, 10});
    expect_walk("divided, cancel oldest, then the next level divided", 11, 49, 5, STP_CANCEL_OLDEST,
                {"A ack 49, A fill 10, R0 fill 10, R1 stp 10, A fill 10, R2 fill 10, R3 stp 10, A fill 10, R4 fill 10, ",
                 "A fill 10, R5 fill 10, A fill 9, R6 fill 9 / trade 10 30 3, trade 11 19 2"}, 0, 2);

    // two levels taken whole, the second with a top order, then one divided: shares 5, 10 and 15
    sell_level(10, '{5, 5});
    sell_level(11, '{4, 6}, '{0}, 1);
    sell_level(12, '{10, 20, 30});
    expect_walk("sweep of whole levels ending in a divided one", 12, 50, 0, STP_CANCEL_NEWEST,
                {"A ack 50, A fill 5, R0 fill 5, A fill 5, R1 fill 5, A fill 4, R2 fill 4, A fill 6, R3 fill 6, ",
                 "A fill 5, R4 fill 5, A fill 10, R5 fill 10, A fill 15, R6 fill 15 / ",
                 "trade 10 10 2, trade 11 10 2, trade 12 30 3"}, 2, 1);

    // a level total of 7 x 10^9 is divided even for the largest Q; one of exactly 2^32 - 1 is taken whole
    sell_level(10, '{64'd3_000_000_000, 64'd3_000_000_000, 64'd1_000_000_000});
    expect_walk("divided, level total above 2^32 - 1", 10, 64'd4_294_967_295, 0, STP_CANCEL_NEWEST,
                {"A ack 4294967295, A fill 1840700270, R0 fill 1840700270, A fill 1840700269, R1 fill 1840700269, ",
                 "A fill 613566756, R2 fill 613566756 / trade 10 4294967295 3"}, 0, 1);
    sell_level(10, '{64'd4_294_967_290, 5});
    expect_walk("whole, level total 2^32 - 1", 10, 64'd4_294_967_295, 0, STP_CANCEL_NEWEST,
                "A ack 4294967295, A fill 4294967290, R0 fill 4294967290, A fill 5, R1 fill 5 / trade 10 4294967295 2",
                1, 0);

    $display("pro-rata model self-test: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
