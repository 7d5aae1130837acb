  // table readout while pre-trade cannot advance

  localparam int STALL_WORDS = 9;
  localparam int STALL_TRADED = 4;
  localparam int STALL_BOOK_ORDERS = 320;
  localparam int STALL_BURST_ORDERS = 48;
  // messages per port offered while the outputs are held
  localparam int STALL_FLOOD_PER_PORT = 40;
  // on instrument 0 alone, so that the core stops with the journal running
  localparam int STALL_ADMIN_FLOOD_PER_PORT = 100;
  // the live run of the replay test idles this long before its burst, so that the burst's first record waits
  // as long for its core cycle
  localparam int STALL_IDLE_CYCLES = 8000;

  typedef struct {
    int op;
    bit participant;
    int index;
    int a;
    int b;
    longint price;
    int scope;
    logic [31:0] prior[STALL_WORDS];
    logic [31:0] after[STALL_WORDS];
  } stall_command_t;

  // commands that a probe may find either applied or not, while the model has not yet journaled them
  stall_command_t stall_commands[$];
  // TBL_SELECT last written, and the command of stall_commands in flight on the entry of the last TBL_INDEX
  // write when it was issued, or -1
  bit stall_selected;
  int stall_flight;
  lme_scoreboard stall_quiet;
  int stall_probes;
  int stall_two_seen[2];
  bit stall_core_stopped;

  // ---------------------------------------------------------------- watch of the write channels

  bit stall_watch = 0;
  bit stall_aw_offered;
  bit stall_w_offered;
  bit stall_aw_taken;
  bit stall_w_taken;
  longint unsigned stall_aw_at;
  longint unsigned stall_w_at;
  longint unsigned stall_taken_at;
  logic [15:0] stall_addr;
  logic [31:0] stall_data;
  int stall_answers[int];
  int stall_index_writes = 0;
  longint unsigned stall_worst_taken = 0;

  // Every TBL_INDEX write: the cycles from the later of its handshakes to bvalid, from the later channel
  // offered to that handshake, and its response. The answer is judged against the state before this edge's
  // handshakes, because bvalid in the cycle of the later handshake would be early.
  always @(posedge clk)
    if (!stall_watch || !sys.rst_n) begin
      stall_aw_offered = 0;
      stall_w_offered = 0;
      stall_aw_taken = 0;
      stall_w_taken = 0;
    end else begin
      if (axil.bvalid && !(stall_aw_taken && stall_w_taken))
        fail($sformatf("bvalid at cycle %0d before both handshakes of the write", cycle));
      else if (axil.bvalid && axil.bready) begin
        if (stall_addr[15:2] == REG_TBL_INDEX[15:2]) begin
          longint unsigned taken;
          longint unsigned answer;
          stall_index_writes++;
          answer = cycle - stall_taken_at;
          taken = stall_taken_at - (stall_aw_at > stall_w_at ? stall_aw_at : stall_w_at);
          stall_answers[int'(answer)]++;
          if (taken > stall_worst_taken) stall_worst_taken = taken;
          if (answer > TABLE_ANSWER_CYCLES)
            fail($sformatf("TBL_INDEX write of %08h answered %0d cycles after its later handshake, bound %0d",
                           stall_data, answer, TABLE_ANSWER_CYCLES));
          if (taken > CMD_REFUSE_CYCLES)
            fail($sformatf("TBL_INDEX write of %08h taken %0d cycles after both channels were offered", stall_data,
                           taken));
          if (axil.bresp != 2'b00) fail($sformatf("TBL_INDEX write of %08h answered %0d", stall_data, axil.bresp));
        end
        stall_aw_offered = 0;
        stall_w_offered = 0;
        stall_aw_taken = 0;
        stall_w_taken = 0;
      end
      if (axil.awvalid && !stall_aw_offered) begin
        stall_aw_offered = 1;
        stall_aw_at = cycle;
      end
      if (axil.wvalid && !stall_w_offered) begin
        stall_w_offered = 1;
        stall_w_at = cycle;
      end
      if (axil.awvalid && axil.awready && !stall_aw_taken) begin
        stall_aw_taken = 1;
        stall_addr = axil.awaddr;
        if (stall_w_taken) stall_taken_at = cycle;
      end
      if (axil.wvalid && axil.wready && !stall_w_taken) begin
        stall_w_taken = 1;
        stall_data = axil.wdata;
        stall_taken_at = cycle;
      end
    end

  // the answers seen; a run that watched no TBL_INDEX write checked nothing
  task automatic stall_summary();
    string text;
    text = $sformatf("cover: %0d TBL_INDEX writes watched, %0d entries judged (%0d of them with a command in flight, %0d before it, %0d after it), answered after",
                     stall_index_writes, stall_probes, stall_two_seen[0] + stall_two_seen[1], stall_two_seen[0],
                     stall_two_seen[1]);
    foreach (stall_answers[a]) text = {text, $sformatf(" %0d cycles: %0d", a, stall_answers[a])};
    $display("%s; slowest handshake %0d cycles", text, stall_worst_taken);
    if (stall_index_writes == 0 || stall_probes == 0) fail("no TBL_INDEX write was watched and judged");
    stall_watch = 0;
  endtask

  // ---------------------------------------------------------------- tables

  function automatic longint stall_reference(int instrument);
    return 6000 + 600 * instrument;
  endfunction

  function automatic int stall_lot(int instrument);
    return instrument % 2 == 1 ? 2 : 1;
  endfunction

  // Participants 0 to 2*NG-1 are enabled on their ports with modes that differ from port to port, and
  // participant 2*NG is disabled. Instruments 0 to 3 trade continuously in their own lots and limits. 4 is a
  // call phase with a coarse tick, 5 is disabled and halted below zero, and 6 keeps the defaults.
  task automatic stall_configure();
    for (int k = 0; k < 2; k++)
      for (int p = 0; p < NG; p++)
        admin(ADMIN_PART_CONFIG, 0, p + NG * k, 0, 0, 0, (p << 4) | (((p + k) % 3) << 1) | 1);
    admin(ADMIN_PART_CONFIG, 0, 2 * NG, 0, 0, 0, ((NG - 1) << 4) | (STP_CANCEL_BOTH << 1));
    for (int i = 0; i < STALL_TRADED; i++) begin
      if (stall_lot(i) != 1) admin(ADMIN_INSTR_TICK, i, 0, 0, 1, stall_lot(i));
      admin(ADMIN_INSTR_REF, i, 0, stall_reference(i));
      if (i > 0) admin(ADMIN_INSTR_LIMITS, i, 0, 0, 200 + i, 400 + i);
      admin(ADMIN_INSTR_PROTECT, i, 0, 0, 4 + i, i);
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, PHASE_CONTINUOUS);
    end
    admin(ADMIN_INSTR_TICK, 4, 0, 0, 3, 5);
    admin(ADMIN_INSTR_REF, 4, 0, 8400);
    admin(ADMIN_INSTR_LIMITS, 4, 0, 0, 300, 50);
    admin(ADMIN_INSTR_PROTECT, 4, 0, 0, 9, 4);
    admin(ADMIN_INSTR_ENABLE, 4, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_PHASE, 4, 0, 0, 0, 0, PHASE_PRE_OPEN);
    admin(ADMIN_INSTR_TICK, 5, 0, 0, 2, 4);
    admin(ADMIN_INSTR_REF, 5, 0, -9000);
    admin(ADMIN_INSTR_LIMITS, 5, 0, 0, 400, 60);
    admin(ADMIN_INSTR_PROTECT, 5, 0, 0, 10, 5);
    admin(ADMIN_INSTR_PHASE, 5, 0, 0, 0, 0, PHASE_CONTINUOUS);
    admin(ADMIN_INSTR_PHASE, 5, 0, 0, 0, 0, PHASE_HALTED);
    drain();
  endtask

  // word `word` of the entry that the model holds, an index out of range standing for entry 0
  function automatic logic [31:0] stall_model_word(bit participant, logic [31:0] index_word, int word);
    int index;
    index = int'(index_word[15:0]);
    if (participant) begin
      if (index >= NUM_PARTICIPANTS) index = 0;
      if (word != 0) return 0;
      return {24'h0, 4'(model.part[index].home), 1'b0, 2'(model.part[index].mode), model.part[index].enable};
    end
    if (index >= NUM_INSTRUMENTS) index = 0;
    case (word)
      0: return {28'h0, 3'(model.instr[index].phase), model.instr[index].enable};
      1: return 32'(model.instr[index].tick);
      2: return 32'(model.instr[index].lot);
      3: return model.instr[index].ref_price[31:0];
      4: return model.instr[index].ref_price[63:32];
      5: return 32'(model.instr[index].band);
      6: return 32'(model.instr[index].max_qty);
      7: return 32'(model.instr[index].protect);
      default: return 32'(model.instr[index].min_alloc);
    endcase
  endfunction

  function automatic string stall_entry_text(logic [31:0] words[STALL_WORDS]);
    string text;
    text = "";
    foreach (words[w]) text = {text, $sformatf(" %08h", words[w])};
    return text;
  endfunction

  function automatic bit stall_same_command(ref_msg m, int op, bit participant, int index);
    return m != null && m.kind == KIND_ADMIN && int'(m.admin_op) == op &&
           int'(participant ? m.participant : m.instrument) == index;
  endfunction

  // A command of stall_commands on this entry that the model has not yet run, or -1. The model runs a command
  // once it is journaled, or later when a walk holds it back.
  function automatic int stall_in_flight(bit participant, logic [31:0] index_word);
    int index;
    index = int'(index_word[15:0]);
    if (participant && index >= NUM_PARTICIPANTS) index = 0;
    if (!participant && index >= NUM_INSTRUMENTS) index = 0;
    foreach (stall_commands[k]) begin
      int op;
      if (stall_commands[k].participant != participant || stall_commands[k].index != index) continue;
      op = stall_commands[k].op;
      foreach (model.admin[a]) if (stall_same_command(model.admin[a], op, participant, index)) return k;
      foreach (model.walks.held_global[h])
        if (stall_same_command(model.walks.held_global[h].m, op, participant, index)) return k;
      foreach (model.walks.queue[i, h])
        if (stall_same_command(model.walks.queue[i][h].m, op, participant, index)) return k;
    end
    return -1;
  endfunction

  function automatic bit stall_any_in_flight();
    foreach (stall_commands[k])
      if (stall_in_flight(stall_commands[k].participant, stall_commands[k].index) >= 0) return 1;
    return model.admin.size() != 0;
  endfunction

  // ---------------------------------------------------------------- register accesses

  task automatic stall_select(bit participant, string where);
    probe_plain_write(REG_TBL_SELECT, 32'(participant), {where, ", TBL_SELECT"});
    stall_selected = participant;
  endtask

  // W offered `lead` cycles ahead of AW, or AW ahead when negative; the watch judges the answer
  task automatic stall_index(logic [31:0] index_word, int lead, string where);
    bit answered;
    logic [1:0] resp;
    int answered_at;
    stall_flight = stall_in_flight(stall_selected, index_word);
    probe_write(REG_TBL_INDEX, index_word, lead, BUS_HANG_CYCLES, answered, resp, answered_at);
    if (!answered) bus_hung($sformatf("%s: TBL_INDEX write of %08h", where, index_word));
  endtask

  task automatic stall_read_entry(output logic [31:0] words[STALL_WORDS]);
    foreach (words[w]) bus_read(REG_TBL_DATA0 + 16'(4 * w), words[w]);
  endtask

  // The entry read against the model's. Where a command of stall_commands on it was in flight when the
  // TBL_INDEX write was issued, the entry before the command and the one after it are both right.
  task automatic stall_judge(string where, bit participant, logic [31:0] index_word,
                             logic [31:0] seen[STALL_WORDS]);
    logic [31:0] want[STALL_WORDS];
    bit same;
    bit after;
    int command;
    command = stall_flight;
    foreach (want[w]) want[w] = command >= 0 ? stall_commands[command].prior[w] :
                                               stall_model_word(participant, index_word, w);
    if (model.admin.size() > stall_commands.size())
      fail($sformatf("%s: the model has %0d commands in flight, the test follows %0d", where, model.admin.size(),
                     stall_commands.size()));
    same = 1;
    after = command >= 0;
    foreach (seen[w]) begin
      if (seen[w] != want[w]) same = 0;
      if (command >= 0 && seen[w] != stall_commands[command].after[w]) after = 0;
    end
    stall_probes++;
    if (command >= 0 && (same || after)) stall_two_seen[after && !same]++;
    if (!same && !after)
      fail($sformatf("%s: %s %0d (TBL_INDEX %08h) reads%s, expected%s%s", where,
                     participant ? "participant" : "instrument", index_word[15:0], index_word,
                     stall_entry_text(seen), stall_entry_text(want),
                     command >= 0 ? {" or", stall_entry_text(stall_commands[command].after)} : ""));
  endtask

  // TBL_SELECT, TBL_INDEX, and the whole entry read at once after the answer
  task automatic stall_probe(string where, bit participant, logic [31:0] index_word, int lead);
    logic [31:0] seen[STALL_WORDS];
    logic [31:0] value;
    stall_select(participant, where);
    stall_index(index_word, lead, where);
    stall_read_entry(seen);
    stall_judge(where, participant, index_word, seen);
    bus_read(REG_TBL_INDEX, value);
    if (value != {16'h0, index_word[15:0]})
      fail($sformatf("%s: TBL_INDEX reads %08h after a write of %08h", where, value, index_word));
  endtask

  // Instruments and participants in turn, each entry unlike the one loaded before it, indexes out of range
  // (one with bits above the index field) among them, and the channels of each TBL_INDEX write given
  // together or apart by up to 12 cycles either way
  task automatic stall_round(string where);
    int selects[$];
    logic [31:0] indexes[$];
    int leads[$];
    selects = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1, 0, 0, 1};
    indexes = '{2, 1, 5, NG + 1, 0, 2 * NG, NUM_INSTRUMENTS, 3, 4, NUM_PARTICIPANTS, 1, 2, 32'hFFFF, NG + 3, 6,
                32'hFFFF, 3, 0, NG + 2, 32'h5A5A_0002, 1, 2 * NG + 1};
    leads = '{0, 1, -1, 2, -2, 3, -3, 12, -12, 0, 5, -5};
    foreach (selects[k]) stall_probe(where, selects[k], indexes[k], leads[k % leads.size()]);
    $display("note: %s: %0d entries loaded and read", where, selects.size());
  endtask

  // ---------------------------------------------------------------- traffic

  function automatic void stall_release();
    foreach (reports[p]) reports[p].ready_percent = 100;
    md_out.ready_percent = 100;
    jnl_out.ready_percent = 100;
  endfunction

  // crossing random traffic on the first `instruments` instruments, `per_port` messages a port, from
  // participants 0 to NG-1 or (`both`) 0 to 2*NG-1
  function automatic void stall_traffic(int instruments, int per_port, int gap, bit both);
    traffic = new(model, NG, instruments, both ? 2 : 1);
    traffic.mass_percent = 0;
    for (int i = 0; i < instruments; i++) begin
      traffic.mid[i] = stall_reference(i);
      traffic.lot[i] = stall_lot(i);
    end
    foreach (drivers[p]) begin
      drivers[p].source = traffic;
      drivers[p].source_left = per_port;
      drivers[p].gap_percent = gap;
    end
  endfunction

  // Orders on the traded instruments from every port, resting with each side one level deeper every eight
  // orders, or (`crossing`) through a few levels of the other side
  task automatic stall_orders(int count, bit crossing);
    for (int k = 0; k < count; k++) begin
      int instrument;
      int side;
      int port;
      longint away;
      instrument = k % STALL_TRADED;
      side = ((k / STALL_TRADED) % 2) ^ crossing;
      port = crossing ? (3 * k) % NG : k % NG;
      away = crossing ? -(2 + k % 5) : 1 + k / 8;
      send(port, new_order(side, port + NG * (crossing ? k % 2 : (k / NG) % 2), instrument,
                           side == SIDE_BUY ? stall_reference(instrument) - away : stall_reference(instrument) + away,
                           stall_lot(instrument) * (crossing ? 2 + k % 4 : 1 + k % 3)));
    end
  endtask

  function automatic longint unsigned stall_ingress_beats();
    longint unsigned beats;
    beats = 0;
    foreach (monitors[p]) beats += monitors[p].beats;
    return beats;
  endfunction

  // Until no beat has entered and no journal record left for PROBE_SETTLE_CYCLES, then the core-cycle counter
  // read twice. Messages the model has seen enter and not yet journaled are still in the engine.
  task automatic stall_wait_still(string where, bit core_must_stop);
    longint unsigned seen;
    longint unsigned moved;
    longint unsigned start;
    logic [31:0] core;
    logic [31:0] again;
    logic [31:0] status;
    seen = stall_ingress_beats() + jnl_out.records;
    moved = cycle;
    start = cycle;
    while (cycle - moved < PROBE_SETTLE_CYCLES && cycle - start < 100_000) begin
      @(posedge clk);
      if (stall_ingress_beats() + jnl_out.records != seen) begin
        seen = stall_ingress_beats() + jnl_out.records;
        moved = cycle;
      end
    end
    if (cycle - moved < PROBE_SETTLE_CYCLES)
      fail($sformatf("%s: the engine still takes or journals %0d cycles after the outputs were held", where,
                     cycle - start));
    bus_read(REG_COUNTER + 16'(8 * 6), core);
    repeat (50) @(posedge clk);
    bus_read(REG_COUNTER + 16'(8 * 6), again);
    bus_read(REG_STATUS, status);
    stall_core_stopped = core == again;
    $display("note: %s: still after %0d cycles, %0d journal records out, %0d messages in the engine, STATUS %08h, core %0s",
             where, cycle - start, jnl_out.records, model.pending_inputs(), status,
             stall_core_stopped ? "stopped" : "running");
    if (status[1]) fail($sformatf("%s: STATUS %08h, IDLE set with the outputs held", where, status));
    if (model.pending_inputs() == 0) fail($sformatf("%s: no message waits in the engine", where));
    if (core_must_stop && !stall_core_stopped)
      fail($sformatf("%s: the core-cycle counter still runs, so the outputs never stopped the core", where));
  endtask

  // ---------------------------------------------------------------- tests

  // Every output held, or (+journal_held=0) reports and market data alone, while crossing traffic enters
  // until the engine stands still. The table is then read entry by entry, the outputs released and the run
  // judged by the model.
  task automatic test_table_stall_live();
    bit journal_held;
    string where;
    journal_held = 1;
    void'($value$plusargs("journal_held=%d", journal_held));
    where = journal_held ? "live with every output held" : "live with reports and market data held";
    stall_configure();
    stall_watch = 1;
    stall_round("live, idle");
    stall_orders(64, 0);
    drain();

    probe_hold_outputs(journal_held);
    stall_traffic(STALL_TRADED, STALL_FLOOD_PER_PORT, 0, 1);
    stall_wait_still(where, !journal_held);
    stall_round(where);

    stall_release();
    wait_sent();
    drain();
    stall_round({where, ", after the release"});
    stall_summary();
  endtask

  // a command that later orders depend on, with the entry it leaves
  function automatic void stall_command(int op, bit participant, int index, int a, int b, longint price,
                                        int scope);
    stall_command_t c;
    c = '{op: op, participant: participant, index: index, a: a, b: b, price: price, scope: scope,
          prior: '{default: 0}, after: '{default: 0}};
    foreach (c.after[w]) begin
      c.prior[w] = stall_model_word(participant, index, w);
      c.after[w] = c.prior[w];
    end
    case (op)
      ADMIN_INSTR_LIMITS: begin
        c.after[6] = 32'(a);
        c.after[5] = 32'(b);
      end
      ADMIN_INSTR_PROTECT: begin
        c.after[7] = 32'(a);
        c.after[8] = 32'(b);
      end
      ADMIN_INSTR_REF: begin
        c.after[3] = price[31:0];
        c.after[4] = price[63:32];
      end
      default: c.after[0] = 32'(scope & 8'hF7);
    endcase
    stall_commands.push_back(c);
  endfunction

  // CMD_ARG0..5 and CMD of each command, the model told first as admin() does
  task automatic stall_write_commands(string where);
    logic [1:0] resp;
    int taken_at;
    int answered_at;
    foreach (stall_commands[k]) begin
      logic [31:0] args[6];
      stall_command_t c;
      c = stall_commands[k];
      args = '{c.participant ? {16'(c.index), 16'h0} : {16'h0, 16'(c.index)}, c.price[31:0], c.price[63:32],
               32'(c.a), 32'(c.b), 32'(c.scope)};
      model.admin_write(8'(c.op), args[0], args[1], args[2], args[3], args[4], args[5]);
      foreach (args[a]) bus_write_okay(REG_CMD_ARG0 + 16'(4 * a), args[a], taken_at);
      bus_write(REG_CMD, 32'(c.op), resp, taken_at, answered_at);
      if (resp != 2'b00) fail($sformatf("%s: CMD write of op %0d answered %0d", where, c.op, resp));
      $display("note: %s: CMD write of op %0d on %s %0d (%0d, %0d, %0d, %02h) answered after %0d cycles", where, c.op,
               c.participant ? "participant" : "instrument", c.index, c.a, c.b, c.price, c.scope, answered_at);
    end
  endtask

  // Orders whose outcome differs between the settings before and after the commands, from a participant that
  // the traffic leaves alone
  task automatic stall_dependent_orders(longint clord);
    int port;
    int participant;
    port = 1 % NG;
    participant = NG + port;
    send(port, new_order(SIDE_BUY, participant, 1, 6600, 14, TIF_DAY, 0, clord));
    send(port, new_order(SIDE_BUY, participant, 1, 6610, 4, TIF_DAY, 0, clord + 1));
    send(port, new_order(SIDE_BUY, participant, 1, 6603, 4, TIF_DAY, 0, clord + 2));
    send(port, new_order(SIDE_BUY, participant, 3, 8700, 2, TIF_DAY, 0, clord + 3));
    send(port, new_order(SIDE_SELL, participant, 3, 7410, 2, TIF_DAY, 0, clord + 4));
    send(port, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(participant), 2, 64'(clord + 5), 0, 12, 0, 0,
                           0, 0));
  endtask

  // the report types and reasons of one order, as type/reason pairs
  function automatic string stall_outcome(longint clord);
    string text;
    text = "";
    foreach (scoreboard.all_reports[i])
      if (scoreboard.all_reports[i].image.clord_id == 64'(clord))
        text = {text, $sformatf(" %0d/%0d", scoreboard.all_reports[i].image.rpt_type,
                                scoreboard.all_reports[i].image.reason)};
    return text;
  endfunction

  // the dependent orders of `clord` on, sequenced after the commands: each must meet the new settings
  function automatic void stall_expect_after(string where, longint clord);
    int want[6] = '{RSN_MAX_QTY, RSN_BAND, 0, 0, RSN_LADDER, RSN_MARKET_REMAINDER};
    foreach (want[k]) begin
      bit found;
      bit rejected;
      found = 0;
      rejected = 0;
      foreach (scoreboard.all_reports[i])
        if (scoreboard.all_reports[i].image.clord_id == 64'(clord + k)) begin
          if (scoreboard.all_reports[i].image.rpt_type == RPT_REJECT) rejected = 1;
          if (want[k] == 0 && scoreboard.all_reports[i].image.rpt_type == RPT_ACK) found = 1;
          if (want[k] != 0 && scoreboard.all_reports[i].image.reason == 8'(want[k])) found = 1;
        end
      if (!found || (want[k] == 0 && rejected))
        fail($sformatf("%s: order %0h reported%s, expected %0s under the new settings", where, clord + k,
                       stall_outcome(clord + k), want[k] == 0 ? "an ack" : $sformatf("reason %0d", want[k])));
    end
  endfunction

  // sells one tick apart above instrument 2's reference, and bids of instrument 3 that a move of its
  // reference by 700 ticks purges
  task automatic stall_dependent_book();
    for (int k = 0; k < 6; k++) send(k % NG, new_order(SIDE_SELL, NG + k % NG, 2, 7201 + k, 3));
    for (int k = 0; k < 4; k++) send((k + 2) % NG, new_order(SIDE_BUY, NG + (k + 2) % NG, 3, 7400 + k, 2));
  endtask

  // until two reads of the core-cycle counter in a row are equal
  task automatic stall_core_stop(string where);
    logic [31:0] core;
    logic [31:0] again;
    longint unsigned start;
    start = cycle;
    bus_read(REG_COUNTER + 16'(8 * 6), again);
    do begin
      core = again;
      bus_read(REG_COUNTER + 16'(8 * 6), again);
    end while (again != core && cycle - start < 20_000);
    if (again != core) fail($sformatf("%s: the core never stopped", where));
  endtask

  // INSTR_LIMITS, INSTR_PROTECT, INSTR_REF and PART_CONFIG written by CMD after the outputs were held and the
  // flood began (+cmd_at cycles later, drawn when not given, as the core stops at -1, or once the engine
  // stands still at -2), with orders that depend on them right behind. Each entry then reads as before or
  // after its command, and once the outputs are released, as after it.
  task automatic test_table_stall_admin();
    bit journal_held;
    int cmd_at;
    longint unsigned flood_at;
    string where;
    journal_held = 1;
    void'($value$plusargs("journal_held=%d", journal_held));
    cmd_at = $urandom_range(600);
    void'($value$plusargs("cmd_at=%d", cmd_at));
    where = journal_held ? "commands in flight, every output held" : "commands in flight, reports and market data held";
    scoreboard.keep_reports = 1;
    stall_configure();
    stall_watch = 1;
    stall_dependent_book();
    drain();

    probe_hold_outputs(journal_held);
    stall_traffic(1, STALL_ADMIN_FLOOD_PER_PORT, 0, 0);
    flood_at = cycle;
    if (cmd_at >= 0) repeat (cmd_at) @(posedge clk);
    else if (cmd_at == -1) stall_core_stop(where);
    else stall_wait_still(where, !journal_held);
    $display("note: %s: commands written %0d cycles into the flood", where, cycle - flood_at);
    stall_commands.delete();
    stall_command(ADMIN_INSTR_LIMITS, 0, 1, 12, 6, 0, 0);
    stall_command(ADMIN_INSTR_PROTECT, 0, 2, 1, 3, 0, 0);
    stall_command(ADMIN_INSTR_REF, 0, 3, 0, 0, 8500, 0);
    stall_command(ADMIN_PART_CONFIG, 1, 1 % NG, 0, 0, 0, ((1 % NG) << 4) | (STP_CANCEL_BOTH << 1) | 1);
    stall_write_commands(where);
    stall_dependent_orders('hC100);
    stall_wait_still(where, !journal_held);
    stall_round(where);
    foreach (stall_commands[k]) begin
      stall_probe({where, ", commanded entry"}, stall_commands[k].participant, stall_commands[k].index, k - 2);
      stall_probe({where, ", commanded entry"}, !stall_commands[k].participant, 0, 2 - k);
    end

    stall_release();
    wait_sent();
    drain();
    foreach (stall_commands[k]) begin
      for (int w = 0; w < STALL_WORDS; w++)
        if (stall_model_word(stall_commands[k].participant, stall_commands[k].index, w) != stall_commands[k].after[w])
          fail($sformatf("%s: model word %0d of entry %0d after command op %0d reads %08h, the test expects %08h",
                         where, w, stall_commands[k].index, stall_commands[k].op,
                         stall_model_word(stall_commands[k].participant, stall_commands[k].index, w),
                         stall_commands[k].after[w]));
      stall_probe({where, ", after the release"}, stall_commands[k].participant, stall_commands[k].index, 0);
    end
    stall_round({where, ", after the release"});
    stall_dependent_book();
    drain();
    stall_dependent_orders('hC200);
    drain();
    for (int k = 0; k < 6; k++)
      $display("note: %s: order %0h, written behind the commands, reported%s", where, 'hC100 + k,
               stall_outcome('hC100 + k));
    stall_expect_after({where, ", after the release"}, 'hC200);
    stall_summary();
  endtask

  // Replay of a journal whose burst follows STALL_IDLE_CYCLES of idling, so that the burst's first record waits
  // at the dispatcher for its core cycle while the records behind it fill the pipeline and the replay input is
  // refused; or (+held=1) the same journal with every output held until the core stops. The table is read,
  // CTRL.REPLAY cleared, the records the allocator took judged by the model, then live orders.
  task automatic test_table_stall_replay();
    bit held;
    int configured;
    int burst_at;
    int first;
    jnl_record_t mark;
    logic [31:0] core;
    string where;
    held = 0;
    void'($value$plusargs("held=%d", held));
    where = held ? "replay with every output held" : "replay record waiting for its core cycle";
    journal_tap_out.keep = 1;
    taps_clear();
    repeat (100) @(posedge clk);
    stall_configure();
    configured = journal_tap_out.records.size();
    stall_orders(STALL_BOOK_ORDERS, 0);
    drain();
    repeat (STALL_IDLE_CYCLES) @(posedge clk);
    burst_at = journal_tap_out.records.size();
    stall_orders(STALL_BURST_ORDERS, 1);
    drain();
    probe_journal = journal_tap_out.records;
    probe_thirds = journal_tap_out.extra;
    mark = jnl_record_t'(probe_journal[burst_at]);
    $display("note: live run of %0d records, %0d of them configuration, burst from record %0d at core cycle %0d",
             probe_journal.size(), configured, burst_at, mark.core_cycle);

    probe_replay_start();
    scoreboard.muted = 0;
    stall_quiet = new(model, NG);
    stall_quiet.muted = 1;
    jnl_out.scoreboard = stall_quiet;
    stall_watch = 1;
    if (held) probe_hold_outputs(1);
    replayer.start(probe_journal);
    stall_replay_settle(where, held, burst_at);
    for (int i = 0; i < configured; i++) scoreboard.replay_taken(probe_journal[i], probe_thirds[i]);
    bus_read(REG_COUNTER + 16'(8 * 6), core);
    $display("note: %s: replay input took %0d of %0d records, core cycle %0d", where, replayer.next,
             probe_journal.size(), core);
    if (replayer.next >= probe_journal.size())
      fail($sformatf("%s: the replay input took every record, so the pipeline never filled", where));
    if (!held && 48'(core) >= mark.core_cycle)
      fail($sformatf("%s: the core reached core cycle %0d before the probes", where, mark.core_cycle));

    stall_round(where);
    bus_read(REG_COUNTER + 16'(8 * 6), core);
    if (!held && 48'(core) >= mark.core_cycle)
      fail($sformatf("%s: the core reached core cycle %0d before CTRL.REPLAY was cleared", where, mark.core_cycle));
    replayer.active = 0;
    probe_clear(where);
    stall_release();

    stall_replay_judge(where, configured, first);
    if (!held && first > 0 && first != burst_at + 1)
      fail($sformatf("%s: first record journaled after the replay has seq %0d, the waiting record's is %0d", where,
                     first, burst_at + 1));
    if (first > 0 && first <= configured)
      fail($sformatf("%s: record seq %0d of the configuration was still on its way when the table was read", where,
                     first));
    jnl_out.scoreboard = scoreboard;
    drain();
    stall_round({where, ", after the replay"});

    // the ingress copy of the home gateway is not replayed, so it is written again
    for (int k = 0; k < 2; k++)
      for (int p = 0; p < NG; p++)
        admin(ADMIN_PART_CONFIG, 0, p + NG * k, 0, 0, 0, (p << 4) | (((p + k) % 3) << 1) | 1);
    repeat (20) @(posedge clk);
    stall_orders(STALL_BURST_ORDERS, 1);
    drain();
    $display("note: %0d reports and %0d md records judged since the reset for the replay", scoreboard.reports_seen,
             scoreboard.md_seen);
    stall_summary();
    seq_finish();
  endtask

  // Until the replay input has taken no beat for PROBE_SETTLE_CYCLES with records fed behind the one at
  // `burst_at`, or (`held`) with the core-cycle counter stopped. The input also pauses before that, while the
  // records in the pipeline wait for their core cycles, and it can move again until the core has stopped.
  task automatic stall_replay_settle(string where, bit held, int burst_at);
    longint unsigned start;
    start = cycle;
    if (held) begin
      probe_settle(1);
      probe_settle(1);
      return;
    end
    do probe_settle(0); while (replayer.next <= burst_at + 1 && cycle - start < 200_000);
    if (replayer.next <= burst_at + 1)
      fail($sformatf("%s: no record fed behind the waiting one %0d cycles after the replay input was started", where,
                     cycle - start));
  endtask

  // Once the outputs are quiet and STATUS.IDLE is set: the records dispatched in replay ahead of the first one
  // journaled after it, then the journaled ones, which must be the fed records of their numbers, run by the model
  task automatic stall_replay_judge(string where, int from, output int first);
    logic [31:0] status;
    longint unsigned start;
    jnl_record_t r;
    jnl_record_t fed;
    logic [63:0] check;
    start = cycle;
    bus_read(REG_STATUS, status);
    while (!status[1] && cycle - start < 20_000) bus_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("%s: STATUS %08h, IDLE low after the replay", where, status));
    wait_idle_outputs(500);
    first = 0;
    if (journal_tap_out.records.size() == 0) begin
      fail($sformatf("%s: no record journaled after the replay, so none was on its way", where));
      return;
    end
    r = jnl_record_t'(journal_tap_out.records[0]);
    first = int'(r.seq);
    $display("note: %s: %0d records journaled after the replay from seq %0d, %0d fed", where,
             journal_tap_out.records.size(), first, replayer.next);
    if (first < 1 || first + journal_tap_out.records.size() - 1 > replayer.next) begin
      fail($sformatf("%s: records from seq %0d journaled, %0d fed", where, first, replayer.next));
      return;
    end
    for (int i = from; i < first - 1; i++) scoreboard.replay_taken(probe_journal[i], probe_thirds[i]);
    foreach (journal_tap_out.records[i]) begin
      r = jnl_record_t'(journal_tap_out.records[i]);
      fed = jnl_record_t'(probe_journal[first-1+i]);
      check = crc64_xz_journal(journal_tap_out.records[i], journal_tap_out.extra[i]);
      if (r.check != check[15:0]) fail($sformatf("%s: record seq %0d after the replay: check %04h, expected %04h",
                                                 where, r.seq, r.check, check[15:0]));
      r.core_cycle = 0;
      r.check = 0;
      r.release_delta = 0;
      fed.core_cycle = 0;
      fed.check = 0;
      fed.release_delta = 0;
      if (r != fed) fail($sformatf("%s: record %0d after the replay is not the fed record seq %0d", where, i, fed.seq));
      scoreboard.replay_taken(journal_tap_out.records[i], journal_tap_out.extra[i]);
    end
  endtask

  // a command that keeps the traffic's orders valid: new limits or protection of a traded instrument, or
  // another self-trade mode for a participant of the traffic
  function automatic void stall_draw_command();
    int instrument;
    int participant;
    instrument = $urandom_range(STALL_TRADED - 1);
    participant = $urandom_range(2 * NG - 1);
    case ($urandom_range(2))
      0: stall_command(ADMIN_INSTR_LIMITS, 0, instrument, $urandom_range(50, 300), $urandom_range(15, 500), 0, 0);
      1: stall_command(ADMIN_INSTR_PROTECT, 0, instrument, $urandom_range(1, 12), $urandom_range(6), 0, 0);
      default:
        stall_command(ADMIN_PART_CONFIG, 1, participant, 0, 0, 0,
                      (model.part[participant].home << 4) | (((model.part[participant].mode + 1) % 3) << 1) | 1);
    endcase
  endfunction

  // the commanded entry in place of a drawn one, half the time, where the table matches
  function automatic logic [31:0] stall_aim(bit participant, logic [31:0] drawn);
    if (stall_commands.size() == 0 || stall_commands[0].participant != participant || $urandom_range(1) == 0)
      return drawn;
    return stall_commands[0].index;
  endfunction

  // Crossing traffic with the outputs held now and then, and TBL_INDEX writes in pairs (+pairs), the channels
  // of each given together or apart either way. The second write follows the first answer at once, under the
  // same TBL_SELECT or a flipped one, or after a read of one word, or after a flip and a read of the whole
  // entry, which a TBL_SELECT write alone must leave as it was. The whole entry is read after the second. With
  // +commands=1 a command is written ahead of a pair now and then, while none is in flight, so that the reads
  // race it through pre-trade.
  task automatic test_table_stall_flip();
    int pairs;
    bit commands;
    int commanded;
    int ways[4];
    string where;
    logic [31:0] seen[STALL_WORDS];
    pairs = 120;
    commands = 0;
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("commands=%d", commands));
    stall_configure();
    stall_watch = 1;
    stall_orders(64, 0);
    drain();
    // about one message every three or four cycles in all, near what the engine takes
    stall_traffic(STALL_TRADED, 1_000_000, 100 - 200 / NG, 1);
    traffic.mass_percent = 1;
    void'($value$plusargs("mass=%d", traffic.mass_percent));
    ways = '{0, 0, 0, 0};
    commanded = 0;
    for (int n = 0; n < pairs; n++) begin
      bit participant;
      bit flipped;
      logic [31:0] first;
      logic [31:0] second;
      int way;
      where = $sformatf("pair %0d", n);
      if (n % 16 == 0) probe_hold_outputs(1);
      if (n % 16 == 6) begin
        foreach (reports[p]) reports[p].ready_percent = 60;
        md_out.ready_percent = 60;
        jnl_out.ready_percent = 80;
      end
      if (commands && !stall_any_in_flight() && $urandom_range(2) == 0) begin
        stall_commands.delete();
        stall_draw_command();
        stall_write_commands(where);
        commanded++;
      end
      participant = $urandom_range(1);
      first = stall_aim(participant, stall_draw_index(participant));
      stall_select(participant, where);
      stall_index(first, stall_draw_lead(), where);
      way = $urandom_range(3);
      ways[way]++;
      flipped = way != 0 || $urandom_range(1) == 0;
      second = stall_aim(participant ^ flipped, stall_draw_index(participant ^ flipped));
      if (way == 2) begin
        int word;
        logic [31:0] value;
        logic [31:0] want;
        word = $urandom_range(STALL_WORDS - 1);
        want = stall_model_word(participant, first, word);
        bus_read(REG_TBL_DATA0 + 16'(4 * word), value);
        if (stall_flight >= 0) want = stall_commands[stall_flight].prior[word];
        if (value != want && !(stall_flight >= 0 && value == stall_commands[stall_flight].after[word]))
          fail($sformatf("%s: TBL_DATA%0d of %s %0d reads %08h right after the answer, expected %08h", where, word,
                         participant ? "participant" : "instrument", first[15:0], value, want));
      end
      if (flipped) stall_select(!participant, where);
      if (way == 3) begin
        stall_read_entry(seen);
        stall_judge({where, ", TBL_SELECT written alone"}, participant, first, seen);
      end
      stall_index(second, stall_draw_lead(), where);
      stall_read_entry(seen);
      stall_judge(where, participant ^ flipped, second, seen);
    end
    $display("note: %0d pairs: %0d back to back under either TBL_SELECT, %0d back to back with TBL_SELECT flipped, %0d after a word read, %0d after a flip and an entry read, %0d commands written, %0d messages offered meanwhile",
             pairs, ways[0], ways[1], ways[2], ways[3], commanded, traffic.made);
    foreach (drivers[p]) drivers[p].source_left = 0;
    stall_release();
    wait_sent();
    drain();
    stall_summary();
  endtask

  function automatic logic [31:0] stall_draw_index(bit participant);
    case ($urandom_range(9))
      0: return participant ? NUM_PARTICIPANTS + $urandom_range(7) : NUM_INSTRUMENTS + $urandom_range(7);
      1: return 32'hFFFF;
      2: return {16'($urandom()), 16'($urandom_range(6))};
      default: return participant ? $urandom_range(2 * NG + 1) : $urandom_range(6);
    endcase
  endfunction

  function automatic int stall_draw_lead();
    if ($urandom_range(4) == 0) return 0;
    if ($urandom_range(9) == 0) return $urandom_range(1) ? 40 : -40;
    return $urandom_range(16) - 8;
  endfunction
