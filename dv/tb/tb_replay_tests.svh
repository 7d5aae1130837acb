  import lme_replay_pkg::*;

  report_tap report_taps[NG];
  md_tap md_tap_out;
  journal_tap journal_tap_out;
  replay_driver replayer;
  replay_compare compare;

  initial begin
    rpl.valid = 1'b0;
    rpl.data = '0;
    rpl.last = 1'b0;
    #1;
    foreach (report_taps[p]) report_taps[p] = new(gw_vif[p], sys, p);
    md_tap_out = new(md, sys);
    journal_tap_out = new(jnl, sys);
    replayer = new(rpl, sys);
    compare = new();
    foreach (report_taps[p]) begin
      automatic int q = p;
      fork
        report_taps[q].run();
      join_none
    end
    fork
      md_tap_out.run();
      journal_tap_out.run();
      replayer.run();
    join_none
  end

  function automatic void taps_clear();
    foreach (report_taps[p]) report_taps[p].clear();
    md_tap_out.clear();
    journal_tap_out.clear();
  endfunction

  task automatic replay_reset();
    reset_dut();
    taps_clear();
  endtask

  // replay input without gaps, stalls or pauses
  function automatic void replayer_plain(replay_fault_e fault, int fault_index);
    replayer.gap_percent = 0;
    replayer.stall_percent = 0;
    replayer.pause_after.delete();
    replayer.fault = fault;
    replayer.fault_index = fault_index;
  endfunction

  // options of the replay tests
  bit replay_judge;
  bit replay_hash;
  int replay_instruments;
  int replay_rounds;
  int replay_participants;
  longint unsigned replay_messages;
  longint unsigned replay_cycle;

  // outputs of the live run
  rpt_bits_t live_reports[NG][$];
  bit live_lossy[NG];
  md_bits_t live_md[$];
  int live_md_lengths[$];
  jnl_bits_t live_journal[$];
  logic [63:0] live_hash[int][int];
  int live_epochs;
  longint unsigned live_counter[8];

  // the ingress must hold off and the journal stay idle for as long as CTRL.REPLAY is set
  bit replay_mode;
  always @(posedge clk)
    if (replay_mode && sys.rst_n) begin
      if (rx_tready != '0) fail($sformatf("gateway tready %b in replay mode", rx_tready));
    end

  // out of replay, with the journal output idle throughout it
  function automatic void replay_mode_off();
    replay_mode = 0;
    journal_tap_out.idle_expected = 0;
    if (journal_tap_out.beats_while_idle != 0)
      fail($sformatf("journal valid in %0d cycles of replay", journal_tap_out.beats_while_idle));
  endfunction

  // the taps keep every output only in the replay tests, so the other runs do not grow with their length
  function automatic void replay_options();
    foreach (report_taps[p]) report_taps[p].keep = 1;
    md_tap_out.keep = 1;
    journal_tap_out.keep = 1;
    replay_judge = 1;
    replay_hash = 1;
    replay_rounds = 4;
    replay_messages = 2000;
    replay_instruments = NUM_INSTRUMENTS >= 8 ? 8 : NUM_INSTRUMENTS;
    replay_participants = NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG;
    void'($value$plusargs("judge=%d", replay_judge));
    void'($value$plusargs("hash=%d", replay_hash));
    void'($value$plusargs("rounds=%d", replay_rounds));
    void'($value$plusargs("messages=%d", replay_messages));
    void'($value$plusargs("instruments=%d", replay_instruments));
    if (replay_instruments > NUM_INSTRUMENTS) replay_instruments = NUM_INSTRUMENTS;
    if (replay_rounds < 1) replay_rounds = 1;
  endfunction

  task automatic wait_idle_outputs(int quiet_cycles);
    longint unsigned last;
    longint unsigned seen;
    longint unsigned now_seen;
    seen = 0;
    last = cycle;
    while (cycle - last < quiet_cycles) begin
      @(posedge clk);
      now_seen = md_tap_out.records.size() + journal_tap_out.records.size();
      foreach (report_taps[p]) now_seen += report_taps[p].reports.size();
      if (now_seen != seen) begin
        seen = now_seen;
        last = cycle;
      end
    end
  endtask

  // everything sent is sequenced and every output has left; the model, when it judges, is drained too
  task automatic replay_drain();
    logic [31:0] status;
    if (replay_judge) drain();
    else wait_sent();
    reg_read(REG_STATUS, status);
    while (!status[1]) begin
      repeat (50) @(posedge clk);
      reg_read(REG_STATUS, status);
    end
    wait_idle_outputs(500);
  endtask

  // state hash reads

  // the register procedure of the specification: wait for the epoch, then load each instrument
  task automatic hash_pass(int epoch, bit live);
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    int count;
    int polls;
    int nonzero;
    int list[$];
    // every instrument up to 128 of them, else those with traffic, the next and the last, and all of at most 512
    // at the replay's last checkpoint
    count = replay_instruments < NUM_INSTRUMENTS ? replay_instruments + 1 : NUM_INSTRUMENTS;
    if (NUM_INSTRUMENTS <= 128 || (NUM_INSTRUMENTS <= 512 && epoch == live_epochs && !live)) count = NUM_INSTRUMENTS;
    nonzero = 0;
    for (int i = 0; i < count; i++) list.push_back(i);
    if (count < NUM_INSTRUMENTS) list.push_back(NUM_INSTRUMENTS - 1);
    list.push_back(NUM_INSTRUMENTS);

    polls = 0;
    reg_write(REG_HASH_INSTR, 0);
    reg_read(REG_HASH_EPOCH, value);
    while (value != 32'(epoch) && polls < 2000) begin
      reg_write(REG_HASH_INSTR, 0);
      reg_read(REG_HASH_EPOCH, value);
      polls++;
    end
    if (value != 32'(epoch)) begin
      fail($sformatf("HASH_EPOCH reads %0d, expected %0d (%s run)", value, epoch, live ? "live" : "replay"));
      return;
    end

    if (live && replay_judge) while (model.hash_epoch < epoch) @(posedge clk);
    foreach (list[k]) begin
      int instrument;
      logic [63:0] hash;
      logic [63:0] want;
      instrument = list[k] < NUM_INSTRUMENTS ? list[k] : 0;
      reg_write(REG_HASH_INSTR, 32'(list[k]));
      reg_read(REG_HASH_LO, low);
      reg_read(REG_HASH_HI, high);
      reg_read(REG_HASH_EPOCH, value);
      hash = {high, low};
      if (hash != 0) nonzero++;
      if (value != 32'(epoch)) fail($sformatf("epoch moved on to %0d during the pass of epoch %0d", value, epoch));
      if (live) begin
        if (!live_hash.exists(epoch) || !live_hash[epoch].exists(instrument)) live_hash[epoch][instrument] = hash;
        else if (live_hash[epoch][instrument] != hash)
          fail($sformatf("epoch %0d instrument %0d: HASH_INSTR %0d loads %016h, instrument %0d loaded %016h",
                         epoch, instrument, list[k], hash, instrument, live_hash[epoch][instrument]));
        if (replay_judge) begin
          want = model.hash_of(epoch, instrument);
          if (hash != want)
            fail($sformatf("epoch %0d instrument %0d: live hash %016h, model %016h", epoch, instrument, hash, want));
        end
      end else if (live_hash.exists(epoch) && live_hash[epoch].exists(instrument)) begin
        if (hash != live_hash[epoch][instrument])
          fail($sformatf("epoch %0d instrument %0d: replay hash %016h, live %016h", epoch, instrument, hash,
                         live_hash[epoch][instrument]));
      end else if (hash != 0) begin
        // not read in the live run, where the model says it is zero
        fail($sformatf("epoch %0d instrument %0d: replay hash %016h, not read live", epoch, instrument, hash));
      end
    end
    $display("note: %s hashes of epoch %0d read for %0d instruments, %0d not zero", live ? "live" : "replay", epoch,
             list.size(), nonzero);
  endtask

  task automatic live_checkpoint();
    admin(ADMIN_CHECKPOINT);
    live_epochs++;
    if (replay_hash) hash_pass(live_epochs, 1);
  endtask

  // live events

  // a participant mass cancel on its home port, at a point where no message of the participant races it
  task automatic live_mass_cancel();
    int port;
    int participant;
    port = $urandom_range(NG - 1);
    participant = port + NG * $urandom_range(replay_participants - 1);
    if ($urandom_range(1)) send(port, mass_cancel(participant));
    else send(port, mass_cancel(participant, $urandom_range(replay_instruments - 1), SCOPE_PART_INSTR));
    replay_drain();
  endtask

  // a reference move that purges one end of the ladder, or the whole book when it leaves the ladder
  task automatic live_ref_move(bit full);
    int instrument;
    longint move;
    instrument = $urandom_range(replay_instruments - 1);
    move = $urandom_range(LADDER_TICKS / 4, LADDER_TICKS / 3);
    if (full) move = 3 * LADDER_TICKS;
    if ($urandom_range(1)) move = -move;
    traffic.mid[instrument] += move;
    admin(ADMIN_INSTR_REF, instrument, 0, traffic.mid[instrument]);
    replay_drain();
  endtask

  task automatic live_disconnect(bit racing, int down = -1);
    if (down < 0) down = 1 + $urandom_range(NG - 2);
    scoreboard.lossy_port[down] = 1;
    link_ctl[down] <= 1'b0;
    repeat (racing ? 300 : 600) @(posedge clk);
    link_ctl[down] <= 1'b1;
    if (!racing) replay_drain();
  endtask

  // the participant after the traffic's own on a port, which rests the orders of a long walk
  function automatic int walk_participant(int port);
    return port + NG * replay_participants;
  endfunction

  // `count` orders of the port's walk participant, twenty ticks and more from the traffic's mid price
  task automatic live_walk_book(int port, int count, longint mids[]);
    for (int k = 0; k < count; k++) begin
      int instrument;
      longint offset;
      instrument = k % replay_instruments;
      offset = 20 + (k / 2) % 100;
      send(port, new_order(k % 2 == 0 ? SIDE_BUY : SIDE_SELL, walk_participant(port), instrument,
                           k % 2 == 0 ? mids[instrument] - offset : mids[instrument] + offset, 1 + k % 5));
    end
    wait_sent();
    replay_drain();
  endtask

  function automatic longint unsigned traffic_left();
    longint unsigned left;
    left = 0;
    foreach (drivers[p]) left += drivers[p].source_left;
    return left;
  endfunction

  // the two acks of a long walk on its port's tap, with the round's messages still to be sent at each; the
  // walk must start while the traffic runs
  task automatic watch_long_walk(int port, int participant);
    int next;
    next = report_taps[port].reports.size();
    fork
      begin
        longint unsigned take_left;
        bit taken;
        bit closed;
        taken = 0;
        closed = 0;
        take_left = traffic_left();
        while (!closed && cycle < max_cycles) begin
          while (next < report_taps[port].reports.size()) begin
            report_wire_t r;
            r = report_wire_t'(report_taps[port].reports[next]);
            next++;
            if (r.rpt_type != RPT_MASS_ACK || r.participant != 16'(participant)) continue;
            if (!r.done && !taken) begin
              taken = 1;
              take_left = traffic_left();
              if (take_left == 0) fail($sformatf("long walk seq %0d taken after the round's traffic", r.seq));
            end else if (r.done) begin
              closed = 1;
              $display("note: long walk seq %0d on port %0d cancelled %0d orders, %s %0d messages of the round to send, closed at cycle %0d with %0d",
                       r.seq, port, r.qty, taken ? "taken with" : "take ack not seen, started with", take_left,
                       cycle, traffic_left());
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  // a long walk beside the round's traffic: the walk participant's mass cancel with a checkpoint during its
  // walk, or a link drop of its port, whose walk the round's mid-round checkpoint then meets
  task automatic live_long_walk(int port, bit disconnect);
    watch_long_walk(port, disconnect ? 0 : walk_participant(port));
    repeat (100) @(posedge clk);
    if (disconnect) begin
      live_disconnect(1, port);
    end else begin
      send(port, mass_cancel(walk_participant(port)));
      repeat (400) @(posedge clk);
      live_checkpoint();
    end
  endtask

  // a call phase: opening (HALTED, PRE_OPEN) or closing (CLOSING), the round's traffic, then the uncross
  task automatic live_call_start(int instrument, bit closing);
    if (closing) admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_CLOSING);
    else begin
      admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_HALTED);
      admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_PRE_OPEN);
    end
  endtask

  task automatic live_call_end(int instrument, bit closing);
    if (closing) begin
      admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_PRE_OPEN);
    end
    admin(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, PHASE_CONTINUOUS);
  endtask

  // live run

  task automatic replay_live_start(bit invariants_apply);
    scoreboard.muted = !replay_judge;
    invariants.enabled = ALLOC_MODE == ALLOC_PRICE_TIME && invariants_apply;
    live_epochs = 0;
    live_hash.delete();
    taps_clear();

    // the replay's first record must reach the dispatcher before the core cycle it was taken at
    repeat (100) @(posedge clk);
    setup(replay_instruments, replay_participants);
  endtask

  task automatic replay_live();
    int mass;
    int quiet_mass;
    int disconnects;
    int ref_moves;
    int buckets;
    int auction;
    int walk_orders;
    int walk_port;
    int per_round;
    longint mids[];
    level_traffic source;

    // the model cancels a walk's orders in book order, not in the chain order the walker takes, so the level
    // records of a mass cancel or a disconnect with two orders at one level differ; it judges neither
    mass = 0;
    quiet_mass = !replay_judge;
    disconnects = !replay_judge;
    ref_moves = 1;
    buckets = 0;
    auction = 0;
    walk_orders = 0;
    void'($value$plusargs("walk_orders=%d", walk_orders));
    void'($value$plusargs("mass=%d", mass));
    void'($value$plusargs("quiet_mass=%d", quiet_mass));
    void'($value$plusargs("disconnect=%d", disconnects));
    void'($value$plusargs("ref_moves=%d", ref_moves));
    void'($value$plusargs("buckets=%d", buckets));
    void'($value$plusargs("auction=%d", auction));
    $display("note: replay run, %0d messages in %0d rounds on %0d instruments, judge %0d, hash %0d, mass %0d%%, buckets %0d%%, auction %0d, walk orders %0d",
             replay_messages, replay_rounds, replay_instruments, replay_judge, replay_hash, mass, buckets, auction,
             walk_orders);

    replay_live_start(auction == 0);
    if (ALLOC_MODE == ALLOC_PRO_RATA)
      for (int i = 0; i < replay_instruments; i++) admin(ADMIN_INSTR_PROTECT, i, 0, 0, 5, 2);
    if (walk_orders != 0)
      for (int p = 0; p < NG; p++) admin(ADMIN_PART_CONFIG, 0, walk_participant(p), 0, 0, 0, (p << 4) | 1);
    set_hold_w(1000);
    live_checkpoint();

    per_round = int'(replay_messages / replay_rounds);
    mids = new[replay_instruments];
    foreach (mids[i]) mids[i] = 0;
    for (int round = 0; round < replay_rounds; round++) begin
      int call_instrument;
      bit closing;
      call_instrument = round % replay_instruments;
      closing = round % 2 == 1;
      if (auction != 0) live_call_start(call_instrument, closing);
      // drawn only for a long walk, so the other lines keep their random streams
      if (walk_orders != 0) begin
        walk_port = round % 2 == 0 ? 0 : 1 + $urandom_range(NG - 2);
        live_walk_book(walk_port, walk_orders, mids);
      end

      run_random(per_round, replay_instruments, 20, 70);
      source = new(model, NG, replay_instruments, replay_participants, LADDER_TICKS / 2 - 80 < 400 ?
                   LADDER_TICKS / 2 - 80 : 400);
      source.mid = mids;
      source.bad_percent = 3;
      void'($value$plusargs("bad=%d", source.bad_percent));
      void'($value$plusargs("cross=%d", source.cross_percent));
      source.mass_percent = mass;
      source.spread_percent = buckets;
      traffic = source;
      foreach (drivers[p]) drivers[p].source = source;

      // events inside the traffic where the model does not judge
      if (walk_orders != 0) live_long_walk(walk_port, round % 2 == 1);
      if (!replay_judge && disconnects != 0 && round % 2 == 0) begin
        repeat (per_round / 2) @(posedge clk);
        live_disconnect(1);
      end
      if (round % 2 == 1) begin
        repeat (per_round / 4) @(posedge clk);
        live_checkpoint();
      end
      wait_sent();
      replay_drain();
      if (auction != 0) begin
        live_call_end(call_instrument, closing);
        replay_drain();
      end

      // events at a quiet point
      if (quiet_mass != 0) live_mass_cancel();
      if (ref_moves != 0) live_ref_move(round == replay_rounds - 1);
      if (disconnects != 0 && round % 2 == 1) live_disconnect(0);
      live_checkpoint();
      mids = traffic.mid;
    end
    replay_drain();
    live_checkpoint();

    // a command that changes nothing, so that the last checkpoint is not the journal's last record
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0);
    replay_drain();
    replay_live_end();
  endtask

  // the live run is judged by the model before the replay, and its outputs are kept
  task automatic replay_live_end();
    if (replay_judge) begin
      bit lossy;
      check_counters();
      scoreboard.final_check();
      model.self_check();
      lossy = 0;
      foreach (scoreboard.lossy_port[p]) lossy |= scoreboard.lossy_port[p];
      if (!lossy && invariants.enabled) invariants.close();
      scoreboard.print_cover();
    end
    for (int c = 0; c < 8; c++) begin
      logic [31:0] low;
      logic [31:0] high;
      reg_read(REG_COUNTER + 16'(8 * c), low);
      reg_read(REG_COUNTER + 16'(8 * c + 4), high);
      live_counter[c] = {high, low};
    end
    foreach (report_taps[p]) begin
      live_reports[p] = report_taps[p].reports;
      live_lossy[p] = report_taps[p].link_dropped;
    end
    live_md = md_tap_out.records;
    live_md_lengths = md_tap_out.lengths;
    live_journal = journal_tap_out.records;
    replayer.display_beats = journal_tap_out.extra;
    $display("note: live run of %0d journal records, %0d md records, %0d checkpoints, ended at cycle %0d",
             live_journal.size(), live_md.size(), live_epochs, cycle);
  endtask

  // replay run

  // reset, CTRL.REPLAY while STATUS.IDLE, and the replay input armed with the live journal
  task automatic replay_begin(int gap, int stall);
    logic [31:0] status;
    int pause_lead;
    pause_lead = 0;
    void'($value$plusargs("pause_lead=%d", pause_lead));
    scoreboard.muted = 1;
    foreach (reports[p]) reports[p].ready_percent = p % 2 == 0 ? 35 : 100;
    md_out.ready_percent = 45;
    jnl_out.ready_percent = 100;
    replay_reset();
    journal_tap_out.idle_expected = 1;
    replayer.gap_percent = gap;
    replayer.stall_percent = stall;
    replayer.pause_after.delete();
    foreach (live_journal[i]) begin
      jnl_record_t r;
      r = jnl_record_t'(live_journal[i]);
      if (r.kind == KIND_ADMIN && r.admin_op == ADMIN_CHECKPOINT) replayer.pause_after[i+pause_lead] = 1;
    end
    reg_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low before replay", status));
    reg_write(REG_CTRL, 32'h1);
    replay_mode = 1;
    reg_read(REG_STATUS, status);
    if (!status[2] || status[3]) fail($sformatf("STATUS %08h after CTRL.REPLAY was set", status));
  endtask

  task automatic replay_end();
    logic [31:0] value;
    reg_read(REG_CTRL, value);
    if (value[0] != 1'b1) fail($sformatf("CTRL reads %08h in replay", value));
    reg_write(REG_CTRL, 32'h0);
    replay_mode = 0;
    reg_read(REG_CTRL, value);
    if (value[0]) fail($sformatf("CTRL reads %08h after CTRL.REPLAY was cleared", value));
    reg_read(REG_STATUS, value);
    $display("note: STATUS %08h when CTRL.REPLAY was cleared", value);
    journal_tap_out.idle_expected = 0;
    if (journal_tap_out.beats_while_idle != 0)
      fail($sformatf("journal valid in %0d cycles of replay", journal_tap_out.beats_while_idle));
  endtask

  // where the replay input stands when it stops moving
  task automatic replay_stuck();
    logic [31:0] status;
    jnl_record_t r;
    reg_read(REG_STATUS, status);
    if (replayer.next < live_journal.size()) begin
      r = jnl_record_t'(live_journal[replayer.next]);
      fail($sformatf("replay input stuck at record %0d of %0d (kind %0d type %0d op %0d seq %0d core cycle %0d handle %0h%s), STATUS %08h",
                     replayer.next, live_journal.size(), r.kind, r.msg_type, r.admin_op, r.seq, r.core_cycle,
                     r.handle, r.handle_valid ? " allocated" : "", status));
      for (int k = replayer.next - 1; k >= 0 && k >= replayer.next - 40; k--) begin
        jnl_record_t e;
        e = jnl_record_t'(live_journal[k]);
        $display("note: earlier record %0d: kind %0d type %0d op %0d seq %0d core cycle %0d participant %0d handle %0h",
                 k, e.kind, e.msg_type, e.admin_op, e.seq, e.core_cycle, e.participant, e.handle);
      end
    end else fail($sformatf("replay input stuck after the last record, STATUS %08h", status));
  endtask

  // feeds the journal up to record `stop_at` (all when negative), reading the hashes at every checkpoint record
  task automatic replay_feed(int stop_at = -1, bit restart = 1);
    int epoch;
    longint unsigned beats;
    longint unsigned moved;
    epoch = 0;
    if (restart) replayer.start(live_journal);
    beats = 0;
    moved = cycle;
    while ((!replayer.done() || replayer.paused) && (stop_at < 0 || replayer.next < stop_at)) begin
      @(posedge clk);
      if (replayer.beats != beats) begin
        beats = replayer.beats;
        moved = cycle;
      end
      if (cycle - moved > 100_000) begin
        replay_stuck();
        return;
      end
      if (replayer.paused) begin
        epoch++;
        if (replay_hash) hash_pass(epoch, 0);
        replayer.release_pause();
        moved = cycle;
      end
    end
    if (stop_at < 0 && epoch != live_epochs)
      fail($sformatf("replay passed %0d checkpoints, live %0d", epoch, live_epochs));
  endtask

  // every stream of the replay against the live run's
  task automatic replay_compare_all();
    int skipped;
    int live_total;
    skipped = 0;
    live_total = 0;
    foreach (report_taps[p]) begin
      skipped += compare.reports(p, live_reports[p], report_taps[p].reports, live_lossy[p]);
      live_total += live_reports[p].size();
    end
    compare.md(live_md, md_tap_out.records);
    if (live_md_lengths != md_tap_out.lengths) compare.error("market data record lengths differ");
    if (skipped != live_counter[5])
      compare.error($sformatf("%0d reports of the replay missing from the live run, counter 5 counted %0d discarded",
                              skipped, live_counter[5]));
    replay_cover();
    $display("note: compared %0d reports and %0d md records; %0d reports of the replay went to ports that were down in the live run, counter 5 counted %0d",
             live_total, live_md.size(), skipped, live_counter[5]);
  endtask

  // report types and reasons of the live run, LEVELS_FULL among them
  function automatic void replay_cover();
    int types[int];
    int reasons[int];
    string text;
    foreach (live_reports[p])
      foreach (live_reports[p][i]) begin
        report_wire_t image;
        image = report_wire_t'(live_reports[p][i]);
        types[int'(image.rpt_type)]++;
        reasons[int'(image.reason)]++;
      end
    text = "cover: live report types";
    foreach (types[t]) text = {text, $sformatf(" %0d:%0d", t, types[t])};
    $display("%s", text);
    text = "cover: live reasons";
    foreach (reasons[r]) text = {text, $sformatf(" %0d:%0d", r, reasons[r])};
    $display("%s", text);
  endfunction

  task automatic replay_finish();
    logic [31:0] value;
    reg_read(REG_STATUS, value);
    if (value[3] || value[2]) fail($sformatf("STATUS %08h after the replay", value));
    for (int c = 0; c < 8; c++) begin
      logic [31:0] low;
      logic [31:0] high;
      reg_read(REG_COUNTER + 16'(8 * c), low);
      reg_read(REG_COUNTER + 16'(8 * c + 4), high);
      $display("note: counter %0d: live %0d, replay %0d", c, live_counter[c], {high, low});
    end
    $display("summary: %0d journal records replayed, %0d replay differences, %0d model errors, %0d testbench errors",
             replayer.next, compare.errors, ref_log::errors, failures);
    if (ref_log::errors == 0 && failures == 0 && compare.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // outputs drained around the end of the replay, then the replay judged
  task automatic replay_close();
    wait_idle_outputs(2000);
    replay_end();
    wait_idle_outputs(500);
    replay_compare_all();
    replay_finish();
  endtask

  task automatic test_replay();
    replay_options();
    replay_live();
    replay_begin(25, 2);
    replay_feed();
    replay_close();
  endtask

  // replay faults

  task automatic test_replay_fault();
    string name;
    replay_fault_e fault;
    int index;
    if (!$value$plusargs("fault=%s", name)) name = "check";
    fault = fault_of(name);
    if (fault == FAULT_NONE) begin
      fail($sformatf("unknown fault %s", name));
      return;
    end
    replay_options();
    replay_hash = 0;
    replay_live();
    if (fault == FAULT_PAST_CORE) index = 0;
    else index = $urandom_range(live_journal.size() / 3, 2 * live_journal.size() / 3);
    replay_fault_run(fault, name, index);
  endtask

  // the live journal replayed with `fault` in record `index`, and the outputs of the records ahead of it compared
  task automatic replay_fault_run(replay_fault_e fault, string name, int index);
    jnl_record_t faulty_record;
    longint limit;
    logic [31:0] value;
    longint unsigned start;
    rpt_bits_t all_reports[$];
    rpt_bits_t live_by_port[int][$];
    rpt_bits_t replay_by_port[int][$];
    faulty_record = jnl_record_t'(live_journal[index]);
    limit = longint'(faulty_record.seq);
    replay_begin(15, 1);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    replayer.fault = fault;
    replayer.fault_index = index;
    $display("note: fault %s in record %0d of %0d (seq %0d)", name, index, live_journal.size(), limit);
    replay_feed_to_fault();

    // the reader stops with the fault's code
    start = cycle;
    reg_read(REG_STATUS, value);
    while (!value[3] && cycle - start < 5000) reg_read(REG_STATUS, value);
    if (!value[3] || value[15:8] != 8'(fault_code(fault)))
      fail($sformatf("STATUS %08h after a %s fault, expected REPLAY_ERROR with code %0d", value, name,
                     fault_code(fault)));
    if (value[2]) fail($sformatf("STATUS %08h: REPLAY_ACTIVE still set after a %s fault", value, name));
    reg_read(REG_IRQ_STATUS, value);
    if (!value[0]) fail($sformatf("IRQ_STATUS %08h after a replay fault", value));
    if (!irq) fail("o_irq low after a replay fault with IRQ_ENABLE bit 0 set");
    repeat (1000) @(posedge clk);
    replayer.active = 0;
    $display("note: %0d beats taken after the faulty record", replayer.accepted_after_fault);

    // clearing CTRL.REPLAY lets the core finish the records ahead of the fault
    replay_end();
    reg_read(REG_STATUS, value);
    $display("note: STATUS %08h after CTRL.REPLAY was cleared", value);
    if (value[2]) fail($sformatf("STATUS %08h: REPLAY_ACTIVE after CTRL.REPLAY was cleared", value));
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_read(REG_IRQ_STATUS, value);
    if (value[0]) fail($sformatf("IRQ_STATUS %08h after bit 0 was written with 1", value));
    repeat (2) @(posedge clk);
    if (irq) fail("o_irq high after IRQ_STATUS bit 0 was cleared");
    wait_idle_outputs(2000);
    compare.walks_before(live_journal, limit);
    all_reports = {};
    foreach (report_taps[p]) all_reports = {all_reports, report_taps[p].reports};
    compare.orders_after(all_reports);
    compare.md_before(live_md, md_tap_out.records, limit);
    foreach (report_taps[p]) begin
      live_by_port[p] = live_reports[p];
      replay_by_port[p] = report_taps[p].reports;
    end
    compare.home_moves(live_journal, limit, live_by_port, replay_by_port);
    foreach (report_taps[p])
      compare.reports_before(p, live_by_port[p], replay_by_port[p], limit, live_lossy[p]);
    $display("note: %0d records fed before the fault", index);
    $display("summary: fault %s at record %0d, %0d replay differences, %0d testbench errors", name, index,
             compare.errors, failures);
    if (ref_log::errors == 0 && failures == 0 && compare.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  task automatic replay_feed_to_fault();
    longint unsigned start;
    replayer.start(live_journal);
    start = cycle;
    while (!replayer.fault_sent && replayer.active && cycle - start < 400_000) begin
      @(posedge clk);
      if (replayer.paused) replayer.release_pause();
    end
    if (!replayer.fault_sent) fail("the faulty record was never sent");
    if (replayer.refused_beats != 0 && !replayer.fault_sent) fail("a beat ahead of the fault was refused");
  endtask

  // A participant's mass cancel walks a long book while a PART_CONFIG moves the participant's home, so the
  // closing ack of the walk goes to the new home in the live run. The replay stops at a fault in the PART_CONFIG
  // record, so there the ack goes to the old home.
  task automatic test_replay_home_move();
    int walker;
    int walk_orders;
    int index;
    int ack_port;
    longint unsigned mass_seq;
    replay_options();
    replay_hash = 0;
    walk_orders = 2000;
    void'($value$plusargs("walk_orders=%d", walk_orders));
    walker = walk_participant(0);
    replay_live_start(1);
    admin(ADMIN_PART_CONFIG, 0, walker, 0, 0, 0, 1);
    set_hold_w(1000);
    run_random(replay_messages / 2, replay_instruments, 20, 70);
    wait_sent();
    replay_drain();
    live_walk_book(0, walk_orders, traffic.mid);

    // the move is written once the take ack is out, so it is sequenced after the mass cancel
    send(0, mass_cancel(walker));
    wait_take_ack(0, walker, mass_seq);
    admin(ADMIN_PART_CONFIG, 0, walker, 0, 0, 0, (1 << 4) | 1);
    run_random(replay_messages / 2, replay_instruments, 20, 70);
    wait_sent();
    replay_drain();
    replay_live_end();

    ack_port = -1;
    foreach (live_reports[p])
      foreach (live_reports[p][i]) begin
        report_wire_t r;
        r = report_wire_t'(live_reports[p][i]);
        if (r.rpt_type == RPT_MASS_ACK && r.done && r.seq == mass_seq) ack_port = p;
      end
    $display("note: the closing ack of mass cancel seq %0d went to port %0d in the live run", mass_seq, ack_port);
    if (ack_port != 1) fail("the closing ack did not go to the new home, so the probe did not provoke a moved report");

    index = -1;
    foreach (live_journal[i]) begin
      jnl_record_t r;
      r = jnl_record_t'(live_journal[i]);
      if (index < 0 && r.seq > mass_seq && r.kind == KIND_ADMIN && r.admin_op == ADMIN_PART_CONFIG &&
          r.participant == 16'(walker))
        index = i;
    end
    if (index < 0) begin
      fail("the PART_CONFIG that moves the home is not in the journal");
      return;
    end
    replay_fault_run(FAULT_CHECK, "check", index);
  endtask

  // the take ack of `participant`'s mass cancel on `port`, as the tap sees it
  task automatic wait_take_ack(int port, int participant, output longint unsigned seq);
    int next;
    bit seen;
    next = 0;
    seen = 0;
    while (!seen) begin
      while (!seen && next < report_taps[port].reports.size()) begin
        report_wire_t r;
        r = report_wire_t'(report_taps[port].reports[next]);
        next++;
        if (r.rpt_type == RPT_MASS_ACK && !r.done && r.participant == 16'(participant)) begin
          seen = 1;
          seq = r.seq;
        end
      end
      if (!seen) @(posedge clk);
    end
  endtask

  // reset in mid-replay

  task automatic test_replay_reset();
    int stop_at;
    int waited;
    logic [31:0] status;
    logic [1:0] resp;
    replay_options();
    replay_hash = 0;
    replay_live();
    replay_begin(10, 1);
    stop_at = $urandom_range(live_journal.size() / 4, live_journal.size() / 2);
    replay_feed(stop_at);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    $display("note: reset in replay after %0d of %0d records, at cycle %0d", replayer.next, live_journal.size(),
             cycle);
    sys.rst_n <= 1'b0;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (rpl.ready) fail("replay input ready in reset");
    end
    replay_mode = 0;
    journal_tap_out.idle_expected = 0;
    foreach (reports[p]) reports[p].flush();
    md_out.flush();
    taps_clear();
    host.idle_pins();

    // the journal's first beat is offered from within reset, and a register read from the first cycle after it
    replayer.drive_in_reset = 1;
    replayer.start(live_journal);
    repeat (2) begin
      @(posedge clk);
      if (rpl.ready) fail("replay input ready in reset");
    end
    sys.rst_n <= 1'b1;
    fork
      host.read(REG_STATUS, status, resp);
      begin
        waited = 0;
        @(posedge clk);
        while (!axil.arready) begin
          if (rpl.ready) fail("replay input ready before initialization ended");
          if (rx_tready != '0) fail("gateway ready before initialization ended");
          if (axil.awready || axil.wready) fail("register write ready before initialization ended");
          waited++;
          @(posedge clk);
        end
      end
    join
    if (resp != 2'b00) fail($sformatf("STATUS read after reset answered %0d", resp));
    if (waited == 0) fail("read accepted in the first cycle after reset");
    if (waited > SWEEP_CYCLES) fail($sformatf("sweep took %0d cycles, limit %0d", waited, SWEEP_CYCLES));
    if (!status[0] || status[2] || status[3]) fail($sformatf("STATUS %08h after reset in replay", status));
    reg_read(REG_CTRL, status);
    if (status[0]) fail($sformatf("CTRL %08h after reset", status));
    repeat (20) @(posedge clk);
    replayer.drive_in_reset = 0;
    if (replayer.beats != 0) fail("a replay beat was taken with CTRL.REPLAY clear");
    $display("note: first access waited %0d cycles for the sweep", waited);

    // the whole journal again, from its first record
    reg_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low after reset", status));
    journal_tap_out.idle_expected = 1;
    reg_write(REG_CTRL, 32'h1);
    replay_mode = 1;
    replay_feed(-1, 0);
    replay_close();
  endtask

  // live sequencing after a replay

  localparam int SEQ_ORDERS = 20;
  localparam longint SEQ_REFERENCE = 5000;

  // four participants, instrument 0 continuous at reference 5,000 and twenty bids of participant 1 below it
  task automatic seq_live();
    foreach (report_taps[p]) report_taps[p].keep = 1;
    md_tap_out.keep = 1;
    journal_tap_out.keep = 1;
    taps_clear();

    // the replay's first record must reach the dispatcher before the core cycle it was taken at
    repeat (100) @(posedge clk);
    for (int p = 0; p < 4; p++) admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, ((p % NG) << 4) | 1);
    admin(ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE);
    admin(ADMIN_INSTR_ENABLE, 0, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    repeat (20) @(posedge clk);
    for (int k = 0; k < SEQ_ORDERS; k++) send(1, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1 - k, 10));
    drain();
    live_journal = journal_tap_out.records;
    replayer.display_beats = journal_tap_out.extra;
    if (live_journal.size() != SEQ_ORDERS + 7)
      fail($sformatf("live run journaled %0d records, expected %0d", live_journal.size(), SEQ_ORDERS + 7));
    journal_check_numbers(live_journal);
  endtask

  // a live journal from reset is numbered from 1 without a gap
  function automatic void journal_check_numbers(jnl_bits_t records[$]);
    foreach (records[i]) begin
      jnl_record_t r;
      r = jnl_record_t'(records[i]);
      if (r.seq != 64'(i + 1)) fail($sformatf("live record %0d has seq %0d", i, r.seq));
    end
  endfunction

  // Runs in the model each record ahead of `limit` that the replay input has taken, until the replayer is
  // done, has sent its fault (with `stop_at_fault`) or has moved no beat for `stall_limit` cycles
  task automatic replay_take_records(jnl_bits_t records[$], jnl_beat_t thirds[$], int limit, bit stop_at_fault,
                                     int stall_limit, output int taken);
    longint unsigned moved;
    longint unsigned beats;
    taken = 0;
    beats = 0;
    moved = cycle;
    while (!replayer.done() && !(stop_at_fault && replayer.fault_sent) && cycle - moved < stall_limit) begin
      @(posedge clk);
      while (taken < replayer.next && taken < limit) begin
        scoreboard.replay_taken(records[taken], thirds[taken]);
        taken++;
      end
      if (replayer.beats != beats) begin
        beats = replayer.beats;
        moved = cycle;
      end
    end
    while (taken < replayer.next && taken < limit) begin
      scoreboard.replay_taken(records[taken], thirds[taken]);
      taken++;
    end
  endtask

  // Reset, CTRL.REPLAY while STATUS.IDLE, and `records` fed with a check fault in record `fault_index` when it
  // is not negative. The model runs every record the allocator takes, the ones ahead of the fault. With
  // `command` a PART_CONFIG of participant 1 is written to CMD just after CTRL.REPLAY is set.
  task automatic seq_replay(jnl_bits_t records[$], jnl_beat_t thirds[$], int fault_index, bit command);
    logic [31:0] status;
    int taken;
    int limit;
    longint unsigned moved;
    bit written;
    replay_reset();
    reg_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low before replay", status));
    journal_tap_out.idle_expected = 1;
    reg_write(REG_CTRL, 32'h1);
    replay_mode = 1;

    // a command written in replay waits in the sequencer, so its write response must still come
    if (command) begin
      written = 0;
      fork
        begin
          admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, (1 << 4) | 1);
          written = 1;
        end
      join_none
      repeat (300) @(posedge clk);
      if (!written) begin
        fail("CMD write not answered 300 cycles after it was issued with CTRL.REPLAY set");
        $display("TEST FAILED");
        $finish;
      end
    end

    limit = fault_index >= 0 ? fault_index : records.size();
    replayer_plain(fault_index >= 0 ? FAULT_CHECK : FAULT_NONE, fault_index);
    replayer.start(records);
    replayer.display_beats = thirds;
    replay_take_records(records, thirds, limit, fault_index >= 0, 20_000, taken);
    if (taken != limit) begin
      reg_read(REG_STATUS, status);
      fail($sformatf("replay input took %0d of the %0d records ahead of the end or the fault, STATUS %08h", taken,
                     limit, status));
    end

    // the records ahead of the fault are delivered and their reports leave before CTRL.REPLAY is cleared
    moved = cycle;
    while (scoreboard.outstanding() != 0 && cycle - moved < 20_000) @(posedge clk);
    repeat (500) @(posedge clk);
    replayer.active = 0;
    reg_read(REG_STATUS, status);
    if (fault_index >= 0) begin
      if (!status[3] || status[15:8] != 8'(RPL_ERR_CHECK))
        fail($sformatf("STATUS %08h after a check fault in record %0d", status, fault_index));
    end else if (status[3] || !status[2]) fail($sformatf("STATUS %08h after the whole journal was fed", status));
    reg_write(REG_CTRL, 32'h0);
    replay_mode_off();
    $display("note: replay of %0d records took %0d, the live journal continues at seq %0d", records.size(), taken,
             model.next_seq);
  endtask

  // the live records after a replay of `taken` records: PART_CONFIG then the mass cancel, numbered on from it
  task automatic seq_check_live(int taken);
    jnl_record_t r;
    bit closed;
    if (journal_tap_out.records.size() != 2) begin
      fail($sformatf("%0d live records after the replay, expected 2", journal_tap_out.records.size()));
      return;
    end
    r = jnl_record_t'(journal_tap_out.records[0]);
    $display("note: first live record after the replay: kind %0d op %0d seq %0d", r.kind, r.admin_op, r.seq);
    if (r.seq != 64'(taken + 1) || r.kind != KIND_ADMIN || r.admin_op != ADMIN_PART_CONFIG)
      fail($sformatf("first live record kind %0d op %0d seq %0d, expected PART_CONFIG with seq %0d", r.kind,
                     r.admin_op, r.seq, taken + 1));
    r = jnl_record_t'(journal_tap_out.records[1]);
    if (r.seq != 64'(taken + 2) || r.kind != KIND_GATEWAY || r.msg_type != 4'(MSG_MASS_CANCEL))
      fail($sformatf("second live record kind %0d type %0d seq %0d, expected the mass cancel with seq %0d", r.kind,
                     r.msg_type, r.seq, taken + 2));
    closed = 0;
    foreach (report_taps[1].reports[i]) begin
      report_wire_t a;
      a = report_wire_t'(report_taps[1].reports[i]);
      if (a.rpt_type == RPT_MASS_ACK && a.done && a.participant == 16'd1) begin
        closed = 1;
        $display("note: mass cancel seq %0d closed with qty %0d", a.seq, a.qty);
        if (a.qty != 32'(taken - 7 < 0 ? 0 : taken - 7))
          fail($sformatf("mass cancel closed with qty %0d, %0d orders rested", a.qty, taken - 7));
      end
    end
    if (!closed) fail("no closing ack of the mass cancel on gateway 1");
  endtask

  task automatic seq_finish();
    drain();
    scoreboard.final_check();
    model.self_check();
    $display("summary: %0d model errors, %0d testbench errors", ref_log::errors, failures);
    if (ref_log::errors == 0 && failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // +fault=N puts a check fault in record N (from 0), +command=1 writes the PART_CONFIG in replay
  task automatic test_replay_seq();
    int fault_index;
    int taken;
    bit command;
    jnl_bits_t whole[$];
    jnl_beat_t whole_thirds[$];
    jnl_beat_t live_thirds[$];
    fault_index = -1;
    command = 0;
    void'($value$plusargs("fault=%d", fault_index));
    void'($value$plusargs("command=%d", command));
    seq_live();
    live_thirds = journal_tap_out.extra;
    taken = fault_index >= 0 ? fault_index : live_journal.size();
    seq_replay(live_journal, live_thirds, fault_index, command);

    // live traffic after the replay
    if (!command) admin(ADMIN_PART_CONFIG, 0, 1, 0, 0, 0, (1 << 4) | 1);
    repeat (20) @(posedge clk);
    send(1, mass_cancel(1));
    drain();
    seq_check_live(taken);

    // the replayed records and the live ones after them make one journal, which replays without a fault
    for (int i = 0; i < taken; i++) begin
      whole.push_back(live_journal[i]);
      whole_thirds.push_back(live_thirds[i]);
    end
    foreach (journal_tap_out.records[i]) begin
      whole.push_back(journal_tap_out.records[i]);
      whole_thirds.push_back(journal_tap_out.extra[i]);
    end
    $display("note: replaying the whole journal of %0d records", whole.size());
    seq_replay(whole, whole_thirds, -1, 0);
    seq_finish();
  endtask
