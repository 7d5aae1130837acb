module tb_lme_model;

  import lme_pkg::*;
  import lme_ref_pkg::*;

  localparam int NG = 4;
  localparam int NI = 4;
  localparam int NO = 1024;
  localparam int NL = 1024;
  localparam int LT = 512;
  localparam int NP = 16;
  localparam int ORDER_W = 10;

  lme_model model;
  longint unsigned now_ns;
  longint unsigned seq;
  longint unsigned cycle;
  int next_index;
  int checks;
  int failures;
  int provoked;

  function automatic void fail(string text);
    failures++;
    $display("ERROR: %s", text);
  endfunction

  function automatic void send(int port, msg_bits_t bits, int beats = 8, int last_at = 8);
    for (int b = 0; b < beats; b++) begin
      now_ns += 3;
      model.rx_beat(port, bits[64*(b%8)+:64], b == last_at - 1 || (last_at > beats && b == beats - 1), now_ns);
    end
  endfunction

  function automatic msg_bits_t order(int msg_type, int side, int ord_type, int tif, int participant,
                                      int instrument, longint clord, longint price, int qty,
                                      logic [31:0] handle = 0, int stp = 0, int scope = 0,
                                      longint unsigned ts = 0);
    return order_image(8'(msg_type), 8'(side), 8'(ord_type), 8'(tif), 16'(participant), 16'(instrument),
                       64'(clord), 64'(price), 32'(qty), handle, 16'(stp), 8'(scope), ts == 0 ? now_ns : ts);
  endfunction

  // the engine's part: journal the head of a queue, with a handle for a new order
  function automatic void journal_from(int kind, int port, int force_late = -1, longint delta = -1);
    ref_msg m;
    bit allocates;
    bit late;
    logic [31:0] handle;
    case (kind)
      KIND_ADMIN: m = model.admin[0];
      KIND_REJECT: m = model.rejected[port][0];
      default: m = model.held[port][0];
    endcase
    allocates = m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW;
    late = (kind == KIND_GATEWAY || kind == KIND_DISCONNECT) && m.arrival + SEQ_D_NS > m.timestamp + m.w_first;
    if (force_late >= 0) late = force_late[0];
    if (delta < 0) delta = (kind == KIND_GATEWAY || kind == KIND_DISCONNECT) ? longint'(m.w_first) : 0;
    handle = allocates ? make_handle(ORDER_W, next_index, 32'(seq)) : 0;
    if (allocates) next_index++;
    cycle += 5;
    model.journal(model.build_record(m, seq, late, allocates, handle, delta, cycle), model.display_beat(m));
    seq++;
  endfunction

  function automatic logic [31:0] handle_of(int index, longint unsigned at_seq);
    return make_handle(ORDER_W, index, 32'(at_seq));
  endfunction

  function automatic void admin(int op, int instrument, int participant, longint price, int a, int b, int scope);
    model.admin_write(8'(op), {16'(participant), 16'(instrument)}, price[31:0], price[63:32], 32'(a), 32'(b),
                      32'(scope));
    journal_from(KIND_ADMIN, 0);
  endfunction

  function automatic void expect_report(int port, int rpt_type, int reason, int side, logic [3:0] flags,
                                        int participant, int instrument, longint unsigned cause,
                                        longint clord, logic [31:0] handle, int event_index, longint price,
                                        longint qty, longint leaves);
    ref_report x;
    report_wire_t e;
    checks++;
    if (model.out_reports.size() == 0) begin
      fail($sformatf("report of seq %0d type %0d expected, none produced", cause, rpt_type));
      return;
    end
    x = model.out_reports.pop_front();
    e = '0;
    e.rpt_type = 8'(rpt_type);
    e.reason = 8'(reason);
    e.side = 8'(side);
    {e.done, e.priority_kept, e.aggressor, e.late} = flags;
    e.participant = 16'(participant);
    e.instrument = 16'(instrument);
    e.seq = cause;
    e.clord_id = 64'(clord);
    e.handle = handle;
    e.event_index = 32'(event_index);
    e.price = price;
    e.qty = 32'(qty);
    e.leaves = 32'(leaves);
    if (x.image != e || x.port != port)
      fail($sformatf("report mismatch\n  seen     %s\n  expected port %0d type %0d reason %0d side %0d flags %b part %0d instr %0d seq %0d clord %0h handle %0h ev %0d price %0d qty %0d leaves %0d",
                     x.describe(), port, rpt_type, reason, side, flags, participant, instrument, cause, clord,
                     handle, event_index, price, qty, leaves));
  endfunction

  function automatic void expect_md(int md_type, int side, int instrument, int md_seq, longint unsigned cause,
                                    longint price, int a, int b, int c = 0, int d = 0);
    ref_md x;
    md_wire_t e;
    checks++;
    if (model.out_md.size() == 0) begin
      fail($sformatf("md record type %0d of seq %0d expected, none produced", md_type, cause));
      return;
    end
    x = model.out_md.pop_front();
    e = '0;
    e.md_type = 8'(md_type);
    e.side = 8'(side);
    e.instrument = 16'(instrument);
    e.md_seq = 32'(md_seq);
    e.seq = cause;
    e.price = price;
    e.word_a = 32'(a);
    e.word_b = 32'(b);
    e.word_c = 32'(c);
    e.word_d = 32'(d);
    if (x.image != e)
      fail($sformatf("md mismatch\n  seen     %s\n  expected type %0d side %0d instr %0d md_seq %0d seq %0d price %0d a %0d b %0d c %0d d %0d",
                     x.describe(), md_type, side, instrument, md_seq, cause, price, a, b, c, d));
  endfunction

  function automatic void expect_quiet(string where);
    checks++;
    if (model.out_reports.size() != 0) fail($sformatf("%s: unexpected report %s", where, model.out_reports[0].describe()));
    if (model.out_md.size() != 0) fail($sformatf("%s: unexpected md %s", where, model.out_md[0].describe()));
    model.out_reports.delete();
    model.out_md.delete();
  endfunction

  // runs a step that must make the model flag exactly `count` errors
  function automatic void expect_model_errors(int errors_before, int count, string where);
    checks++;
    provoked += count;
    if (ref_log::errors - errors_before != count)
      fail($sformatf("%s: model flagged %0d errors, expected %0d", where, ref_log::errors - errors_before, count));
  endfunction

  // journals the head message with another timestamp, which the model must flag `count` times
  function automatic void journal_stamped(ref_msg m, longint unsigned ts, longint delta, int count, string where);
    jnl_record_t r;
    int errors_before;
    r = jnl_record_t'(model.build_record(m, seq, 0, 0, 0, delta, cycle));
    r.timestamp = ts;
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    model.journal(journal_seal(jnl_bits_t'(r)));
    ref_log::quiet = 0;
    expect_model_errors(errors_before, count, where);
    seq++;
  endfunction

  function automatic void expect_admin_error(reason_e cause, longint unsigned cause_seq, string where);
    checks++;
    if (model.admin_error_reg != {cause_seq[23:0], 8'(cause)})
      fail($sformatf("%s: ADMIN_ERROR %08h, expected %08h", where, model.admin_error_reg, {cause_seq[23:0], 8'(cause)}));
  endfunction

`include "tb_lme_model_iceberg.svh"
`include "tb_lme_model_stops.svh"
`include "tb_lme_model_wide.svh"

  initial begin
    longint unsigned s;
    longint unsigned ts_ahead;
    int errors_before;
    logic [31:0] h_sell, h_buy, h_a, h_b, h_c, h_cc, h_e8, h_121;

    model = new(NG, NI, NO, NL, LT, NP, 0);
    now_ns = 1_000_000;
    seq = 1;
    cycle = 0;
    next_index = 0;
    checks = 0;
    failures = 0;
    provoked = 0;
    model.set_hold_w(10_000, 0);

    // crc-64/xz check value
    checks++;
    if (crc64_xz_string("123456789") != 64'h995D_C9BB_DF19_39FA) fail("crc-64/xz check value");

    // level hash of key 0 and of one hand-computed key
    checks++;
    if (model.bucket_of(0, 0, 0, 0) != 0 || model.bucket_of(1, 0, 0, 0) != 0) fail("hash of key 0");
    // k = (1 << 14) | (1 << 13) | 5 = 24581, k * 0x9E3779B1 mod 2^32 = 0xE4B7C075, top 7 bits 0x72
    checks++;
    if (model.bucket_of(0, 1, 1, 5) != 'h72) fail($sformatf("hash ram 0 of (1,1,5): %0h", model.bucket_of(0, 1, 1, 5)));

    // configuration: participants 1 and 2 on ports 0 and 1, 3 on port 0 in group mode tests
    admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, 8'h01);
    admin(ADMIN_PART_CONFIG, 0, 2, 0, 0, 0, 8'h11);
    admin(ADMIN_PART_CONFIG, 0, 3, 0, 0, 0, 8'h03);
    admin(ADMIN_PART_CONFIG, 0, 4, 0, 0, 0, 8'h15);
    admin(ADMIN_INSTR_ENABLE, 0, 0, 0, 0, 0, 1);
    s = seq;
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_md(MD_PHASE, 0, 0, 1, s, 0, PHASE_CONTINUOUS, 0);
    expect_quiet("configuration");

    // smoke: one resting sell, one crossing buy
    send(0, order(MSG_NEW, SIDE_SELL, ORD_LIMIT, TIF_DAY, 1, 0, 'hA1, 10, 100));
    s = seq;
    h_sell = handle_of(0, s);
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_ACK, 0, 1, 4'b0000, 1, 0, s, 'hA1, h_sell, 0, 10, 100, 100);
    expect_md(MD_LEVEL_ADD, 1, 0, 2, s, 10, 100, 1);
    expect_quiet("rest");

    send(1, order(MSG_NEW, SIDE_BUY, ORD_LIMIT, TIF_DAY, 2, 0, 'hB1, 12, 30));
    s = seq;
    h_buy = handle_of(1, s);
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 0, s, 'hB1, h_buy, 0, 12, 30, 30);
    expect_report(1, RPT_FILL, 0, 0, 4'b1010, 2, 0, s, 'hB1, h_buy, 1, 10, 30, 0);
    expect_report(0, RPT_FILL, 0, 1, 4'b0000, 1, 0, s, 'hA1, h_sell, 2, 10, 30, 70);
    expect_md(MD_TRADE, 0, 0, 3, s, 10, 30, 1, 70, 1);
    expect_quiet("cross");

    // cancel the rest, then cancel again
    send(0, order(MSG_CANCEL, 0, 0, 0, 1, 0, 'hA2, 0, 0, h_sell));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_CANCELED, 0, 1, 4'b1000, 1, 0, s, 'hA1, h_sell, 0, 10, 70, 0);
    expect_md(MD_LEVEL_DELETE, 1, 0, 4, s, 10, 0, 0);
    send(0, order(MSG_CANCEL, 0, 0, 0, 1, 0, 'hA3, 0, 0, h_sell));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_REJECT, RSN_UNKNOWN_HANDLE, 0, 4'b0000, 1, 0, s, 'hA3, h_sell, 0, 0, 0, 0);
    expect_quiet("cancel");

    // ingress rejects, each with its reason and the arrival port
    send(0, order(MSG_NEW, 2, 0, 0, 1, 0, 'hC1, 10, 5));
    send(0, order(MSG_NEW, 0, 0, 0, 99, 0, 'hC2, 10, 5));
    send(0, order(MSG_NEW, 0, 0, 0, 1, 9, 'hC3, 10, 5));
    send(0, order(MSG_NEW, 0, 0, 0, 1, 0, 'hC4, 10, 0));
    send(0, order(MSG_NEW, 0, 0, 0, 2, 0, 'hC5, 10, 5));
    send(0, order(MSG_NEW, 0, 0, 0, 1, 0, 'hC6, 10, 5, 0, 0, 0, 1000));
    send(0, order(MSG_NEW, 0, 0, 0, 1, 0, 'hC7, 10, 5, 0, 0, 0, now_ns + 2_000_000));
    send(0, order(MSG_NEW, 0, 1, 0, 1, 0, 'hC8, 0, 5));
    send(0, order(MSG_MASS_CANCEL, 0, 0, 0, 1, 3, 'hC9, 0, 0));
    send(0, order(MSG_NEW, 0, 0, 0, 1, 0, 'hCA, 10, 5), 3, 3);
    send(0, order(MSG_NEW, 0, 0, 0, 1, 0, 'hCB, 10, 5), 11, 11);
    begin
      automatic reason_e want[11] = '{RSN_FIELD, RSN_PARTICIPANT, RSN_INSTRUMENT, RSN_QUANTITY, RSN_HOME_GATEWAY,
                            RSN_TS_REGRESSION, RSN_TS_AHEAD, RSN_FIELD, RSN_FIELD, RSN_LENGTH, RSN_LENGTH};
      checks++;
      if (model.rejected[0].size() != 11) fail($sformatf("%0d ingress rejects, expected 11", model.rejected[0].size()));
      for (int i = 0; i < 11 && model.rejected[0].size() > 0; i++) begin
        ref_msg m;
        m = model.rejected[0][0];
        if (m.reason != want[i]) fail($sformatf("ingress reject %0d: reason %0d, expected %0d", i, m.reason, want[i]));
        s = seq;
        journal_from(KIND_REJECT, 0);
        checks++;
        if (model.out_reports.size() != 1 || model.out_reports[0].port != 0 ||
            model.out_reports[0].image.reason != want[i] || model.out_reports[0].image.seq != s ||
            model.out_reports[0].stream != CLASS_TAKE)
          fail($sformatf("ingress reject %0d report", i));
        if (i == 9 && model.out_reports[0].image.qty != 0) fail("short message carries zero beyond beat 3");
        model.out_reports.delete();
      end
    end
    checks++;
    if (model.held[0].size() != 0) fail("a rejected message was held");
    // a good message after the long run is accepted
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'hCC, 20, 5));
    checks++;
    if (model.held[0].size() != 1) fail("message after the length run not accepted");
    h_cc = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();

    // rate limit: two per 1000 ns window on port 1
    model.set_rate(1, 1000, 2);
    now_ns += 5000;
    send(1, order(MSG_CANCEL, 0, 0, 0, 2, 0, 'hD1, 0, 0, 32'h7));
    send(1, order(MSG_CANCEL, 0, 0, 0, 2, 0, 'hD2, 0, 0, 32'h7));
    send(1, order(MSG_CANCEL, 0, 0, 0, 2, 0, 'hD3, 0, 0, 32'h7));
    checks++;
    if (model.held[1].size() != 2 || model.rejected[1].size() != 1 || model.rejected[1][0].reason != RSN_RATE)
      fail("rate limit");
    now_ns += 1000;
    send(1, order(MSG_CANCEL, 0, 0, 0, 2, 0, 'hD4, 0, 0, 32'h7));
    checks++;
    if (model.held[1].size() != 3) fail("rate window restart");
    model.set_rate(1, 0, 0);
    repeat (3) journal_from(KIND_GATEWAY, 1);
    journal_from(KIND_REJECT, 1);
    model.out_reports.delete();

    // pre-trade rejects
    admin(ADMIN_INSTR_ENABLE, 2, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_TICK, 3, 0, 0, 2, 5, 0);
    admin(ADMIN_INSTR_ENABLE, 3, 0, 0, 0, 0, 1);
    s = seq;
    admin(ADMIN_INSTR_PHASE, 3, 0, 0, 0, 0, PHASE_CONTINUOUS);
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 1000, 20, 0);
    model.out_md.delete();
    begin
      msg_bits_t bad[8];
      automatic reason_e want[8] = '{RSN_INSTR_DISABLED, RSN_PHASE, RSN_MAX_QTY, RSN_LADDER, RSN_BAND, RSN_LOT, RSN_TICK,
                           RSN_PART_DISABLED};
      bad[0] = order(MSG_NEW, 0, 0, 0, 1, 1, 'hE0, 10, 5);
      bad[1] = order(MSG_NEW, 0, 0, 0, 1, 2, 'hE1, 10, 5);
      bad[2] = order(MSG_NEW, 0, 0, 0, 1, 0, 'hE2, 10, 1001);
      bad[3] = order(MSG_NEW, 0, 0, 0, 1, 0, 'hE3, 256, 5);
      bad[4] = order(MSG_NEW, 0, 0, 0, 1, 0, 'hE4, 21, 5);
      bad[5] = order(MSG_NEW, 0, 0, 0, 1, 3, 'hE5, 10, 7);
      bad[6] = order(MSG_NEW, 0, 0, 0, 1, 3, 'hE6, 11, 5);
      bad[7] = order(MSG_NEW, 0, 0, 0, 5, 0, 'hE7, 10, 5);
      admin(ADMIN_PART_CONFIG, 0, 5, 0, 0, 0, 8'h00);
      for (int i = 0; i < 8; i++) begin
        logic [31:0] h;
        send(0, bad[i]);
        s = seq;
        h = handle_of(next_index, s);
        journal_from(KIND_GATEWAY, 0);
        expect_report(0, RPT_REJECT, want[i], 0, 4'b1000, i == 7 ? 5 : 1, i == 0 ? 1 : i == 1 ? 2 : i == 5 || i == 6 ? 3 : 0,
                      s, 'hE0 + i, h, 0, i == 3 ? 256 : i == 4 ? 21 : i == 6 ? 11 : 10,
                      i == 2 ? 1001 : i == 5 ? 7 : 5, 0);
        expect_quiet($sformatf("pre-trade reject %0d", i));
      end
    end
    // band edge: position 256 + 20 is inside
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'hE8, 20, 5));
    s = seq;
    h_e8 = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_ACK, 0, 1, 4'b0000, 1, 0, s, 'hE8, h_e8, 0, 20, 5, 5);
    expect_md(MD_LEVEL_CHANGE, 1, 0, 6, s, 20, 10, 2);
    expect_quiet("band edge");
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0, 0);

    // store full: a new order journaled without a handle far below the store size is flagged
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'hE9, 20, 5));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    model.journal(model.build_record(model.held[0][0], seq, 0, 0, 0, 10_000, cycle));
    ref_log::quiet = 0;
    expect_model_errors(errors_before, 1, "store full with free handles");
    expect_report(0, RPT_REJECT, RSN_STORE_FULL, 1, 4'b1000, 1, 0, seq, 'hE9, 0, 0, 20, 5, 0);
    seq++;

    // fok exactly equal to three levels on instrument 3 (tick 2, lot 5)
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'hF1, 20, 10));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'hF2, 22, 10));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'hF3, 24, 5));
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    send(1, order(MSG_NEW, SIDE_BUY, 0, TIF_FOK, 2, 3, 'hF4, 24, 30));
    s = seq;
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_REJECT, RSN_FOK_UNFILLABLE, 0, 4'b1000, 2, 3, s, 'hF4, handle_of(next_index - 1, s), 0, 24, 30, 0);
    expect_quiet("fok unfillable");
    send(1, order(MSG_NEW, SIDE_BUY, 0, TIF_FOK, 2, 3, 'hF5, 24, 25));
    s = seq;
    h_c = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 3, s, 'hF5, h_c, 0, 24, 25, 25);
    expect_report(1, RPT_FILL, 0, 0, 4'b0010, 2, 3, s, 'hF5, h_c, 1, 20, 10, 15);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 3, s, 'hF1, handle_of(next_index - 5, s - 4), 2, 20, 10, 0);
    expect_report(1, RPT_FILL, 0, 0, 4'b0010, 2, 3, s, 'hF5, h_c, 3, 22, 10, 5);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 3, s, 'hF2, handle_of(next_index - 4, s - 3), 4, 22, 10, 0);
    expect_report(1, RPT_FILL, 0, 0, 4'b1010, 2, 3, s, 'hF5, h_c, 5, 24, 5, 0);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 3, s, 'hF3, handle_of(next_index - 3, s - 2), 6, 24, 5, 0);
    expect_md(MD_TRADE, 0, 3, 5, s, 20, 10, 1, 0, 0);
    expect_md(MD_TRADE, 0, 3, 6, s, 22, 10, 1, 0, 0);
    expect_md(MD_TRADE, 0, 3, 7, s, 24, 5, 1, 0, 0);
    expect_quiet("fok exact");

    // self-trade: participant 3 (cancel oldest, port 0) and 4 (cancel both, port 1) share group 7
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 3, 0, 'h101, 30, 10, 0, 7));
    s = seq;
    h_a = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'h102, 30, 10));
    h_b = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    // book at 30: 10 (group 7), 10; also 20: 10 (two orders of 5). buy 12 at 30 from participant 3 (oldest)
    send(0, order(MSG_NEW, SIDE_BUY, 0, TIF_IOC, 3, 0, 'h103, 30, 25, 0, 7));
    s = seq;
    h_c = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_ACK, 0, 0, 4'b0000, 3, 0, s, 'h103, h_c, 0, 30, 25, 25);
    expect_report(0, RPT_FILL, 0, 0, 4'b0010, 3, 0, s, 'h103, h_c, 1, 20, 5, 20);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'hCC, h_cc, 2, 20, 5, 0);
    expect_report(0, RPT_FILL, 0, 0, 4'b0010, 3, 0, s, 'h103, h_c, 3, 20, 5, 15);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'hE8, h_e8, 4, 20, 5, 0);
    expect_report(0, RPT_UNSOLICITED, RSN_SELF_TRADE, 1, 4'b1000, 3, 0, s, 'h101, h_a, 5, 30, 10, 0);
    expect_report(0, RPT_FILL, 0, 0, 4'b0010, 3, 0, s, 'h103, h_c, 6, 30, 10, 5);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'h102, h_b, 7, 30, 10, 0);
    expect_report(0, RPT_UNSOLICITED, RSN_IOC_REMAINDER, 0, 4'b1000, 3, 0, s, 'h103, h_c, 8, 30, 5, 0);
    expect_md(MD_TRADE, 0, 0, 9, s, 20, 10, 2, 0, 0);
    expect_md(MD_TRADE, 0, 0, 10, s, 30, 10, 1, 0, 0);
    expect_quiet("self-trade cancel oldest");

    // cancel both: resting group order and the aggressor, no fill
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 3, 0, 'h111, 40, 10, 0, 7));
    h_a = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 4, 0, 'h112, 40, 10, 0, 7));
    s = seq;
    h_b = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_ACK, 0, 0, 4'b0000, 4, 0, s, 'h112, h_b, 0, 40, 10, 10);
    expect_report(0, RPT_UNSOLICITED, RSN_SELF_TRADE, 1, 4'b1000, 3, 0, s, 'h111, h_a, 1, 40, 10, 0);
    expect_report(1, RPT_UNSOLICITED, RSN_SELF_TRADE, 0, 4'b1000, 4, 0, s, 'h112, h_b, 2, 40, 10, 0);
    expect_md(MD_LEVEL_DELETE, 1, 0, 12, s, 40, 0, 0);
    expect_quiet("self-trade cancel both");

    // replace: keep priority on a decrease, move on an increase, cross on a price change
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'h121, 50, 20));
    s = seq;
    h_a = handle_of(next_index, s);
    h_121 = h_a;
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'h122, 50, 20));
    h_b = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    send(0, order(MSG_REPLACE, 0, 0, 0, 1, 0, 'h123, 50, 15, h_a));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_REPLACED, 0, 1, 4'b0100, 1, 0, s, 'h123, h_a, 0, 50, 15, 15);
    expect_md(MD_LEVEL_CHANGE, 1, 0, 15, s, 50, 35, 2);
    send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 0, 'h124, 45, 5));
    h_c = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 1);
    model.out_reports.delete();
    model.out_md.delete();
    // replace the second sell down to 45: it crosses the resting buy and rests with 15
    send(0, order(MSG_REPLACE, 0, 0, 0, 1, 0, 'h125, 45, 20, h_b));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_REPLACED, 0, 1, 4'b0000, 1, 0, s, 'h125, h_b, 0, 45, 20, 20);
    expect_report(0, RPT_FILL, 0, 1, 4'b0010, 1, 0, s, 'h125, h_b, 1, 45, 5, 15);
    expect_report(1, RPT_FILL, 0, 0, 4'b1000, 2, 0, s, 'h124, h_c, 2, 45, 5, 0);
    expect_md(MD_LEVEL_CHANGE, 1, 0, 17, s, 50, 15, 1);
    expect_md(MD_TRADE, 1, 0, 18, s, 45, 5, 1, 0, 0);
    expect_md(MD_LEVEL_ADD, 1, 0, 19, s, 45, 15, 1);
    expect_quiet("replace across");
    // replace at or below filled
    send(0, order(MSG_REPLACE, 0, 0, 0, 1, 0, 'h126, 45, 5, h_b));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_REJECT, RSN_REPLACE_FILLED, 1, 4'b0000, 1, 0, s, 'h126, h_b, 0, 45, 5, 15);
    expect_quiet("replace filled");

    // market buy with protection 2 ticks: best ask 45, limit 47, fills 15 at 45, remainder cancelled
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 2, 0, 0);
    send(1, order(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 2, 0, 'h131, 0, 40));
    s = seq;
    h_c = handle_of(next_index, s);
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 0, s, 'h131, h_c, 0, 0, 40, 40);
    expect_report(1, RPT_FILL, 0, 0, 4'b0010, 2, 0, s, 'h131, h_c, 1, 45, 15, 25);
    expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'h125, h_b, 2, 45, 15, 0);
    expect_report(1, RPT_UNSOLICITED, RSN_MARKET_REMAINDER, 0, 4'b1000, 2, 0, s, 'h131, h_c, 3, 0, 25, 0);
    expect_md(MD_TRADE, 0, 0, 20, s, 45, 15, 1, 0, 0);
    expect_quiet("market order");
    // market sell with no bid
    send(1, order(MSG_NEW, SIDE_SELL, ORD_MARKET, TIF_IOC, 2, 0, 'h132, 0, 40));
    s = seq;
    journal_from(KIND_GATEWAY, 1);
    expect_report(1, RPT_REJECT, RSN_NO_LIQUIDITY, 1, 4'b1000, 2, 0, s, 'h132, handle_of(next_index - 1, s), 0, 0, 40, 0);
    expect_quiet("no liquidity");

    // reference move: ask at 50 (position 306) survives a move to 100 (s = 1), a bid at -200 is purged
    send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 0, 'h141, -200, 5));
    h_c = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 1);
    model.out_reports.delete();
    model.out_md.delete();
    s = seq;
    admin(ADMIN_INSTR_REF, 0, 0, 100, 0, 0, 0);
    expect_report(1, RPT_UNSOLICITED, RSN_PURGE, 0, 4'b1000, 2, 0, s, 'h141, h_c, 0, -200, 5, 0);
    expect_md(MD_LEVEL_DELETE, 0, 0, 22, s, -200, 0, 0);
    expect_quiet("reference move");
    checks++;
    // d = 356, s = 5 - 4 = 1: base -192, base index 64, reference position 292
    if (model.instr[0].ladder_base != -192 || model.instr[0].base_index != 64 || model.instr[0].ref_pos != 292)
      fail($sformatf("ladder after move: base %0d index %0d ref %0d", model.instr[0].ladder_base,
                     model.instr[0].base_index, model.instr[0].ref_pos));
    // a move off the ladder purges everything
    s = seq;
    admin(ADMIN_INSTR_REF, 0, 0, 5000, 0, 0, 0);
    expect_report(0, RPT_UNSOLICITED, RSN_PURGE, 1, 4'b1000, 1, 0, s, 'h123, h_121, 0, 50, 15, 0);
    expect_md(MD_LEVEL_DELETE, 1, 0, 23, s, 50, 0, 0);
    expect_quiet("full purge");
    checks++;
    if (model.instr[0].ladder_base != 5000 - 256 || model.instr[0].ref_pos != 256) fail("ladder after full purge");

    // admin errors: bad phase step, tick change outside closed, unknown op
    errors_before = int'(model.counter[7]);
    s = seq;
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    expect_admin_error(RSN_PHASE, s, "refused phase step");
    s = seq;
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 2, 1, 0);
    expect_admin_error(RSN_PHASE, s, "tick change outside closed");
    s = seq;
    admin(12, 0, 0, 0, 0, 0, 0);
    expect_admin_error(RSN_FIELD, s, "unknown op");
    s = seq;
    admin(ADMIN_INSTR_REF, 3, 0, 21, 0, 0, 0);
    expect_admin_error(RSN_TICK, s, "reference off the tick");
    checks++;
    if (model.counter[7] - errors_before != 4) fail($sformatf("admin errors %0d, expected 4", model.counter[7] - errors_before));
    expect_quiet("admin errors");

    // levels full: both candidate buckets of a new level occupied
    begin
      int b0, b1, cidx;
      cidx = (model.instr[2].base_index + 256 + 5) % LT;
      b0 = model.bucket_of(0, 2, SIDE_BUY, cidx);
      b1 = model.bucket_of(1, 2, SIDE_BUY, cidx);
      model.bucket_used[0][b0] = 4;
      model.bucket_used[1][b1] = 4;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CONTINUOUS);
      model.out_md.delete();
      send(0, order(MSG_NEW, SIDE_BUY, 0, 0, 1, 2, 'h151, 5, 10));
      s = seq;
      journal_from(KIND_GATEWAY, 0);
      expect_report(0, RPT_REJECT, RSN_LEVELS_FULL, 0, 4'b1000, 1, 2, s, 'h151, handle_of(next_index - 1, s), 0, 5, 10, 0);
      expect_quiet("levels full");
      model.bucket_used[0][b0] = 0;
      model.bucket_used[1][b1] = 0;
    end

    // mass cancel of participant 1 in instrument 3, then a disconnect of port 1
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'h161, 30, 5));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'h162, 32, 5));
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    send(0, order(MSG_MASS_CANCEL, 0, 0, 0, 1, 3, 'h163, 0, 0, 0, 0, 1));
    s = seq;
    journal_from(KIND_GATEWAY, 0);
    expect_report(0, RPT_MASS_ACK, 0, 0, 4'b0000, 1, 3, s, 'h163, 0, 0, 0, 0, 0);
    expect_report(0, RPT_MASS_ACK, 0, 0, 4'b1000, 1, 3, s, 'h163, 0, 1, 0, 2, 0);
    expect_md(MD_LEVEL_DELETE, 1, 3, 10, s, 30, 0, 0);
    expect_md(MD_LEVEL_DELETE, 1, 3, 11, s, 32, 0, 0);
    expect_quiet("mass cancel");

    // sequencing: late flag, window order, release time, gap
    model.set_hold_w(500, cycle);
    admin(ADMIN_PART_CONFIG, 0, 6, 0, 0, 0, 8'h21);
    admin(ADMIN_PART_CONFIG, 0, 7, 0, 0, 0, 8'h31);
    now_ns += 10_000;
    send(2, order(MSG_CANCEL, 0, 0, 0, 6, 0, 'h171, 0, 0, 32'h1, 0, 0, now_ns - 100));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    journal_from(KIND_GATEWAY, 2, 1);
    ref_log::quiet = 0;
    expect_model_errors(errors_before, 1, "wrong late flag");
    now_ns += 10_000;
    send(2, order(MSG_CANCEL, 0, 0, 0, 6, 0, 'h172, 0, 0, 32'h1, 0, 0, now_ns - 100));
    send(3, order(MSG_CANCEL, 0, 0, 0, 7, 0, 'h173, 0, 0, 32'h1, 0, 0, now_ns - 200));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    journal_from(KIND_GATEWAY, 2);
    journal_from(KIND_GATEWAY, 3);
    ref_log::quiet = 0;
    expect_model_errors(errors_before, 1, "larger key released first");
    send(0, order(MSG_CANCEL, 0, 0, 0, 1, 0, 'h174, 0, 0, 32'h1, 0, 0, now_ns - 2000));
    errors_before = ref_log::errors;
    journal_from(KIND_GATEWAY, 0);
    expect_model_errors(errors_before, 0, "late message out of order");
    send(3, order(MSG_CANCEL, 0, 0, 0, 7, 0, 'h175, 0, 0, 32'h1, 0, 0, now_ns));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    journal_from(KIND_GATEWAY, 3, -1, 100);
    ref_log::quiet = 0;
    expect_model_errors(errors_before, 1, "released errors_before timestamp plus W");
    seq++;
    send(3, order(MSG_CANCEL, 0, 0, 0, 7, 0, 'h176, 0, 0, 32'h1, 0, 0, now_ns));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    journal_from(KIND_GATEWAY, 3);
    ref_log::quiet = 0;
    expect_model_errors(errors_before, 1, "sequence gap");
    model.out_reports.delete();
    model.out_md.delete();

    // disconnect of port 1 cancels participants homed there (2 and 4)
    send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 3, 'h181, 10, 5));
    journal_from(KIND_GATEWAY, 1);
    model.out_reports.delete();
    model.out_md.delete();
    model.link_change(1, 0, now_ns);
    s = seq;
    journal_from(KIND_DISCONNECT, 1);
    expect_report(1, RPT_MASS_ACK, 0, 0, 4'b0000, 0, 0, s, 0, 0, 0, 0, 0, 0);
    expect_report(1, RPT_MASS_ACK, 0, 0, 4'b1000, 0, 0, s, 0, 0, 1, 0, 1, 0);
    expect_md(MD_LEVEL_DELETE, 0, 3, 13, s, 10, 0, 0);
    expect_quiet("disconnect");

    // close instrument 3: orders expire
    now_ns += 100;
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 3, 'h191, 40, 5));
    h_a = handle_of(next_index, seq);
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    s = seq;
    admin(ADMIN_INSTR_PHASE, 3, 0, 0, 0, 0, PHASE_CLOSED);
    expect_report(0, RPT_UNSOLICITED, RSN_EXPIRY, 1, 4'b1000, 1, 3, s, 'h191, h_a, 0, 40, 5, 0);
    expect_md(MD_PHASE, 0, 3, 15, s, 0, PHASE_CLOSED, 0);
    expect_md(MD_LEVEL_DELETE, 1, 3, 16, s, 40, 0, 0);
    expect_quiet("expiry");

    // disconnect marker behind a message stamped ahead of the time input takes that stamp
    now_ns += 20_000;
    ts_ahead = now_ns + 5000;
    send(2, order(MSG_CANCEL, 0, 0, 0, 6, 0, 'h1A1, 0, 0, 32'h1, 0, 0, ts_ahead));
    model.link_change(2, 0, now_ns);
    checks++;
    if (model.held[2].size() != 2 || model.held[2][1].timestamp != ts_ahead || model.held[2][1].ts_slack != 0)
      fail("marker not stamped with the last accepted timestamp");
    errors_before = ref_log::errors;
    journal_from(KIND_GATEWAY, 2);
    journal_from(KIND_DISCONNECT, 2);
    expect_model_errors(errors_before, 0, "marker at the last accepted timestamp");
    model.out_reports.delete();
    model.out_md.delete();
    now_ns += 20_000;
    send(3, order(MSG_CANCEL, 0, 0, 0, 7, 0, 'h1A2, 0, 0, 32'h1, 0, 0, now_ns + 5000));
    model.link_change(3, 0, now_ns);
    journal_from(KIND_GATEWAY, 3);
    journal_stamped(model.held[3][0], now_ns, 500, 2, "marker stamped with the time input alone");
    model.out_reports.delete();
    model.out_md.delete();

    // an admin record carries a zero timestamp
    model.admin_write(8'(ADMIN_CHECKPOINT), 0, 0, 0, 0, 0, 0);
    journal_stamped(model.admin[0], 5, 0, 1, "admin record with a timestamp");

    // a home change lets reports in flight go to the new home
    model.home_move_part.delete();
    model.home_move_port.delete();
    admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, 8'h11);
    admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, 8'h11);
    checks++;
    if (model.home_move_part.size() != 1 || model.home_move_part[0] != 1 || model.home_move_port[0] != 1)
      fail("home change not announced exactly once");
    model.home_move_part.delete();
    model.home_move_port.delete();
    admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, 8'h01);
    model.home_move_part.delete();
    model.home_move_port.delete();

    // snapshot: begin, bids from low to high, asks from low to high, end, in that order
    admin(ADMIN_INSTR_ENABLE, 1, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CONTINUOUS);
    send(0, order(MSG_NEW, SIDE_BUY, 0, 0, 1, 1, 'h1B1, 5, 4));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_BUY, 0, 0, 1, 1, 'h1B2, 3, 6));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 1, 'h1B3, 12, 7));
    journal_from(KIND_GATEWAY, 0);
    send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 1, 'h1B4, 9, 8));
    journal_from(KIND_GATEWAY, 0);
    model.out_reports.delete();
    model.out_md.delete();
    s = seq;
    admin(ADMIN_SNAPSHOT, 1, 0, 0, 0, 0, 0);
    checks++;
    foreach (model.out_md[i]) if (model.out_md[i].unordered) fail("snapshot record left unordered");
    expect_md(MD_SNAPSHOT_BEGIN, 0, 1, 6, s, 0, 0, 0);
    expect_md(MD_SNAPSHOT_LEVEL, SIDE_BUY, 1, 7, s, 3, 6, 1);
    expect_md(MD_SNAPSHOT_LEVEL, SIDE_BUY, 1, 8, s, 5, 4, 1);
    expect_md(MD_SNAPSHOT_LEVEL, SIDE_SELL, 1, 9, s, 9, 8, 1);
    expect_md(MD_SNAPSHOT_LEVEL, SIDE_SELL, 1, 10, s, 12, 7, 1);
    expect_md(MD_SNAPSHOT_END, 0, 1, 11, s, 0, 0, 0);
    expect_quiet("snapshot");

    // the phase record leads the expiries and is not matched out of order
    s = seq;
    admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CLOSED);
    checks++;
    if (model.out_md.size() != 5 || model.out_md[0].unordered || !model.out_md[1].unordered)
      fail("phase record not first and ordered");
    expect_md(MD_PHASE, 0, 1, 12, s, 0, PHASE_CLOSED, 0);
    model.out_reports.delete();
    model.out_md.delete();

    // admin error causes: index out of range and invalid tick arguments
    errors_before = int'(model.counter[7]);
    s = seq;
    admin(ADMIN_INSTR_ENABLE, NI, 0, 0, 0, 0, 1);
    expect_admin_error(RSN_INSTRUMENT, s, "instrument out of range");
    s = seq;
    admin(ADMIN_PART_CONFIG, 0, NP, 0, 0, 0, 8'h01);
    expect_admin_error(RSN_PARTICIPANT, s, "participant out of range");
    s = seq;
    admin(ADMIN_PART_CANCEL, NI, 1, 0, 0, 0, SCOPE_PART_INSTR);
    expect_admin_error(RSN_INSTRUMENT, s, "participant cancel in an instrument out of range");
    s = seq;
    admin(ADMIN_INSTR_TICK, 1, 0, 0, 0, 1, 0);
    expect_admin_error(RSN_TICK, s, "zero tick");
    s = seq;
    admin(ADMIN_INSTR_TICK, 1, 0, 0, 2, 0, 0);
    expect_admin_error(RSN_TICK, s, "zero lot");
    admin(ADMIN_INSTR_REF, 1, 0, 3, 0, 0, 0);
    s = seq;
    admin(ADMIN_INSTR_TICK, 1, 0, 0, 2, 1, 0);
    expect_admin_error(RSN_TICK, s, "reference not a multiple of the new tick");
    checks++;
    if (model.counter[7] - errors_before != 6) fail($sformatf("admin errors %0d, expected 6", model.counter[7] - errors_before));
    model.out_reports.delete();
    model.out_md.delete();

    // an instrument mass cancel sends an unsolicited cancel per order and no ack
    begin
      logic [31:0] h_sell2, h_buy2;
      int md_base;
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 2, 'h1C1, 30, 5));
      h_sell2 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 2, 'h1C2, 10, 4));
      h_buy2 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 1);
      model.out_reports.delete();
      model.out_md.delete();
      md_base = int'(model.instr[2].md_seq);
      s = seq;
      admin(ADMIN_INSTR_CANCEL, 2, 0, 0, 0, 0, 0);
      expect_report(1, RPT_UNSOLICITED, RSN_INSTR_CANCEL, 0, 4'b1000, 2, 2, s, 'h1C2, h_buy2, 0, 10, 4, 0);
      expect_report(0, RPT_UNSOLICITED, RSN_INSTR_CANCEL, 1, 4'b1000, 1, 2, s, 'h1C1, h_sell2, 1, 30, 5, 0);
      expect_md(MD_LEVEL_DELETE, 0, 2, md_base + 1, s, 10, 0, 0);
      expect_md(MD_LEVEL_DELETE, 1, 2, md_base + 2, s, 30, 0, 0);
      expect_quiet("instrument cancel");
      checks++;
      if (model.live_orders() != 0) fail($sformatf("%0d orders live after the instrument cancel", model.live_orders()));
    end

    // late heads go round-robin from the port after the last late port taken
    checks++;
    model.last_late_port = -1;
    if (model.late_first(3, 1) != 1) fail("late heads after reset: port 1 must lead port 3");
    model.last_late_port = 1;
    if (model.late_first(1, 3) != 3 || model.late_first(0, 2) != 2) fail("late heads after port 1");
    model.last_late_port = 3;
    if (model.late_first(3, 2) != 2 || model.late_first(1, 0) != 0) fail("late heads after port 3");
    model.link_change(2, 1, now_ns);
    model.link_change(3, 1, now_ns);
    now_ns += 10_000;
    send(2, order(MSG_CANCEL, 0, 0, 0, 6, 0, 'h1D1, 0, 0, 32'h1, 0, 0, now_ns - 2000));
    journal_from(KIND_GATEWAY, 2);
    checks++;
    if (model.last_late_port != 2) fail($sformatf("last late port %0d after a late record of port 2", model.last_late_port));
    model.out_reports.delete();
    model.out_md.delete();

    // a disconnect marker's stamp becomes the port's last accepted timestamp
    begin
      longint unsigned ts_before;
      now_ns += 10_000;
      ts_before = model.last_ts[0];
      model.link_change(0, 0, now_ns);
      checks++;
      if (ts_before >= now_ns - 5000 || model.last_ts[0] != now_ns)
        fail($sformatf("marker stamped %0d left the last accepted timestamp at %0d", now_ns, model.last_ts[0]));
      journal_from(KIND_DISCONNECT, 0);
      model.link_change(0, 1, now_ns);
      send(0, order(MSG_CANCEL, 0, 0, 0, 1, 0, 'h1E1, 0, 0, 32'h1, 0, 0, now_ns - 5000));
      checks++;
      if (model.rejected[0].size() != 1 || model.held[0].size() != 0 ||
          model.rejected[0][0].reason != RSN_TS_REGRESSION)
        fail("a message stamped below the marker but above the earlier last accepted stamp was not a TS_REGRESSION reject");
      journal_from(KIND_REJECT, 0);
      model.out_reports.delete();
      model.out_md.delete();
    end

    // a walk that reaches instrument 0 after a later aggressor: the filled order is skipped and not counted
    begin
      logic [31:0] h_fa, h_fb, h_ioc;
      longint unsigned s_mass;
      int md0, md2;
      now_ns += 10_000;
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'h1F1, 5000, 2));
      h_fa = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 0, 'h1F2, 5001, 2));
      h_fb = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 2, 'h1F5, 30, 1));
      journal_from(KIND_GATEWAY, 0);
      model.out_reports.delete();
      model.out_md.delete();
      md0 = int'(model.instr[0].md_seq);
      md2 = int'(model.instr[2].md_seq);
      model.walk_late_instrument = 0;
      send(0, order(MSG_MASS_CANCEL, 0, 0, 0, 1, 0, 'h1F4, 0, 0));
      s_mass = seq;
      journal_from(KIND_GATEWAY, 0);
      expect_report(0, RPT_MASS_ACK, 0, 0, 4'b0000, 1, 0, s_mass, 'h1F4, 0, 0, 0, 0, 0);
      expect_md(MD_LEVEL_DELETE, 1, 2, md2 + 1, s_mass, 30, 0, 0);
      expect_quiet("walk held before instrument 0");
      send(1, order(MSG_NEW, SIDE_BUY, 0, TIF_IOC, 2, 0, 'h1F3, 5001, 3));
      s = seq;
      h_ioc = handle_of(next_index, s);
      journal_from(KIND_GATEWAY, 1);
      expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 0, s, 'h1F3, h_ioc, 0, 5001, 3, 3);
      expect_report(1, RPT_FILL, 0, 0, 4'b0010, 2, 0, s, 'h1F3, h_ioc, 1, 5000, 2, 1);
      expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'h1F1, h_fa, 2, 5000, 2, 0);
      expect_report(1, RPT_FILL, 0, 0, 4'b1010, 2, 0, s, 'h1F3, h_ioc, 3, 5001, 1, 0);
      expect_report(0, RPT_FILL, 0, 1, 4'b0000, 1, 0, s, 'h1F2, h_fb, 4, 5001, 1, 1);
      expect_report(0, RPT_MASS_ACK, 0, 0, 4'b1000, 1, 0, s_mass, 'h1F4, 0, 1, 0, 2, 0);
      expect_md(MD_TRADE, 0, 0, md0 + 1, s, 5000, 2, 1, 0, 0);
      expect_md(MD_TRADE, 0, 0, md0 + 2, s, 5001, 1, 1, 1, 1);
      expect_md(MD_LEVEL_DELETE, 1, 0, md0 + 3, s_mass, 5001, 0, 0);
      expect_quiet("walk after the aggressor");
      model.walk_late_instrument = -1;
      checks++;
      if (model.live_orders() != 0) fail($sformatf("%0d orders live after the walk", model.live_orders()));
    end

    // a book on both sides of price zero, in a model of its own
    begin
      lme_model main;
      longint unsigned main_seq;
      int main_index;
      logic [31:0] h_neg, h_cross;
      main = model;
      main_seq = seq;
      main_index = next_index;
      model = new(NG, NI, NO, NL, LT, NP, 0);
      model.set_hold_w(10_000, 0);
      seq = 1;
      next_index = 0;
      admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, 8'h01);
      admin(ADMIN_PART_CONFIG, 0, 2, 0, 0, 0, 8'h11);
      admin(ADMIN_INSTR_ENABLE, 0, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
      now_ns += 10_000;
      send(0, order(MSG_NEW, SIDE_SELL, ORD_LIMIT, TIF_DAY, 1, 0, 'h201, 23, 5));
      journal_from(KIND_GATEWAY, 0);
      send(0, order(MSG_NEW, SIDE_SELL, ORD_LIMIT, TIF_DAY, 1, 0, 'h202, -3, 2));
      h_neg = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      model.out_reports.delete();
      model.out_md.delete();
      send(1, order(MSG_NEW, SIDE_BUY, ORD_LIMIT, TIF_DAY, 2, 0, 'h203, -3, 2));
      s = seq;
      h_cross = handle_of(next_index, s);
      journal_from(KIND_GATEWAY, 1);
      expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 0, s, 'h203, h_cross, 0, -3, 2, 2);
      expect_report(1, RPT_FILL, 0, 0, 4'b1010, 2, 0, s, 'h203, h_cross, 1, -3, 2, 0);
      expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 0, s, 'h202, h_neg, 2, -3, 2, 0);
      expect_md(MD_TRADE, 0, 0, 4, s, -3, 2, 1, 0, 0);
      expect_quiet("best ask below zero beside one above");
      model.self_check();
      model = main;
      seq = main_seq;
      next_index = main_index;
    end

`include "tb_lme_model_auction.svh"
    iceberg_cases();
    model.self_check();
    stop_cases();
    wide_cases();
    checks++;
    if (ref_log::errors != provoked) fail($sformatf("%0d model errors, %0d provoked", ref_log::errors, provoked));
    $display("model self-test: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
