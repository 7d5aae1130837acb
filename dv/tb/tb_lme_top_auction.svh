  // first beat of every auction record, as the market-data port shows it
  longint unsigned auction_beat_cycle[$];
  int auction_beat_instrument[$];
  int md_beat_index = 0;
  always @(posedge clk)
    if (!sys.rst_n) md_beat_index = 0;
    else if (md.valid && md.ready) begin
      if (md_beat_index == 0 && md.data[7:0] == MD_AUCTION) begin
        auction_beat_cycle.push_back(cycle);
        auction_beat_instrument.push_back(int'(md.data[31:16]));
      end
      md_beat_index = md.last ? 0 : md_beat_index + 1;
    end

  // counter 6 and the clock cycle of its address handshake; the counter is sampled at that cycle or later
  task automatic read_core_cycle(output longint unsigned value, output longint unsigned at);
    host.set_pin(PIN_ARVALID, 1'b1);
    host.set_read(REG_COUNTER + 16'(8 * 6));
    host.set_pin(PIN_RREADY, 1'b1);
    do @(posedge clk); while (!axil.arready);
    at = cycle;
    host.set_pin(PIN_ARVALID, 1'b0);
    while (!axil.rvalid) @(posedge clk);
    value = longint'(axil.rdata);
    if (axil.rresp != 2'b00) fail("read of counter 6 answered an error");
    @(posedge clk);
    host.set_pin(PIN_RREADY, 1'b0);
  endtask

  function automatic void rest(int participant, int instrument, int side, longint price, int qty);
    send(participant % NG, new_order(side, participant, instrument, price, qty));
  endfunction

  // a phase step that uncrosses, timed from the take of the command to the first beat of its auction record
  task automatic uncross_timed(int instrument, int to, bit timed = 1);
    longint unsigned start_core;
    longint unsigned start_clock;
    longint unsigned end_core;
    longint unsigned end_clock;
    longint unsigned take_clock;
    longint unsigned beat;
    longint unsigned limit;
    longint unsigned waited;
    int seen_before;
    int found;
    lme_model::ref_uncross u;
    seen_before = model.uncrosses.size();
    auction_beat_cycle.delete();
    auction_beat_instrument.delete();
    read_core_cycle(start_core, start_clock);
    admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, to);
    waited = 0;
    while (model.uncrosses.size() == seen_before && waited < 10_000) begin
      @(posedge clk);
      waited++;
    end
    if (model.uncrosses.size() == seen_before) begin
      fail($sformatf("instrument %0d: the phase command was not journaled", instrument));
      return;
    end
    u = model.uncrosses[seen_before];
    found = -1;
    while (found < 0 && waited < 10_000 + 40 * u.levels) begin
      foreach (auction_beat_instrument[i])
        if (found < 0 && auction_beat_instrument[i] == instrument) found = i;
      @(posedge clk);
      waited++;
    end
    if (found < 0) begin
      fail($sformatf("instrument %0d: no auction record %0d cycles after the phase command", instrument, waited));
      return;
    end
    if (!timed) return;
    beat = auction_beat_cycle[found];
    read_core_cycle(end_core, end_clock);
    if (u.core_cycle < start_core) begin
      fail("the phase command was taken before counter 6 was read");
      return;
    end

    // the core never advances faster than the clock, so the take came at this cycle or later
    take_clock = start_clock + (u.core_cycle - start_core);
    limit = 200 + 2 * longint'(u.levels);
    $display("uncross: instrument %0d, %0d occupied levels, %0d cycles from the take of the phase command to the first beat of the auction record (limit %0d)%s",
             instrument, u.levels, beat - take_clock, limit,
             end_core - start_core == end_clock - start_clock ? "" :
             $sformatf(", an upper bound: the core was held for %0d cycles", (end_clock - start_clock) - (end_core - start_core)));
    if (beat - take_clock > limit)
      fail($sformatf("uncross of %0d levels took %0d cycles, limit %0d", u.levels, beat - take_clock, limit));
  endtask

  // the auction the model worked out must be the one computed by hand
  function automatic void expect_auction(longint price, longint unsigned volume, longint unsigned imbalance,
                                         int side);
    lme_model::ref_uncross u;
    if (model.uncrosses.size() == 0) begin
      fail("no uncross in the model");
      return;
    end
    u = model.uncrosses[model.uncrosses.size()-1];
    if (u.price != price || u.volume != volume || u.imbalance != imbalance || u.imbalance_side != side)
      fail($sformatf("instrument %0d: auction at %0d volume %0d imbalance %0d side %0d, worked out %0d, %0d, %0d, %0d",
                     u.instrument, u.price, u.volume, u.imbalance, u.imbalance_side, price, volume, imbalance, side));
  endfunction

  // opening on instrument 0, closing on instrument 1, both from a fresh call book
  task automatic call_books(bit start);
    if (start) begin
      admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
      admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CONTINUOUS);
      admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CLOSING);
    end else begin
      wait_sent();
      drain();
      uncross_timed(0, PHASE_CONTINUOUS, 0);
      uncross_timed(1, PHASE_CLOSED, 0);
      drain();
      admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    end
  endtask

  // both books get the same orders, so both auctions must agree with the worked-out figures
  function automatic void both(int participant, int side, longint price, int qty);
    rest(participant, 0, side, price, qty);
    rest(participant, 1, side, price, qty);
  endfunction

  task automatic expect_both(longint price, longint unsigned volume, longint unsigned imbalance, int side);
    lme_model::ref_uncross u;
    if (model.uncrosses.size() < 2) begin
      fail("fewer than two uncrosses in the model");
      return;
    end
    u = model.uncrosses.pop_back();
    expect_auction(price, volume, imbalance, side);
    model.uncrosses.push_back(u);
    expect_auction(price, volume, imbalance, side);
  endtask

  // each rule of the price choice decides one round against the rules below it
  task automatic test_auction_rules();
    setup(2, 4, PHASE_CLOSED);
    set_hold_w(200);

    // volume: V(5) = 10 beats V(1) = V(2) = 3 nearer the reference
    call_books(1);
    both(0, SIDE_BUY, 5, 4);
    both(1, SIDE_BUY, 5, 6);
    both(2, SIDE_BUY, 2, 3);
    both(3, SIDE_SELL, 1, 3);
    both(4, SIDE_SELL, 5, 10);
    call_books(0);
    expect_both(5, 10, 3, 1);

    // imbalance: V is 10 at 1, 4, 6 and 7, with imbalance 10, 10, 2 and 3
    call_books(1);
    both(0, SIDE_SELL, 1, 10);
    both(1, SIDE_SELL, 6, 2);
    both(2, SIDE_SELL, 7, 1);
    both(3, SIDE_BUY, 4, 10);
    both(4, SIDE_BUY, 7, 6);
    both(5, SIDE_BUY, 7, 4);
    call_books(0);
    expect_both(6, 10, 2, 1);

    // distance: V 4 and imbalance 2 at -5 and 3, 3 is nearer 0
    call_books(1);
    both(0, SIDE_SELL, -5, 4);
    both(1, SIDE_SELL, 4, 3);
    both(2, SIDE_BUY, 3, 6);
    call_books(0);
    expect_both(3, 4, 2, 0);

    // lower price: -2 and 2 tie on every other rule
    call_books(1);
    both(0, SIDE_BUY, 2, 3);
    both(1, SIDE_BUY, 2, 2);
    both(2, SIDE_SELL, -2, 5);
    call_books(0);
    expect_both(-2, 5, 0, 0);

    // distance to a reference of 64: 66 beats 58
    admin(ADMIN_INSTR_REF, 0, 0, 64);
    admin(ADMIN_INSTR_REF, 1, 0, 64);
    call_books(1);
    both(0, SIDE_BUY, 66, 5);
    both(1, SIDE_SELL, 58, 5);
    call_books(0);
    expect_both(66, 5, 0, 0);

    // volume past 32 bits: V(0) and V(1) are 2 * 0xFFFFFFFF with one imbalance, and 0 is the reference
    admin(ADMIN_INSTR_REF, 0, 0, 0);
    admin(ADMIN_INSTR_REF, 1, 0, 0);
    call_books(1);
    for (int k = 0; k < 3; k++) both(k, SIDE_BUY, 3 - k, int'(32'hF000_0000));
    both(3, SIDE_SELL, -1, int'(32'hFFFF_FFFF));
    both(4, SIDE_SELL, 0, int'(32'hFFFF_FFFF));
    call_books(0);
    expect_both(0, 64'h1_FFFF_FFFE, 64'hD000_0002, 0);
  endtask

  // every order of one side at the auction price: that side fills whole, the other is cut in time order
  task automatic test_auction_one_side();
    setup(2, 4, PHASE_CLOSED);
    set_hold_w(200);
    call_books(1);
    for (int k = 0; k < 3; k++) both(k, SIDE_BUY, 10, 4 + k);
    both(3, SIDE_SELL, 8, 5);
    both(4, SIDE_SELL, 9, 4);
    both(5, SIDE_SELL, 10, 3);
    both(6, SIDE_SELL, 10, 5);
    call_books(0);
    expect_both(10, 15, 2, 1);
    call_books(1);
    for (int k = 0; k < 3; k++) both(k, SIDE_SELL, -10, 4 + k);
    both(3, SIDE_BUY, -8, 5);
    both(4, SIDE_BUY, -9, 4);
    both(5, SIDE_BUY, -10, 3);
    both(6, SIDE_BUY, -10, 5);
    call_books(0);
    expect_both(-10, 15, 2, 0);
  endtask

  function automatic msg_bits_t market_order(int side, int participant, int instrument, int qty, int tif);
    return order_image(MSG_NEW, 8'(side), ORD_MARKET, 8'(tif), 16'(participant), 16'(instrument), 64'(cycle), 0,
                       32'(qty), 0, 0, 0, 0);
  endfunction

  // market orders rest at their protection limit in a call and stay limit orders after it
  task automatic test_auction_market();
    setup(2, 4, PHASE_CLOSED);
    set_hold_w(200);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 3, 0);
    admin(ADMIN_INSTR_PROTECT, 1, 0, 0, 100_000, 0);
    call_books(1);

    // protection 3 around 0: buys 8@3 and 2@-1, sells 4@-3 and 3@1
    send(0, market_order(SIDE_BUY, 0, 0, 8, TIF_IOC));
    send(1, market_order(SIDE_SELL, 1, 0, 4, TIF_FOK));
    rest(2, 0, SIDE_BUY, -1, 2);
    rest(3, 0, SIDE_SELL, 1, 3);
    send(4 % NG, new_order(SIDE_BUY, 4, 0, 5, 1, TIF_IOC));
    send(5 % NG, new_order(SIDE_SELL, 5, 0, -5, 1, TIF_FOK));

    // protection past the ladder: clipped to its two ends
    send(0, market_order(SIDE_BUY, 0, 1, 3, TIF_FOK));
    send(1, market_order(SIDE_SELL, 1, 1, 2, TIF_IOC));
    wait_sent();
    drain();
    uncross_timed(0, PHASE_CONTINUOUS, 0);
    expect_auction(1, 7, 1, 0);
    uncross_timed(1, PHASE_CLOSED, 0);
    expect_auction(LADDER_TICKS / 2 - 1, 2, 1, 0);
    drain();

    // the market buy's remainder is a limit order at 3: a sell at 2 fills at 3
    rest(6, 0, SIDE_SELL, 2, 1);
    send(7 % NG, market_order(SIDE_SELL, 7, 0, 2, TIF_IOC));
  endtask

  // a book of `levels` occupied levels split between the sides, bids from `spread` down and asks from -`spread`
  // up, so it crosses over 2 * `spread` + 1 prices, or over the whole ladder when every position is taken
  task automatic build_levels(int instrument, int levels, int first_participant, int spread = 1);
    int bids;
    int asks;
    longint bid_top;
    longint ask_bottom;
    bids = (levels + 1) / 2;
    asks = levels / 2;
    bid_top = -LADDER_TICKS / 2 + bids - 1;
    if (bid_top < spread) bid_top = spread;
    if (bid_top > LADDER_TICKS / 2 - 1) bid_top = LADDER_TICKS / 2 - 1;
    ask_bottom = LADDER_TICKS / 2 - asks;
    if (ask_bottom > -spread) ask_bottom = -spread;
    if (ask_bottom < -LADDER_TICKS / 2) ask_bottom = -LADDER_TICKS / 2;
    for (int k = 0; k < bids; k++)
      rest(first_participant + k % (2 * NG), instrument, SIDE_BUY, bid_top - k, 1 + k % 3);
    for (int k = 0; k < asks; k++)
      rest(first_participant + (k + 1) % (2 * NG), instrument, SIDE_SELL, ask_bottom + k, 1 + k % 4);
    wait_sent();
    drain();
    $display("note: instrument %0d holds %0d bid and %0d ask levels", instrument, model.instr[instrument].bids.num(),
             model.instr[instrument].asks.num());
  endtask

  function automatic int levels_arg(int fallback);
    int levels;
    levels = fallback;
    void'($value$plusargs("levels=%d", levels));
    if (levels > 2 * LADDER_TICKS) levels = 2 * LADDER_TICKS;
    return levels;
  endfunction

  // the uncross target on a book of +levels occupied levels with nothing else running: the opening with the book
  // crossed over three prices, the closing with every level in the crossed range
  task automatic test_auction_levels();
    int levels;
    levels = levels_arg(100);
    setup(1, 4, PHASE_PRE_OPEN);
    set_hold_w(0);
    build_levels(0, levels, 0);
    uncross_timed(0, PHASE_CONTINUOUS);
    drain();
    admin(ADMIN_INSTR_CANCEL, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    build_levels(0, levels, 0, levels / 4);
    uncross_timed(0, PHASE_CLOSED);
  endtask

  // cancels and a replace of the call book's orders taken while the uncross runs wait for it
  task automatic test_auction_cancel();
    logic [31:0] best_bid;
    logic [31:0] best_ask;
    logic [31:0] deep_bid;
    logic [31:0] deep_ask;
    longint unsigned phase_seq;
    longint unsigned cancel_core;
    int levels;
    levels = levels_arg(300);
    setup(1, 4, PHASE_PRE_OPEN);
    set_hold_w(0);
    build_levels(0, levels, 2);
    send(0, new_order(SIDE_BUY, 0, 0, 3, 2, TIF_DAY, 0, 'hA000));
    send(1 % NG, new_order(SIDE_SELL, 1, 0, -3, 2, TIF_DAY, 0, 'hA001));
    send(0, new_order(SIDE_BUY, 0, 0, -20, 2, TIF_DAY, 0, 'hA002));
    send(1 % NG, new_order(SIDE_SELL, 1, 0, 20, 2, TIF_DAY, 0, 'hA003));
    handle_by_clord('hA000, best_bid);
    handle_by_clord('hA001, best_ask);
    handle_by_clord('hA002, deep_bid);
    handle_by_clord('hA003, deep_ask);
    drain();
    phase_seq = model.next_seq;

    // the cancels leave once the command is journaled, so they are taken while the uncross runs
    fork
      uncross_timed(0, PHASE_CONTINUOUS);
      begin
        while (model.next_seq <= phase_seq) @(posedge clk);
        send(0, cancel_order(0, 0, best_bid));
        send(1 % NG, cancel_order(1, 0, best_ask));
        send(0, cancel_order(0, 0, deep_bid));
        send(1 % NG, replace_order(1, 0, deep_ask, -5, 3));
        send(0, new_order(SIDE_BUY, 0, 0, 4, 1));
        while (model.next_seq <= phase_seq + 1) @(posedge clk);
        cancel_core = model.last_core_cycle;
      end
    join
    if (model.uncrosses.size() > 0)
      $display("note: the first cancel was taken %0d core cycles after the phase command",
               cancel_core - model.uncrosses[0].core_cycle);
  endtask

  // the uncross of one instrument while random traffic runs on the others, timed
  task automatic test_auction_busy();
    int instruments;
    int levels;
    int messages;
    instruments = NUM_INSTRUMENTS >= 8 ? 8 : NUM_INSTRUMENTS;
    levels = levels_arg(300);
    messages = 4000;
    void'($value$plusargs("messages=%d", messages));
    setup(instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    set_hold_w(200);
    admin(ADMIN_INSTR_PHASE, instruments - 1, 0, 0, 0, 0, PHASE_HALTED);
    admin(ADMIN_INSTR_PHASE, instruments - 1, 0, 0, 0, 0, PHASE_PRE_OPEN);
    build_levels(instruments - 1, levels, 0);

    // the last instrument is left out of the traffic
    run_random(messages, instruments - 1, 0, 100);
    traffic.mass_percent = 0;
    repeat (messages / 4) @(posedge clk);
    uncross_timed(instruments - 1, PHASE_CONTINUOUS);
    wait_sent();
  endtask

  // the closing uncross, then the expiry of every order left
  task automatic test_auction_close();
    logic [31:0] handle;
    setup(2, 4);
    set_hold_w(200);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 4, 0);
    rest(0, 0, SIDE_BUY, -6, 5);
    rest(1, 0, SIDE_BUY, -2, 3);
    rest(2, 0, SIDE_SELL, 2, 4);
    rest(3, 0, SIDE_SELL, 7, 6);
    send(4 % NG, new_order(SIDE_SELL, 4, 0, 9, 2, TIF_DAY, 0, 'hA100));
    rest(5, 1, SIDE_BUY, 1, 2);
    wait_sent();
    drain();
    handle_by_clord('hA100, handle);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    drain();

    // buys 4@4 (market), 6@3 and 3@-2; sells 4@2, 2@-1 and 6@7: V(2) = 6 with 4 buys in surplus
    send(6 % NG, market_order(SIDE_BUY, 6, 0, 4, TIF_IOC));
    rest(7, 0, SIDE_BUY, 3, 6);
    rest(8, 0, SIDE_SELL, -1, 2);
    wait_sent();
    drain();
    uncross_timed(0, PHASE_CLOSED);
    expect_auction(2, 6, 4, 0);
    drain();

    // nothing is left, and the closed instrument refuses orders and cancels
    if (model.instr[0].bids.num() + model.instr[0].asks.num() != 0) fail("orders left after the closing uncross");
    send(4 % NG, cancel_order(4, 0, handle));
    rest(0, 0, SIDE_BUY, 1, 1);
    wait_sent();
    drain();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    rest(0, 0, SIDE_BUY, 1, 1);
    rest(1, 0, SIDE_SELL, 1, 1);
    wait_sent();
    drain();
    uncross_timed(0, PHASE_CONTINUOUS);
    expect_auction(1, 1, 0, 0);
  endtask

  // volume 0 at the reference price: empty book, one side only, and a book that does not cross
  task automatic test_auction_empty();
    setup(2, 4, PHASE_CLOSED);
    set_hold_w(200);
    call_books(1);
    call_books(0);
    expect_both(0, 0, 0, 0);
    admin(ADMIN_INSTR_REF, 0, 0, 64);
    admin(ADMIN_INSTR_REF, 1, 0, 64);
    call_books(1);
    both(0, SIDE_BUY, 60, 5);
    both(1, SIDE_BUY, 62, 5);
    call_books(0);
    expect_both(64, 0, 0, 0);
    call_books(1);
    both(0, SIDE_BUY, 60, 5);
    both(1, SIDE_SELL, 61, 5);
    both(2, SIDE_SELL, 70, 1);
    call_books(0);
    expect_both(64, 0, 0, 0);
  endtask

  // a reset while the uncross runs, an access in the first cycle after it, then a normal auction
  task automatic test_auction_reset();
    int levels;
    int seen_before;
    levels = levels_arg(400);
    setup(1, 4, PHASE_PRE_OPEN);
    set_hold_w(0);
    build_levels(0, levels, 0, levels / 4);
    seen_before = model.uncrosses.size();
    auction_beat_cycle.delete();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    while (model.uncrosses.size() == seen_before) @(posedge clk);
    repeat ($urandom_range(0, levels)) @(posedge clk);
    $display("note: reset at cycle %0d, %0d auction records seen", cycle, auction_beat_cycle.size());
    reset_enter();
    test_first_access();
    setup(1, 4, PHASE_PRE_OPEN);
    set_hold_w(0);
    build_levels(0, 20, 0);
    uncross_timed(0, PHASE_CONTINUOUS);
  endtask

  // phase changes through the call phases on random instruments while the random traffic runs
  task automatic walk_phases(int instruments);
    int phase[];
    bit busy;
    int fills;
    phase = new[instruments];
    foreach (phase[i]) begin
      phase[i] = PHASE_CONTINUOUS;
      admin(ADMIN_INSTR_PROTECT, i, 0, 0, 2, 0);
    end
    do begin
      int i;
      int next;
      repeat ($urandom_range(20, 200)) @(posedge clk);
      i = $urandom_range(instruments - 1);
      case (phase[i])
        PHASE_CONTINUOUS: next = $urandom_range(3) == 0 ? PHASE_HALTED : PHASE_CLOSING;
        PHASE_HALTED: next = PHASE_PRE_OPEN;
        PHASE_CLOSING: next = PHASE_CLOSED;
        PHASE_CLOSED: next = PHASE_PRE_OPEN;
        default: next = PHASE_CONTINUOUS;
      endcase
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, next);
      phase[i] = next;
      busy = 0;
      foreach (drivers[p]) if (!drivers[p].idle()) busy = 1;
    end while (busy);
    fills = 0;
    foreach (model.uncrosses[k]) fills += model.uncrosses[k].fills;
    $display("note: %0d uncrosses with %0d fills during the random traffic", model.uncrosses.size(), fills);
  endtask
