  // walker records on the market data stream, by the request's sequence number
  longint unsigned walk_probe_seq = 0;
  longint unsigned walk_probe_records = 0;
  longint unsigned walk_probe_first = 0;
  longint unsigned walk_probe_last = 0;
  int walk_md_beat_index = 0;
  always @(posedge clk)
    if (md.valid && md.ready) begin
      if (walk_md_beat_index == 0 && walk_probe_seq != 0 && md.data[127:64] == walk_probe_seq &&
          md.data[7:0] inside {MD_LEVEL_CHANGE, MD_LEVEL_DELETE}) begin
        if (walk_probe_records == 0) walk_probe_first = cycle;
        walk_probe_last = cycle;
        walk_probe_records++;
      end
      walk_md_beat_index = md.last ? 0 : walk_md_beat_index + 1;
    end

  // the two acks of a mass cancel, found among the reports seen so far
  task automatic wait_mass_ack(int participant, bit done, output longint unsigned at,
                               output longint unsigned seq, output longint unsigned qty);
    int next;
    next = 0;
    at = 0;
    while (at == 0) begin
      while (next < scoreboard.all_reports.size()) begin
        report_wire_t r;
        r = scoreboard.all_reports[next].image;
        next++;
        if (r.rpt_type == RPT_MASS_ACK && r.participant == 16'(participant) && r.done == done) begin
          at = cycle;
          seq = r.seq;
          qty = r.qty;
        end
      end
      if (at == 0) @(posedge clk);
    end
  endtask

  // a participant with `resting` orders over 64 instruments mass-cancels beside the throughput mix of the
  // others; the walker's rate comes from its two acks and its level records, the others' from the journal
  task automatic test_mass_walk();
    int resting;
    int instruments;
    int walker;
    longint unsigned messages;
    longint unsigned warmup;
    longint unsigned take_at;
    longint unsigned done_at;
    longint unsigned seq;
    longint unsigned count;
    longint unsigned records_at_take;
    longint unsigned records_at_done;
    longint unsigned unused;
    real walk_rate;
    real record_rate;
    real other_rate;
    resting = 5000;
    messages = 16000;
    void'($value$plusargs("resting=%d", resting));
    void'($value$plusargs("messages=%d", messages));
    instruments = 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS;
    scoreboard.keep_reports = 1;
    // the traffic uses four participants a port, so the walker's participant is the fifth of port 0
    walker = 4 * NG;
    setup(instruments, 4);
    admin(ADMIN_PART_CONFIG, 0, walker, 0, 0, 0, 1);
    set_hold_w(500);
    // out of reach of the mix, which trades within twelve ticks of 0
    for (int k = 0; k < resting; k++)
      send(0, new_order(k % 2 == 0 ? SIDE_BUY : SIDE_SELL, walker, k % instruments,
                        k % 2 == 0 ? -100 - (k / 2) % 200 : 100 + (k / 2) % 200, 1 + k % 7));
    wait_sent();
    drain();
    $display("note: %0d orders of participant %0d resting", model.live_orders(), walker);

    run_random(messages, instruments, 0, 100);
    traffic.cancel_percent = 20;
    traffic.replace_percent = 10;
    traffic.mass_percent = 0;
    traffic.live_cap = NUM_ORDERS / 4;
    warmup = jnl_out.records + messages / 4;
    while (jnl_out.records < warmup) @(posedge clk);
    send(0, mass_cancel(walker, 0, SCOPE_PARTICIPANT));
    wait_mass_ack(walker, 0, take_at, seq, unused);
    records_at_take = jnl_out.records;
    walk_probe_seq = seq;
    wait_mass_ack(walker, 1, done_at, unused, count);
    records_at_done = jnl_out.records;
    if (drivers[1].source_left == 0) fail("the mix ran out before the walk ended, so the rates are not beside it");
    wait_sent();
    drain();

    walk_rate = count == 0 ? 0.0 : real'(done_at - take_at) / real'(count);
    record_rate = walk_probe_records < 2 ? 0.0 :
        real'(walk_probe_last - walk_probe_first) / real'(walk_probe_records - 1);
    other_rate = records_at_done == records_at_take ? 0.0 :
        real'(done_at - take_at) / real'(records_at_done - records_at_take);
    $display("mass rate: %0d orders cancelled in %0d cycles between the acks, %0.2f cycles an order (target 2)",
             count, done_at - take_at, walk_rate);
    $display("mass rate: %0d walker level records over %0d cycles, %0.2f cycles a record",
             walk_probe_records, walk_probe_last - walk_probe_first, record_rate);
    $display("mass rate: %0d other messages sequenced meanwhile, %0.2f cycles a message (target 4)",
             records_at_done - records_at_take, other_rate);
    if (count < resting / 2) fail($sformatf("the walk cancelled only %0d of %0d orders", count, resting));
    if (walk_rate > 2.0) fail($sformatf("walker at %0.2f cycles an order beside the mix, above 2", walk_rate));
    if (other_rate > 4.0 || other_rate == 0.0)
      fail($sformatf("other messages at %0.2f cycles a message during the walk, above 4", other_rate));
  endtask

  // each way an order ends, its index handed to another participant's order, then a mass cancel of each
  task automatic test_mass_reuse();
    int owner;
    int other;
    int reused;
    int ways;
    logic [31:0] ended;
    logic [31:0] taker;
    owner = 0;
    other = 1 % NG;
    scoreboard.keep_reports = 1;
    reused = 0;
    ways = 0;
    setup(2, 1, PHASE_CONTINUOUS, STP_CANCEL_BOTH);
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 200, 0);
    set_hold_w(200);
    // a resting order of each participant keeps the lower indexes busy and gives the walks work
    send(owner, new_order(SIDE_BUY, owner, 0, -50, 5, TIF_DAY, 0, 'h9000));
    send(other, new_order(SIDE_SELL, other, 0, 50, 5, TIF_DAY, 0, 'h9001));
    wait_sent();
    drain();
    for (int way = 0; way < 8; way++) begin
      longint clord;
      clord = 'h9100 + 16 * way;
      case (way)
        // pre-trade reject: outside the band
        0: send(owner, new_order(SIDE_BUY, owner, 0, -500, 5, TIF_DAY, 0, clord));
        // IOC that finds nothing
        1: send(owner, new_order(SIDE_BUY, owner, 0, -10, 5, TIF_IOC, 0, clord));
        // FOK killed for want of quantity
        2: begin
          send(other, new_order(SIDE_SELL, other, 0, 10, 3, TIF_DAY, 0, clord + 1));
          send(owner, new_order(SIDE_BUY, owner, 0, 10, 5, TIF_FOK, 0, clord));
        end
        // full fill of a resting order
        3: begin
          send(owner, new_order(SIDE_BUY, owner, 0, 9, 5, TIF_DAY, 0, clord));
          wait_sent();
          drain();
          send(other, new_order(SIDE_SELL, other, 0, 9, 5, TIF_IOC, 0, clord + 1));
        end
        // cancel
        4: begin
          send(owner, new_order(SIDE_BUY, owner, 0, 8, 5, TIF_DAY, 0, clord));
          handle_by_clord(clord, ended);
          send(owner, cancel_order(owner, 0, ended));
        end
        // replace that crosses and fills completely
        5: begin
          send(owner, new_order(SIDE_BUY, owner, 0, 7, 3, TIF_DAY, 0, clord));
          handle_by_clord(clord, ended);
          send(owner, replace_order(owner, 0, ended, 10, 3));
        end
        // self-trade cancel of both orders
        6: begin
          send(owner, new_order(SIDE_SELL, owner, 0, 20, 4, TIF_DAY, 7, clord));
          wait_sent();
          drain();
          send(owner, new_order(SIDE_BUY, owner, 0, 20, 4, TIF_DAY, 7, clord + 2));
        end
        // market order on an empty book
        default: send(owner, order_image(MSG_NEW, SIDE_SELL, ORD_MARKET, TIF_IOC, 16'(owner), 1, 64'(clord), 0, 5,
                                         0, 0, 0, 0));
      endcase
      wait_sent();
      drain();
      ended = 0;
      foreach (scoreboard.all_reports[k]) begin
        report_wire_t image;
        image = scoreboard.all_reports[k].image;
        if (image.participant == 16'(owner) && image.clord_id == 64'(clord) && image.handle != 0) ended = image.handle;
      end
      send(other, new_order(SIDE_SELL, other, 0, 60 + way, 2, TIF_DAY, 0, clord + 8));
      handle_by_clord(clord + 8, taker);
      wait_sent();
      drain();
      ways++;
      if (ended != 0 && (ended & (NUM_ORDERS - 1)) == (taker & (NUM_ORDERS - 1))) reused++;
      $display("note: way %0d ended handle %08h, the other participant's new order took %08h", way, ended, taker);
    end
    $display("cover: %0d of %0d ways handed the ended order's index to the other participant", reused, ways);
    if (reused == 0) fail("no ended order's index was handed to the other participant");
    send(owner, mass_cancel(owner));
    wait_sent();
    drain();
    if (model.live_orders() == 0) fail("the owner's mass cancel left none of the other participant's orders");
    send(other, mass_cancel(other));
    wait_sent();
    drain();
    if (model.live_orders() != 0) fail($sformatf("%0d orders rest after both mass cancels", model.live_orders()));
  endtask
