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

    $display("pro-rata model self-test: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
