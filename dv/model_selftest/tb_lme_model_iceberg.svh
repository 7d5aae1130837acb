  // icebergs, each case on a model of its own: participants 0 to 3 homed on port p mod NG in one self-trade
  // mode, instrument 0 with lot 1 and instrument 1 with lot 2

  // handle of each order by the client order ID of its ack
  logic [31:0] handles[longint];

  // a message of a participant through its home port's ingress and the journal
  function automatic void enter(int participant, msg_bits_t bits);
    int port;
    port = participant % NG;
    bits[8*40+:64] = now_ns;
    for (int b = 0; b < 8; b++) begin
      now_ns += 3;
      model.rx_beat(port, bits[64*b+:64], b == 7, now_ns);
    end
    journal_from(model.rejected[port].size() > 0 ? KIND_REJECT : KIND_GATEWAY, port);
    model.self_check();
  endfunction

  function automatic msg_bits_t new_order(int participant, int instrument, int side, longint price, int qty,
                                          int display, longint clord, int tif = TIF_DAY, int stp = 0,
                                          int ord_type = ORD_LIMIT);
    return order_image(MSG_NEW, 8'(side), 8'(ord_type), 8'(tif), 16'(participant), 16'(instrument), 64'(clord),
                       64'(price), 32'(qty), 0, 16'(stp), 0, 0, 32'(display));
  endfunction

  function automatic msg_bits_t replace_order(int participant, int instrument, longint order_clord, longint price,
                                              int qty, int display, longint clord);
    return order_image(MSG_REPLACE, 0, 0, 0, 16'(participant), 16'(instrument), 64'(clord), 64'(price), 32'(qty),
                       handles[order_clord], 0, 0, 0, 32'(display));
  endfunction

  function automatic msg_bits_t cancel_order(int participant, int instrument, longint order_clord, longint clord,
                                             int display = 0);
    return order_image(MSG_CANCEL, 0, 0, 0, 16'(participant), 16'(instrument), 64'(clord), 0, 0,
                       handles[order_clord], 0, 0, 0, 32'(display));
  endfunction

  // a fresh model with participants 0 to 3 homed on port p mod 2 in one self-trade mode, instrument 0 with lot
  // 1 and instrument 1 with lot 2, both enabled in `phase`
  function automatic void start_model(int alloc_mode, int mode, int phase);
    model = new(NG, NI, NO, NL, LT, NP, alloc_mode);
    now_ns = 1_000_000;
    seq = 1;
    cycle = 0;
    next_index = 0;
    handles.delete();
    for (int p = 0; p < 4; p++) admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, ((p % NG) << 4) | (mode << 1) | 1);
    admin(ADMIN_INSTR_TICK, 1, 0, 0, 1, 2, 0);
    for (int i = 0; i < NI; i++) begin
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, phase);
    end
    model.out_reports.delete();
    model.out_md.delete();
  endfunction

  // reports as "clord kind qty/leaves", then market data
  function automatic string report_text(ref_report x);
    string kind;
    case (x.image.rpt_type)
      RPT_ACK: kind = "ack";
      RPT_REJECT: kind = $sformatf("rej%0d", x.image.reason);
      RPT_FILL: kind = x.image.aggressor ? "afill" : "fill";
      RPT_CANCELED: kind = "cancel";
      RPT_UNSOLICITED: kind = $sformatf("unsol%0d", x.image.reason);
      RPT_REPLACED: kind = x.image.priority_kept ? "kept" : "moved";
      RPT_TRIGGERED: kind = "trig";
      default: kind = $sformatf("type%0d", x.image.rpt_type);
    endcase
    return $sformatf("%0d %s %0d/%0d", x.image.clord_id, kind, x.image.qty, x.image.leaves);
  endfunction

  function automatic string md_text(ref_md x);
    string level;
    level = $sformatf("%s%0d %0d/%0d", x.image.side == SIDE_BUY ? "b" : "s", $signed(x.image.price), x.image.word_a,
                      x.image.word_b);
    case (x.image.md_type)
      MD_LEVEL_ADD: return {"add ", level};
      MD_LEVEL_CHANGE: return {"chg ", level};
      MD_LEVEL_DELETE: return {"del ", level};
      MD_SNAPSHOT_LEVEL: return {"snap ", level};
      MD_SNAPSHOT_BEGIN: return "begin";
      MD_SNAPSHOT_END: return "end";
      MD_TRADE:
      return $sformatf("trade %0d %0d %0d %0d/%0d", $signed(x.image.price), x.image.word_a, x.image.word_b,
                       x.image.word_c, x.image.word_d);
      MD_AUCTION:
      return $sformatf("auction %0d %0d %0d %0d", $signed(x.image.price), x.image.word_a, x.image.word_b,
                       x.image.word_c);
      MD_PHASE: return $sformatf("phase %0d", x.image.word_a);
      default: return $sformatf("md%0d", x.image.md_type);
    endcase
  endfunction

  // the outputs of the last message against a trace worked out by hand
  function automatic void expect_trace(string name, string want);
    string seen;
    seen = "";
    foreach (model.out_reports[i]) begin
      seen = {seen, i == 0 ? "" : ", ", report_text(model.out_reports[i])};
      if (model.out_reports[i].image.rpt_type == RPT_ACK)
        handles[longint'(model.out_reports[i].image.clord_id)] = model.out_reports[i].image.handle;
    end
    seen = {seen, " /"};
    foreach (model.out_md[i]) seen = {seen, i == 0 ? " " : ", ", md_text(model.out_md[i])};
    checks++;
    if (seen != want) begin
      failures++;
      $display("ERROR: %s:\n  seen     %s\n  expected %s", name, seen, want);
    end
    model.out_reports.delete();
    model.out_md.delete();
  endfunction

  function automatic void expect_count(string name, longint unsigned seen, longint unsigned want);
    checks++;
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", name, seen, want));
  endfunction

  function automatic logic [63:0] crc_bytes(logic [319:0] image, int bytes);
    logic [63:0] crc;
    crc = '1;
    for (int b = 0; b < bytes; b++) crc = crc64_xz_step(crc, image[8*b+:8]);
    return ~crc;
  endfunction

  // the order image laid out field by field from the state hash's table
  function automatic void expect_image(string name, longint clord, int participant, int side, longint price,
                                       int qty, int leaves, int display, int shown);
    logic [319:0] image;
    ref_order o;
    o = model.orders[int'(handles[clord] & ((32'd1 << ORDER_W) - 1))];
    image = '0;
    image[31:0] = handles[clord];
    image[46:32] = 15'(participant);
    image[47] = side[0];
    image[127:64] = 64'(price);
    image[191:128] = 64'(clord);
    image[223:192] = 32'(qty);
    image[255:224] = 32'(leaves);
    image[287:256] = 32'(display);
    image[319:288] = 32'(shown);
    checks++;
    if (model.order_crc(o) != crc_bytes(image, display == 0 ? 32 : 40))
      fail($sformatf("%s: order term %016h, expected %016h", name, model.order_crc(o),
                     crc_bytes(image, display == 0 ? 32 : 40)));
  endfunction

  function automatic void iceberg_cases();
    int errors_before;
    // a sweep refreshes two icebergs, meets the tail at arrival, and leaves the first short in the hidden pass
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 1));
    expect_trace("iceberg rests", "1 ack 20/20 / add s10 5/1");
    expect_image("iceberg image", 1, 0, SIDE_SELL, 10, 20, 20, 5, 5);
    enter(1, new_order(1, 0, SIDE_SELL, 10, 12, 4, 2));
    expect_trace("second iceberg", "2 ack 12/12 / chg s10 9/2");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 2, 0, 3));
    expect_trace("plain tail", "3 ack 2/2 / chg s10 11/3");
    expect_image("plain image", 3, 0, SIDE_SELL, 10, 2, 2, 0, 0);
    enter(1, new_order(1, 0, SIDE_BUY, 10, 25, 0, 9));
    expect_trace("refresh mid-sweep, then the hidden pass",
                 {"9 ack 25/25, 9 afill 5/20, 1 fill 5/15, 9 afill 4/16, 2 fill 4/8, 9 afill 2/14, 3 fill 2/0, ",
                  "9 afill 14/0, 1 fill 14/1 / trade 10 25 3 5/2"});
    expect_image("iceberg image after the hidden pass", 1, 0, SIDE_SELL, 10, 20, 1, 5, 1);
    expect_image("refreshed iceberg image", 2, 1, SIDE_SELL, 10, 12, 8, 4, 4);
    enter(0, new_order(0, 0, SIDE_BUY, 10, 3, 0, 10));
    expect_trace("the level in refresh order", "10 ack 3/3, 10 afill 1/2, 1 fill 1/0, 10 afill 2/0, 2 fill 2/6 / trade 10 3 2 2/1");
    enter(1, cancel_order(1, 0, 2, 11));
    expect_trace("cancel takes shown and hidden", "2 cancel 6/0 / del s10 0/0");

    // a lone iceberg of 1,000,000 with D = 1 against a buy of 1,000,000: two fills
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 1_000_000, 1, 1));
    expect_trace("lone iceberg", "1 ack 1000000/1000000 / add s10 1/1");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 1_000_000, 0, 2));
    expect_trace("two fills for a lone iceberg",
                 {"2 ack 1000000/1000000, 2 afill 1/999999, 1 fill 1/999999, 2 afill 999999/0, 1 fill 999999/0 / ",
                  "trade 10 1000000 1 0/0"});
    expect_count("fills of the lone iceberg", model.counter[4], 2);

    // FOK on totals across two levels: one above shown plus hidden is refused, one equal to it fills
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 1));
    expect_trace("FOK book 1", "1 ack 20/20 / add s10 5/1");
    enter(0, new_order(0, 0, SIDE_SELL, 11, 10, 2, 2));
    expect_trace("FOK book 2", "2 ack 10/10 / add s11 2/1");
    enter(0, new_order(0, 0, SIDE_SELL, 11, 3, 0, 3));
    expect_trace("FOK book 3", "3 ack 3/3 / chg s11 5/2");
    enter(1, new_order(1, 0, SIDE_BUY, 11, 34, 0, 4, TIF_FOK));
    expect_trace("FOK one above shown plus hidden", "4 rej36 34/0 /");
    enter(1, new_order(1, 0, SIDE_BUY, 11, 33, 0, 5, TIF_FOK));
    expect_trace("FOK equal to shown plus hidden",
                 {"5 ack 33/33, 5 afill 5/28, 1 fill 5/15, 5 afill 15/13, 1 fill 15/0, 5 afill 2/11, 2 fill 2/8, ",
                  "5 afill 3/8, 3 fill 3/0, 5 afill 8/0, 2 fill 8/0 / trade 10 20 1 0/0, trade 11 13 2 0/0"});

    // design review row L2: iceberg A (shown 2, total 10), then S of the aggressor's group, under each mode
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 10, 2, 1));
    expect_trace("L2 newest A", "1 ack 10/10 / add s10 2/1");
    enter(2, new_order(2, 0, SIDE_SELL, 10, 5, 0, 2, TIF_DAY, 7));
    expect_trace("L2 newest S", "2 ack 5/5 / chg s10 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 3, TIF_FOK, 7));
    expect_trace("L2 newest FOK of 6 counts A's shown only", "3 rej36 6/0 /");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 4, TIF_IOC, 7));
    expect_trace("L2 newest IOC of 6 meets S after A refreshes",
                 "4 ack 6/6, 4 afill 2/4, 1 fill 2/8, 4 unsol37 4/0 / trade 10 2 1 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 5, 0, 5, TIF_FOK, 7));
    expect_trace("L2 newest FOK of 5 against S's shown 5 ahead of A", "5 rej36 5/0 /");

    start_model(ALLOC_PRICE_TIME, STP_CANCEL_BOTH, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 10, 2, 1));
    expect_trace("L2 both A", "1 ack 10/10 / add s10 2/1");
    enter(2, new_order(2, 0, SIDE_SELL, 10, 5, 0, 2, TIF_DAY, 7));
    expect_trace("L2 both S", "2 ack 5/5 / chg s10 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 3, TIF_FOK, 7));
    expect_trace("L2 both FOK of 6", "3 rej36 6/0 /");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 2, 0, 4, TIF_FOK, 7));
    expect_trace("L2 both FOK of 2 fills A's shown", "4 ack 2/2, 4 afill 2/0, 1 fill 2/8 / trade 10 2 1 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 5, TIF_IOC, 7));
    expect_trace("L2 both IOC of 6 meets S at the head, behind which A refreshed",
                 "5 ack 6/6, 2 unsol37 5/0, 5 unsol37 6/0 / chg s10 2/1");

    start_model(ALLOC_PRICE_TIME, STP_CANCEL_OLDEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 10, 2, 1));
    expect_trace("L2 oldest A", "1 ack 10/10 / add s10 2/1");
    enter(2, new_order(2, 0, SIDE_SELL, 10, 5, 0, 2, TIF_DAY, 7));
    expect_trace("L2 oldest S", "2 ack 5/5 / chg s10 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 3, TIF_FOK, 7));
    expect_trace("L2 oldest FOK of 6 counts A's total, S cancelled, A in the hidden pass",
                 "3 ack 6/6, 3 afill 2/4, 1 fill 2/8, 2 unsol37 5/0, 3 afill 4/0, 1 fill 4/4 / trade 10 6 1 2/1");

    // pro-rata: a shown pass taken whole, each iceberg refreshed, then the hidden pass; the top order is gone
    start_model(ALLOC_PRO_RATA, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 1));
    expect_trace("pro-rata whole 1", "1 ack 20/20 / add s10 5/1");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 2));
    expect_trace("pro-rata whole 2", "2 ack 20/20 / chg s10 10/2");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 3));
    expect_trace("pro-rata whole 3", "3 ack 20/20 / chg s10 15/3");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 25, 0, 4));
    expect_trace("pro-rata shown pass taken whole, then the hidden pass",
                 {"4 ack 25/25, 4 afill 5/20, 1 fill 5/15, 4 afill 5/15, 2 fill 5/15, 4 afill 5/10, 3 fill 5/15, ",
                  "4 afill 10/0, 1 fill 10/5 / trade 10 25 3 15/3"});
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 5));
    expect_trace("pro-rata divided, no top order after its refresh",
                 "5 ack 6/6, 5 afill 2/4, 1 fill 2/3, 5 afill 2/2, 2 fill 2/13, 5 afill 2/0, 3 fill 2/13 / trade 10 6 3 9/3");

    // pro-rata: a divided shown pass that empties an iceberg's shown quantity, which refreshes to the tail
    start_model(ALLOC_PRO_RATA, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 4, 0, 1));
    expect_trace("pro-rata divided 1", "1 ack 4/4 / add s10 4/1");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 2, 2));
    expect_trace("pro-rata divided 2", "2 ack 20/20 / chg s10 6/2");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 10, 0, 3));
    expect_trace("pro-rata divided 3", "3 ack 10/10 / chg s10 16/3");
    enter(0, cancel_order(0, 0, 1, 4));
    expect_trace("pro-rata divided, top order cancelled", "1 cancel 4/0 / chg s10 12/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 7, 0, 5));
    expect_trace("pro-rata divided with a refresh", "5 ack 7/7, 5 afill 2/5, 2 fill 2/18, 5 afill 5/0, 3 fill 5/5 / trade 10 7 2 7/2");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 6, 0, 6));
    expect_trace("pro-rata divided after the refresh", "6 ack 6/6, 6 afill 5/1, 3 fill 5/0, 6 afill 1/0, 2 fill 1/17 / trade 10 6 2 1/1");

    // pro-rata under cancel oldest: the group's order raises the shown aggregate above the buy, which covers the
    // others' shown quantity, so the divided pass fills them whole and the hidden pass follows
    start_model(ALLOC_PRO_RATA, STP_CANCEL_OLDEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 4, 0, 1));
    expect_trace("pro-rata oldest 1", "1 ack 4/4 / add s10 4/1");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 4, 2));
    expect_trace("pro-rata oldest 2", "2 ack 20/20 / chg s10 8/2");
    enter(2, new_order(2, 0, SIDE_SELL, 10, 10, 0, 3, TIF_DAY, 7));
    expect_trace("pro-rata oldest 3", "3 ack 10/10 / chg s10 18/3");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 2, 0, 4));
    expect_trace("pro-rata oldest 4", "4 ack 2/2 / chg s10 20/4");
    enter(0, cancel_order(0, 0, 1, 5));
    expect_trace("pro-rata oldest, top order cancelled", "1 cancel 4/0 / chg s10 16/3");
    enter(1, new_order(1, 0, SIDE_BUY, 10, 8, 0, 6, TIF_DAY, 7));
    expect_trace("pro-rata divided pass under cancel oldest, then the hidden pass",
                 {"6 ack 8/8, 6 afill 4/4, 2 fill 4/16, 3 unsol37 10/0, 6 afill 2/2, 4 fill 2/0, 6 afill 2/0, ",
                  "2 fill 2/14 / trade 10 8 2 4/1"});

    // an opening uncross whose price the hidden quantity decides: on shown quantities alone it would be 12
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_PRE_OPEN);
    enter(0, new_order(0, 0, SIDE_BUY, 12, 10, 0, 1));
    expect_trace("uncross book 1", "1 ack 10/10 / add b12 10/1");
    enter(0, new_order(0, 0, SIDE_BUY, 11, 12, 3, 2));
    expect_trace("uncross book 2", "2 ack 12/12 / add b11 3/1");
    enter(1, new_order(1, 0, SIDE_SELL, 9, 12, 1, 3));
    expect_trace("uncross book 3", "3 ack 12/12 / add s9 1/1");
    enter(1, new_order(1, 0, SIDE_SELL, 10, 8, 2, 4));
    expect_trace("uncross book 4", "4 ack 8/8 / add s10 2/1");
    enter(1, new_order(1, 0, SIDE_SELL, 10, 10, 2, 5));
    expect_trace("uncross book 5", "5 ack 10/10 / chg s10 4/2");
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_trace("uncross: full buys, sells cut at 10 in two passes",
                 {"1 fill 10/0, 3 fill 10/2, 2 fill 2/10, 3 fill 2/0, 2 fill 2/8, 4 fill 2/6, 2 fill 2/6, 5 fill 2/8, ",
                  "2 fill 6/0, 4 fill 6/0 / auction 10 22 8 1, del b12 0/0, del s9 0/0, del b11 0/0, chg s10 2/1, ",
                  "phase 2"});
    expect_image("refreshed at the uncross", 5, 1, SIDE_SELL, 10, 10, 8, 2, 2);
    admin(ADMIN_SNAPSHOT, 0, 0, 0, 0, 0, 0);
    expect_trace("snapshot of shown quantity", " / begin, snap s10 2/1, end");

    // icebergs of equal D on both sides of one price, both sides full: one fill each, no refresh
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_PRE_OPEN);
    enter(0, new_order(0, 0, SIDE_BUY, 10, 20, 5, 1));
    expect_trace("equal icebergs 1", "1 ack 20/20 / add b10 5/1");
    enter(1, new_order(1, 0, SIDE_SELL, 10, 20, 5, 2));
    expect_trace("equal icebergs 2", "2 ack 20/20 / add s10 5/1");
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_trace("both sides full", "1 fill 20/0, 2 fill 20/0 / auction 10 20 0 0, del b10 0/0, del s10 0/0, phase 2");
    expect_count("refreshes with both sides full", model.refreshes, 0);

    // a closing uncross that refreshes a lone iceberg at the cut level, then its expiry with the whole rest
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    expect_trace("closing", " / phase 4");
    enter(1, new_order(1, 0, SIDE_SELL, 10, 20, 5, 1));
    expect_trace("closing book 1", "1 ack 20/20 / add s10 5/1");
    enter(0, new_order(0, 0, SIDE_BUY, 10, 8, 0, 2));
    expect_trace("closing book 2", "2 ack 8/8 / add b10 8/1");
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    expect_trace("closing uncross and expiry",
                 {"2 fill 5/3, 1 fill 5/15, 2 fill 3/0, 1 fill 3/12, 1 unsol53 12/0 / auction 10 8 12 1, del b10 0/0, ",
                  "chg s10 5/1, phase 0, del s10 0/0"});

    // replace keeping and losing priority, and the display quantity's rejects
    start_model(ALLOC_PRICE_TIME, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 10, 20, 5, 1));
    expect_trace("replace book 1", "1 ack 20/20 / add s10 5/1");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 6, 0, 2));
    expect_trace("replace book 2", "2 ack 6/6 / chg s10 11/2");
    enter(0, replace_order(0, 0, 1, 10, 15, 5, 3));
    expect_trace("replace lowering hidden quantity keeps the place, no record", "3 kept 15/15 /");
    handles[3] = handles[1];
    enter(0, replace_order(0, 0, 3, 10, 12, 3, 4));
    expect_trace("replace changing D loses the place", "4 moved 12/12 / chg s10 6/1, chg s10 9/2");
    handles[4] = handles[1];
    enter(1, new_order(1, 0, SIDE_BUY, 10, 7, 0, 5));
    expect_trace("the replaced iceberg behind the plain order",
                 "5 ack 7/7, 5 afill 6/1, 2 fill 6/0, 5 afill 1/0, 4 fill 1/11 / trade 10 7 2 2/1");
    enter(0, cancel_order(0, 0, 4, 6));
    expect_trace("cancel of the replaced iceberg", "4 cancel 11/0 / del s10 0/0");
    enter(0, new_order(0, 0, SIDE_SELL, 11, 20, 5, 7));
    expect_trace("replace book 3", "7 ack 20/20 / add s11 5/1");
    enter(1, new_order(1, 0, SIDE_BUY, 11, 14, 0, 8));
    expect_trace("hidden fill leaves shown at D", "8 ack 14/14, 8 afill 5/9, 7 fill 5/15, 8 afill 9/0, 7 fill 9/6 / trade 11 14 1 5/1");
    enter(0, replace_order(0, 0, 7, 11, 16, 5, 10));
    expect_trace("replace keeping the place cuts the shown quantity", "10 kept 16/2 / chg s11 2/1");
    handles[10] = handles[7];
    enter(0, replace_order(0, 0, 10, 11, 30, 5, 11));
    expect_trace("replace raising the quantity loses the place", "11 moved 30/16 / del s11 0/0, add s11 5/1");
    handles[11] = handles[7];
    enter(0, replace_order(0, 0, 11, 11, 20, 0, 12));
    expect_trace("replace to D = 0 loses the place", "12 moved 20/6 / del s11 0/0, add s11 6/1");
    handles[12] = handles[7];
    enter(0, replace_order(0, 0, 12, 11, 20, 20, 13));
    expect_trace("replace with D at the quantity", "13 rej2 20/0 /");
    enter(0, new_order(0, 0, SIDE_SELL, 10, 5, 5, 20));
    expect_trace("D at the quantity", "20 rej2 5/0 /");
    enter(0, new_order(0, 0, SIDE_BUY, 10, 5, 2, 21, TIF_IOC));
    expect_trace("D on an IOC", "21 rej2 5/0 /");
    enter(0, new_order(0, 0, SIDE_BUY, 10, 5, 2, 22, TIF_FOK));
    expect_trace("D on a FOK", "22 rej2 5/0 /");
    enter(0, new_order(0, 0, SIDE_BUY, 0, 5, 2, 23, TIF_IOC, 0, ORD_MARKET));
    expect_trace("D on a market order", "23 rej2 5/0 /");
    enter(0, cancel_order(0, 0, 7, 24, 1));
    expect_trace("D on a cancel", "24 rej2 0/0 /");
    enter(0, new_order(0, 1, SIDE_SELL, 10, 10, 3, 25));
    expect_trace("D off the lot", "25 rej20 10/0 /");
    enter(0, new_order(0, 1, SIDE_SELL, 10, 10, 4, 26));
    expect_trace("D on the lot", "26 ack 10/10 / add s10 4/1");

    // a display beat that lost D: the check field and the comparison of D both fail
    begin
      msg_bits_t bits;
      ref_msg m;
      bits = new_order(0, 0, SIDE_SELL, 20, 8, 2, 30);
      bits[8*40+:64] = now_ns;
      for (int b = 0; b < 8; b++) begin
        now_ns += 3;
        model.rx_beat(0, bits[64*b+:64], b == 7, now_ns);
      end
      m = model.held[0][0];
      errors_before = ref_log::errors;
      ref_log::quiet = 1;
      cycle += 5;
      model.journal(model.build_record(m, seq, 1, 1, make_handle(ORDER_W, next_index, 32'(seq)), 0, cycle), '0);
      ref_log::quiet = 0;
      seq++;
      next_index++;
      expect_model_errors(errors_before, 2, "a display beat without D");
    end
  endfunction
