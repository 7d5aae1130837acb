  // CMD writes while CTRL.REPLAY is set

  // a write or read that waits this long for a handshake or its answer has hung the register bus
  localparam int BUS_HANG_CYCLES = 2000;
  // A refused CMD write is answered at once, which has no cycle figure, so 100 cycles stands for it. The
  // address and data of the write after any CMD answer must be taken within the same bound.
  localparam int CMD_REFUSE_CYCLES = 100;
  localparam int CMD_QUEUE_DEPTH = 4;
  localparam int CMD_UNFED_RECORDS = 4;

  typedef struct {
    int op;
    int instrument;
    int participant;
    longint price;
    int scope;
  } replay_cmd_t;

  // written in replay, in order; the first CMD_QUEUE_DEPTH are queued and the rest refused
  replay_cmd_t cmd_list[$];
  // the participant table word of participants 0 to 3 and the reference price of instrument 0 as they must
  // read once the queued commands have run, and the epoch they leave
  logic [31:0] cmd_part_word[4];
  longint cmd_reference;
  int cmd_epochs;

  // the host cannot go on once the bus hangs, so the run ends here
  task automatic bus_hung(string what);
    fail($sformatf("%s after %0d cycles, register bus hung", what, BUS_HANG_CYCLES));
    $display("summary: %0d model errors, %0d testbench errors", ref_log::errors, failures);
    $display("TEST FAILED");
    $finish;
  endtask

  // drops each write valid whose handshake came at the edge just passed
  function automatic void bus_write_handshakes(inout bit aw_done, inout bit w_done);
    if (axil.awvalid && axil.awready) begin
      aw_done = 1;
      host.set_pin(PIN_AWVALID, 1'b0);
    end
    if (axil.wvalid && axil.wready) begin
      w_done = 1;
      host.set_pin(PIN_WVALID, 1'b0);
    end
  endfunction

  // A register write whose waits are all bounded. Returns the cycles from the first valid to the later of
  // the address and data handshakes, and to the response.
  task automatic bus_write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp, output int taken_at,
                           output int answered_at);
    bit aw_done;
    bit w_done;
    int waited;
    host.set_pin(PIN_AWVALID, 1'b1);
    host.set_pin(PIN_WVALID, 1'b1);
    host.set_write(addr, data, 4'hF);
    host.set_pin(PIN_BREADY, 1'b1);
    aw_done = 0;
    w_done = 0;
    waited = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      waited++;
      bus_write_handshakes(aw_done, w_done);
      if (!(aw_done && w_done) && waited >= BUS_HANG_CYCLES)
        bus_hung($sformatf("write of %08h to %03h: address %0s, data %0s", data, addr,
                           aw_done ? "taken" : "not taken", w_done ? "taken" : "not taken"));
    end
    taken_at = waited;
    do begin
      @(posedge clk);
      waited++;
      if (!(axil.bvalid && axil.bready) && waited >= BUS_HANG_CYCLES)
        bus_hung($sformatf("write of %08h to %03h taken and not answered", data, addr));
    end while (!(axil.bvalid && axil.bready));
    resp = axil.bresp;
    answered_at = waited;
    host.set_pin(PIN_BREADY, 1'b0);
  endtask

  task automatic bus_write_okay(logic [15:0] addr, logic [31:0] data, output int taken_at);
    logic [1:0] resp;
    int answered_at;
    bus_write(addr, data, resp, taken_at, answered_at);
    if (resp != 2'b00) fail($sformatf("write of %08h to %03h answered %0d", data, addr, resp));
  endtask

  task automatic bus_read(logic [15:0] addr, output logic [31:0] data);
    int waited;
    host.set_pin(PIN_ARVALID, 1'b1);
    host.set_read(addr);
    host.set_pin(PIN_RREADY, 1'b1);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (!(axil.arready && axil.arvalid) && waited >= BUS_HANG_CYCLES)
        bus_hung($sformatf("read of %03h not taken", addr));
    end while (!(axil.arready && axil.arvalid));
    host.set_pin(PIN_ARVALID, 1'b0);
    while (!(axil.rvalid && axil.rready)) begin
      @(posedge clk);
      waited++;
      if (waited >= BUS_HANG_CYCLES) bus_hung($sformatf("read of %03h not answered", addr));
    end
    data = axil.rdata;
    if (axil.rresp != 2'b00) fail($sformatf("read of %03h answered %0d", addr, axil.rresp));
    @(posedge clk);
    host.set_pin(PIN_RREADY, 1'b0);
  endtask

  task automatic bus_wait_idle(output logic [31:0] status);
    longint unsigned start;
    bus_read(REG_STATUS, status);
    start = cycle;
    while (!status[1] && cycle - start < BUS_HANG_CYCLES) bus_read(REG_STATUS, status);
  endtask

  task automatic journal_wait(int count);
    longint unsigned start;
    start = cycle;
    while (journal_tap_out.records.size() < count && cycle - start < BUS_HANG_CYCLES) @(posedge clk);
  endtask

  task automatic cmd_replay_set();
    int taken_at;
    journal_tap_out.idle_expected = 1;
    bus_write_okay(REG_CTRL, 32'h1, taken_at);
    replay_mode = 1;
  endtask

  // CTRL.REPLAY cleared, its write taken within CMD_REFUSE_CYCLES
  task automatic cmd_replay_clear();
    int taken_at;
    bus_write_okay(REG_CTRL, 32'h0, taken_at);
    if (taken_at > CMD_REFUSE_CYCLES) fail($sformatf("CTRL write taken after %0d cycles", taken_at));
    replay_mode_off();
  endtask

  // CMD_ARG0..5, then CMD. Outside replay the model hears of the command first, as admin() does. In replay
  // it hears of it only once the CMD write is answered OKAY, because a refused command is dropped, and no
  // record can be journaled before that answer.
  task automatic bus_command(replay_cmd_t c, bit replay, output logic [1:0] resp, output int first_taken,
                             output int answered_at);
    logic [31:0] args[6];
    int taken_at;
    args = '{{16'(c.participant), 16'(c.instrument)}, c.price[31:0], c.price[63:32], 0, 0, 32'(c.scope)};
    if (!replay) model.admin_write(8'(c.op), args[0], args[1], args[2], args[3], args[4], args[5]);
    foreach (args[k]) begin
      bus_write_okay(REG_CMD_ARG0 + 16'(4 * k), args[k], taken_at);
      if (k == 0) first_taken = taken_at;
    end
    bus_write(REG_CMD, 32'(c.op), resp, taken_at, answered_at);
    if (replay && resp == 2'b00) model.admin_write(8'(c.op), args[0], args[1], args[2], args[3], args[4], args[5]);
  endtask

  task automatic live_command(int op, int instrument = 0, int participant = 0, longint price = 0, int scope = 0);
    logic [1:0] resp;
    int first_taken;
    int answered_at;
    replay_cmd_t c;
    c = '{op, instrument, participant, price, scope};
    bus_command(c, 0, resp, first_taken, answered_at);
    if (resp != 2'b00) fail($sformatf("live CMD write of op %0d answered %0d", op, resp));
  endtask

  function automatic string cmd_text(replay_cmd_t c);
    return $sformatf("op %0d instrument %0d participant %0d price %0d scope %02h", c.op, c.instrument,
                     c.participant, c.price, c.scope);
  endfunction

  // Commands of a replay of the live journal: the queued ones change participants 2 and 3, move the
  // reference by one word and take a checkpoint. The refused ones would move participant 1's home, purge
  // the book, take a second checkpoint, and disable participant 2 and move its ingress copy off its port.
  function automatic void cmd_plan_full();
    cmd_list = '{
        '{ADMIN_PART_CONFIG, 0, 2, 0, ((2 % NG) << 4) | (STP_CANCEL_OLDEST << 1) | 1},
        '{ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE + 64, 0},
        '{ADMIN_CHECKPOINT, 0, 0, 0, 0},
        '{ADMIN_PART_CONFIG, 0, 3, 0, ((3 % NG) << 4) | (STP_CANCEL_BOTH << 1) | 1},
        '{ADMIN_PART_CONFIG, 0, 1, 0, ((2 % NG) << 4) | (STP_CANCEL_BOTH << 1) | 1},
        '{ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE + 3 * LADDER_TICKS, 0},
        '{ADMIN_CHECKPOINT, 0, 0, 0, 0},
        '{ADMIN_PART_CONFIG, 0, 2, 0, (3 % NG) << 4}
    };
    for (int p = 0; p < 4; p++) cmd_part_word[p] = 32'(((p % NG) << 4) | 1);
    cmd_reference = SEQ_REFERENCE;
  endfunction

  // commands of a replay given nothing: four checkpoints queued, then a checkpoint and a PART_CONFIG refused
  function automatic void cmd_plan_empty();
    cmd_list.delete();
    repeat (CMD_QUEUE_DEPTH + 1) cmd_list.push_back('{ADMIN_CHECKPOINT, 0, 0, 0, 0});
    cmd_list.push_back('{ADMIN_PART_CONFIG, 0, 1, 0, (1 << 4) | 1});
    foreach (cmd_part_word[p]) cmd_part_word[p] = 0;
    cmd_reference = 0;
  endfunction

  // the answer to CMD write k (from 0) in replay, with the queue empty before the first
  function automatic void cmd_check_answer(int k, logic [1:0] resp, int answered_at);
    if (k < CMD_QUEUE_DEPTH) begin
      if (resp != 2'b00) fail($sformatf("CMD write %0d in replay answered %0d, expected OKAY", k + 1, resp));
    end else begin
      if (resp != 2'b10) fail($sformatf("CMD write %0d in replay answered %0d, expected SLVERR", k + 1, resp));
      if (answered_at > CMD_REFUSE_CYCLES)
        fail($sformatf("CMD write %0d refused after %0d cycles, bound %0d", k + 1, answered_at, CMD_REFUSE_CYCLES));
    end
  endfunction

  // tables and epoch after the queued commands alone
  function automatic void cmd_expect();
    cmd_epochs = 0;
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++)
      case (cmd_list[k].op)
        ADMIN_PART_CONFIG: cmd_part_word[cmd_list[k].participant] = 32'(cmd_list[k].scope & 8'hF7);
        ADMIN_INSTR_REF: cmd_reference = cmd_list[k].price;
        ADMIN_CHECKPOINT: cmd_epochs++;
        default: ;
      endcase
  endfunction

  // every CMD of the plan written while the replay input runs; each answer, STATUS and the next handshake
  task automatic cmd_write_all();
    logic [1:0] resp;
    logic [31:0] status;
    int first_taken;
    int answered_at;
    foreach (cmd_list[k]) begin
      bus_command(cmd_list[k], 1, resp, first_taken, answered_at);
      $display("note: CMD write %0d in replay (%s) answered %0s after %0d cycles, at replay record %0d", k + 1,
               cmd_text(cmd_list[k]), resp == 2'b00 ? "OKAY" : resp == 2'b10 ? "SLVERR" : "other", answered_at,
               replayer.next);
      if (k > 0 && first_taken > CMD_REFUSE_CYCLES)
        fail($sformatf("CMD_ARG0 write after CMD write %0d taken after %0d cycles", k, first_taken));
      cmd_check_answer(k, resp, answered_at);
      bus_read(REG_STATUS, status);
      if (status[16]) fail($sformatf("STATUS %08h: CMD_BUSY set after CMD write %0d was answered", status, k + 1));
      if (!status[2] || status[3])
        fail($sformatf("STATUS %08h after CMD write %0d: replay no longer active", status, k + 1));
    end
    bus_write_okay(REG_CMD_ARG0, 0, first_taken);
    if (first_taken > CMD_REFUSE_CYCLES)
      fail($sformatf("CMD_ARG0 write after the last CMD write taken after %0d cycles", first_taken));
  endtask

  // records as the replay input takes them, run by the model as seq_replay does
  task automatic cmd_feed(jnl_bits_t records[$], jnl_beat_t thirds[$]);
    int taken;
    replay_take_records(records, thirds, records.size(), 0, 20_000, taken);
    if (taken != records.size()) fail($sformatf("replay input took %0d of %0d records", taken, records.size()));
  endtask

  task automatic cmd_check_tables();
    logic [31:0] value;
    logic [31:0] high;
    logic [63:0] hash;
    int taken_at;
    bus_write_okay(REG_TBL_SELECT, 1, taken_at);
    foreach (cmd_part_word[p]) begin
      bus_write_okay(REG_TBL_INDEX, 32'(p), taken_at);
      bus_read(REG_TBL_DATA0, value);
      if (value != cmd_part_word[p])
        fail($sformatf("participant %0d reads %08h, expected %08h", p, value, cmd_part_word[p]));
    end
    bus_write_okay(REG_TBL_SELECT, 0, taken_at);
    bus_write_okay(REG_TBL_INDEX, 0, taken_at);
    bus_read(REG_TBL_DATA0 + 12, value);
    bus_read(REG_TBL_DATA0 + 16, high);
    if ({high, value} != 64'(cmd_reference))
      fail($sformatf("instrument 0 reference price %0d, expected %0d", $signed({high, value}), cmd_reference));
    bus_write_okay(REG_HASH_INSTR, 0, taken_at);
    bus_read(REG_HASH_EPOCH, value);
    if (value != 32'(cmd_epochs)) fail($sformatf("HASH_EPOCH reads %0d, expected %0d", value, cmd_epochs));
    bus_read(REG_HASH_LO, value);
    bus_read(REG_HASH_HI, high);
    hash = {high, value};
    if (hash != model.hash_of(cmd_epochs, 0))
      fail($sformatf("epoch %0d instrument 0: hash %016h, model %016h", cmd_epochs, hash,
                     model.hash_of(cmd_epochs, 0)));
    $display("note: after the queued commands, participants %08h %08h %08h %08h, reference %0d, epoch %0d",
             cmd_part_word[0], cmd_part_word[1], cmd_part_word[2], cmd_part_word[3], cmd_reference, cmd_epochs);
  endtask

  // The queued commands with the numbers after the last record taken, in order, then the live records,
  // which end with participant 1's bid and participant 2's sell
  task automatic cmd_check_journal(int taken, int live_records);
    jnl_record_t r;
    int expected;
    int size;
    expected = CMD_QUEUE_DEPTH + live_records;
    size = journal_tap_out.records.size();
    if (size != expected) fail($sformatf("%0d records journaled after the replay, expected %0d", size, expected));
    foreach (journal_tap_out.records[i]) begin
      r = jnl_record_t'(journal_tap_out.records[i]);
      $display("note: record %0d after the replay: seq %0d kind %0d op %0d type %0d participant %0d reason %0d", i,
               r.seq, r.kind, r.admin_op, r.msg_type, r.participant, r.reason);
      if (r.seq != 64'(taken + 1 + i)) fail($sformatf("record %0d after the replay has seq %0d, expected %0d", i,
                                                       r.seq, taken + 1 + i));
      if (i < CMD_QUEUE_DEPTH) begin
        replay_cmd_t c;
        c = cmd_list[i];
        if (r.kind != KIND_ADMIN || r.admin_op != 8'(c.op) || r.instrument != 16'(c.instrument) ||
            r.participant != 16'(c.participant) || r.price != 64'(c.price) || r.scope != 8'(c.scope))
          fail($sformatf("record seq %0d: kind %0d op %0d instrument %0d participant %0d price %0d scope %02h, expected queued command %0d (%s)",
                         r.seq, r.kind, r.admin_op, r.instrument, r.participant, $signed(r.price), r.scope,
                         i + 1, cmd_text(c)));
      end else if (i >= size - 2) begin
        if (r.kind != KIND_GATEWAY || r.clord_id != 64'('h9100 + i - (size - 2)))
          fail($sformatf("record seq %0d: kind %0d client ID %0h, expected the live order %0h", r.seq, r.kind,
                         r.clord_id, 'h9100 + i - (size - 2)));
      end
    end
  endtask

  // +no_records=1 gives the replay input nothing
  task automatic test_replay_cmd_full();
    jnl_bits_t fed[$];
    jnl_beat_t fed_thirds[$];
    jnl_beat_t live_thirds[$];
    logic [31:0] status;
    bit no_records;
    int taken_at;
    int live_records;
    longint unsigned start;
    no_records = 0;
    void'($value$plusargs("no_records=%d", no_records));

    // live journal, fed but for its last orders
    if (no_records) begin
      journal_tap_out.keep = 1;
      foreach (report_taps[p]) report_taps[p].keep = 1;
      cmd_plan_empty();
    end else begin
      seq_live();
      live_thirds = journal_tap_out.extra;
      for (int i = 0; i < live_journal.size() - CMD_UNFED_RECORDS; i++) begin
        fed.push_back(live_journal[i]);
        fed_thirds.push_back(live_thirds[i]);
      end
      cmd_plan_full();
      reset_dut();
    end
    cmd_expect();
    taps_clear();

    // replay
    bus_wait_idle(status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low before replay", status));
    cmd_replay_set();
    bus_read(REG_STATUS, status);
    if (!status[2] || status[3]) fail($sformatf("STATUS %08h after CTRL.REPLAY was set", status));
    replayer_plain(FAULT_NONE, -1);
    replayer.start(fed);
    replayer.display_beats = fed_thirds;
    fork
      cmd_feed(fed, fed_thirds);
      cmd_write_all();
    join
    start = cycle;
    while (scoreboard.outstanding() != 0 && cycle - start < 20_000) @(posedge clk);
    repeat (500) @(posedge clk);
    replayer.active = 0;

    // nothing queued runs before CTRL.REPLAY is cleared
    bus_write_okay(REG_HASH_INSTR, 0, taken_at);
    bus_read(REG_HASH_EPOCH, status);
    if (status != 0) fail($sformatf("HASH_EPOCH reads %0d in replay, a queued checkpoint ran", status));
    bus_read(REG_STATUS, status);
    if (!status[2] || status[3] || status[16]) fail($sformatf("STATUS %08h before CTRL.REPLAY was cleared", status));
    bus_read(REG_CTRL, status);
    if (status[0] != 1'b1) fail($sformatf("CTRL reads %08h in replay", status));
    cmd_replay_clear();
    bus_read(REG_STATUS, status);
    if (status[2] || status[3]) fail($sformatf("STATUS %08h after CTRL.REPLAY was cleared", status));
    $display("note: replay of %0d records, CTRL.REPLAY cleared at cycle %0d, the live journal continues at seq %0d",
             fed.size(), cycle, model.next_seq);

    // the queued commands, and nothing else, run
    journal_wait(CMD_QUEUE_DEPTH);
    if (journal_tap_out.records.size() < CMD_QUEUE_DEPTH)
      fail($sformatf("%0d records journaled %0d cycles after CTRL.REPLAY was cleared", journal_tap_out.records.size(),
                     BUS_HANG_CYCLES));
    start = cycle;
    bus_read(REG_STATUS, status);
    while (!status[1] && cycle - start < BUS_HANG_CYCLES) bus_read(REG_STATUS, status);
    repeat (200) @(posedge clk);
    cmd_check_tables();

    // live operation after them
    live_records = 2;
    if (no_records) begin
      // participant 1's ingress copy is still the one of reset, so the refused PART_CONFIG must leave this
      // order refused at ingress
      send(1, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1, 10, TIF_DAY, 0, 'h90FF));
      drain();
      for (int p = 0; p < 4; p++) live_command(ADMIN_PART_CONFIG, 0, p, 0, ((p % NG) << 4) | 1);
      live_command(ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE);
      live_command(ADMIN_INSTR_ENABLE, 0, 0, 0, 1);
      live_command(ADMIN_INSTR_PHASE, 0, 0, 0, PHASE_CONTINUOUS);
      live_records += 8;
    end else begin
      // a replayed PART_CONFIG leaves the ingress copy as reset left it, so participant 1 is homed again
      live_command(ADMIN_PART_CONFIG, 0, 1, 0, ((1 % NG) << 4) | 1);
      live_records += 1;
    end
    repeat (20) @(posedge clk);
    send(1, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1, 10, TIF_DAY, 0, 'h9100));
    drain();
    send(2 % NG, new_order(SIDE_SELL, 2, 0, SEQ_REFERENCE - 2, 15, TIF_DAY, 0, 'h9101));
    drain();
    cmd_check_journal(fed.size(), live_records);
    seq_finish();
  endtask

  // From a configured live engine, CTRL.REPLAY set with nothing on the replay input, four CHECKPOINT writes to
  // CMD and STATUS, a fifth and STATUS, then the write that clears CTRL.REPLAY.
  task automatic test_replay_cmd_live();
    logic [1:0] resp;
    logic [31:0] status;
    int first_taken;
    int taken_at;
    int answered_at;
    int stood;
    journal_tap_out.keep = 1;
    journal_tap_out.clear();

    // live configuration, journaled
    for (int p = 0; p < 4; p++) live_command(ADMIN_PART_CONFIG, 0, p, 0, ((p % NG) << 4) | 1);
    live_command(ADMIN_INSTR_REF, 0, 0, SEQ_REFERENCE);
    live_command(ADMIN_INSTR_ENABLE, 0, 0, 0, 1);
    live_command(ADMIN_INSTR_PHASE, 0, 0, 0, PHASE_CONTINUOUS);
    stood = 7;
    journal_wait(stood);
    if (journal_tap_out.records.size() != stood)
      fail($sformatf("%0d live records journaled, expected %0d", journal_tap_out.records.size(), stood));
    journal_check_numbers(journal_tap_out.records);
    bus_wait_idle(status);
    if (status != 32'h0000_0003) fail($sformatf("STATUS %08h before replay, expected 00000003", status));
    journal_tap_out.clear();

    // tables and epoch once the four queued checkpoints have run
    cmd_list.delete();
    repeat (CMD_QUEUE_DEPTH + 1) cmd_list.push_back('{ADMIN_CHECKPOINT, 0, 0, 0, 0});
    foreach (cmd_part_word[p]) cmd_part_word[p] = 32'(((p % NG) << 4) | 1);
    cmd_reference = SEQ_REFERENCE;
    cmd_expect();

    // replay with nothing fed
    cmd_replay_set();
    bus_read(REG_STATUS, status);
    if (status != 32'h0000_0007) fail($sformatf("STATUS %08h after CTRL.REPLAY was set, expected 00000007", status));

    // four queued, the fifth refused at once
    foreach (cmd_list[k]) begin
      bus_command(cmd_list[k], 1, resp, first_taken, answered_at);
      $display("note: CMD write %0d in replay answered %0s after %0d cycles", k + 1,
               resp == 2'b00 ? "OKAY" : resp == 2'b10 ? "SLVERR" : "other", answered_at);
      cmd_check_answer(k, resp, answered_at);
      if (k >= CMD_QUEUE_DEPTH - 1) begin
        bus_read(REG_STATUS, status);
        $display("note: STATUS %08h after CMD write %0d", status, k + 1);
        if (status != 32'h0000_0005)
          fail($sformatf("STATUS %08h after CMD write %0d in replay, expected 00000005", status, k + 1));
      end
    end

    // replay ends
    bus_write(REG_CTRL, 32'h0, resp, taken_at, answered_at);
    replay_mode = 0;
    journal_tap_out.idle_expected = 0;
    $display("note: CTRL write taken after %0d cycles and answered after %0d, at cycle %0d", taken_at, answered_at,
             cycle);
    if (resp != 2'b00) fail($sformatf("CTRL write of 0 answered %0d", resp));
    if (taken_at > CMD_REFUSE_CYCLES) fail($sformatf("CTRL write taken after %0d cycles", taken_at));
    if (journal_tap_out.beats_while_idle != 0)
      fail($sformatf("journal valid in %0d cycles of replay", journal_tap_out.beats_while_idle));
    bus_read(REG_STATUS, status);
    $display("note: STATUS %08h after CTRL.REPLAY was cleared", status);
    // IDLE here depends on how far the dispatcher has got with the queued checkpoints
    if ((status & ~32'h0000_0002) != 32'h0000_0001)
      fail($sformatf("STATUS %08h after CTRL.REPLAY was cleared, expected 00000001 or 00000003", status));

    // the queued checkpoints, and nothing else, run
    journal_wait(CMD_QUEUE_DEPTH);
    if (journal_tap_out.records.size() < CMD_QUEUE_DEPTH)
      fail($sformatf("%0d records journaled %0d cycles after CTRL.REPLAY was cleared", journal_tap_out.records.size(),
                     BUS_HANG_CYCLES));
    bus_wait_idle(status);
    if (status != 32'h0000_0003) fail($sformatf("STATUS %08h after the queued checkpoints, expected 00000003", status));
    repeat (200) @(posedge clk);
    cmd_check_tables();

    // live orders after them
    send(1 % NG, new_order(SIDE_BUY, 1, 0, SEQ_REFERENCE - 1, 10, TIF_DAY, 0, 'h9100));
    drain();
    send(2 % NG, new_order(SIDE_SELL, 2, 0, SEQ_REFERENCE - 2, 15, TIF_DAY, 0, 'h9101));
    drain();
    cmd_check_journal(stood, 2);
    seq_finish();
  endtask
