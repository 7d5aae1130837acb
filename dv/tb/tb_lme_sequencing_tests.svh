  // windows follow HOLD_W at the rate of the time input, so a raise needs this long to settle
  function automatic int settle_cycles(longint unsigned rise_ns);
    return int'((rise_ns * 8) / 25) + 64;
  endfunction

  task automatic wait_time(longint unsigned time_ns);
    while (sys.time_ns < time_ns) @(posedge clk);
  endtask

  // late and not-late records journaled since the log was cleared
  task automatic count_late(output int late, output int on_time);
    late = 0;
    on_time = 0;
    foreach (model.logged_late[i])
      if (model.logged_late[i]) late++;
      else on_time++;
  endtask

  // A marker's stamp becomes the port's last accepted stamp. The drop comes about 300 ns after m1, so m2,
  // stamped just above m1 and sent after the link returns, is a TS_REGRESSION reject. Accepted, it would
  // leave behind the marker with a smaller key.
  task automatic test_marker_stamp();
    int other;
    longint unsigned start;
    other = 1 % NG;
    setup(1, 1);
    set_hold_w(5000);
    repeat (settle_cycles(5000)) @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      start = sys.time_ns;
      send_at(0, new_order(SIDE_BUY, 0, 0, -10 - round, 1, TIF_DAY, 0, 'h5100 + 16 * round), start);
      wait_sent();
      wait_time(start + 312);
      link_ctl[0] <= 1'b0;
      repeat (20) @(posedge clk);
      link_ctl[0] <= 1'b1;
      repeat (10) @(posedge clk);
      send_at(0, new_order(SIDE_BUY, 0, 0, -20 - round, 1, TIF_DAY, 0, 'h5101 + 16 * round), start + 1);
      send_at(other, new_order(SIDE_SELL, other, 0, 20 + round, 1, TIF_DAY, 0, 'h5102 + 16 * round), start + 50);
      wait_sent();
      drain();
    end
  endtask

  // A raise of HOLD_W takes effect no faster than time passes. m2 leaves at T+400 under W = 100; m1 comes
  // about 40 cycles after the write to 5,000, when W_L is near 237, so it is late and leaves at once.
  task automatic test_hold_raise();
    int other;
    longint unsigned start;
    int late_seen;
    other = 1 % NG;
    setup(1, 1);
    set_hold_w(100);
    repeat (settle_cycles(100)) @(posedge clk);
    drain();
    model.log_ports = 1;
    for (int round = 0; round < 2; round++) begin
      model.logged_port.delete();
      model.logged_late.delete();
      start = sys.time_ns;
      send_at(other, new_order(SIDE_SELL, other, 0, 30 + round, 1, TIF_DAY, 0, 'h5200 + 16 * round), start + 300);
      wait_time(start + 410);
      set_hold_w(5000);
      wait_time(start + 512);
      send_at(0, new_order(SIDE_BUY, 0, 0, -30 - round, 1, TIF_DAY, 0, 'h5201 + 16 * round), start + 250);
      wait_sent();
      drain();
      late_seen = -1;
      foreach (model.logged_port[i])
        if (model.logged_port[i] == 0) late_seen = model.logged_late[i];
      if (late_seen != 1)
        fail($sformatf("round %0d: the order stamped %0d, sent soon after the raise to 5,000, was journaled with late %0d, expected late",
                       round, start + 250, late_seen));
      set_hold_w(100);
      repeat (settle_cycles(100)) @(posedge clk);
      drain();
    end
    model.log_ports = 0;
  endtask

  // Every port sends orders stamped behind and ahead of the time input from 30 cycles before the HOLD_W writes
  // until after them, so that they arrive and enter their queues on both sides of the change. The stamps
  // after the writes fall on both sides of the late rule under the last value written.
  task automatic seq_burst(int round, longint unsigned hold_w_values[$]);
    longint behind;
    longint offsets[10];
    int price;
    behind = -longint'(hold_w_values[$]) - 100;
    // the driver keeps a port's stamps from falling, so the offsets rise
    offsets = '{behind - 300, behind - 200, behind - 100, behind - 50, behind, behind / 2, behind / 4, 30, 150, 900};
    for (int k = 0; k < 10; k++)
      for (int p = 0; p < NG; p++) begin
        price = 10 + 10 * round + k;
        send(p, new_order(p % 2 ? SIDE_SELL : SIDE_BUY, p, 0, p % 2 ? price : -price, 1, TIF_DAY, 0,
                          'h5300_0000 + (round << 16) + (p << 8) + k), offsets[k] + 3 * p);
      end
    repeat (30) @(posedge clk);
    foreach (hold_w_values[i]) set_hold_w(hold_w_values[i]);
    wait_sent();
    drain();
  endtask

  task automatic check_mix(string what);
    int late;
    int on_time;
    count_late(late, on_time);
    $display("cover: %s: %0d late and %0d not-late records", what, late, on_time);
    if (late == 0 || on_time == 0) fail($sformatf("%s: the burst gave %0d late and %0d not-late records, expected both",
                                                 what, late, on_time));
    model.logged_port.delete();
    model.logged_late.delete();
  endtask

  // falls of HOLD_W from 5,000 to 100 and to 0 under traffic on every port
  task automatic test_hold_fall();
    longint unsigned falls[2] = '{100, 0};
    setup(1, 1);
    model.log_ports = 1;
    foreach (falls[round]) begin
      set_hold_w(5000);
      repeat (settle_cycles(5000)) @(posedge clk);
      drain();
      model.logged_port.delete();
      model.logged_late.delete();
      seq_burst(round, '{falls[round]});
      check_mix($sformatf("fall to %0d", falls[round]));
    end
    model.log_ports = 0;
  endtask

  // a raise followed within a few cycles by a fall: one that stays above W_L, so W_L keeps growing, and two
  // below it, so W_L falls while it grows
  task automatic test_hold_bounce();
    longint unsigned steady[3] = '{100, 1000, 500};
    longint unsigned raise[3] = '{5000, 5000, 10000};
    longint unsigned fall[3] = '{300, 200, 0};
    setup(1, 1);
    model.log_ports = 1;
    foreach (steady[round]) begin
      set_hold_w(steady[round]);
      repeat (settle_cycles(steady[round])) @(posedge clk);
      drain();
      model.logged_port.delete();
      model.logged_late.delete();
      seq_burst(round, '{raise[round], fall[round]});
      check_mix($sformatf("raise from %0d to %0d and fall to %0d", steady[round], raise[round], fall[round]));
    end
    model.log_ports = 0;
  endtask
