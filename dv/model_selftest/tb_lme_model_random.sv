module tb_lme_model_random;

  import lme_pkg::*;
  import lme_ref_pkg::*;
  import lme_tb_pkg::*;

  localparam int NG = 4;
  localparam int NI = 4;
  localparam int NO = 4096;
  localparam int NL = 4096;
  localparam int LT = 512;
  localparam int NP = 16;

  lme_model model;
  lme_traffic traffic;
  lme_invariants invariants;
  longint unsigned now_ns;
  longint unsigned seq;
  longint unsigned cycle;
  int next_index;
  int order_w;
  int resting_icebergs;

  // the engine's part: journal the head of a queue, with a free index for a new order. Every record is late,
  // since W is 0, so the model checks no release order.
  function automatic void journal_from(int kind, int port);
    ref_msg m;
    bit allocates;
    logic [31:0] handle;
    case (kind)
      KIND_ADMIN: m = model.admin[0];
      KIND_REJECT: m = model.rejected[port][0];
      default: m = model.held[port][0];
    endcase
    allocates = m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW;
    handle = 0;
    if (allocates) begin
      while (model.orders.exists(next_index)) next_index = (next_index + 1) % NO;
      handle = make_handle(order_w, next_index, 32'(seq));
      next_index = (next_index + 1) % NO;
    end
    cycle += 5;
    model.journal(model.build_record(m, seq, kind == KIND_GATEWAY, allocates, handle, 0, cycle),
                  model.display_beat(m));
    seq++;
    foreach (model.out_reports[i]) invariants.add(model.out_reports[i]);
    model.out_reports.delete();
    model.out_md.delete();
    invariants.advance(model.next_seq);
  endfunction

  function automatic void admin(int op, int instrument, int participant, longint price, int a, int b, int scope);
    model.admin_write(8'(op), {16'(participant), 16'(instrument)}, price[31:0], price[63:32], 32'(a), 32'(b),
                      32'(scope));
    journal_from(KIND_ADMIN, 0);
  endfunction

  function automatic void send(int port, gw_item item);
    item.bits[8*40+:64] = now_ns;
    for (int b = 0; b < MSG_BEATS; b++) begin
      now_ns += 3;
      model.rx_beat(port, item.bits[64*b+:64], b == MSG_BEATS - 1, now_ns);
    end
    journal_from(model.rejected[port].size() > 0 ? KIND_REJECT : KIND_GATEWAY, port);
  endfunction

  initial begin
    int messages;
    int alloc_mode;
    int iceberg_percent;
    int mode;
    bit phases;
    messages = 20_000;
    phases = $test$plusargs("phases");
    alloc_mode = ALLOC_PRICE_TIME;
    iceberg_percent = 30;
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("alloc=%d", alloc_mode));
    void'($value$plusargs("iceberg_pct=%d", iceberg_percent));
    model = new(NG, NI, NO, NL, LT, NP, alloc_mode);
    invariants = new(model, NO);
    invariants.time_priority = alloc_mode == ALLOC_PRICE_TIME;
    order_w = $clog2(NO);
    now_ns = 1_000_000;
    seq = 1;
    cycle = 0;
    next_index = 0;

    // each participant homed on port p mod NG, in a self-trade mode of its own; the last instrument in lots of 2
    for (int p = 0; p < NP; p++) begin
      mode = p % 3;
      admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, ((p % NG) << 4) | (mode << 1) | 1);
    end
    admin(ADMIN_INSTR_TICK, NI - 1, 0, 0, 1, 2, 0);
    for (int i = 0; i < NI; i++) begin
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, PHASE_CONTINUOUS);
      if (alloc_mode == ALLOC_PRO_RATA) admin(ADMIN_INSTR_PROTECT, i, 0, 0, 5, 2, 0);
    end

    traffic = new(model, NG, NI, NP / NG);
    traffic.bad_percent = 3;
    traffic.mass_percent = 1;
    traffic.iceberg_percent = iceberg_percent;
    traffic.lot[NI - 1] = 2;
    // with +phases one instrument at a time takes a call phase of 1,200 messages, opened by an uncross
    for (int n = 0; n < messages; n++) begin
      int port;
      port = n % NG;
      if (phases && n % 2500 == 0) begin
        admin(ADMIN_INSTR_PHASE, (n / 2500) % NI, 0, 0, 0, 0, PHASE_HALTED);
        admin(ADMIN_INSTR_PHASE, (n / 2500) % NI, 0, 0, 0, 0, PHASE_PRE_OPEN);
      end
      if (phases && n % 2500 == 1200) admin(ADMIN_INSTR_PHASE, (n / 2500) % NI, 0, 0, 0, 0, PHASE_CONTINUOUS);
      // With stops the reference of one instrument goes to 200, back to 0, to -150 and back, each move three
      // words of 64 ticks. The stops placed near 200 are purged at -150, and each move triggers those that
      // the new last price reaches.
      if (traffic.stop_percent > 0 && n % 600 == 400)
        case ((n / 600) % 5)
          0: admin(ADMIN_INSTR_REF, (n / 3000) % NI, 0, 200, 0, 0, 0);
          1: admin(ADMIN_INSTR_REF, (n / 3000) % NI, 0, 0, 0, 0, 0);
          2: admin(ADMIN_INSTR_REF, (n / 3000) % NI, 0, -150, 0, 0, 0);
          3: admin(ADMIN_INSTR_REF, (n / 3000) % NI, 0, 0, 0, 0, 0);
          default: ;
        endcase
      send(port, traffic.next(port));
      if (n % 1000 == 999) model.self_check();
    end
    invariants.close();
    model.self_check();
    foreach (model.orders[k]) if (model.orders[k].iceberg()) resting_icebergs++;
    $display("%s", $sformatf({"cover: %0d messages, %0d fills, %0d refreshes (%0d seen by the invariant replay), %0d hidden-pass ",
              "fills, %0d FOK counts cut at the group's level, %0d resting orders, %0d of them icebergs"},
             messages, model.counter[4], model.refreshes, invariants.refreshes, model.hidden_fills,
             model.fok_shown_counts, model.orders.size(), resting_icebergs));
    if (phases) $display("cover: %0d uncrosses, %0d refreshes at an uncross", model.uncrosses.size(), model.uncross_refreshes);
    if (traffic.stop_percent > 0)
      $display("%s", $sformatf({"cover: stops: %0d triggered (%0d seen by the invariant replay), longest cascade %0d, ",
                                "%0d purged, %0d STOP_PRICE rejects"},
                               model.stops_triggered, invariants.triggers, model.longest_cascade, model.stop_purges,
                               model.stop_price_rejects));
    if (alloc_mode == ALLOC_PRO_RATA)
      $display("cover: %0d levels taken whole, %0d divided", ref_prorata::whole_levels, ref_prorata::divided_levels);
    $display("model random run: %0d model errors, %0d invariant violations", ref_log::errors, invariants.violations);
    if (invariants.refreshes != model.refreshes)
      ref_log::error($sformatf("the invariant replay found %0d refreshes, the model made %0d", invariants.refreshes,
                               model.refreshes));
    if (invariants.triggers != model.stops_triggered)
      ref_log::error($sformatf("the invariant replay found %0d triggered stops, the model released %0d",
                               invariants.triggers, model.stops_triggered));
    if (traffic.stop_percent > 0 && model.stops_triggered == 0) ref_log::error("no stop triggered");
    if (ref_log::errors == 0 && model.refreshes > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
