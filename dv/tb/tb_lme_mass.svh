  // walker records on the market data stream, by the request's sequence number
  longint unsigned walk_probe_seq = 0;
  longint unsigned walk_probe_records = 0;
  longint unsigned walk_probe_first = 0;
  longint unsigned walk_probe_last = 0;
  int walk_md_beat_index = 0;
  // with walk_log set, every level change or delete record is kept with its cause and cycle, so that a walk
  // whose sequence number is learnt only from its take ack still has its first records counted
  bit walk_log = 0;
  longint unsigned walk_log_seq[$];
  longint unsigned walk_log_cycle[$];
  always @(posedge clk)
    if (md.valid && md.ready) begin
      if (walk_md_beat_index == 0 && walk_probe_seq != 0 && md.data[127:64] == walk_probe_seq &&
          md.data[7:0] inside {MD_LEVEL_CHANGE, MD_LEVEL_DELETE}) begin
        if (walk_probe_records == 0) walk_probe_first = cycle;
        walk_probe_last = cycle;
        walk_probe_records++;
      end
      if (walk_md_beat_index == 0 && walk_log && md.data[7:0] inside {MD_LEVEL_CHANGE, MD_LEVEL_DELETE}) begin
        walk_log_seq.push_back(md.data[127:64]);
        walk_log_cycle.push_back(cycle);
      end
      walk_md_beat_index = md.last ? 0 : walk_md_beat_index + 1;
    end

  // the take of an admin command on the journal port, by its op
  int jnl_probe_op = -1;
  longint unsigned jnl_probe_at = 0;
  longint unsigned jnl_probe_seq = 0;
  int jnl_probe_beat = 0;
  longint unsigned jnl_probe_word = 0;
  always @(posedge clk)
    if (jnl.valid && jnl.ready) begin
      if (jnl_probe_beat == 0 && jnl.data[3:0] == KIND_ADMIN) jnl_probe_word = jnl.data[127:64];
      else if (jnl_probe_beat == 0) jnl_probe_word = 0;
      if (jnl_probe_beat == 1 && jnl_probe_word != 0 && jnl_probe_op >= 0 && jnl_probe_at == 0 &&
          jnl.data[239:232] == 8'(jnl_probe_op)) begin
        jnl_probe_at = cycle;
        jnl_probe_seq = jnl_probe_word;
      end
      jnl_probe_beat = jnl.last ? 0 : jnl_probe_beat + 1;
    end

  // the two acks of a mass cancel, found among the reports seen so far (on `port`, or any port when negative)
  task automatic wait_mass_ack(int participant, bit done, output longint unsigned at,
                               output longint unsigned seq, output longint unsigned qty, input int port = -1);
    int next;
    next = 0;
    at = 0;
    while (at == 0) begin
      while (next < scoreboard.all_reports.size()) begin
        report_wire_t r;
        int seen_port;
        r = scoreboard.all_reports[next].image;
        seen_port = scoreboard.all_reports[next].port;
        next++;
        if (r.rpt_type == RPT_MASS_ACK && r.participant == 16'(participant) && r.done == done &&
            (port < 0 || seen_port == port)) begin
          at = cycle;
          seq = r.seq;
          qty = r.qty;
        end
      end
      if (at == 0) @(posedge clk);
    end
  endtask

  // the k-th order of a resting book out of reach of the random mix, which trades within twelve ticks of 0;
  // twenty prices a side keep the levels well below the level store of either build
  function automatic msg_bits_t far_order(int participant, int instrument, int k, int prices = 200);
    return new_order(k % 2 == 0 ? SIDE_BUY : SIDE_SELL, participant, instrument,
                     k % 2 == 0 ? -100 - (k / 2) % prices : 100 + (k / 2) % prices, 1 + k % 7);
  endfunction

  function automatic void print_walk_records();
    $display("mass rate: %0d walker level records over %0d cycles, %0.3f cycles a record", walk_probe_records,
             walk_probe_last - walk_probe_first, walk_probe_records < 2 ? 0.0 :
             real'(walk_probe_last - walk_probe_first) / real'(walk_probe_records - 1));
  endfunction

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
    for (int k = 0; k < resting; k++) send(0, far_order(walker, k % instruments, k));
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
    other_rate = records_at_done == records_at_take ? 0.0 :
        real'(done_at - take_at) / real'(records_at_done - records_at_take);
    $display("mass rate: %0d orders cancelled in %0d cycles between the acks, %0.3f cycles an order (limit 4)",
             count, done_at - take_at, walk_rate);
    print_walk_records();
    $display("mass rate: %0d other messages sequenced meanwhile, %0.3f cycles a message (limit 8)",
             records_at_done - records_at_take, other_rate);
    if (count < resting / 2) fail($sformatf("the walk cancelled only %0d of %0d orders", count, resting));
    if (walk_rate > 4.0) fail($sformatf("walker at %0.3f cycles an order beside the mix, above 4", walk_rate));
    if (other_rate > 8.0 || other_rate == 0.0)
      fail($sformatf("other messages at %0.3f cycles a message during the walk, above 8", other_rate));
  endtask

  // The rate of walk `seq` on an idle engine from its logged level records, from the first to the last, judged
  // against the limit of a walk alone. The first and last record's cycles are returned for the latency.
  function automatic void judge_logged_walk(string name, longint unsigned seq, longint unsigned count, int resting,
                                            output longint unsigned first, output longint unsigned last);
    longint unsigned records;
    longint unsigned others;
    longint unsigned gap;
    longint unsigned gap_record;
    real walk_rate;
    records = 0;
    others = 0;
    first = 0;
    last = 0;
    gap = 0;
    gap_record = 0;
    foreach (walk_log_seq[k]) begin
      if (walk_log_seq[k] != seq) begin
        others++;
      end else begin
        if (records == 0) first = walk_log_cycle[k];
        else if (walk_log_cycle[k] - last > gap) begin
          gap = walk_log_cycle[k] - last;
          gap_record = records;
        end
        last = walk_log_cycle[k];
        records++;
      end
    end
    walk_rate = records < 2 ? 0.0 : real'(last - first) / real'(records - 1);
    $display("mass rate: %s seq %0d, %0d walker level records, %0d cycles from the first to the last, %0.3f cycles an order (limit 2)",
             name, seq, records, last - first, walk_rate);
    $display("mass rate: largest gap %0d cycles, ahead of record %0d", gap, gap_record);
    if (count != resting) fail($sformatf("the walk cancelled %0d of %0d orders", count, resting));
    if (records != count) fail($sformatf("%0d walker level records for %0d orders cancelled", records, count));
    if (others != 0) fail($sformatf("%0d level records of other causes during the walk alone", others));
    if (records < 2) fail("fewer than two walker level records, so no rate");
    else if (walk_rate > 2.0) fail($sformatf("%s alone at %0.3f cycles an order, above 2", name, walk_rate));
  endfunction

  // A walk of `resting` orders on an idle engine. Its rate is taken from the walker's level records on the
  // market data port, from the first to the last, and the time between its two acks at the port is printed
  // beside it as latency. A participant mass cancel has its acks at the participant's home. A disconnect walks
  // the chains of the four participants homed on the port; the link returns before the marker is taken, so
  // both acks reach that port.
  task automatic test_mass_alone(bit disconnect);
    int resting;
    int instruments;
    int port;
    int walker;
    longint unsigned take_at;
    longint unsigned done_at;
    longint unsigned seq;
    longint unsigned count;
    longint unsigned unused;
    longint unsigned first;
    longint unsigned last;
    real latency;
    resting = 5000;
    void'($value$plusargs("resting=%d", resting));
    instruments = 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS;
    scoreboard.keep_reports = 1;
    port = disconnect ? 1 % NG : 0;
    walker = 4 * NG;
    setup(instruments, 4);
    if (!disconnect) admin(ADMIN_PART_CONFIG, 0, walker, 0, 0, 0, 1);
    set_hold_w(1000);
    for (int k = 0; k < resting; k++)
      send(port, far_order(disconnect ? port + NG * (k % 4) : walker, k % instruments, k, 20));
    wait_sent();
    drain();
    $display("note: %0d orders resting on port %0d", model.live_orders(), port);

    walk_log = 1;
    if (disconnect) begin
      scoreboard.lossy_port[port] = 1;
      link_ctl[port] <= 1'b0;
      repeat (64) @(posedge clk);
      link_ctl[port] <= 1'b1;
      walker = 0;
    end else begin
      send(port, mass_cancel(walker));
    end
    wait_mass_ack(walker, 0, take_at, seq, unused, port);
    wait_mass_ack(walker, 1, done_at, unused, count, port);
    drain();
    walk_log = 0;

    judge_logged_walk(disconnect ? "disconnect" : "mass cancel", seq, count, resting, first, last);
    latency = count == 0 ? 0.0 : real'(done_at - take_at) / real'(count);
    $display("mass latency: %0d orders cancelled, %0d cycles from the take ack to the closing ack (%0.3f cycles an order), first record %0d cycles after the take ack, closing ack %0d cycles after the last record",
             count, done_at - take_at, latency, first - take_at, done_at - last);
  endtask

  // INSTR_CANCEL of an instrument holding `resting` orders of participants on every port, beside the
  // throughput mix on the other instruments, timed from its journal record to its last level record. With
  // +one_gateway=1 the orders all belong to one participant homed on port 1, whose report stream carries every
  // unsolicited cancel. With +idle=1 there is no mix, and the rate is judged as a participant walk alone.
  task automatic test_mass_instr();
    int resting;
    int instruments;
    int target;
    int one_gateway;
    int idle;
    longint unsigned messages;
    longint unsigned warmup;
    longint unsigned take_at;
    longint unsigned done_at;
    longint unsigned records_at_take;
    longint unsigned records_at_done;
    longint unsigned count;
    longint unsigned last_report;
    int next;
    longint unsigned first;
    longint unsigned last;
    real walk_rate;
    real other_rate;
    resting = 5000;
    messages = 16000;
    one_gateway = 0;
    idle = 0;
    void'($value$plusargs("resting=%d", resting));
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("one_gateway=%d", one_gateway));
    void'($value$plusargs("idle=%d", idle));
    instruments = 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS;
    target = instruments - 1;
    scoreboard.keep_reports = 1;
    setup(instruments, 4);
    for (int p = 0; p < NG; p++) admin(ADMIN_PART_CONFIG, 0, 4 * NG + p, 0, 0, 0, (p << 4) | 1);
    set_hold_w(500);
    for (int k = 0; k < resting; k++) begin
      int port;
      port = one_gateway ? 1 % NG : k % NG;
      send(port, far_order(4 * NG + port, target, k));
    end
    wait_sent();
    drain();
    $display("note: %0d orders resting on instrument %0d, %s", model.live_orders(), target,
             one_gateway ? $sformatf("all of participant %0d on port %0d", 4 * NG + 1 % NG, 1 % NG) :
                           "spread over every port");

    // the mix runs on every instrument below the target
    if (!idle) begin
      run_random(messages, target, 0, 100);
      traffic.cancel_percent = 20;
      traffic.replace_percent = 10;
      traffic.mass_percent = 0;
      traffic.live_cap = NUM_ORDERS / 4;
      warmup = jnl_out.records + messages / 4;
      while (jnl_out.records < warmup) @(posedge clk);
    end
    walk_log = idle;
    jnl_probe_op = ADMIN_INSTR_CANCEL;
    admin(ADMIN_INSTR_CANCEL, target);
    while (jnl_probe_at == 0) @(posedge clk);
    take_at = jnl_probe_at;
    records_at_take = jnl_out.records;
    walk_probe_seq = jnl_probe_seq;

    // its level records and cancel reports, counted as they arrive
    count = 0;
    last_report = 0;
    next = 0;
    records_at_done = 0;
    while ((count < resting || walk_probe_records < resting) && cycle < take_at + 40 * resting) begin
      while (next < scoreboard.all_reports.size()) begin
        report_wire_t r;
        r = scoreboard.all_reports[next].image;
        next++;
        if (r.rpt_type == RPT_UNSOLICITED && r.reason == RSN_INSTR_CANCEL && r.seq == jnl_probe_seq) begin
          count++;
          last_report = cycle;
        end
      end
      if (walk_probe_records == resting && records_at_done == 0) begin
        records_at_done = jnl_out.records;
        if (!idle && drivers[0].source_left == 0) fail("the mix ran out before the cancel ended, so the rates are not beside it");
      end
      @(posedge clk);
    end
    done_at = walk_probe_last;
    if (records_at_done == 0) records_at_done = jnl_out.records;
    wait_sent();
    drain();
    walk_log = 0;
    $display("mass rate: %0d cancel reports, the last %0d cycles after the journal record", count,
             last_report - take_at);
    if (count != resting || walk_probe_records != resting)
      fail($sformatf("INSTR_CANCEL sent %0d cancel reports and %0d level records for %0d orders", count,
                     walk_probe_records, resting));

    if (idle) begin
      judge_logged_walk("INSTR_CANCEL", jnl_probe_seq, count, resting, first, last);
      $display("mass latency: %0d cycles from the journal record to the last level record (%0.3f cycles an order), first record %0d cycles after the journal record",
               last - take_at, count == 0 ? 0.0 : real'(last - take_at) / real'(count), first - take_at);
      return;
    end

    walk_rate = walk_probe_records == 0 ? 0.0 : real'(done_at - take_at) / real'(walk_probe_records);
    other_rate = records_at_done == records_at_take ? 0.0 :
        real'(done_at - take_at) / real'(records_at_done - records_at_take);
    $display("mass rate: INSTR_CANCEL seq %0d, %0d level records in %0d cycles from its journal record to its last level record, %0.3f cycles an order (limit 4)",
             jnl_probe_seq, walk_probe_records, done_at - take_at, walk_rate);
    print_walk_records();
    $display("mass rate: %0d other messages sequenced meanwhile, %0.3f cycles a message (limit 8)",
             records_at_done - records_at_take, other_rate);
    if (walk_rate > 4.0) fail($sformatf("INSTR_CANCEL at %0.3f cycles an order beside the mix, above 4", walk_rate));
    if (other_rate > 8.0 || other_rate == 0.0)
      fail($sformatf("other messages at %0.3f cycles a message during INSTR_CANCEL, above 8", other_rate));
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

  // Random traffic, then the store filled with one participant's orders in instrument 0 and a few of its orders
  // in instrument 1 at the end of its chain. A scope-one mass cancel of instrument 1 steps over the whole chain
  // before its first cancel, with no output for that time, and the drain must still wait for its closing ack.
  task automatic test_mass_chain();
    longint unsigned messages;
    int instruments;
    int walker;
    int resting;
    int tail;
    longint unsigned take_at;
    longint unsigned done_at;
    longint unsigned seq;
    longint unsigned count;
    longint unsigned unused;
    messages = 600;
    tail = 8;
    void'($value$plusargs("messages=%d", messages));
    instruments = NUM_INSTRUMENTS >= 2 ? 2 : NUM_INSTRUMENTS;
    walker = 4 * NG;
    setup(instruments, 4);
    admin(ADMIN_PART_CONFIG, 0, walker, 0, 0, 0, 1);
    set_hold_w(1000);
    run_random(messages, instruments, 20, 70);
    wait_sent();
    drain();

    traffic.mass_percent = 0;
    resting = NUM_ORDERS - model.live_orders() - tail;
    void'($value$plusargs("resting=%d", resting));
    for (int k = 0; k < resting; k++) send(0, far_order(walker, 0, k, 100));
    for (int k = 0; k < tail; k++) send(0, far_order(walker, instruments - 1, k, 100));
    wait_sent();
    drain();
    $display("note: %0d orders resting, %0d of them in participant %0d's chain", model.live_orders(),
             resting + tail, walker);

    scoreboard.keep_reports = 1;
    send(0, mass_cancel(walker, instruments - 1, SCOPE_PART_INSTR));
    wait_mass_ack(walker, 0, take_at, seq, unused);
    walk_probe_seq = seq;
    wait_mass_ack(walker, 1, done_at, unused, count);
    drain();
    $display("mass chain: seq %0d cancelled %0d orders, first level record %0d cycles after the take ack, closing ack after %0d",
             seq, count, walk_probe_first - take_at, done_at - take_at);
    if (walk_probe_records == 0 || walk_probe_first - take_at <= 400)
      fail("the walk was not silent for longer than the drain's quiet time, so the wait for its closing ack went untried");
    foreach (model.orders[index])
      if (model.orders[index].participant == walker && model.orders[index].instrument == instruments - 1)
        fail($sformatf("order %0h of instrument %0d rests after the mass cancel", model.orders[index].handle,
                       instruments - 1));
  endtask
