  // STATUS.IDLE with a message, a disconnect marker or an admin command on its way to the dispatcher

  // A read sees STATUS in the cycle its read address is accepted, the rising edge with arvalid and arready
  // both high. The cycle of an event is the edge that accepts a message's last beat, registers a link drop
  // (found from the marker's stamp) or takes a CMD write (the later of its address and data handshakes).
  typedef enum int {
    IDLE_MESSAGE,
    IDLE_MARKER,
    IDLE_COMMAND
  } idle_event_e;

  localparam int IDLE_READS = 4;
  localparam int IDLE_MARKER_PORT = 0;
  localparam int IDLE_ORDER_PORT = 1;

  // outputs while the host holds CTRL.REPLAY with nothing on the replay input
  bit idle_replay_set = 0;
  longint unsigned idle_replay_outputs = 0;
  always @(posedge clk)
    if (idle_replay_set && sys.rst_n && (jnl.valid || md.valid || tx_tvalid != '0)) idle_replay_outputs++;

  // edges from raising arvalid to the read address handshake on an idle register file
  int idle_read_lead;
  // edges from the link falling to the port registering the drop
  int idle_drop_lead;
  // the edge at which each value of the time input was sampled during a case
  int idle_edge_at[longint unsigned];

  function automatic string idle_event_name(idle_event_e kind);
    case (kind)
      IDLE_MESSAGE: return "message";
      IDLE_MARKER: return "disconnect marker";
      default: return "CMD write";
    endcase
  endfunction

  // One event with a STATUS read whose address is offered from edge `read_at` (edge 0 is the first after the
  // call). Returns the edges of the event and of the read's handshake, and the STATUS value read.
  task automatic idle_event(idle_event_e kind, int read_at, output int event_edge, output int read_edge,
                            output logic [31:0] status);
    msg_bits_t bits;
    int beat;
    bit aw_done;
    bit w_done;
    bit b_done;
    bit r_done;
    int aw_edge;
    int w_edge;
    virtual lme_gw_if order_vif;

    order_vif = gw_vif[IDLE_ORDER_PORT];
    bits = new_order(SIDE_BUY, 1, 0, -10 - $urandom_range(20), 5);
    bits[40*8+:64] = sys.time_ns - 20;
    beat = kind == IDLE_MESSAGE ? 0 : MSG_BEATS;
    aw_done = kind != IDLE_COMMAND;
    w_done = aw_done;
    b_done = aw_done;
    r_done = 0;
    event_edge = -1;
    read_edge = -1;
    aw_edge = -1;
    w_edge = -1;
    status = '0;
    idle_edge_at.delete();

    // pins for edge 0
    if (kind == IDLE_MARKER) link_ctl[IDLE_MARKER_PORT] <= 1'b0;
    host.set_pin(PIN_RREADY, 1'b1);
    host.set_pin(PIN_BREADY, 1'b1);
    host.set_write(REG_CMD, 32'(ADMIN_INSTR_LIMITS), 4'hF);
    host.set_read(REG_STATUS);
    for (int edge_index = 0; edge_index < 400; edge_index++) begin
      if (beat < MSG_BEATS) begin
        order_vif.rx_valid <= 1'b1;
        order_vif.rx_data <= bits[64*beat+:64];
        order_vif.rx_last <= beat == MSG_BEATS - 1;
      end else begin
        order_vif.rx_valid <= 1'b0;
        order_vif.rx_last <= 1'b0;
      end
      host.set_pin(PIN_AWVALID, !aw_done);
      host.set_pin(PIN_WVALID, !w_done);
      host.set_pin(PIN_ARVALID, read_edge < 0 && edge_index >= read_at);

      @(posedge clk);
      idle_edge_at[sys.time_ns] = edge_index;
      if (beat < MSG_BEATS && order_vif.rx_valid && order_vif.rx_ready) begin
        beat++;
        if (beat == MSG_BEATS) event_edge = edge_index;
      end
      if (!aw_done && axil.awvalid && axil.awready) begin
        aw_done = 1;
        aw_edge = edge_index;
      end
      if (!w_done && axil.wvalid && axil.wready) begin
        w_done = 1;
        w_edge = edge_index;
      end
      if (kind == IDLE_COMMAND && event_edge < 0 && aw_done && w_done) begin
        event_edge = aw_edge > w_edge ? aw_edge : w_edge;
        model.admin_write(8'(ADMIN_INSTR_LIMITS), 0, 0, 0, 0, 0, 0);
      end
      if (read_edge < 0 && axil.arvalid && axil.arready) read_edge = edge_index;
      if (!r_done && axil.rvalid && axil.rready && read_edge >= 0 && edge_index > read_edge) begin
        r_done = 1;
        status = axil.rdata;
        if (axil.rresp != 2'b00) fail($sformatf("STATUS read answered %0d", axil.rresp));
      end
      if (!b_done && axil.bvalid && axil.bready) begin
        b_done = 1;
        if (axil.bresp != 2'b00) fail($sformatf("CMD write answered %0d", axil.bresp));
      end
      if (r_done && b_done && beat == MSG_BEATS && edge_index >= read_at) break;
    end
    host.idle_pins();
    order_vif.rx_valid <= 1'b0;
    order_vif.rx_last <= 1'b0;
    if (!r_done || !b_done || beat != MSG_BEATS)
      fail($sformatf("%s case did not complete: read %0d, write response %0d, %0d beats", idle_event_name(kind),
                     r_done, b_done, beat));
  endtask

  // edge at which the port registered the drop of the last marker journaled, from its stamp
  function automatic int idle_drop_edge();
    for (int i = journal_tap_out.records.size() - 1; i >= 0; i--) begin
      jnl_record_t r;
      r = jnl_record_t'(journal_tap_out.records[i]);
      if (r.kind == KIND_DISCONNECT) begin
        if (idle_edge_at.exists(r.timestamp)) return idle_edge_at[r.timestamp];
        fail($sformatf("marker stamped %0d, a time not seen during the case", r.timestamp));
        return -1;
      end
    end
    fail("no marker journaled");
    return -1;
  endfunction

  // STATUS polled until IDLE is set, every output judged, and the link brought back up after a marker
  task automatic idle_settle(idle_event_e kind, string where);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    reg_read(REG_STATUS, status);
    while (!status[1] && cycle - start < 5000) begin
      repeat (10) @(posedge clk);
      reg_read(REG_STATUS, status);
    end
    if (!status[1]) fail($sformatf("%s: IDLE still clear %0d cycles later, STATUS %08h", where, cycle - start, status));
    if (kind == IDLE_MARKER) begin
      repeat (100) @(posedge clk);
      link_ctl[IDLE_MARKER_PORT] <= 1'b1;
    end
    drain();
    reg_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("%s: IDLE clear on a drained engine, STATUS %08h", where, status));
  endtask

  task automatic idle_one(idle_event_e kind, int d);
    int event_edge;
    int read_edge;
    int read_at;
    int seen;
    logic [31:0] status;
    string where;
    reg_read(REG_STATUS, status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE clear before the %s case", status, idle_event_name(kind)));
    if (kind == IDLE_COMMAND) begin
      for (int a = 0; a < 6; a++) reg_write(REG_CMD_ARG0 + 16'(4 * a), 32'h0);
      // the write is taken at edge 0 when both channels are ready
      read_at = d - idle_read_lead;
    end else if (kind == IDLE_MESSAGE) read_at = MSG_BEATS - 1 + d - idle_read_lead;
    else read_at = idle_drop_lead + d - idle_read_lead;
    if (read_at < 0) read_at = 0;

    idle_event(kind, read_at, event_edge, read_edge, status);

    // the host sets CTRL.REPLAY only when it sees IDLE, and clears it 500 cycles later
    if (status[1]) begin
      reg_write(REG_CTRL, 32'h1);
      idle_replay_outputs = 0;
      idle_replay_set = 1;
      repeat (500) @(posedge clk);
      idle_replay_set = 0;
      reg_write(REG_CTRL, 32'h0);
    end
    where = $sformatf("%s case %0d", idle_event_name(kind), d);
    idle_settle(kind, where);

    if (kind == IDLE_MARKER) event_edge = idle_drop_edge();
    seen = read_edge - event_edge;
    where = $sformatf("%s, read %0d cycles after it (asked for %0d)", idle_event_name(kind), seen, d);
    $display("note: %s: STATUS %08h", where, status);
    if (seen != d) fail($sformatf("%s: the read could not be placed %0d cycles after the event", where, d));
    if (seen >= 0 && status[1]) fail($sformatf("%s: STATUS.IDLE reads 1 while the %s is on its way", where,
                                              idle_event_name(kind)));
    if (status[1] && idle_replay_outputs != 0)
      fail($sformatf("%s: journal, report or market data valid in %0d cycles while CTRL.REPLAY was set", where,
                     idle_replay_outputs));
  endtask

  task automatic test_idle_status();
    int event_edge;
    int read_edge;
    logic [31:0] status;
    setup(1, 1, PHASE_CONTINUOUS);
    set_hold_w(0);
    journal_tap_out.keep = 1;
    foreach (reports[p]) reports[p].ready_percent = 100;
    repeat (600) @(posedge clk);

    // read lead on an idle register file, then the drop lead from a first marker
    idle_read_lead = 0;
    idle_event(IDLE_MESSAGE, 0, event_edge, read_edge, status);
    idle_read_lead = read_edge;
    drain();
    scoreboard.lossy_port[IDLE_MARKER_PORT] = 1;
    idle_event(IDLE_MARKER, 40, event_edge, read_edge, status);
    idle_settle(IDLE_MARKER, "first marker");
    idle_drop_lead = idle_drop_edge();
    $display("note: read address taken %0d edges after arvalid, drop registered %0d edges after the link fell",
             idle_read_lead, idle_drop_lead);

    for (int d = 0; d < IDLE_READS; d++) begin
      idle_one(IDLE_MESSAGE, d);
      idle_one(IDLE_MARKER, d);
      idle_one(IDLE_COMMAND, d);
    end
  endtask
