  // stop orders, each case on a model of its own made by start_model: participants 0 to 3 on ports 0 to 3,
  // instrument 1 in lots of 2, a ladder of 512 ticks around 0

  function automatic msg_bits_t stop_order(int participant, int instrument, int side, int ord_type, longint price,
                                           longint trigger, int qty, longint clord, int stp = 0);
    return stop_image(8'(side), 8'(ord_type), 16'(participant), 16'(instrument), 64'(clord), 64'(price),
                      64'(trigger), 32'(qty), 16'(stp));
  endfunction

  function automatic msg_bits_t stop_replace(int participant, int instrument, longint order_clord, int ord_type,
                                             longint price, longint trigger, int qty, longint clord);
    return stop_replace_image(8'(ord_type), 16'(participant), 16'(instrument), 64'(clord), 64'(price), 64'(trigger),
                              32'(qty), handles[order_clord]);
  endfunction

  // a report as report_text gives it, then its price; a TRIGGERED report also shows its event index
  function automatic string stop_text(ref_report x);
    string text;
    text = report_text(x);
    if (x.image.rpt_type == RPT_TRIGGERED) text = $sformatf("%0d trig#%0d %0d/%0d", x.image.clord_id,
                                                            x.image.event_index, x.image.qty, x.image.leaves);
    return $sformatf("%s @%0d", text, $signed(x.image.price));
  endfunction

  // The reports of each message carry its sequence number and late flag, go to the home of their participant,
  // and count their event index on from 0 across the whole cascade. The last message is the last cause.
  function automatic void expect_stops(string name, string want);
    string seen;
    longint unsigned cause;
    int event_index;
    bit late;
    cause = 0;
    event_index = 0;
    seen = "";
    foreach (model.out_reports[i]) begin
      ref_report x;
      x = model.out_reports[i];
      seen = {seen, i == 0 ? "" : ", ", stop_text(x)};
      if (x.image.rpt_type == RPT_ACK) handles[longint'(x.image.clord_id)] = x.image.handle;
      event_index = x.image.seq == cause ? event_index + 1 : 0;
      if (event_index == 0) late = x.image.late;
      checks++;
      if (x.image.seq < cause || x.image.seq >= seq || x.image.late != late || x.image.event_index != 32'(event_index) ||
          (x.image.rpt_type != RPT_MASS_ACK && x.port != int'(x.image.participant) % NG))
        fail($sformatf("%s: report %0d is %s, expected event %0d below seq %0d", name, i, x.describe(), event_index,
                       seq));
      cause = x.image.seq;
    end
    checks++;
    if (model.out_reports.size() > 0 && cause != seq - 1)
      fail($sformatf("%s: the last report's cause is %0d, expected %0d", name, cause, seq - 1));
    seen = {seen, " /"};
    foreach (model.out_md[i]) begin
      seen = {seen, i == 0 ? " " : ", ", md_text(model.out_md[i])};
      checks++;
      if (model.out_md[i].image.seq >= seq)
        fail($sformatf("%s: md record %s, expected a seq below %0d", name, model.out_md[i].describe(), seq));
    end
    checks++;
    if (seen != want) begin
      failures++;
      $display("ERROR: %s:\n  seen     %s\n  expected %s", name, seen, want);
    end
    model.out_reports.delete();
    model.out_md.delete();
    model.self_check();
  endfunction

  function automatic void expect_last(string name, int instrument, longint price);
    checks++;
    if (model.last_price(instrument) != price)
      fail($sformatf("%s: last price %0d, expected %0d", name, model.last_price(instrument), price));
  endfunction

  function automatic void instr_admin(int op, int instrument, longint price, int a = 0, int b = 0, int scope = 0);
    admin(op, instrument, 0, price, a, b, scope);
  endfunction

  // CRC-64/XZ one bit at a time over the image, byte 0 first, apart from the model's byte-wise CRC
  function automatic logic [63:0] crc_serial(logic [383:0] image, int bytes);
    logic [63:0] state;
    state = '1;
    for (int i = 0; i < 8 * bytes; i++) state = (state >> 1) ^ ((state[0] ^ image[i]) ? 64'hC96C_5795_D787_0F42 : 64'h0);
    return ~state;
  endfunction

  function automatic logic [383:0] plain_image(longint clord, int participant, int side, int stp, longint price,
                                               int qty, int leaves);
    logic [383:0] image;
    image = '0;
    image[31:0] = handles[clord];
    image[46:32] = 15'(participant);
    image[47] = side[0];
    image[63:48] = 16'(stp);
    image[127:64] = 64'(price);
    image[191:128] = 64'(clord);
    image[223:192] = 32'(qty);
    image[255:224] = 32'(leaves);
    return image;
  endfunction

  function automatic logic [383:0] instrument_image(int instrument, bit enable, int phase, longint last);
    logic [383:0] image;
    image = '0;
    image[0] = enable;
    image[3:1] = 3'(phase);
    image[31:16] = 16'(instrument);
    image[60:48] = 13'(LT / 2);
    image[191:128] = -64'(LT / 2);
    image[223:192] = 32'd1;
    image[255:224] = 32'd1;
    image[319:256] = 64'(last);
    return image;
  endfunction

  function automatic ref_order order_of(longint clord);
    return model.orders[int'(handles[clord] & ((32'd1 << ORDER_W) - 1))];
  endfunction

  function automatic void stop_cases();
    ref_order found[$];
    logic [63:0] hashes[int];
    logic [383:0] image;
    logic [63:0] want;
    jnl_beat_t third;

    // a buy stop and a sell stop limit triggered by fills, with a protection of 2 ticks
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    instr_admin(ADMIN_INSTR_PROTECT, 0, 0, 2, 0);
    enter(0, new_order(0, 0, SIDE_SELL, 12, 10, 0, 1));
    expect_stops("ask 12", "1 ack 10/10 @12 / add s12 10/1");
    enter(0, new_order(0, 0, SIDE_SELL, 11, 5, 0, 2));
    expect_stops("ask 11", "2 ack 5/5 @11 / add s11 5/1");
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 10, 4, 3));
    expect_stops("buy stop rests unpublished", "3 ack 4/4 @0 /");
    expect_count("stops resting", model.stop_count(0), 1);
    enter(2, new_order(2, 0, SIDE_SELL, 10, 3, 0, 4));
    expect_stops("ask 10", "4 ack 3/3 @10 / add s10 3/1");
    enter(3, new_order(3, 0, SIDE_BUY, 10, 2, 0, 5));
    expect_stops("fill at 10 triggers the buy stop, which buys up to 12",
                 {"5 ack 2/2 @10, 5 afill 2/0 @10, 4 fill 2/1 @10, 3 trig#3 4/4 @10, 3 afill 1/3 @10, ",
                  "4 fill 1/0 @10, 3 afill 3/0 @11, 2 fill 3/2 @11 / trade 10 2 1 1/1, trade 10 1 1 0/0, ",
                  "trade 11 3 1 2/1"});
    expect_last("after the buy stop", 0, 11);
    enter(1, new_order(1, 0, SIDE_BUY, 9, 6, 0, 6));
    expect_stops("bid 9", "6 ack 6/6 @9 / add b9 6/1");
    enter(1, new_order(1, 0, SIDE_BUY, 8, 4, 0, 7));
    expect_stops("bid 8", "7 ack 4/4 @8 / add b8 4/1");
    enter(0, stop_order(0, 0, SIDE_SELL, ORD_STOP_LIMIT, 8, 9, 8, 8));
    expect_stops("sell stop limit rests", "8 ack 8/8 @8 /");
    enter(2, new_order(2, 0, SIDE_SELL, 9, 1, 0, 9));
    expect_stops("fill at 9 triggers the sell stop limit, which sells down to 8",
                 {"9 ack 1/1 @9, 9 afill 1/0 @9, 6 fill 1/5 @9, 8 trig#3 8/8 @9, 8 afill 5/3 @9, 6 fill 5/0 @9, ",
                  "8 afill 3/0 @8, 7 fill 3/1 @8 / trade 9 1 1 5/1, trade 9 5 1 0/0, trade 8 3 1 1/1"});
    expect_last("after the sell stop limit", 0, 8);

    // STOP_PRICE at entry on both sides, at and past the last price of 8
    enter(1, stop_order(1, 0, SIDE_SELL, ORD_STOP, 0, 8, 5, 10));
    expect_stops("sell stop at the last price", "10 rej38 5/0 @0 /");
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP_LIMIT, 9, 7, 5, 11));
    expect_stops("buy stop limit below the last price", "11 rej38 5/0 @9 /");

    // two buy stops triggered at once go lowest trigger first; the stop limit finds no ask at its limit and
    // rests, and from then on a replace names it as a limit order
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 9, 5, 12));
    expect_stops("buy stop at 9", "12 ack 5/5 @0 /");
    enter(3, stop_order(3, 0, SIDE_BUY, ORD_STOP_LIMIT, 10, 10, 6, 13));
    expect_stops("buy stop limit at 10", "13 ack 6/6 @10 /");
    enter(2, new_order(2, 0, SIDE_BUY, 11, 1, 0, 14));
    expect_stops("fill at 11 releases the stop at 9, then the stop limit at 10, which rests",
                 {"14 ack 1/1 @11, 14 afill 1/0 @11, 2 fill 1/1 @11, 12 trig#3 5/5 @9, 12 afill 1/4 @11, ",
                  "2 fill 1/0 @11, 12 afill 4/0 @12, 1 fill 4/6 @12, 13 trig#8 6/6 @10 / trade 11 1 1 1/1, ",
                  "trade 11 1 1 0/0, trade 12 4 1 6/1, add b10 6/1"});
    expect_last("after the two stops", 0, 12);
    enter(3, replace_order(3, 0, 13, 10, 5, 0, 15));
    expect_stops("the triggered stop limit is a limit order", "15 kept 5/5 @10 / chg b10 5/1");
    enter(3, stop_replace(3, 0, 13, ORD_STOP_LIMIT, 10, 11, 4, 16));
    expect_stops("and a replace of it as a stop limit is refused", "16 rej2 4/0 @10 /");

    // the journal's third beat carries D and the trigger of a stop type
    begin
      ref_msg m;
      m = new();
      m.kind = KIND_GATEWAY;
      m.msg_type = MSG_NEW;
      m.ord_type = ORD_STOP_LIMIT;
      m.trigger = -64'sd77;
      third = model.display_beat(m);
      checks++;
      if (third[31:0] != 0 || third[95:32] != -64'sd77 || third[255:96] != 0 || !model.journals_extended(m))
        fail($sformatf("third beat of a stop limit: %064h", third));
      m.ord_type = ORD_LIMIT;
      checks++;
      if (model.journals_extended(m)) fail("a plain limit order has a third beat");
    end

    // a cascade of four: A at 10, D at 12, B and C at 11 in time order; D waits for C, the better trigger
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    instr_admin(ADMIN_INSTR_PROTECT, 0, 0, 5, 0);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 1, 0, 1));
    enter(0, new_order(0, 0, SIDE_SELL, 11, 1, 0, 2));
    enter(0, new_order(0, 0, SIDE_SELL, 12, 1, 0, 3));
    enter(0, new_order(0, 0, SIDE_SELL, 13, 5, 0, 4));
    model.out_reports.delete();
    model.out_md.delete();
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 10, 1, 5));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 12, 2, 6));
    enter(2, stop_order(2, 0, SIDE_BUY, ORD_STOP, 0, 11, 1, 7));
    enter(3, stop_order(3, 0, SIDE_BUY, ORD_STOP_LIMIT, 13, 11, 1, 8));
    expect_stops("four stops", "5 ack 1/1 @0, 6 ack 2/2 @0, 7 ack 1/1 @0, 8 ack 1/1 @13 /");
    model.stop_book(0, SIDE_BUY, found);
    checks++;
    if (found.size() != 4 || found[0].clord_id != 5 || found[1].clord_id != 7 || found[2].clord_id != 8 ||
        found[3].clord_id != 6)
      fail("buy stop book not in release order 5, 7, 8, 6");
    enter(2, new_order(2, 0, SIDE_BUY, 10, 1, 0, 9));
    expect_stops("cascade A, B, C, D",
                 {"9 ack 1/1 @10, 9 afill 1/0 @10, 1 fill 1/0 @10, 5 trig#3 1/1 @10, 5 afill 1/0 @11, ",
                  "2 fill 1/0 @11, 7 trig#6 1/1 @11, 7 afill 1/0 @12, 3 fill 1/0 @12, 8 trig#9 1/1 @11, ",
                  "8 afill 1/0 @13, 4 fill 1/4 @13, 6 trig#12 2/2 @12, 6 afill 2/0 @13, 4 fill 2/2 @13 / ",
                  "trade 10 1 1 0/0, trade 11 1 1 0/0, trade 12 1 1 0/0, trade 13 1 1 4/1, trade 13 2 1 2/1"});
    expect_count("longest cascade", model.longest_cascade, 4);
    expect_count("stops left", model.stop_count(0), 0);
    expect_last("after the cascade", 0, 13);

    // Both sides triggered: reference moves in PRE_OPEN take the last price to 10 and then 6 with no check,
    // the uncross has no volume, and at CONTINUOUS the buy stop limit goes first, rests at 15, and the sell
    // stop then sells to it. The snapshot and the auction leave the stops alone.
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_PRE_OPEN);
    enter(0, new_order(0, 0, SIDE_SELL, 20, 5, 0, 1));
    expect_stops("call ask", "1 ack 5/5 @20 / add s20 5/1");
    enter(0, new_order(0, 0, SIDE_BUY, -20, 5, 0, 2));
    expect_stops("call bid", "2 ack 5/5 @-20 / add b-20 5/1");
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP_LIMIT, 15, 5, 2, 3));
    expect_stops("buy stop limit in PRE_OPEN", "3 ack 2/2 @15 /");
    instr_admin(ADMIN_INSTR_REF, 0, 10);
    expect_stops("reference 10 in PRE_OPEN", " /");
    expect_last("reference 10", 0, 10);
    enter(2, stop_order(2, 0, SIDE_SELL, ORD_STOP, 0, 7, 1, 4));
    expect_stops("sell stop in PRE_OPEN", "4 ack 1/1 @0 /");
    instr_admin(ADMIN_INSTR_REF, 0, 6);
    expect_stops("reference 6 in PRE_OPEN reaches both stops, which wait", " /");
    instr_admin(ADMIN_SNAPSHOT, 0, 0);
    expect_stops("snapshot without stops", " / begin, snap b-20 5/1, snap s20 5/1, end");
    instr_admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_stops("buy side first at CONTINUOUS",
                 "3 trig#0 2/2 @5, 4 trig#1 1/1 @7, 4 afill 1/0 @15, 3 fill 1/1 @15 / auction 6 0 0 0, phase 2, add b15 2/1, trade 15 1 1 1/1");
    expect_last("after both sides", 0, 15);

    // The protection and the self-trade mode are those of the stop's entry. Stop 4 enters with protection 0
    // under cancel newest and meets its own group at 11 after both have changed, and stop 6 enters with
    // protection 5 and reaches 16 after the protection has gone back to 0.
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 1, 0, 1));
    enter(3, new_order(3, 0, SIDE_SELL, 11, 2, 0, 2, TIF_DAY, 5));
    enter(0, new_order(0, 0, SIDE_SELL, 14, 1, 0, 3));
    enter(0, new_order(0, 0, SIDE_SELL, 16, 1, 0, 8));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 10, 3, 4, 5));
    instr_admin(ADMIN_INSTR_PROTECT, 0, 0, 5, 0);
    admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, (1 << 4) | (STP_CANCEL_OLDEST << 1) | 1);
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 11, 2, 6));
    instr_admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0);
    model.out_reports.delete();
    model.out_md.delete();
    enter(2, new_order(2, 0, SIDE_BUY, 10, 1, 0, 5));
    expect_stops("the stop keeps cancel newest and protection 0",
                 "5 ack 1/1 @10, 5 afill 1/0 @10, 1 fill 1/0 @10, 4 trig#3 3/3 @10, 4 unsol37 3/0 @0 / trade 10 1 1 0/0");
    enter(2, new_order(2, 0, SIDE_BUY, 11, 2, 0, 7));
    expect_stops("the stop keeps protection 5",
                 {"7 ack 2/2 @11, 7 afill 2/0 @11, 2 fill 2/0 @11, 6 trig#3 2/2 @11, 6 afill 1/1 @14, 3 fill 1/0 @14, ",
                  "6 afill 1/0 @16, 8 fill 1/0 @16 / trade 11 2 1 0/0, trade 14 1 1 0/0, trade 16 1 1 0/0"});

    // no liquidity for a sell stop, and a buy stop's remainder past its protection
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(3, new_order(3, 0, SIDE_BUY, -1, 1, 0, 1));
    enter(1, stop_order(1, 0, SIDE_SELL, ORD_STOP, 0, -1, 3, 2));
    model.out_reports.delete();
    model.out_md.delete();
    enter(2, new_order(2, 0, SIDE_SELL, -1, 1, 0, 3));
    expect_stops("triggered sell stop with no bid",
                 "3 ack 1/1 @-1, 3 afill 1/0 @-1, 1 fill 1/0 @-1, 2 trig#3 3/3 @-1, 2 unsol35 3/0 @0 / trade -1 1 1 0/0");
    enter(0, new_order(0, 0, SIDE_SELL, 5, 2, 0, 4));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 0, 4, 5));
    enter(0, new_order(0, 0, SIDE_SELL, 0, 1, 0, 6));
    model.out_reports.delete();
    model.out_md.delete();
    enter(2, new_order(2, 0, SIDE_BUY, 0, 1, 0, 7));
    expect_stops("triggered buy stop with protection 0 stops at the best ask",
                 {"7 ack 1/1 @0, 7 afill 1/0 @0, 6 fill 1/0 @0, 5 trig#3 4/4 @0, 5 afill 2/2 @5, 4 fill 2/0 @5, ",
                  "5 unsol49 2/0 @0 / trade 0 1 1 0/0, trade 5 2 1 0/0"});

    // A reference move to 100, then to -150: the ask at 250 and the buy stop at 150 leave the ladder and are
    // purged, the book first; the sell stop limit at 60 stays, triggers at the new last price and is purged,
    // because its limit of 70 is now off the ladder.
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    instr_admin(ADMIN_INSTR_REF, 0, 100);
    expect_stops("reference 100", " /");
    enter(0, new_order(0, 0, SIDE_SELL, 250, 1, 0, 1));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 150, 1, 2));
    enter(2, stop_order(2, 0, SIDE_SELL, ORD_STOP_LIMIT, 70, 60, 2, 3));
    expect_stops("three orders", "1 ack 1/1 @250, 2 ack 1/1 @0, 3 ack 2/2 @70 / add s250 1/1");
    instr_admin(ADMIN_INSTR_REF, 0, -150);
    expect_stops("purge, then a stop limit triggered off the ladder",
                 "1 unsol52 1/0 @250, 2 unsol52 1/0 @0, 3 trig#2 2/2 @60, 3 unsol52 2/0 @70 / del s250 0/0");
    expect_count("stops purged", model.stop_purges, 2);
    expect_last("reference -150", 0, -150);

    // replace: X, Y, Z at 5; X grows and moves behind Z, Y shrinks and keeps its place, Z's new limit moves it
    // behind X; the three type mismatches and a trigger already reached change nothing
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 10, 0, 1));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 5, 2, 2));
    enter(2, stop_order(2, 0, SIDE_BUY, ORD_STOP, 0, 5, 2, 3));
    enter(3, stop_order(3, 0, SIDE_BUY, ORD_STOP_LIMIT, 10, 5, 2, 4));
    expect_stops("three stops at 5", "1 ack 10/10 @10, 2 ack 2/2 @0, 3 ack 2/2 @0, 4 ack 2/2 @10 / add s10 10/1");
    enter(1, stop_replace(1, 0, 2, ORD_STOP, 0, 5, 3, 5));
    expect_stops("X grows", "5 moved 3/3 @0 /");
    enter(2, stop_replace(2, 0, 3, ORD_STOP, 0, 5, 1, 6));
    expect_stops("Y shrinks", "6 kept 1/1 @0 /");
    enter(3, stop_replace(3, 0, 4, ORD_STOP_LIMIT, 9, 5, 1, 7));
    expect_stops("Z takes a new limit", "7 moved 1/1 @9 /");
    enter(1, replace_order(1, 0, 2, 10, 3, 0, 8));
    expect_stops("stop named as a limit order", "8 rej2 3/0 @10 /");
    enter(3, stop_replace(3, 0, 4, ORD_STOP, 0, 5, 1, 9));
    expect_stops("stop limit named as a stop", "9 rej2 1/0 @0 /");
    enter(0, stop_replace(0, 0, 1, ORD_STOP_LIMIT, 10, 5, 10, 10));
    expect_stops("limit order named as a stop limit", "10 rej2 10/0 @10 /");
    enter(1, stop_replace(1, 0, 2, ORD_STOP, 0, 0, 3, 11));
    expect_stops("new trigger already reached", "11 rej38 3/0 @0 /");
    model.stop_book(0, SIDE_BUY, found);
    checks++;
    if (found.size() != 3 || found[0].clord_id != 6 || found[1].clord_id != 5 || found[2].clord_id != 7)
      fail("buy stops at 5 not in the order 6, 5, 7 after the replaces");
    enter(2, new_order(2, 0, SIDE_BUY, 10, 1, 0, 20));
    expect_stops("the three at 5 in their new time order",
                 {"20 ack 1/1 @10, 20 afill 1/0 @10, 1 fill 1/9 @10, 6 trig#3 1/1 @5, 6 afill 1/0 @10, ",
                  "1 fill 1/8 @10, 5 trig#6 3/3 @5, 5 afill 3/0 @10, 1 fill 3/5 @10, 7 trig#9 1/1 @5 / ",
                  "trade 10 1 1 9/1, trade 10 1 1 8/1, trade 10 3 1 5/1, add b9 1/1"});

    // expiry: the book, then the sell stops from the lowest trigger, then the buy stops from the highest
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_BUY, -10, 1, 0, 1));
    enter(0, new_order(0, 0, SIDE_SELL, 10, 1, 0, 2));
    enter(1, stop_order(1, 0, SIDE_SELL, ORD_STOP, 0, -5, 1, 3));
    enter(2, stop_order(2, 0, SIDE_SELL, ORD_STOP, 0, -3, 1, 4));
    enter(3, stop_order(3, 0, SIDE_SELL, ORD_STOP, 0, -3, 1, 5));
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 5, 1, 6));
    enter(2, stop_order(2, 0, SIDE_BUY, ORD_STOP_LIMIT, 8, 7, 1, 7));
    model.out_reports.delete();
    model.out_md.delete();
    instr_admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, PHASE_CLOSED);
    expect_stops("expiry",
                 {"1 unsol53 1/0 @-10, 2 unsol53 1/0 @10, 3 unsol53 1/0 @0, 4 unsol53 1/0 @0, 5 unsol53 1/0 @0, ",
                  "7 unsol53 1/0 @8, 6 unsol53 1/0 @0 / phase 0, del b-10 0/0, del s10 0/0"});
    expect_count("stops after expiry", model.stop_count(0), 0);
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 5, 1, 8));
    expect_stops("stop in CLOSED", "8 rej18 1/0 @0 /");

    // INSTR_CANCEL in the same order
    enter(1, stop_order(1, 2, SIDE_SELL, ORD_STOP, 0, -2, 1, 9));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP, 0, 3, 1, 10));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP, 0, 4, 1, 11));
    model.out_reports.delete();
    instr_admin(ADMIN_INSTR_CANCEL, 2, 0);
    expect_stops("instrument mass cancel", "9 unsol54 1/0 @0, 11 unsol54 1/0 @0, 10 unsol54 1/0 @0 /");

    // a participant mass cancel and a disconnect count the stops they cancel
    enter(1, new_order(1, 3, SIDE_BUY, -5, 1, 0, 12));
    enter(1, stop_order(1, 3, SIDE_BUY, ORD_STOP, 0, 6, 1, 13));
    enter(1, stop_order(1, 3, SIDE_SELL, ORD_STOP_LIMIT, -7, -6, 1, 14));
    enter(2, stop_order(2, 3, SIDE_BUY, ORD_STOP, 0, 9, 1, 15));
    model.out_reports.delete();
    model.out_md.delete();
    enter(1, order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(1), 0, 64'd16, 0, 0, 0, 0, 0, 0));
    expect_stops("mass cancel of a limit order and two stops", "16 type7 0/0 @0, 16 type7 3/0 @0 / del b-5 0/0");
    model.link_change(2, 0, now_ns);
    journal_from(KIND_DISCONNECT, 2);
    model.link_change(2, 1, now_ns);
    expect_stops("disconnect of a stop", "0 type7 0/0 @0, 0 type7 1/0 @0 /");
    expect_count("stops after the mass cancels", model.stop_count(3), 0);

    // ingress FIELD rules of the stop types, then STOP_PRICE for a trigger of 0 at a last price of 0
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 5, 10, 3, 1));
    enter(1, order_image(MSG_NEW, SIDE_BUY, ORD_STOP_LIMIT, TIF_IOC, 16'(1), 0, 64'd2, 64'd5, 32'd3, 0, 0, 0, 0, 0,
                         64'd10));
    enter(1, order_image(MSG_NEW, SIDE_BUY, ORD_STOP, TIF_DAY, 16'(1), 0, 64'd3, 0, 32'd3, 0, 0, 0, 0, 32'd1, 64'd10));
    enter(1, order_image(MSG_NEW, SIDE_BUY, ORD_LIMIT, TIF_DAY, 16'(1), 0, 64'd4, 64'd5, 32'd3, 0, 0, 0, 0, 0, 64'd10));
    enter(1, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(1), 0, 64'd5, 0, 32'd3, 0, 0, 0, 0, 0, 64'd10));
    enter(1, order_image(MSG_CANCEL, 0, 0, 0, 16'(1), 0, 64'd6, 0, 0, 32'd7, 0, 0, 0, 0, 64'd10));
    enter(1, order_image(MSG_REPLACE, 0, ORD_MARKET, 0, 16'(1), 0, 64'd7, 0, 32'd3, 32'd7, 0, 0, 0));
    enter(1, stop_replace_image(ORD_STOP, 16'(1), 0, 64'd8, 64'd5, 64'd10, 32'd3, 32'd7));
    enter(1, order_image(MSG_REPLACE, 0, ORD_LIMIT, 0, 16'(1), 0, 64'd9, 64'd5, 32'd3, 32'd7, 0, 0, 0, 0, 64'd10));
    enter(1, order_image(MSG_REPLACE, 0, ORD_STOP_LIMIT, 0, 16'(1), 0, 64'd10, 64'd5, 32'd3, 32'd7, 0, 0, 0, 32'd1,
                         64'd10));
    enter(1, order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(1), 0, 64'd11, 0, 0, 0, 0, 0, 0, 0, 64'd10));
    begin
      msg_bits_t bits;
      bits = stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 10, 3, 12);
      bits[8*56+:8] = 8'h01;
      enter(1, bits);
    end
    expect_stops("ingress FIELD",
                 {"1 rej2 3/0 @5, 2 rej2 3/0 @5, 3 rej2 3/0 @0, 4 rej2 3/0 @5, 5 rej2 3/0 @0, 6 rej2 0/0 @0, ",
                  "7 rej2 3/0 @0, 8 rej2 3/0 @5, 9 rej2 3/0 @5, 10 rej2 3/0 @5, 11 rej2 0/0 @0, 12 rej2 3/0 @0 /"});
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP, 0, 0, 3, 13));
    enter(1, stop_order(1, 0, SIDE_SELL, ORD_STOP, 0, 0, 3, 14));
    expect_stops("trigger 0 passes ingress and meets the last price", "13 rej38 3/0 @0, 14 rej38 3/0 @0 /");

    // pre-trade on instrument 2 with tick 2 (ladder -512 to 510) and a band of 10 ticks: LADDER before TICK,
    // TICK and LADDER on the trigger, BAND on the limit price alone; LOT on instrument 1
    instr_admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, PHASE_CLOSED);
    instr_admin(ADMIN_INSTR_TICK, 2, 0, 2, 1);
    instr_admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, PHASE_CONTINUOUS);
    instr_admin(ADMIN_INSTR_LIMITS, 2, 0, 0, 10);
    model.out_reports.delete();
    model.out_md.delete();
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP, 0, 3, 3, 15));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 4, 3, 3, 16));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 3, 4, 3, 17));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 600, 4, 3, 18));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 4, 600, 3, 19));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP, 0, 600, 3, 20));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 3, 600, 3, 21));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 40, 100, 3, 22));
    enter(1, stop_order(1, 2, SIDE_BUY, ORD_STOP_LIMIT, 4, 100, 3, 23));
    enter(1, stop_order(1, 1, SIDE_BUY, ORD_STOP, 0, 100, 3, 24));
    expect_stops("pre-trade",
                 {"15 rej21 3/0 @0, 16 rej21 3/0 @4, 17 rej21 3/0 @3, 18 rej22 3/0 @600, 19 rej22 3/0 @4, ",
                  "20 rej22 3/0 @0, 21 rej22 3/0 @3, 22 rej23 3/0 @40, 23 ack 3/3 @4, 24 rej20 3/0 @0 /"});
    enter(1, stop_replace(1, 2, 23, ORD_STOP_LIMIT, 4, 101, 3, 25));
    expect_stops("a replace takes the trigger checks of its type", "25 rej21 3/0 @4 /");

    // the phase row of a stop type: HALTED refuses it and its replace, PRE_OPEN rests it
    instr_admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, PHASE_HALTED);
    model.out_md.delete();
    enter(1, stop_order(1, 2, SIDE_SELL, ORD_STOP, 0, -4, 3, 26));
    enter(1, stop_replace(1, 2, 23, ORD_STOP_LIMIT, 4, 102, 3, 27));
    expect_stops("HALTED", "26 rej18 3/0 @0, 27 rej18 3/0 @4 /");
    instr_admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, PHASE_PRE_OPEN);
    model.out_md.delete();
    enter(1, stop_order(1, 2, SIDE_SELL, ORD_STOP, 0, -4, 3, 28));
    enter(1, stop_replace(1, 2, 23, ORD_STOP_LIMIT, 4, 102, 3, 29));
    expect_stops("PRE_OPEN", "28 ack 3/3 @0, 29 moved 3/3 @4 /");

    // Pro-rata build: the new order N rests at 10 as the level's top order and the stop limit it triggers rests
    // behind it in the same cause. Once N has left, the level has no top order and a sell divides it. A
    // triggered stop then divides a level that was created behind a better price, so without a top order.
    start_model(ALLOC_PRO_RATA, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 1, 0, 1));
    expect_stops("pro-rata ask 10", "1 ack 1/1 @10 / add s10 1/1");
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP_LIMIT, 10, 10, 4, 2));
    expect_stops("pro-rata buy stop limit", "2 ack 4/4 @10 /");
    enter(2, new_order(2, 0, SIDE_BUY, 10, 3, 0, 3));
    expect_stops("N rests as top, the stop limit behind it",
                 "3 ack 3/3 @10, 3 afill 1/2 @10, 1 fill 1/0 @10, 2 trig#3 4/4 @10 / trade 10 1 1 0/0, add b10 2/1, chg b10 6/2");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 2, 0, 4));
    expect_stops("the top order takes the sell", "4 ack 2/2 @10, 4 afill 2/0 @10, 3 fill 2/0 @10 / trade 10 2 1 4/1");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 4, 0, 5));
    expect_stops("a second bid at 10", "5 ack 4/4 @10 / chg b10 8/2");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 4, 0, 6));
    expect_stops("no top order after N: 2 and 2",
                 "6 ack 4/4 @10, 6 afill 2/2 @10, 2 fill 2/2 @10, 6 afill 2/0 @10, 5 fill 2/2 @10 / trade 10 4 2 4/2");
    enter(3, stop_order(3, 0, SIDE_BUY, ORD_STOP, 0, 11, 2, 7));
    enter(0, new_order(0, 0, SIDE_SELL, 11, 1, 0, 10));
    enter(0, new_order(0, 0, SIDE_SELL, 12, 3, 0, 8));
    enter(2, new_order(2, 0, SIDE_SELL, 12, 3, 0, 9));
    expect_stops("asks at 11 and 12", "7 ack 2/2 @0, 10 ack 1/1 @11, 8 ack 3/3 @12, 9 ack 3/3 @12 / add s11 1/1, add s12 3/1, chg s12 6/2");
    enter(2, new_order(2, 0, SIDE_BUY, 11, 1, 0, 11));
    expect_stops("the triggered stop divides the level at 12",
                 {"11 ack 1/1 @11, 11 afill 1/0 @11, 10 fill 1/0 @11, 7 trig#3 2/2 @11, 7 afill 1/1 @12, 8 fill 1/2 @12, ",
                  "7 afill 1/0 @12, 9 fill 1/2 @12 / trade 11 1 1 0/0, trade 12 2 2 4/2"});

    // The state hash: a resting stop limit's 48-byte image, a plain order's 32 bytes and the instrument's
    // 40 bytes with the last price of a fill, each against a bit-serial CRC of the image laid out by hand.
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(1, stop_order(1, 0, SIDE_BUY, ORD_STOP_LIMIT, 9, 7, 4, 1, 3));
    expect_stops("stop limit for the hash", "1 ack 4/4 @9 /");
    image = plain_image(1, 1, SIDE_BUY, 3, 9, 4, 4);
    image[263:256] = 8'd3;
    image[383:320] = 64'd7;
    checks++;
    if (model.order_crc(order_of(1)) != crc_serial(image, 48))
      fail($sformatf("stop term %016h, expected %016h", model.order_crc(order_of(1)), crc_serial(image, 48)));
    want = crc_serial(image, 48);
    enter(0, new_order(0, 0, SIDE_SELL, 5, 2, 0, 2));
    expect_stops("ask 5", "2 ack 2/2 @5 / add s5 2/1");
    enter(2, new_order(2, 0, SIDE_BUY, 5, 1, 0, 3));
    expect_stops("fill at 5", "3 ack 1/1 @5, 3 afill 1/0 @5, 2 fill 1/1 @5 / trade 5 1 1 1/1");
    expect_last("fill at 5", 0, 5);
    want ^= crc_serial(plain_image(2, 0, SIDE_SELL, 0, 5, 2, 1), 32);
    want ^= crc_serial(instrument_image(0, 1, PHASE_CONTINUOUS, 5), 40) ^ crc_serial(instrument_image(0, 0, PHASE_CLOSED, 0), 40);
    model.state_hashes(hashes);
    checks++;
    if (hashes[0] != want) fail($sformatf("hash with a stop and the last price 5: %016h, expected %016h", hashes[0], want));
    model.out_reports.delete();
    model.out_md.delete();
  endfunction
