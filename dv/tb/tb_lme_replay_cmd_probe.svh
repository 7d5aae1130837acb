  // probes of the register bus around the refusal of CMD writes in replay

  // a CMD write not answered this long after its handshakes is taken as held
  localparam int PROBE_HOLD_CYCLES = 300;
  localparam int PROBE_REFUSED_WRITES = 12;
  localparam int PROBE_MAX_COMMANDS = 400;

  // One write, W offered w_lead cycles ahead of AW (AW ahead when negative), bready high throughout. answered
  // is clear when no response came within bound cycles of the later handshake; bready then stays high.
  // fire cycles of refused CMD writes, and markers at the sequencer's hold-back inputs in the same cycle, seen
  // through the RTL's hierarchy, so not in the netlist or Verilator runs
  bit probe_watch = 0;
  int probe_refused = 0;
  int probe_marker_push = 0;
  int probe_marker_near = 0;
`ifdef LME_GATE
`elsif VERILATOR
`else
  always @(posedge clk)
    if (probe_watch && u_dut.u_host.u_regs.wr_fire && u_dut.u_host.u_regs.wr_addr == 16'h118
        && u_dut.u_host.u_regs.cmd_refused) begin
      probe_refused++;
      if ((u_dut.u_seq.i_hold_valid & u_dut.u_seq.o_hold_ready) != '0) probe_marker_push++;
      if (u_dut.u_seq.i_hold_valid != '0) probe_marker_near++;
    end
`endif

  task automatic probe_write(logic [15:0] addr, logic [31:0] data, int w_lead, int bound, output bit answered,
                             output logic [1:0] resp, output int answered_at);
    bit aw_done;
    bit w_done;
    int step;
    int waited;
    host.set_write(addr, data, 4'hF);
    host.set_pin(PIN_BREADY, 1'b1);
    aw_done = 0;
    w_done = 0;
    step = 0;
    while (!(aw_done && w_done)) begin
      host.set_pin(PIN_AWVALID, !aw_done && step >= (w_lead > 0 ? w_lead : 0));
      host.set_pin(PIN_WVALID, !w_done && step >= (w_lead < 0 ? -w_lead : 0));
      @(posedge clk);
      step++;
      if (axil.awready && axil.awvalid) aw_done = 1;
      if (axil.wready && axil.wvalid) w_done = 1;
      if (step >= BUS_HANG_CYCLES)
        bus_hung($sformatf("write of %08h to %03h: address %0s, data %0s", data, addr,
                           aw_done ? "taken" : "not taken", w_done ? "taken" : "not taken"));
    end
    host.set_pin(PIN_AWVALID, 1'b0);
    host.set_pin(PIN_WVALID, 1'b0);
    waited = 0;
    answered = 0;
    while (!answered && waited < bound) begin
      @(posedge clk);
      waited++;
      answered = axil.bvalid;
    end
    answered_at = waited;
    if (answered) begin
      resp = axil.bresp;
      host.set_pin(PIN_BREADY, 1'b0);
    end
  endtask

  task automatic probe_args(logic [31:0] arg0);
    int taken_at;
    bus_write_okay(REG_CMD_ARG0, arg0, taken_at);
    for (int k = 1; k < 6; k++) bus_write_okay(REG_CMD_ARG0 + 16'(4 * k), 0, taken_at);
  endtask

  task automatic probe_wait_idle();
    logic [31:0] status;
    bus_wait_idle(status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE low", status));
  endtask

  // Replay given nothing. The first CMD write follows the CTRL write at once. Once the queue is full, the
  // refused writes race link falls on ports 0 and 1, whose markers enter the hold-back queues, and the last
  // refused write offers W five cycles ahead of AW beside a STATUS read whose rready is held low. A CMD write
  // right behind the CTRL write that ends the replay is live, so it is queued and answered OKAY.
  task automatic test_replay_cmd_probe();
    logic [31:0] status;
    logic [31:0] early;
    logic [1:0] resp;
    bit answered;
    int answered_at;
    int markers;
    int admins;
    int port;
    journal_tap_out.keep = 1;
    foreach (report_taps[p]) report_taps[p].keep = 1;
    journal_tap_out.clear();
    probe_args(0);
    probe_wait_idle();

    cmd_replay_set();
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++) begin
      probe_write(REG_CMD, 32'(ADMIN_CHECKPOINT), 0, BUS_HANG_CYCLES, answered, resp, answered_at);
      if (!answered) bus_hung($sformatf("CMD write %0d in replay", k + 1));
      if (resp != 2'b00) fail($sformatf("CMD write %0d in replay answered %0d, expected OKAY", k + 1, resp));
      else model.admin_write(8'(ADMIN_CHECKPOINT), 0, 0, 0, 0, 0, 0);
      $display("note: CMD write %0d in replay answered %0d after %0d cycles", k + 1, resp, answered_at);
    end

    // refused writes beside link falls, the write started k cycles after the fall
    markers = 0;
    probe_watch = 1;
    for (int k = 0; k < PROBE_REFUSED_WRITES; k++) begin
      port = k % 2;
      scoreboard.lossy_port[port] = 1;
      link_ctl[port] <= 1'b0;
      repeat (k) @(posedge clk);
      probe_write(REG_CMD, 32'(ADMIN_CHECKPOINT), 0, CMD_REFUSE_CYCLES, answered, resp, answered_at);
      markers++;
      if (!answered) bus_hung($sformatf("refused CMD write %0d beside a link fall", k + 1));
      if (resp != 2'b10) fail($sformatf("CMD write %0d beside a link fall on port %0d answered %0d, expected SLVERR",
                                        CMD_QUEUE_DEPTH + k + 1, port, resp));
      repeat (40) @(posedge clk);
      link_ctl[port] <= 1'b1;
      repeat (20) @(posedge clk);
    end

    probe_watch = 0;
`ifdef LME_GATE
`elsif VERILATOR
`else
    $display("note: %0d refused fire cycles, %0d of them with a marker entering a hold-back queue, %0d with one in an ingress output queue",
             probe_refused, probe_marker_push, probe_marker_near);
    if (probe_refused != PROBE_REFUSED_WRITES) fail($sformatf("%0d refused fire cycles seen", probe_refused));
`endif

    // W ahead of AW, with a read whose data waits for rready
    host.set_read(REG_STATUS);
    host.set_pin(PIN_RREADY, 1'b0);
    host.set_pin(PIN_ARVALID, 1'b1);
    do @(posedge clk); while (!axil.arready);
    host.set_pin(PIN_ARVALID, 1'b0);
    @(posedge clk);
    if (!axil.rvalid) fail("STATUS read not answered");
    early = axil.rdata;
    probe_write(REG_CMD, 32'(ADMIN_CHECKPOINT), 5, CMD_REFUSE_CYCLES, answered, resp, answered_at);
    if (!answered) bus_hung("refused CMD write with W ahead of AW beside a held read");
    if (resp != 2'b10) fail($sformatf("CMD write with W ahead of AW answered %0d, expected SLVERR", resp));
    if (!axil.rvalid || axil.rdata != early) fail("read data withdrawn or changed while rready was low");
    host.set_pin(PIN_RREADY, 1'b1);
    @(posedge clk);
    host.set_pin(PIN_RREADY, 1'b0);
    if (early[16] || !early[2]) fail($sformatf("STATUS %08h read ahead of the refused write", early));
    bus_read(REG_STATUS, status);
    if (status[16] || !status[2]) fail($sformatf("STATUS %08h after the refused writes", status));

    // end of replay, and a live CMD write behind it
    cmd_replay_clear();
    model.admin_write(8'(ADMIN_CHECKPOINT), 0, 0, 0, 0, 0, 0);
    probe_write(REG_CMD, 32'(ADMIN_CHECKPOINT), 0, BUS_HANG_CYCLES, answered, resp, answered_at);
    if (!answered) bus_hung("CMD write after CTRL.REPLAY was cleared");
    if (resp != 2'b00) fail($sformatf("CMD write after CTRL.REPLAY was cleared answered %0d, expected OKAY", resp));
    $display("note: CMD write behind the CTRL write that ended the replay answered after %0d cycles", answered_at);

    // the five commands in order, the markers among them, numbered from 1 without a gap
    journal_wait(CMD_QUEUE_DEPTH + 1 + markers);
    drain();
    admins = 0;
    foreach (journal_tap_out.records[i]) begin
      jnl_record_t r;
      r = jnl_record_t'(journal_tap_out.records[i]);
      $display("note: record %0d: seq %0d kind %0d op %0d port %0d", i, r.seq, r.kind, r.admin_op, r.port);
      if (r.seq != 64'(i + 1)) fail($sformatf("record %0d has seq %0d", i, r.seq));
      if (r.kind == KIND_ADMIN) admins++;
      else if (r.kind != KIND_DISCONNECT) fail($sformatf("record %0d of kind %0d", i, r.kind));
    end
    if (admins != CMD_QUEUE_DEPTH + 1 || journal_tap_out.records.size() != CMD_QUEUE_DEPTH + 1 + markers)
      fail($sformatf("%0d records, %0d of them commands, expected %0d commands and %0d markers",
                     journal_tap_out.records.size(), admins, CMD_QUEUE_DEPTH + 1, markers));
    seq_finish();
  endtask

  // Live operation with the journal output held: CMD writes until one is held, then STATUS.CMD_BUSY, a read,
  // and the next write's address not taken, until the journal output runs again.
  task automatic test_cmd_live_hold();
    logic [31:0] status;
    logic [1:0] resp;
    bit answered;
    bit held;
    int answered_at;
    int taken_at;
    int count;
    int waited;
    probe_args(0);
    jnl_out.ready_percent = 0;
    held = 0;
    count = 0;
    while (!held && count < PROBE_MAX_COMMANDS) begin
      model.admin_write(8'(ADMIN_CHECKPOINT), 0, 0, 0, 0, 0, 0);
      probe_write(REG_CMD, 32'(ADMIN_CHECKPOINT), 0, PROBE_HOLD_CYCLES, answered, resp, answered_at);
      count++;
      if (!answered) held = 1;
      else if (resp != 2'b00) fail($sformatf("live CMD write %0d answered %0d", count, resp));
    end
    if (!held) begin
      fail($sformatf("no CMD write held in %0d with the journal output stopped", count));
      seq_finish();
    end
    $display("note: CMD write %0d held with the journal output stopped, at cycle %0d", count, cycle);

    // reads go on, writes wait
    host.set_read(REG_STATUS);
    host.set_pin(PIN_RREADY, 1'b1);
    host.set_pin(PIN_ARVALID, 1'b1);
    do @(posedge clk); while (!axil.arready);
    host.set_pin(PIN_ARVALID, 1'b0);
    do @(posedge clk); while (!axil.rvalid);
    status = axil.rdata;
    host.set_pin(PIN_RREADY, 1'b0);
    if (!status[16]) fail($sformatf("STATUS %08h with a CMD write held: CMD_BUSY clear", status));
    waited = 0;
    repeat (PROBE_HOLD_CYCLES) begin
      @(posedge clk);
      if (axil.awready || axil.wready) waited++;
    end
    if (waited != 0) fail($sformatf("awready or wready high in %0d cycles with a CMD write held", waited));

    jnl_out.ready_percent = 100;
    waited = 0;
    while (!axil.bvalid && waited < BUS_HANG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (!axil.bvalid) bus_hung("held CMD write after the journal output ran again");
    if (axil.bresp != 2'b00) fail($sformatf("held CMD write answered %0d", axil.bresp));
    host.set_pin(PIN_BREADY, 1'b0);
    $display("note: held CMD write answered %0d cycles after the journal output ran again", waited);
    bus_write_okay(REG_IRQ_ENABLE, 0, taken_at);
    bus_read(REG_STATUS, status);
    if (status[16]) fail($sformatf("STATUS %08h: CMD_BUSY set after the held write was answered", status));
    seq_finish();
  endtask
