  // register bus against waits that can stop in replay or under output back-pressure

  // the replay input or the engine stands still this long before the probes start
  localparam int PROBE_SETTLE_CYCLES = 300;
  // the channel given first waits this long for the other one
  localparam int PROBE_APART_CYCLES = 500;
  // a CMD write unanswered this long is taken as held
  localparam int PROBE_HELD_CYCLES = 300;
  // bids after the checkpoint of the back-pressure probes; their level records overfill the market-data buffer
  localparam int PROBE_FLOOD_ORDERS = 300;
  localparam int PROBE_TAIL_ORDERS = 4;
  // the live engine idles this long before the checkpoint, so that its record waits as long for its core cycle
  localparam int PROBE_EARLY_CYCLES = 5000;

  jnl_bits_t probe_journal[$];
  jnl_beat_t probe_thirds[$];
  int probe_checkpoint;
  logic [63:0] probe_live_hash;
  int probe_worst_taken;
  string probe_worst_what;

  // write channel state of a write left open by probe_write_open
  bit probe_aw_done;
  bit probe_w_done;
  bit probe_answered;
  logic [1:0] probe_resp;
  longint unsigned probe_offered_at;

  // commands written in each replay probe: the first four queued, the last two refused
  function automatic void probe_plan();
    cmd_list = '{
        '{ADMIN_PART_CONFIG, 0, 2, 0, ((2 % NG) << 4) | (STP_CANCEL_OLDEST << 1) | 1},
        '{ADMIN_CHECKPOINT, 0, 0, 0, 0},
        '{ADMIN_PART_CONFIG, 0, 3, 0, ((3 % NG) << 4) | (STP_CANCEL_BOTH << 1) | 1},
        '{ADMIN_CHECKPOINT, 0, 0, 0, 0},
        '{ADMIN_PART_CONFIG, 0, 2, 0, (2 % NG) << 4},
        '{ADMIN_CHECKPOINT, 0, 0, 0, 0}
    };
  endfunction

  function automatic logic [31:0] probe_part_word(int participant);
    return 32'(((participant % NG) << 4) | 1);
  endfunction

  task automatic probe_finish();
    $display("note: slowest plain register write taken after %0d cycles (%s)", probe_worst_taken, probe_worst_what);
    $display("summary: %0d model errors, %0d testbench errors", ref_log::errors, failures);
    if (ref_log::errors == 0 && failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // a write that waits for nothing in the register map
  task automatic probe_plain_write(logic [15:0] addr, logic [31:0] data, string what);
    int taken_at;
    bus_write_okay(addr, data, taken_at);
    if (taken_at > probe_worst_taken) begin
      probe_worst_taken = taken_at;
      probe_worst_what = what;
    end
    if (taken_at > CMD_REFUSE_CYCLES)
      fail($sformatf("%s: write of %08h to %03h taken after %0d cycles, bound %0d", what, data, addr, taken_at,
                     CMD_REFUSE_CYCLES));
  endtask

  task automatic probe_expect_read(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] value;
    bus_read(addr, value);
    if (value != want) fail($sformatf("%s: %03h reads %08h, expected %08h", what, addr, value, want));
  endtask

  // live run: the journal of seq_live, a checkpoint and `tail` more bids of participant 1, with the engine idle
  // for `pause` cycles before the checkpoint or (`late`) after it
  task automatic probe_live(int tail, int pause = 0, bit late = 0);
    logic [31:0] value;
    logic [31:0] high;
    int taken_at;
    seq_live();
    if (!late) repeat (pause) @(posedge clk);
    admin(ADMIN_CHECKPOINT);
    if (late) begin
      drain();
      repeat (pause) @(posedge clk);
    end
    for (int k = 0; k < tail; k++) send(1, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1 - SEQ_ORDERS - k, 10));
    drain();
    probe_journal = journal_tap_out.records;
    probe_thirds = journal_tap_out.extra;
    probe_checkpoint = SEQ_ORDERS + 7;
    if (probe_journal.size() != SEQ_ORDERS + 8 + tail)
      fail($sformatf("live run journaled %0d records, expected %0d", probe_journal.size(), SEQ_ORDERS + 8 + tail));
    bus_write_okay(REG_HASH_INSTR, 0, taken_at);
    bus_read(REG_HASH_EPOCH, value);
    if (value != 1) fail($sformatf("HASH_EPOCH reads %0d after the live checkpoint", value));
    bus_read(REG_HASH_LO, value);
    bus_read(REG_HASH_HI, high);
    probe_live_hash = {high, value};
    $display("note: live run of %0d records, checkpoint at record %0d, instrument 0 hash %016h", probe_journal.size(),
             probe_checkpoint, probe_live_hash);
  endtask

  // reset, CTRL.REPLAY while STATUS.IDLE, and the replay input armed but given nothing
  task automatic probe_replay_start();
    logic [31:0] status;
    scoreboard.muted = 1;
    replay_reset();
    bus_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low before replay", status));
    journal_tap_out.idle_expected = 1;
    probe_plain_write(REG_CTRL, 32'h1, "CTRL set");
    replay_mode = 1;
    bus_read(REG_STATUS, status);
    if (!status[2] || status[3]) fail($sformatf("STATUS %08h after CTRL.REPLAY was set", status));
    replayer_plain(FAULT_NONE, -1);
    replayer.display_beats = probe_thirds;
  endtask

  // Until the replay input has taken no beat for PROBE_SETTLE_CYCLES and the core-cycle counter has stopped.
  // A fed record is taken only once the counter reaches its core cycle, which can lie far ahead.
  task automatic probe_settle(bit core_too = 1);
    longint unsigned beats;
    longint unsigned moved;
    longint unsigned start;
    logic [31:0] core;
    logic [31:0] again;
    beats = replayer.beats;
    moved = cycle;
    start = cycle;
    while (cycle - moved < PROBE_SETTLE_CYCLES && cycle - start < 100_000) begin
      @(posedge clk);
      if (replayer.beats != beats) begin
        beats = replayer.beats;
        moved = cycle;
      end
    end
    if (cycle - moved < PROBE_SETTLE_CYCLES)
      fail($sformatf("replay input still taking beats %0d cycles after it was started", cycle - start));
    if (!core_too) return;
    bus_read(REG_COUNTER + 16'(8 * 6), again);
    moved = cycle;
    do begin
      core = again;
      repeat (50) @(posedge clk);
      bus_read(REG_COUNTER + 16'(8 * 6), again);
    end while (again != core && cycle - moved < 100_000);
    if (again != core) fail($sformatf("core-cycle counter still running %0d cycles after the replay input stopped",
                                      cycle - moved));
    $display("note: replay input stopped after %0d records and %0d beats, core stopped at core cycle %0d",
             replayer.next, replayer.beats, core);
  endtask

  // the first `count` records, and the replay input then holds between records
  task automatic probe_feed(int count, bit core_too = 1);
    jnl_bits_t part[$];
    for (int i = 0; i < count; i++) part.push_back(probe_journal[i]);
    replayer.start(part);
    probe_settle(core_too);
    if (replayer.next != count) fail($sformatf("replay input took %0d of %0d records", replayer.next, count));
  endtask

  // The first `count` records and the first beat of the next, and the replay input then holds inside that
  // record. The driver checks its gap draw before each beat, so a gap of 100% set while the first beat is
  // offered keeps the second one back for good.
  task automatic probe_feed_inside(int count);
    longint unsigned ahead;
    longint unsigned start;
    ahead = 0;
    for (int i = 0; i < count; i++) ahead += probe_journal[i][JNL_DISPLAY_BIT] ? 3 : 2;
    replayer.start(probe_journal);
    start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > 20_000) begin
        fail($sformatf("replay input never offered record %0d, %0d beats taken", count, replayer.beats));
        return;
      end
    end while (!(replayer.beats == ahead && rpl.valid));
    replayer.gap_percent = 100;
    probe_settle();
    if (replayer.beats != ahead + 1)
      fail($sformatf("replay input took %0d beats, expected %0d: the hold inside record %0d was not reached",
                     replayer.beats, ahead + 1, count));
  endtask

  // every register that answers without a wait, written back as it was where the engine would notice
  task automatic probe_registers(string where, bit live);
    logic [31:0] value;
    probe_expect_read(REG_ID, ID_VALUE, where);
    bus_read(REG_STATUS, value);
    $display("note: %s: STATUS %08h", where, value);
    if (!live) begin
      probe_plain_write(REG_HOLD_W, 32'd700, {where, ", HOLD_W"});
      probe_expect_read(REG_HOLD_W, 32'd700, where);
      probe_plain_write(REG_RATE_WINDOW + 16'(8 * (NG - 1)), 32'd5000, {where, ", RATE_WINDOW"});
      probe_plain_write(REG_RATE_LIMIT + 16'(8 * (NG - 1)), 32'd7, {where, ", RATE_LIMIT"});
      probe_expect_read(REG_RATE_WINDOW + 16'(8 * (NG - 1)), 32'd5000, where);
      probe_expect_read(REG_RATE_LIMIT + 16'(8 * (NG - 1)), 32'd7, where);
    end
    probe_plain_write(REG_HOLD_W, 32'd0, {where, ", HOLD_W"});
    probe_plain_write(REG_RATE_WINDOW + 16'(8 * (NG - 1)), 32'd0, {where, ", RATE_WINDOW"});
    probe_plain_write(REG_RATE_LIMIT + 16'(8 * (NG - 1)), 32'd0, {where, ", RATE_LIMIT"});
    probe_expect_read(REG_HOLD_W, 32'd0, where);
    probe_plain_write(REG_IRQ_ENABLE, 32'h3, {where, ", IRQ_ENABLE"});
    probe_expect_read(REG_IRQ_ENABLE, 32'h3, where);
    probe_plain_write(REG_IRQ_ENABLE, 32'h0, {where, ", IRQ_ENABLE"});
    probe_plain_write(REG_CMD_ARG0 + 16'd20, 32'hABCDEF00, {where, ", CMD_ARG5"});
    probe_expect_read(REG_CMD_ARG0 + 16'd20, 32'hABCDEF00, where);
    bus_read(REG_IRQ_STATUS, value);
    bus_read(REG_ADMIN_ERROR, value);
    for (int c = 0; c < 8; c++) begin
      logic [31:0] high;
      bus_read(REG_COUNTER + 16'(8 * c), value);
      bus_read(REG_COUNTER + 16'(8 * c + 4), high);
    end
  endtask

  // one table entry: TBL_INDEX written, then TBL_DATA read right after the answer, which may give `other`
  // where a command may or may not have run
  task automatic probe_load(int select, int index, int word, logic [31:0] want, string where, bit two = 0,
                            logic [31:0] other = '0);
    logic [31:0] value;
    probe_plain_write(REG_TBL_SELECT, 32'(select), {where, ", TBL_SELECT"});
    probe_plain_write(REG_TBL_INDEX, 32'(index), {where, ", TBL_INDEX"});
    bus_read(REG_TBL_DATA0 + 16'(4 * word), value);
    if (value != want && !(two && value == other))
      fail($sformatf("%s: TBL_DATA%0d of %s %0d reads %08h right after the TBL_INDEX answer, expected %08h", where,
                     word, select ? "participant" : "instrument", index, value, want));
  endtask

  // participants 2, 3 and 2 again, so that each load changes what TBL_DATA0 holds, then instrument 0
  task automatic probe_tables(string where, logic [31:0] part2, logic [31:0] part3, bit two = 0,
                              logic [31:0] other2 = '0, logic [31:0] other3 = '0);
    probe_load(1, 2, 0, part2, where, two, other2);
    probe_load(1, 3, 0, part3, where, two, other3);
    probe_load(1, 2, 0, part2, where, two, other2);
    probe_load(0, 0, 3, 32'(SEQ_REFERENCE), where);
    probe_load(0, 0, 0, 32'((PHASE_CONTINUOUS << 1) | 1), where);
  endtask

  // HASH_INSTR is answered once HASH_LO, HASH_HI and HASH_EPOCH hold the instrument's values; the value is
  // judged only where a run gives it
  task automatic probe_hash(string where, int epoch, bit known, logic [63:0] want);
    logic [1:0] resp;
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    int taken_at;
    int answered_at;
    bus_write(REG_HASH_INSTR, 32'h0, resp, taken_at, answered_at);
    if (resp != 2'b00) fail($sformatf("%s: HASH_INSTR write answered %0d", where, resp));
    bus_read(REG_HASH_EPOCH, value);
    bus_read(REG_HASH_LO, low);
    bus_read(REG_HASH_HI, high);
    $display("note: %s: HASH_INSTR answered after %0d cycles, epoch %0d, instrument 0 hash %016h", where,
             answered_at, value, {high, low});
    if (value != 32'(epoch)) fail($sformatf("%s: HASH_EPOCH reads %0d, expected %0d", where, value, epoch));
    if (known && {high, low} != want)
      fail($sformatf("%s: instrument 0 hash %016h at epoch %0d, expected %016h", where, {high, low}, epoch, want));
  endtask

  // the commands of the plan in order, each answered OKAY while the queue has room and SLVERR at once after
  task automatic probe_commands(string where);
    logic [1:0] resp;
    logic [31:0] status;
    int first_taken;
    int answered_at;
    foreach (cmd_list[k]) begin
      bus_command(cmd_list[k], 1, resp, first_taken, answered_at);
      $display("note: %s: CMD write %0d (%s) answered %0s after %0d cycles", where, k + 1, cmd_text(cmd_list[k]),
               resp == 2'b00 ? "OKAY" : resp == 2'b10 ? "SLVERR" : "other", answered_at);
      if (k < CMD_QUEUE_DEPTH && resp != 2'b00)
        fail($sformatf("%s: CMD write %0d answered %0d, expected OKAY", where, k + 1, resp));
      if (k >= CMD_QUEUE_DEPTH && resp != 2'b10)
        fail($sformatf("%s: CMD write %0d answered %0d, expected SLVERR", where, k + 1, resp));
      if (k >= CMD_QUEUE_DEPTH && answered_at > CMD_REFUSE_CYCLES)
        fail($sformatf("%s: CMD write %0d refused after %0d cycles, bound %0d", where, k + 1, answered_at,
                       CMD_REFUSE_CYCLES));
      bus_read(REG_STATUS, status);
      if (status[16]) fail($sformatf("%s: STATUS %08h, CMD_BUSY set after CMD write %0d", where, status, k + 1));
    end
  endtask

  // CTRL.REPLAY cleared, taken and in effect
  task automatic probe_clear(string where);
    logic [31:0] value;
    probe_plain_write(REG_CTRL, 32'h0, {where, ", CTRL cleared"});
    replay_mode = 0;
    journal_tap_out.idle_expected = 0;
    if (journal_tap_out.beats_while_idle != 0)
      fail($sformatf("%s: journal valid in %0d cycles of replay", where, journal_tap_out.beats_while_idle));
    probe_expect_read(REG_CTRL, 32'h0, where);
    bus_read(REG_STATUS, value);
    $display("note: %s: STATUS %08h once CTRL.REPLAY was cleared", where, value);
    if (value[2]) fail($sformatf("%s: STATUS %08h, REPLAY_ACTIVE after CTRL.REPLAY was cleared", where, value));
  endtask

  // The records journaled once CTRL.REPLAY is cleared, numbered from `first`: `fed` records that the allocator
  // had taken in replay, then the queued commands in order. Then their effect on the tables and the epoch.
  task automatic probe_after(string where, longint unsigned first, int fed, int epoch, bit known);
    logic [31:0] status;
    longint unsigned start;
    jnl_record_t r;
    int size;
    start = cycle;
    while (journal_tap_out.records.size() < fed + CMD_QUEUE_DEPTH && cycle - start < BUS_HANG_CYCLES)
      @(posedge clk);
    repeat (200) @(posedge clk);
    size = journal_tap_out.records.size();
    if (size != fed + CMD_QUEUE_DEPTH)
      fail($sformatf("%s: %0d records journaled after CTRL.REPLAY was cleared, expected %0d", where, size,
                     fed + CMD_QUEUE_DEPTH));
    foreach (journal_tap_out.records[i]) begin
      r = jnl_record_t'(journal_tap_out.records[i]);
      $display("note: %s: record %0d after the replay: seq %0d kind %0d op %0d participant %0d", where, i, r.seq,
               r.kind, r.admin_op, r.participant);
      if (r.seq != 64'(first + i))
        fail($sformatf("%s: record %0d after the replay has seq %0d, expected %0d", where, i, r.seq, first + i));
      if (i >= fed && i - fed < CMD_QUEUE_DEPTH) begin
        replay_cmd_t c;
        c = cmd_list[i-fed];
        if (r.kind != KIND_ADMIN || r.admin_op != 8'(c.op) || r.participant != 16'(c.participant) ||
            r.scope != 8'(c.scope))
          fail($sformatf("%s: record seq %0d kind %0d op %0d participant %0d scope %02h, expected queued command %0d (%s)",
                         where, r.seq, r.kind, r.admin_op, r.participant, r.scope, i - fed + 1, cmd_text(c)));
      end else if (i < fed) begin
        jnl_record_t given;
        given = jnl_record_t'(probe_journal[r.seq-1]);
        if (r.kind != given.kind || r.clord_id != given.clord_id || r.price != given.price)
          fail($sformatf("%s: record seq %0d is not the fed record of that number", where, r.seq));
      end
    end
    start = cycle;
    bus_read(REG_STATUS, status);
    while (!status[1] && cycle - start < BUS_HANG_CYCLES) bus_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("%s: STATUS %08h, IDLE low %0d cycles after the replay", where, status,
                                   BUS_HANG_CYCLES));
    probe_tables({where, ", after the queued commands"}, 32'(cmd_list[0].scope & 8'hF7),
                 32'(cmd_list[2].scope & 8'hF7));
    probe_hash({where, ", after the queued commands"}, epoch, known, probe_live_hash);
  endtask

  // ---------------------------------------------------------------- write channels given apart

  // a write with one channel given PROBE_APART_CYCLES ahead of the other; the answer must follow the later one
  task automatic probe_split_write(logic [15:0] addr, logic [31:0] data, bit data_first, string what,
                                   output logic [1:0] resp, output int answered_after);
    bit aw_done;
    bit w_done;
    bit early;
    int waited;
    logic [31:0] value;
    host.set_write(addr, data, 4'hF);
    host.set_pin(PIN_BREADY, 1'b1);
    host.set_pin(data_first ? PIN_WVALID : PIN_AWVALID, 1'b1);
    aw_done = 0;
    w_done = 0;
    for (int k = 0; k < PROBE_APART_CYCLES; k++) begin
      @(posedge clk);
      bus_write_handshakes(aw_done, w_done);
      if (axil.bvalid) fail($sformatf("%s: answered before its %s was given", what, data_first ? "address" : "data"));
    end
    early = data_first ? w_done : aw_done;

    // the read channel while half of the write is taken
    if (early) begin
      bus_read(REG_CTRL, value);
      bus_read(REG_STATUS, value);
    end

    host.set_pin(data_first ? PIN_AWVALID : PIN_WVALID, 1'b1);
    waited = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      waited++;
      bus_write_handshakes(aw_done, w_done);
      if (!(aw_done && w_done) && waited >= BUS_HANG_CYCLES)
        bus_hung($sformatf("%s: write of %08h to %03h, %s given first, address %0s, data %0s", what, data, addr,
                           data_first ? "data" : "address", aw_done ? "taken" : "not taken",
                           w_done ? "taken" : "not taken"));
    end
    do begin
      @(posedge clk);
      waited++;
      if (!axil.bvalid && waited >= BUS_HANG_CYCLES)
        bus_hung($sformatf("%s: write of %08h to %03h taken and not answered", what, data, addr));
    end while (!axil.bvalid);
    resp = axil.bresp;
    answered_after = waited;
    host.set_pin(PIN_BREADY, 1'b0);
    $display("note: %s: %s given %0d cycles ahead, %0s taken alone, answered %0d cycles after the other channel",
             what, data_first ? "data" : "address", PROBE_APART_CYCLES, early ? "it was" : "not", waited);
  endtask

  // CMD_ARG0..5 at once, then CMD with its channels apart
  task automatic probe_split_command(replay_cmd_t c, bit data_first, output logic [1:0] resp,
                                     output int answered_after);
    logic [31:0] args[6];
    args = '{{16'(c.participant), 16'(c.instrument)}, c.price[31:0], c.price[63:32], 0, 0, 32'(c.scope)};
    foreach (args[k]) probe_plain_write(REG_CMD_ARG0 + 16'(4 * k), args[k], "CMD_ARG");
    probe_split_write(REG_CMD, 32'(c.op), data_first, $sformatf("CMD write (%s)", cmd_text(c)), resp, answered_after);
  endtask

  // ---------------------------------------------------------------- a write left open

  // offers a write and watches it for up to `limit` cycles; probe_write_watch goes on from there
  task automatic probe_write_open(logic [15:0] addr, logic [31:0] data, int limit);
    host.set_write(addr, data, 4'hF);
    host.set_pin(PIN_AWVALID, 1'b1);
    host.set_pin(PIN_WVALID, 1'b1);
    host.set_pin(PIN_BREADY, 1'b1);
    probe_aw_done = 0;
    probe_w_done = 0;
    probe_answered = 0;
    probe_offered_at = cycle;
    probe_write_watch(limit);
  endtask

  task automatic probe_write_watch(int limit);
    for (int k = 0; k < limit && !probe_answered; k++) begin
      @(posedge clk);
      bus_write_handshakes(probe_aw_done, probe_w_done);
      if (axil.bvalid && probe_aw_done && probe_w_done) begin
        probe_answered = 1;
        probe_resp = axil.bresp;
        host.set_pin(PIN_BREADY, 1'b0);
      end
    end
  endtask

  // CHECKPOINT commands until one is held, the model told of each ahead of its write where it judges
  task automatic probe_until_held(string where, bit judged, output int answered);
    logic [31:0] status;
    answered = 0;
    for (int k = 0; k < 2 * CMD_QUEUE_DEPTH + 4; k++) begin
      if (judged) model.admin_write(ADMIN_CHECKPOINT, 0, 0, 0, 0, 0, 0);
      for (int a = 0; a < 6; a++) probe_plain_write(REG_CMD_ARG0 + 16'(4 * a), 32'h0, "CMD_ARG");
      probe_write_open(REG_CMD, 32'(ADMIN_CHECKPOINT), PROBE_HELD_CYCLES);
      if (!probe_answered) break;
      if (probe_resp != 2'b00) fail($sformatf("%s: CMD write %0d answered %0d", where, k + 1, probe_resp));
      answered++;
    end
    if (probe_answered) begin
      fail($sformatf("%s: %0d CMD writes answered, none held, so the held write was not reached", where, answered));
      return;
    end
    bus_read(REG_STATUS, status);
    $display("note: %s: %0d CMD writes answered, the next held %0d cycles (address %0s, data %0s), STATUS %08h",
             where, answered, cycle - probe_offered_at, probe_aw_done ? "taken" : "not taken",
             probe_w_done ? "taken" : "not taken", status);
    if (!status[16]) fail($sformatf("%s: STATUS %08h, CMD_BUSY clear while a CMD write is held", where, status));
    probe_expect_read(REG_ID, ID_VALUE, {where, ", CMD write held"});
    probe_write_watch(2000);
    $display("note: %s: the CMD write %0s %0d cycles after it was offered", where,
             probe_answered ? "answered" : "still held, and the write channel with it,", cycle - probe_offered_at);
  endtask

  // the outputs released, and a held CMD write then answered OKAY
  task automatic probe_release(string where);
    longint unsigned start;
    foreach (reports[p]) reports[p].ready_percent = 100;
    md_out.ready_percent = 100;
    jnl_out.ready_percent = 100;
    start = cycle;
    if (!probe_answered) begin
      probe_write_watch(BUS_HANG_CYCLES);
      if (!probe_answered) bus_hung($sformatf("%s: held CMD write after the outputs were released", where));
      if (probe_resp != 2'b00) fail($sformatf("%s: held CMD write answered %0d", where, probe_resp));
      $display("note: %s: held CMD write answered %0d cycles after the outputs were released", where, cycle - start);
    end
  endtask

  // reports and market data held with tready low, and the journal too unless `journal` is clear
  function automatic void probe_hold_outputs(bit journal);
    foreach (reports[p]) reports[p].ready_percent = 0;
    md_out.ready_percent = 0;
    jnl_out.ready_percent = journal ? 0 : 100;
  endfunction

  // ---------------------------------------------------------------- tests

  // The replay input holds after the checkpoint record, between records or (+inside=1) after the first beat
  // of the next record. Every register, the table readout, the hash readout and the commands, then CTRL
  // cleared.
  task automatic test_probe_hold();
    bit in_record;
    string where;
    in_record = 0;
    void'($value$plusargs("inside=%d", in_record));
    where = in_record ? "replay input held inside a record" : "replay input held between records";
    probe_plan();
    probe_live(PROBE_TAIL_ORDERS);
    probe_replay_start();
    if (in_record) probe_feed_inside(probe_checkpoint + 1);
    else probe_feed(probe_checkpoint + 1);
    probe_registers(where, 0);
    probe_tables(where, probe_part_word(2), probe_part_word(3));
    probe_hash(where, 1, 1, probe_live_hash);
    probe_commands(where);
    probe_clear(where);
    probe_after(where, probe_checkpoint + 2, 0, 3, 1);
    probe_finish();
  endtask

  // The replay input holds after the checkpoint record, or (+order=1) after the bid that follows it, while the
  // core still runs towards that record's core cycle, so the record waits at the dispatcher. The same probes,
  // then CTRL cleared before the core reaches it.
  task automatic test_probe_early();
    jnl_record_t mark;
    logic [31:0] core;
    string where;
    bit order;
    int count;
    order = 0;
    void'($value$plusargs("order=%d", order));
    where = order ? "bid on its way to the dispatcher" : "checkpoint on its way to the dispatcher";
    probe_plan();
    probe_live(PROBE_TAIL_ORDERS, PROBE_EARLY_CYCLES, order);
    count = probe_checkpoint + 1 + order;
    mark = jnl_record_t'(probe_journal[count-1]);
    probe_replay_start();
    probe_feed(count, 0);
    bus_read(REG_COUNTER + 16'(8 * 6), core);

    // past the checkpoint's take, so that its epoch shows
    if (order) begin
      jnl_record_t taken;
      longint unsigned start;
      taken = jnl_record_t'(probe_journal[probe_checkpoint]);
      start = cycle;
      while (48'(core) < taken.core_cycle + 4 && cycle - start < 20_000) bus_read(REG_COUNTER + 16'(8 * 6), core);
    end
    $display("note: %s: core cycle %0d, the record's %0d", where, core, mark.core_cycle);
    if (48'(core) >= mark.core_cycle) fail($sformatf("%s: the core reached the record before the probes", where));
    probe_registers(where, 0);
    probe_tables(where, probe_part_word(2), probe_part_word(3));
    probe_hash(where, order, 1, order ? probe_live_hash : 64'h0);
    probe_commands(where);
    bus_read(REG_COUNTER + 16'(8 * 6), core);
    $display("note: %s: core cycle %0d before CTRL.REPLAY is cleared", where, core);
    if (48'(core) >= mark.core_cycle) fail($sformatf("%s: the core reached the record before CTRL was cleared", where));
    probe_clear(where);
    probe_after(where, count, 1, 3, !order);
    probe_finish();
  endtask

  // CMD writes with the address or the data given 500 cycles ahead, four queued and two refused, then CTRL
  // cleared the same way, while the replay input holds between records
  task automatic test_probe_split();
    logic [1:0] resp;
    logic [31:0] value;
    int answered_after;
    string where;
    where = "CMD channels apart";
    probe_plan();
    probe_live(PROBE_TAIL_ORDERS);
    probe_replay_start();
    probe_feed(probe_checkpoint + 1);
    foreach (cmd_list[k]) begin
      probe_split_command(cmd_list[k], k % 2 == 1, resp, answered_after);
      if (k < CMD_QUEUE_DEPTH && resp != 2'b00)
        fail($sformatf("%s: CMD write %0d answered %0d, expected OKAY", where, k + 1, resp));
      if (k >= CMD_QUEUE_DEPTH && resp != 2'b10)
        fail($sformatf("%s: CMD write %0d answered %0d, expected SLVERR", where, k + 1, resp));
      if (k >= CMD_QUEUE_DEPTH && answered_after > CMD_REFUSE_CYCLES)
        fail($sformatf("%s: CMD write %0d refused %0d cycles after its later channel, bound %0d", where, k + 1,
                       answered_after, CMD_REFUSE_CYCLES));
      bus_read(REG_STATUS, value);
      if (value[16]) fail($sformatf("%s: STATUS %08h, CMD_BUSY set after CMD write %0d", where, value, k + 1));
    end
    probe_split_write(REG_CTRL, 32'h0, 0, "CTRL cleared, address first", resp, answered_after);
    if (resp != 2'b00) fail($sformatf("%s: CTRL write answered %0d", where, resp));
    replay_mode = 0;
    journal_tap_out.idle_expected = 0;
    probe_expect_read(REG_CTRL, 32'h0, where);
    bus_read(REG_STATUS, value);
    if (value[2]) fail($sformatf("%s: STATUS %08h, REPLAY_ACTIVE after CTRL.REPLAY was cleared", where, value));
    probe_after(where, probe_checkpoint + 2, 0, 3, 1);
    probe_finish();
  endtask

  // a check fault in record 14 holds the replay error; every register, the readouts and the commands, then
  // CTRL cleared
  task automatic test_probe_error();
    logic [31:0] status;
    longint unsigned start;
    string where;
    int fault_index;
    where = "replay error held";
    fault_index = 14;
    probe_plan();
    probe_live(PROBE_TAIL_ORDERS);
    probe_replay_start();
    replayer.fault = FAULT_CHECK;
    replayer.fault_index = fault_index;
    replayer.start(probe_journal);
    start = cycle;
    bus_read(REG_STATUS, status);
    while (!status[3] && cycle - start < 20_000) bus_read(REG_STATUS, status);
    if (!status[3] || status[15:8] != 8'(RPL_ERR_CHECK))
      fail($sformatf("%s: STATUS %08h after a check fault, expected REPLAY_ERROR with code %0d", where, status,
                     RPL_ERR_CHECK));
    probe_settle();
    replayer.active = 0;
    repeat (2) @(posedge clk);
    probe_registers(where, 0);
    probe_tables(where, probe_part_word(2), probe_part_word(3));
    probe_hash(where, 0, 1, 64'h0);
    probe_commands(where);
    bus_read(REG_STATUS, status);
    if (!status[3]) fail($sformatf("%s: STATUS %08h, REPLAY_ERROR gone before CTRL.REPLAY was cleared", where, status));
    probe_clear(where);
    probe_after(where, fault_index + 1, 0, 2, 0);
    probe_finish();
  endtask

  // A record after the journal claims the index of the first resting bid, so the allocator waits for it for
  // good. Every register, the readouts and the commands, then CTRL cleared, which must discard the record.
  task automatic test_probe_alloc();
    jnl_record_t first_bid;
    jnl_record_t last;
    jnl_record_t extra;
    jnl_bits_t records[$];
    logic [31:0] status;
    string where;
    int index;
    where = "record waiting at the allocator";
    probe_plan();
    probe_live(PROBE_TAIL_ORDERS);
    first_bid = jnl_record_t'(probe_journal[7]);
    last = jnl_record_t'(probe_journal[probe_journal.size()-1]);
    index = int'(first_bid.handle) & (NUM_ORDERS - 1);
    extra = first_bid;
    extra.seq = last.seq + 1;
    extra.clord_id = 64'hD00D;
    extra.price = SEQ_REFERENCE - 200;
    extra.timestamp = last.timestamp + 100;
    extra.core_cycle = last.core_cycle + 200;
    extra.handle = 32'((longint'(extra.seq) << $clog2(NUM_ORDERS)) | index);
    records = probe_journal;
    records.push_back(journal_seal(jnl_bits_t'(extra)));
    probe_replay_start();
    replayer.start(records);
    probe_settle();
    if (replayer.next != records.size())
      fail($sformatf("%s: replay input took %0d of %0d records", where, replayer.next, records.size()));
    bus_read(REG_STATUS, status);
    $display("note: %s: record seq %0d claims index %0d, held by seq %0d; STATUS %08h", where, extra.seq, index,
             first_bid.seq, status);
    if (!status[2] || status[3]) fail($sformatf("%s: STATUS %08h, replay not active without error", where, status));
    if (status[1]) fail($sformatf("%s: STATUS %08h, IDLE set with a record at the allocator", where, status));
    probe_registers(where, 0);
    probe_tables(where, probe_part_word(2), probe_part_word(3));
    probe_hash(where, 1, 1, probe_live_hash);
    probe_commands(where);
    probe_clear(where);
    probe_after(where, last.seq + 1, 0, 3, 0);
    probe_finish();
  endtask

  // Every output held with tready low while the replay runs, until the core has stopped and the replay input
  // is refused. Every register, the readouts and the commands, CTRL cleared and set again, then live CMD
  // writes until one is held, and finally the outputs released.
  task automatic test_probe_flood_replay();
    logic [31:0] status;
    longint unsigned start;
    int taken;
    int gateway;
    int epoch;
    int answered;
    longint unsigned held_from;
    jnl_record_t r;
    string where;
    where = "replay with every output held";
    probe_plan();
    probe_live(PROBE_FLOOD_ORDERS);
    probe_replay_start();
    probe_hold_outputs(1);
    replayer.start(probe_journal);
    probe_settle();
    held_from = cycle;
    taken = replayer.next;
    $display("note: %s: replay input stopped after %0d of %0d records", where, taken, probe_journal.size());
    if (taken >= probe_journal.size())
      fail($sformatf("%s: the replay input took every record, so the outputs never stopped the core", where));
    probe_registers(where, 0);
    probe_tables(where, probe_part_word(2), probe_part_word(3));

    // the checkpoint record may or may not have been taken before the core stopped
    begin
      int taken_at;
      bus_write_okay(REG_HASH_INSTR, 0, taken_at);
      bus_read(REG_HASH_EPOCH, status);
      epoch = int'(status);
    end
    if (epoch > 1) fail($sformatf("%s: HASH_EPOCH reads %0d with one checkpoint in the journal", where, epoch));
    probe_hash(where, epoch, 1, epoch == 1 ? probe_live_hash : 64'h0);
    probe_commands(where);
    replayer.active = 0;
    probe_clear(where);

    // the engine is still held, so IDLE is clear and a write that sets CTRL.REPLAY is ignored
    where = "live after a replay, every output held";
    bus_read(REG_STATUS, status);
    if (status[1]) fail($sformatf("%s: STATUS %08h, IDLE set with records held", where, status));
    probe_plain_write(REG_CTRL, 32'h1, {where, ", CTRL set while not idle"});
    probe_expect_read(REG_CTRL, 32'h0, {where, ", CTRL set while not idle"});
    probe_tables(where, probe_part_word(2), probe_part_word(3), 1, 32'(cmd_list[0].scope & 8'hF7),
                 32'(cmd_list[2].scope & 8'hF7));
    probe_until_held(where, 0, answered);

    // TBL_DATA keeps the entry of the last TBL_INDEX write (instrument 0) after the outputs are released
    $display("note: %s: outputs released %0d cycles after the core stopped", where, cycle - held_from);
    probe_release(where);
    repeat (200) @(posedge clk);
    probe_expect_read(REG_TBL_DATA0, 32'((PHASE_CONTINUOUS << 1) | 1), {where, ", outputs released"});

    // the records the allocator took, the queued commands and the live ones, numbered without a gap
    start = cycle;
    bus_read(REG_STATUS, status);
    while (!status[1] && cycle - start < 20_000) bus_read(REG_STATUS, status);
    wait_idle_outputs(500);
    gateway = 0;
    foreach (journal_tap_out.records[i]) begin
      r = jnl_record_t'(journal_tap_out.records[i]);
      if (r.kind == KIND_GATEWAY) gateway++;
    end
    if (journal_tap_out.records.size() == 0) fail($sformatf("%s: nothing journaled after the replay", where));
    else begin
      r = jnl_record_t'(journal_tap_out.records[0]);
      $display("note: %s: %0d records journaled after the replay from seq %0d, %0d of them fed records", where,
               journal_tap_out.records.size(), r.seq, gateway);
      if (r.seq + gateway - 1 > taken)
        fail($sformatf("%s: records up to seq %0d journaled, %0d fed", where, r.seq + gateway - 1, taken));
      probe_check_journal(where, r.seq, gateway, answered + 1);
    end
    probe_tables({where, ", after the commands"}, 32'(cmd_list[0].scope & 8'hF7), 32'(cmd_list[2].scope & 8'hF7));
    probe_hash({where, ", after the commands"}, epoch + 2 + answered + 1, 0, 64'h0);
    probe_finish();
  endtask

  // the journal after a replay: `gateway` fed records from seq `first`, the queued commands, then `live`
  // CHECKPOINT commands
  task automatic probe_check_journal(string where, longint unsigned first, int gateway, int live);
    jnl_record_t r;
    if (journal_tap_out.records.size() != gateway + CMD_QUEUE_DEPTH + live)
      fail($sformatf("%s: %0d records journaled after the replay, expected %0d", where,
                     journal_tap_out.records.size(), gateway + CMD_QUEUE_DEPTH + live));
    foreach (journal_tap_out.records[i]) begin
      r = jnl_record_t'(journal_tap_out.records[i]);
      if (r.seq != 64'(first + i))
        fail($sformatf("%s: record %0d after the replay has seq %0d, expected %0d", where, i, r.seq, first + i));
      if (i < gateway) begin
        jnl_record_t fed;
        fed = jnl_record_t'(probe_journal[r.seq-1]);
        if (r.kind != fed.kind || r.clord_id != fed.clord_id || r.price != fed.price)
          fail($sformatf("%s: record seq %0d is not the fed record of that number", where, r.seq));
      end else begin
        replay_cmd_t c;
        c = i - gateway < CMD_QUEUE_DEPTH ? cmd_list[i-gateway] : '{ADMIN_CHECKPOINT, 0, 0, 0, 0};
        if (r.kind != KIND_ADMIN || r.admin_op != 8'(c.op) || r.participant != 16'(c.participant) ||
            r.scope != 8'(c.scope))
          fail($sformatf("%s: record seq %0d kind %0d op %0d participant %0d, expected command %0d (%s)", where,
                         r.seq, r.kind, r.admin_op, r.participant, i - gateway + 1, cmd_text(c)));
      end
    end
  endtask

  // Live run with the outputs held: every output, or (+journal_held=0) reports and market data alone, so that
  // the journal lets the dispatcher take until the core stops. Bids until the engine stands still, then every
  // register and the readouts, a CTRL write that must be ignored, and CMD writes until one is held; the
  // outputs then released and the run judged by the model.
  task automatic test_probe_flood_live();
    logic [31:0] status;
    logic [31:0] core;
    logic [31:0] again;
    string where;
    bit journal_held;
    int answered;
    journal_held = 1;
    void'($value$plusargs("journal_held=%d", journal_held));
    where = journal_held ? "live with every output held" : "live with reports and market data held";
    repeat (100) @(posedge clk);
    for (int p = 0; p < 4; p++) admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, ((p % NG) << 4) | 1);
    admin(ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE);
    admin(ADMIN_INSTR_ENABLE, 0, 0, 0, 0, 0, 1);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    repeat (20) @(posedge clk);
    drain();

    probe_hold_outputs(journal_held);
    for (int k = 0; k < SEQ_ORDERS + PROBE_FLOOD_ORDERS; k++)
      send(1, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1 - k, 10));
    begin
      longint unsigned start;
      start = cycle;
      while (!drivers[1].idle() && cycle - start < 20_000) @(posedge clk);
      if (!drivers[1].idle()) fail($sformatf("%s: gateway 1 still sending after 20000 cycles", where));
    end
    repeat (PROBE_SETTLE_CYCLES) @(posedge clk);
    bus_read(REG_COUNTER + 16'(8 * 6), core);
    repeat (50) @(posedge clk);
    bus_read(REG_COUNTER + 16'(8 * 6), again);
    bus_read(REG_STATUS, status);
    $display("note: %s: %0d journal records out, STATUS %08h, core %0s", where, jnl_out.records, status,
             core == again ? "stopped" : "running");
    if (status[1]) fail($sformatf("%s: STATUS %08h, IDLE set with the outputs held", where, status));
    if (!journal_held && core != again)
      fail($sformatf("%s: the core-cycle counter still runs, so the outputs never stopped the core", where));

    probe_registers(where, 1);
    probe_tables(where, probe_part_word(2), probe_part_word(3));
    probe_hash(where, 0, 1, 64'h0);
    probe_plain_write(REG_CTRL, 32'h1, {where, ", CTRL set while not idle"});
    probe_expect_read(REG_CTRL, 32'h0, {where, ", CTRL set while not idle"});
    probe_until_held(where, 1, answered);
    probe_release(where);
    seq_finish();
  endtask
