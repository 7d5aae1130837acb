module tb_lme_model_walk;

  import lme_pkg::*;
  import lme_ref_pkg::*;
  import lme_tb_pkg::*;

  localparam int NG = 4;
  localparam int NI = 2;
  localparam int NO = 1024;
  localparam int NL = 1024;
  localparam int LT = 512;
  localparam int NP = 16;
  localparam int ORDER_W = 10;

  // The engine's part is played by a second model, which runs every walk at once or, with
  // walk_late_instrument, after the instrument's next message. Its outputs reach the scoreboard as the
  // engine's, and the model under test places the walker cancels from them.
  lme_model engine;
  lme_model model;
  lme_scoreboard scoreboard;
  longint unsigned now_ns;
  longint unsigned seq;
  longint unsigned cycle;
  int checks;
  int failures;
  // a TRIGGERED report of the engine that never reaches the scoreboard
  bit drop_triggered;

  function automatic void fail(string text);
    failures++;
    $display("ERROR: %s", text);
  endfunction

  function automatic void start();
    scoreboard_md_view view;
    engine = new(NG, NI, NO, NL, LT, NP, ALLOC_PRICE_TIME);
    model = new(NG, NI, NO, NL, LT, NP, ALLOC_PRICE_TIME);
    scoreboard = new(model, NG);
    view = new(scoreboard);
    model.walks.view = view;
    now_ns = 1_000_000;
    seq = 1;
    cycle = 0;
    for (int p = 0; p < 4; p++) admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, ((p % NG) << 4) | 1);
    for (int i = 0; i < NI; i++) begin
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, PHASE_CONTINUOUS);
    end
  endfunction

  // the engine's outputs so far, as the engine would send them
  function automatic void engine_outputs();
    while (engine.out_reports.size() > 0) begin
      ref_report x;
      x = engine.out_reports.pop_front();
      if (drop_triggered && x.image.rpt_type == RPT_TRIGGERED) continue;
      scoreboard.observe_report(x.port, rpt_bits_t'(x.image));
    end
    while (engine.out_md.size() > 0) begin
      ref_md x;
      x = engine.out_md.pop_front();
      scoreboard.observe_md(md_bits_t'(x.image), x.beats);
    end
  endfunction

  // one journal record for both models, with the engine's lowest free index for a new order; every record
  // is late, since W is 0
  function automatic void journal_from(int kind, int port);
    ref_msg m;
    bit allocates;
    logic [31:0] handle;
    jnl_bits_t bits;
    jnl_beat_t third;
    int index;
    case (kind)
      KIND_ADMIN: m = engine.admin[0];
      KIND_REJECT: m = engine.rejected[port][0];
      default: m = engine.held[port][0];
    endcase
    allocates = m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW;
    handle = 0;
    if (allocates) begin
      index = 0;
      while (engine.orders.exists(index)) index++;
      handle = make_handle(ORDER_W, index, 32'(seq));
    end
    cycle += 5;
    bits = engine.build_record(m, seq, kind == KIND_GATEWAY, allocates, handle, 0, cycle);
    third = engine.display_beat(m);
    engine.journal(bits, third);
    engine_outputs();
    model.journal(bits, third);
    scoreboard.collect();
    seq++;
  endfunction

  function automatic void admin(int op, int instrument, int participant, longint price, int a, int b, int scope);
    engine.admin_write(8'(op), {16'(participant), 16'(instrument)}, price[31:0], price[63:32], 32'(a), 32'(b),
                       32'(scope));
    model.admin_write(8'(op), {16'(participant), 16'(instrument)}, price[31:0], price[63:32], 32'(a), 32'(b),
                      32'(scope));
    journal_from(KIND_ADMIN, 0);
  endfunction

  function automatic void enter(int participant, msg_bits_t bits);
    int port;
    port = participant % NG;
    bits[8*40+:64] = now_ns;
    for (int b = 0; b < MSG_BEATS; b++) begin
      now_ns += 3;
      engine.rx_beat(port, bits[64*b+:64], b == MSG_BEATS - 1, now_ns);
      model.rx_beat(port, bits[64*b+:64], b == MSG_BEATS - 1, now_ns);
    end
    journal_from(engine.rejected[port].size() > 0 ? KIND_REJECT : KIND_GATEWAY, port);
  endfunction

  function automatic msg_bits_t limit(int participant, int side, longint price, int qty, longint clord);
    return order_image(MSG_NEW, 8'(side), ORD_LIMIT, TIF_DAY, 16'(participant), 0, 64'(clord), 64'(price), 32'(qty),
                       0, 0, 0, 0);
  endfunction

  function automatic msg_bits_t stop(int participant, int side, int ord_type, longint price, longint trigger,
                                     int qty, longint clord);
    return stop_image(8'(side), 8'(ord_type), 16'(participant), 0, 64'(clord), 64'(price), 64'(trigger), 32'(qty));
  endfunction

  function automatic msg_bits_t mass_cancel(int participant, longint clord, int scope = SCOPE_PARTICIPANT);
    return order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(participant), 0, 64'(clord), 0, 0, 0, 0, 8'(scope), 0);
  endfunction

  // The engine is quiet: the walks settle, every output must have been matched, and both models hold the
  // same orders, stops and state hash.
  function automatic void finish(string name, longint unsigned stop_cancels);
    logic [63:0] engine_hashes[int];
    logic [63:0] model_hashes[int];
    int errors_before;
    errors_before = ref_log::errors;
    model.walks.progress_all(1);
    scoreboard.collect();
    scoreboard.final_check();
    model.self_check();
    engine.self_check();
    engine.state_hashes(engine_hashes);
    model.state_hashes(model_hashes);
    checks++;
    if (ref_log::errors != errors_before) fail($sformatf("%s: %0d model or scoreboard errors", name,
                                                         ref_log::errors - errors_before));
    checks++;
    if (model.live_orders() != engine.live_orders() || model.stop_count(0) != engine.stop_count(0) ||
        engine_hashes != model_hashes)
      fail($sformatf("%s: %0d orders and %0d stops, the engine %0d and %0d, or the hashes differ", name,
                     model.live_orders(), model.stop_count(0), engine.live_orders(), engine.stop_count(0)));
    checks++;
    if (model.walks.stop_cancels != stop_cancels)
      fail($sformatf("%s: %0d walker cancels of stops, expected %0d", name, model.walks.stop_cancels, stop_cancels));
  endfunction

  // participant 1 rests S1 (a buy stop at 12, out of reach), S2 (a buy stop limit at 10 and 11) and B (a bid
  // at 5), in that chain order; participant 0 offers 1 at 10 and 5 at 11
  function automatic void book();
    enter(0, limit(0, SIDE_SELL, 10, 1, 1));
    enter(0, limit(0, SIDE_SELL, 11, 5, 2));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 12, 2, 3));
    enter(1, stop(1, SIDE_BUY, ORD_STOP_LIMIT, 11, 10, 2, 4));
    enter(1, limit(1, SIDE_BUY, 5, 3, 5));
  endfunction

  initial begin
    int errors_before;
    checks = 0;
    failures = 0;
    drop_triggered = 0;

    // the walker first: the bid's record places S1 and S2 ahead of it, and the buy of participant 2 that
    // reaches 10 triggers nothing
    start();
    book();
    enter(1, mass_cancel(1, 6));
    enter(2, limit(2, SIDE_BUY, 10, 1, 7));
    enter(2, limit(2, SIDE_BUY, 4, 1, 8));
    finish("walker first", 2);

    // the walker after the instrument's next message: S2 triggers and fills at 11, and the walker cancels S1
    // and the bid after it
    start();
    book();
    engine.walk_late_instrument = 0;
    enter(1, mass_cancel(1, 6));
    enter(2, limit(2, SIDE_BUY, 10, 1, 7));
    enter(2, limit(2, SIDE_BUY, 4, 1, 8));
    checks++;
    if (engine.stops_triggered != 1 || model.stops_triggered != 1)
      fail($sformatf("walker late: %0d and %0d stops triggered, expected 1", engine.stops_triggered,
                     model.stops_triggered));
    finish("walker late", 1);

    // stops alone, the walker first: the next message's records place them, and a second mass cancel that
    // also took them finds them gone
    start();
    enter(0, limit(0, SIDE_SELL, 10, 1, 1));
    enter(0, limit(0, SIDE_SELL, 11, 5, 2));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 12, 2, 3));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 10, 2, 4));
    enter(1, mass_cancel(1, 5, SCOPE_PART_INSTR));
    enter(1, mass_cancel(1, 6));
    enter(2, limit(2, SIDE_BUY, 10, 1, 7));
    enter(2, limit(2, SIDE_BUY, 4, 1, 8));
    finish("stops alone, walker first", 2);

    // stops alone, the walker late: the TRIGGERED report places the cancels after the buy
    start();
    enter(0, limit(0, SIDE_SELL, 10, 1, 1));
    enter(0, limit(0, SIDE_SELL, 11, 5, 2));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 12, 2, 3));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 10, 2, 4));
    engine.walk_late_instrument = 0;
    enter(1, mass_cancel(1, 5));
    enter(2, limit(2, SIDE_BUY, 10, 1, 7));
    enter(2, limit(2, SIDE_BUY, 4, 1, 8));
    finish("stops alone, walker late", 1);

    // a stop that nothing shows, cancelled once the engine is quiet
    start();
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 12, 2, 3));
    enter(1, mass_cancel(1, 5));
    enter(2, limit(2, SIDE_BUY, 4, 1, 8));
    finish("unseen stop", 1);

    // The ledger is not told what to expect: here the engine triggers the stop before its walker gets there,
    // but its TRIGGERED report is lost on the way. The NO_LIQUIDITY cancel that follows still places the walker
    // cancel after the buy, and the lost report is flagged.
    start();
    enter(0, limit(0, SIDE_SELL, 10, 1, 1));
    enter(1, stop(1, SIDE_BUY, ORD_STOP, 0, 10, 2, 3));
    engine.walk_late_instrument = 0;
    enter(1, mass_cancel(1, 5));
    errors_before = ref_log::errors;
    ref_log::quiet = 1;
    drop_triggered = 1;
    enter(2, limit(2, SIDE_BUY, 10, 1, 7));
    drop_triggered = 0;
    model.walks.progress_all(1);
    scoreboard.collect();
    scoreboard.final_check();
    ref_log::quiet = 0;
    checks++;
    if (ref_log::errors == errors_before) fail("a lost TRIGGERED report was not flagged");
    checks++;
    if (model.stops_triggered != 1) fail("the NO_LIQUIDITY cancel did not place the walker after the buy");
    ref_log::errors = errors_before;

    $display("model walk self-test: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && ref_log::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
