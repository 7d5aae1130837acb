// A task is inlined at every call in Verilator, and with every test in the initial process that process
// becomes one function of over a million lines, which the C++ compiler takes too long over. There each
// test and case runs in a process of its own, a function of its own. Elsewhere it is a plain call, so
// that the scheduling, and with it the random stimulus, stays as it was.
`ifdef VERILATOR
`define LME_TEST_PROCESS(call) \
  fork \
    call; \
  join
`else
`define LME_TEST_PROCESS(call) call;
`endif

module tb_lme_top #(
    parameter int ALLOC_MODE = 0,
    parameter int NUM_GATEWAYS = 8,
    parameter int NUM_INSTRUMENTS = 512,
    parameter int NUM_ORDERS = 65536,
    parameter int NUM_LEVELS = 16384,
    parameter int LADDER_TICKS = 2048,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int NUM_CONTEXTS = 8,
    parameter int HOLD_DEPTH = 512,
    parameter int PENDING_DEPTH = 256,
    parameter int REPORT_DEPTH = 1024
);

  import lme_pkg::*;
  import lme_ref_pkg::*;
  import lme_tb_pkg::*;

  localparam int NG = NUM_GATEWAYS;
  localparam int SWEEP_CYCLES = ((NUM_ORDERS > NUM_LEVELS / 8 ? NUM_ORDERS : NUM_LEVELS / 8) >
                                 (NUM_INSTRUMENTS > NUM_PARTICIPANTS ? NUM_INSTRUMENTS : NUM_PARTICIPANTS) ?
                                 (NUM_ORDERS > NUM_LEVELS / 8 ? NUM_ORDERS : NUM_LEVELS / 8) :
                                 (NUM_INSTRUMENTS > NUM_PARTICIPANTS ? NUM_INSTRUMENTS : NUM_PARTICIPANTS)) + 64;

  logic clk = 1'b0;
  always #5 clk = !clk;

  lme_sys_if sys (clk);
  lme_gw_if gw[NG] (clk);
  lme_stream_if #(MD_DATA_W) md (clk);
  lme_stream_if #(JNL_DATA_W) jnl (clk);
  lme_stream_if #(JNL_DATA_W) rpl (clk);
  lme_axil_if axil (clk);

  logic [NG-1:0] rx_tvalid;
  logic [NG-1:0] rx_tready;
  logic [NG-1:0][63:0] rx_tdata;
  logic [NG-1:0] rx_tlast;
  logic [NG-1:0] link_up;
  logic [NG-1:0] tx_tvalid;
  logic [NG-1:0] tx_tready;
  logic [NG-1:0][63:0] tx_tdata;
  logic [NG-1:0] tx_tlast;
  logic irq;
  logic [NG-1:0] link_ctl;

  for (genvar g = 0; g < NG; g++) begin : g_port
    assign rx_tvalid[g] = gw[g].rx_valid;
    assign gw[g].rx_ready = rx_tready[g];
    assign rx_tdata[g] = gw[g].rx_data;
    assign rx_tlast[g] = gw[g].rx_last;
    assign gw[g].link_up = link_ctl[g];
    assign link_up[g] = link_ctl[g];
    assign gw[g].tx_valid = tx_tvalid[g];
    assign tx_tready[g] = gw[g].tx_ready;
    assign gw[g].tx_data = tx_tdata[g];
    assign gw[g].tx_last = tx_tlast[g];
  end

`ifdef LME_GATE
  // the netlist was built at the sizes given to the testbench
  lme_top u_dut (
`else
  lme_top #(
      .ALLOC_MODE      (ALLOC_MODE),
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_LEVELS      (NUM_LEVELS),
      .LADDER_TICKS    (LADDER_TICKS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .HOLD_DEPTH      (HOLD_DEPTH),
      .PENDING_DEPTH   (PENDING_DEPTH),
      .REPORT_DEPTH    (REPORT_DEPTH)
  ) u_dut (
`endif
      .i_clk         (clk),
      .i_rst_n       (sys.rst_n),
      .i_time        (sys.time_ns),
      .i_gw_rx_tvalid(rx_tvalid),
      .o_gw_rx_tready(rx_tready),
      .i_gw_rx_tdata (rx_tdata),
      .i_gw_rx_tlast (rx_tlast),
      .i_gw_link_up  (link_up),
      .o_gw_tx_tvalid(tx_tvalid),
      .i_gw_tx_tready(tx_tready),
      .o_gw_tx_tdata (tx_tdata),
      .o_gw_tx_tlast (tx_tlast),
      .o_md_tvalid   (md.valid),
      .i_md_tready   (md.ready),
      .o_md_tdata    (md.data),
      .o_md_tlast    (md.last),
      .o_jnl_tvalid  (jnl.valid),
      .i_jnl_tready  (jnl.ready),
      .o_jnl_tdata   (jnl.data),
      .o_jnl_tlast   (jnl.last),
      .i_rpl_tvalid  (rpl.valid),
      .o_rpl_tready  (rpl.ready),
      .i_rpl_tdata   (rpl.data),
      .i_rpl_tlast   (rpl.last),
      .i_axil_awvalid(axil.awvalid),
      .o_axil_awready(axil.awready),
      .i_axil_awaddr (axil.awaddr),
      .i_axil_wvalid (axil.wvalid),
      .o_axil_wready (axil.wready),
      .i_axil_wdata  (axil.wdata),
      .i_axil_wstrb  (axil.wstrb),
      .o_axil_bvalid (axil.bvalid),
      .i_axil_bready (axil.bready),
      .o_axil_bresp  (axil.bresp),
      .i_axil_arvalid(axil.arvalid),
      .o_axil_arready(axil.arready),
      .i_axil_araddr (axil.araddr),
      .o_axil_rvalid (axil.rvalid),
      .i_axil_rready (axil.rready),
      .o_axil_rdata  (axil.rdata),
      .o_axil_rresp  (axil.rresp),
      .o_irq         (irq)
  );

  // time input: 3.125 ns a cycle, as whole nanoseconds
  longint unsigned time_base;
  longint unsigned cycle;
  initial begin
    cycle = 0;
    sys.cycle = 0;
    sys.time_ns = '0;
    sys.rst_n = 1'b0;
  end
  always @(posedge clk) begin
    cycle <= cycle + 1;
    sys.cycle <= cycle + 1;
    sys.time_ns <= time_base + ((cycle + 1) * 25) / 8;
  end

  lme_model model;
  lme_scoreboard scoreboard;
  lme_invariants invariants;
  gw_driver drivers[NG];
  gw_monitor monitors[NG];
  report_sink reports[NG];
  md_sink md_out;
  journal_sink jnl_out;
  axil_driver host;
  lme_traffic traffic;
  iceberg_watch ice_watch;
  bit draw_modes = 0;
  int modes_drawn[3] = '{0, 0, 0};
  int mode_changes = 0;

  virtual lme_gw_if gw_vif[NG];
  for (genvar g = 0; g < NG; g++) begin : g_vif
    initial gw_vif[g] = gw[g];
  end

  string test_name;
  longint unsigned max_cycles = 400_000;
  int failures;
  longint unsigned hold_w;
  bit call_phases_used;

  always @(posedge clk) model.now_cycle = cycle;

  // where the throughput run waits
  bit measuring = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned held_off_cycles = 0;
  longint unsigned journal_beats = 0;
  longint unsigned md_beats = 0;
  always @(posedge clk)
    if (measuring) begin
      busy_cycles++;
      if ((rx_tvalid & ~rx_tready & link_up) != '0) held_off_cycles++;
      if (jnl.valid && jnl.ready) journal_beats++;
      if (md.valid && md.ready) md_beats++;
    end

  // Fill cost of the throughput run, from each aggressor's resting fill reports at their ports. The plain
  // figure is the span of those reports over the fills beyond the first, which the six-beat reports and the
  // queues of the ports stretch. The unqueued figure takes only reports that start on a port idle for the
  // three cycles before, so that they left as the core made them, and divides the span between the first and
  // last of them by the fills between, counted by event index. The core serves other instruments between an
  // aggressor's fills, so the isolated figure keeps only the spans in which no report or market data record
  // of another cause left.
  typedef struct {
    longint unsigned event_index;
    longint unsigned at;
    longint price;
    bit unqueued;
  } fill_seen_t;
  localparam int FILL_IDLE = 3;
  bit fill_watch = 0;
  logic [RPT_BITS-1:0] fill_bits[NG];
  int fill_beat[NG];
  int fill_idle[NG];
  longint unsigned fill_start[NG];
  bit fill_unqueued[NG];
  fill_seen_t fill_seen[longint unsigned][$];
  longint unsigned fill_last[longint unsigned];
  typedef struct {
    longint unsigned aggressors;
    longint unsigned fills;
    longint unsigned span;
    real worst;
  } fill_cost_t;
  fill_cost_t fill_all = '{0, 0, 0, 0.0};
  fill_cost_t fill_clean = '{0, 0, 0, 0.0};
  fill_cost_t fill_alone = '{0, 0, 0, 0.0};
  fill_cost_t fill_alone_level = '{0, 0, 0, 0.0};
  longint unsigned output_at[$];
  longint unsigned output_seq[$];
  int fill_md_beat = 0;

  function automatic void fill_add(ref fill_cost_t cost, input longint unsigned span, input longint unsigned fills);
    cost.aggressors++;
    cost.fills += fills;
    cost.span += span;
    if (real'(span) / real'(fills) > cost.worst) cost.worst = real'(span) / real'(fills);
  endfunction

  function automatic void fill_print(fill_cost_t cost, string what);
    if (cost.fills == 0) begin
      fail($sformatf("no fill cost %s: no aggressor had two such fills", what));
    end else begin
      $display("throughput: fill cost %0.3f cycles a fill %s, %0d cycles over %0d fills of %0d aggressors, largest for one aggressor %0.2f (target 2, printed and not judged)",
               real'(cost.span) / real'(cost.fills), what, cost.span, cost.fills, cost.aggressors, cost.worst);
    end
  endfunction

  // whether an output of a cause other than `seq` left after `first` and before `last`
  function automatic bit other_output(longint unsigned seq, longint unsigned first, longint unsigned last);
    int low;
    int high;
    low = 0;
    high = output_at.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (output_at[middle] <= first) low = middle + 1;
      else high = middle;
    end
    for (int n = low; n < output_at.size() && output_at[n] < last; n++)
      if (output_seq[n] != seq) return 1;
    return 0;
  endfunction

  // aggressors whose last resting fill is `age` cycles old or older are added to the totals
  function automatic void fill_fold(longint unsigned age);
    longint unsigned ended[$];
    foreach (fill_last[seq])
      if (fill_last[seq] + age <= cycle) ended.push_back(seq);
    foreach (ended[k]) begin
      fill_seen_t seen[$];
      longint unsigned first;
      longint unsigned last;
      int clean_first;
      int clean_last;
      seen = fill_seen[ended[k]];
      seen.sort(x) with (x.event_index);
      first = seen[0].at;
      last = seen[0].at;
      clean_first = -1;
      clean_last = -1;
      foreach (seen[n]) begin
        if (seen[n].at < first) first = seen[n].at;
        if (seen[n].at > last) last = seen[n].at;
        if (seen[n].unqueued) begin
          if (clean_first < 0) clean_first = n;
          clean_last = n;
        end
      end
      if (seen.size() > 1) fill_add(fill_all, last - first, seen.size() - 1);
      if (clean_last > clean_first && seen[clean_last].at >= seen[clean_first].at) begin
        fill_add(fill_clean, seen[clean_last].at - seen[clean_first].at, clean_last - clean_first);
        if (!other_output(ended[k], seen[clean_first].at, seen[clean_last].at)) begin
          fill_add(fill_alone, seen[clean_last].at - seen[clean_first].at, clean_last - clean_first);
          if (seen[clean_first].price == seen[clean_last].price)
            fill_add(fill_alone_level, seen[clean_last].at - seen[clean_first].at, clean_last - clean_first);
        end
      end
      fill_seen.delete(ended[k]);
      fill_last.delete(ended[k]);
    end
    while (output_at.size() > 0 && output_at[0] + 2 * age + 1000 < cycle) begin
      void'(output_at.pop_front());
      void'(output_seq.pop_front());
    end
  endfunction

  // walker window of the mass-cancel rate run: walker cancels, other takes and stopped cycles
  bit walk_watch = 0;
  longint unsigned walk_first = 0;
  longint unsigned walk_last = 0;
  longint unsigned walk_cancels = 0;
  longint unsigned walk_takes = 0;
  longint unsigned walk_md_beats = 0;
  longint unsigned walk_stopped = 0;
  bit walk_done = 0;
  // the netlist keeps none of the inner handshakes, so the gate-level run never opens this window
`ifndef LME_GATE
  always @(posedge clk)
    if (walk_watch && !walk_done) begin
      if (u_dut.walk_cancel_valid && u_dut.walk_cancel_ready) begin
        if (walk_cancels == 0) walk_first = cycle;
        walk_last = cycle;
        walk_cancels++;
      end
      if (walk_cancels != 0) begin
        if (u_dut.jnl_valid) walk_takes++;
        if (md.valid && md.ready) walk_md_beats++;
        if (!u_dut.core_en) walk_stopped++;
      end
      // the closing acknowledgement ends the walk
      if (walk_cancels != 0 && u_dut.walk_end_valid && u_dut.walk_end_ready && u_dut.core_en) begin
        walk_done = 1;
        walk_last = cycle;
      end
    end
`endif

  // progress of a long run
  longint unsigned progress_mark = 0;
  always @(posedge clk)
    if (jnl_out != null && jnl_out.records >= progress_mark + 100_000) begin
      progress_mark = jnl_out.records;
      $display("note: %0d journal records at cycle %0d", jnl_out.records, cycle);
    end

  // watchdog
  always @(posedge clk)
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles in test %s", cycle, test_name);
      $display("note: %0d journal records, %0d inputs not journaled, %0d outputs outstanding, %0d reports, %0d md records",
               jnl_out.records, model.pending_inputs(), scoreboard.outstanding(), scoreboard.reports_seen,
               scoreboard.md_seen);
      scoreboard.dump_outstanding();
      $display("TEST FAILED");
      $finish;
    end

  function automatic void fail(string text);
    failures++;
    $display("ERROR: %s", text);
  endfunction

`ifdef LME_GATE
  // every control output of the netlist known at each falling edge after the first reset
  localparam int RESET_WATCH_CYCLES = 64;
  initial begin
    wait (sys.rst_n === 1'b1);
    for (int watch = 0; watch < RESET_WATCH_CYCLES; watch++) begin
      @(negedge clk);
      if ($isunknown({rx_tready, tx_tvalid, md.valid, jnl.valid, rpl.ready, axil.awready, axil.wready, axil.bvalid,
                      axil.arready, axil.rvalid, irq}))
        fail($sformatf("control output unknown %0d cycles after reset", watch));
    end
  end
`endif

  // ---------------------------------------------------------------- host access

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    host.write(addr, data, resp, strb);
    if (resp != 2'b00) fail($sformatf("write to %03h answered %0d", addr, resp));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    host.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read of %03h answered %0d", addr, resp));
  endtask

  task automatic admin(int op, int instrument = 0, int participant = 0, longint price = 0, int a = 0, int b = 0,
                       int scope = 0);
    model.admin_write(8'(op), {16'(participant), 16'(instrument)}, price[31:0], price[63:32], 32'(a), 32'(b),
                      32'(scope));
    reg_write(REG_CMD_ARG0, {16'(participant), 16'(instrument)});
    reg_write(REG_CMD_ARG0 + 4, price[31:0]);
    reg_write(REG_CMD_ARG0 + 8, price[63:32]);
    reg_write(REG_CMD_ARG0 + 12, 32'(a));
    reg_write(REG_CMD_ARG0 + 16, 32'(b));
    reg_write(REG_CMD_ARG0 + 20, 32'(scope));
    reg_write(REG_CMD, 32'(op));
  endtask

  task automatic set_hold_w(longint unsigned value);
    reg_write(REG_HOLD_W, 32'(value));
    model.set_hold_w(value, cycle);
    hold_w = value > HOLD_W_MAX_NS ? HOLD_W_MAX_NS : value;
  endtask

  task automatic set_rate(int port, int window, int limit);
    reg_write(REG_RATE_WINDOW + 16'(8 * port), 32'(window));
    reg_write(REG_RATE_LIMIT + 16'(8 * port), 32'(limit));
    model.set_rate(port, window, limit);
  endtask

  // ---------------------------------------------------------------- reset and set-up

  task automatic wait_init(output int cycles);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    reg_read(REG_STATUS, status);
    while (!status[0]) reg_read(REG_STATUS, status);
    cycles = int'(cycle - start);
  endtask

  // reset held low, with everything in flight dropped on both sides
  task automatic reset_enter();
    sys.rst_n <= 1'b0;
    foreach (drivers[p]) drivers[p].flush();
    repeat (8) @(posedge clk);
    foreach (reports[p]) reports[p].flush();
    md_out.flush();
    jnl_out.flush();
    model.reset();
    scoreboard.flush();
    host.idle_pins();
  endtask

  task automatic reset_dut();
    int cycles;
    reset_enter();
    sys.rst_n <= 1'b1;
    wait_init(cycles);
    $display("note: initialization done after %0d cycles", cycles);
    if (cycles > SWEEP_CYCLES + 16)
      fail($sformatf("initialization took %0d cycles, limit %0d", cycles, SWEEP_CYCLES));
  endtask

  // participant p is homed on port p mod NG and enabled
  task automatic setup(int instruments, int participants_per_port, int phase = PHASE_CONTINUOUS,
                       int mode = STP_CANCEL_NEWEST);
    for (int k = 0; k < participants_per_port; k++)
      for (int p = 0; p < NG; p++)
        if (p + NG * k < NUM_PARTICIPANTS) admin(ADMIN_PART_CONFIG, 0, p + NG * k, 0, 0, 0, (p << 4) | (mode << 1) | 1);
    for (int i = 0; i < instruments; i++) begin
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      if (phase != PHASE_CLOSED) admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, phase);
    end
    // the ingress copy of the home gateway is written with the command, so a short wait covers it
    repeat (20) @(posedge clk);
    $display("note: configured at cycle %0d", cycle);
  endtask

  // ---------------------------------------------------------------- traffic helpers

  function automatic void send(int port, msg_bits_t bits, longint ts_offset = -20);
    gw_item item;
    item = new(bits, 1, ts_offset);
    drivers[port].pending.push_back(item);
  endfunction

  function automatic void send_at(int port, msg_bits_t bits, longint unsigned ts);
    gw_item item;
    item = new(bits, 0);
    item.bits[40*8+:64] = ts;
    drivers[port].pending.push_back(item);
  endfunction

  function automatic msg_bits_t mass_cancel(int participant, int instrument = 0, int scope = SCOPE_PARTICIPANT);
    return order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(participant), 16'(instrument), 64'(cycle), 0, 0, 0, 0,
                       8'(scope), 0);
  endfunction

  // a timestamp at least `lead` ns ahead whose rotation slot is 0, so port 0 has rank 0
  function automatic longint unsigned slot_zero_ts(longint unsigned lead);
    longint unsigned turn;
    turn = ROTATE_NS * NG;
    return ((sys.time_ns + lead) / turn + 1) * turn + 100;
  endfunction

  task automatic wait_records(longint unsigned count);
    while (jnl_out.records < count) @(posedge clk);
  endtask

  function automatic void send_raw(int port, msg_bits_t bits, int beats, int last_at);
    gw_item item;
    item = new(bits, 1, -20, beats, last_at);
    drivers[port].pending.push_back(item);
  endfunction

  function automatic msg_bits_t new_order(int side, int participant, int instrument, longint price, int qty,
                                          int tif = TIF_DAY, int stp = 0, longint clord = 0);
    return order_image(MSG_NEW, 8'(side), ORD_LIMIT, 8'(tif), 16'(participant), 16'(instrument),
                       clord == 0 ? 64'(cycle) : 64'(clord), 64'(price), 32'(qty), 0, 16'(stp), 0, 0);
  endfunction

  function automatic msg_bits_t cancel_order(int participant, int instrument, logic [31:0] handle);
    return order_image(MSG_CANCEL, 0, 0, 0, 16'(participant), 16'(instrument), 64'(cycle), 0, 0, handle, 0, 0, 0);
  endfunction

  function automatic msg_bits_t replace_order(int participant, int instrument, logic [31:0] handle, longint price,
                                              int qty);
    return order_image(MSG_REPLACE, 0, 0, 0, 16'(participant), 16'(instrument), 64'(cycle), 64'(price), 32'(qty),
                       handle, 0, 0, 0);
  endfunction

  task automatic wait_sent();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      foreach (drivers[p]) if (!drivers[p].idle()) busy = 1;
    end while (busy);
  endtask

  // everything sent is journaled, every expected output has been seen and every walk has sent its closing ack
  task automatic drain(int quiet_cycles = 400);
    longint unsigned last_activity;
    longint unsigned seen;
    wait_sent();
    last_activity = cycle;
    seen = 0;
    while (cycle - last_activity < quiet_cycles || model.pending_inputs() != 0 || scoreboard.outstanding() != 0 ||
           scoreboard.walk_unended()) begin
      longint unsigned now_seen;
      @(posedge clk);
      now_seen = jnl_out.records + scoreboard.reports_seen + scoreboard.md_seen;
      if (now_seen != seen) begin
        seen = now_seen;
        last_activity = cycle;
      end
    end
    // the engine is quiet, so a walk still waiting for a level record will never get it
    if (model.walks.any_held()) begin
      model.walks.progress_all(1);
      scoreboard.collect();
    end
  endtask

  // handle of the live order with this client order ID, once journaled
  task automatic handle_by_clord(longint clord, output logic [31:0] handle);
    handle = 0;
    repeat (20000) begin
      foreach (model.orders[i])
        if (model.orders[i].clord_id == 64'(clord)) begin
          handle = model.orders[i].handle;
          return;
        end
      @(posedge clk);
    end
    fail($sformatf("order with client ID %0h never rested", clord));
  endtask

  // ---------------------------------------------------------------- final checks

  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    int index[6] = '{0, 1, 2, 3, 4, 7};
    foreach (index[k]) begin
      reg_read(REG_COUNTER + 16'(8 * index[k]), low);
      reg_read(REG_COUNTER + 16'(8 * index[k] + 4), high);
      if ({high, low} != model.counter[index[k]])
        fail($sformatf("counter %0d reads %0d, model %0d", index[k], {high, low}, model.counter[index[k]]));
    end
    if (model.counter[7] != 0) begin
      reg_read(REG_ADMIN_ERROR, low);
      if (low != model.admin_error_reg) fail($sformatf("ADMIN_ERROR %08h, model %08h", low, model.admin_error_reg));
    end
  endtask

  task automatic finish();
    logic [31:0] value;
    bit lossy;
    drain();
    reg_read(REG_ID, value);
    if (value != ID_VALUE) fail($sformatf("ID reads %08h", value));
    reg_read(REG_BUILD, value);
    if (value != {16'(NUM_INSTRUMENTS - 1), 8'h0, 4'(NUM_GATEWAYS - 1), 3'b0, 1'(ALLOC_MODE)})
      fail($sformatf("BUILD reads %08h", value));
    check_counters();
    scoreboard.final_check();
    scoreboard.print_cover();
    if (draw_modes)
      $display("cover: self-trade modes set: %0d cancel newest, %0d cancel oldest, %0d cancel both, %0d changes during the traffic",
               modes_drawn[STP_CANCEL_NEWEST], modes_drawn[STP_CANCEL_OLDEST], modes_drawn[STP_CANCEL_BOTH],
               mode_changes);
    model.self_check();
    lossy = 0;
    foreach (scoreboard.lossy_port[p]) lossy |= scoreboard.lossy_port[p];
    if (lossy)
      $display("note: invariant replay stopped at seq %0d after %0d reports, a link went down and reports were discarded (%0d)",
               invariants.stopped_at, invariants.replayed, scoreboard.discarded);
    else if (!invariants.enabled) $display("note: invariant replay skipped in the throughput run");
    else begin
      $display("note: invariant replay of %0d reports, %0d of them left for the end", invariants.arrivals,
               invariants.waiting.size());
      invariants.close();
      if (invariants.refreshes > 0) $display("cover: the invariant replay found %0d refreshes", invariants.refreshes);
      if (ice_watch != null) ice_watch.print();
    end
    $display("summary: %0d journal records, %0d reports, %0d md records, %0d model errors, %0d testbench errors",
             jnl_out.records, scoreboard.reports_seen, scoreboard.md_seen, ref_log::errors, failures);
    if (ref_log::errors == 0 && failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // ---------------------------------------------------------------- tests

  task automatic test_smoke();
    setup(1, 1);
    set_hold_w(200);
    send(0, new_order(SIDE_SELL, 0, 0, 10, 100));
    wait_sent();
    repeat (200) @(posedge clk);
    send(1 % NG, new_order(SIDE_BUY, 1 % NG, 0, 12, 30));
  endtask

  task automatic test_ingress_rejects();
    msg_bits_t good;
    int other;
    other = 1 % NG;
    setup(1, 2);
    set_hold_w(300);
    good = new_order(SIDE_BUY, 0, 0, -5, 10);
    send(0, good);
    begin
      msg_bits_t bits;
      bits = good;
      bits[7:0] = 8'd9;
      send(0, bits);
      bits = good;
      bits[15:8] = 8'd2;
      send(0, bits);
      bits = good;
      bits[8*37+:8] = 8'h40;
      send(0, bits);
      bits = good;
      bits[8*50+:8] = 8'h01;
      send(0, bits);
      bits = good;
      bits[8*4+:16] = 16'(NUM_PARTICIPANTS);
      send(0, bits);
      bits = good;
      bits[8*6+:16] = 16'(NUM_INSTRUMENTS);
      send(0, bits);
      bits = good;
      bits[8*24+:32] = 0;
      send(0, bits);
      send(0, new_order(SIDE_BUY, other, 0, -5, 10));
      send(0, good, -400);
      send(0, good, 64'd2_000_000);
      send(0, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_DAY, 0, 0, 1, 0, 10, 0, 0, 0, 0));
      send(0, order_image(MSG_CANCEL, 0, 0, 0, 0, 0, 1, 0, 5, 32'h1, 0, 0, 0));
      send(0, order_image(MSG_MASS_CANCEL, 0, 0, 0, 0, 3 % NUM_INSTRUMENTS + 1, 1, 0, 0, 0, 0, 0, 0));
      send(0, order_image(MSG_MASS_CANCEL, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 2, 0));
      send_raw(0, good, 3, 3);
      send_raw(0, good, 1, 1);
      send_raw(0, good, 13, 13);
      send(0, good);
    end
    wait_sent();
    // rate: two messages per 2000 ns on the other port
    set_rate(other, 2000, 2);
    repeat (4) send(other, new_order(SIDE_SELL, other, 0, 50, 1));
    wait_sent();
    repeat (800) @(posedge clk);
    send(other, new_order(SIDE_SELL, other, 0, 50, 1));
    wait_sent();
    set_rate(other, 0, 0);
  endtask

  task automatic test_pretrade_rejects();
    int instrument_count;
    instrument_count = NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS;
    setup(instrument_count, 2);
    set_hold_w(300);
    admin(ADMIN_PART_CONFIG, 0, NG, 0, 0, 0, 0);
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 100, 30, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_HALTED);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    if (instrument_count > 1) begin
      admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_TICK, 1, 0, 0, 4, 10, 0);
      admin(ADMIN_INSTR_PHASE, 1, 0, 0, 0, 0, PHASE_CONTINUOUS);
      admin(ADMIN_INSTR_ENABLE, 2, 0, 0, 0, 0, 0);
    end
    repeat (40) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, 0, 101));
    send(0, new_order(SIDE_BUY, 0, 0, 31, 5));
    send(0, new_order(SIDE_BUY, 0, 0, 30, 5));
    send(0, new_order(SIDE_BUY, 0, 0, LADDER_TICKS, 5));
    send(0, new_order(SIDE_BUY, 0, 0, -LADDER_TICKS / 2 - 1, 5));
    send(0, new_order(SIDE_BUY, NG, 0, 0, 5));
    send(0, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_FOK, 0, 0, 7, 0, 5, 0, 0, 0, 0));
    send(0, cancel_order(0, 0, 32'h0000_1234));
    send(0, replace_order(0, 0, 32'h0000_1234, 5, 5));
    if (instrument_count > 1) begin
      send(0, new_order(SIDE_BUY, 0, 1, 2, 10));
      send(0, new_order(SIDE_BUY, 0, 1, 4, 15));
      send(0, new_order(SIDE_BUY, 0, 2, 4, 10));
    end
    wait_sent();
    repeat (200) @(posedge clk);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSING);
    repeat (50) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, 0, 5, TIF_IOC));
    send(0, new_order(SIDE_SELL, 0, 0, 40, 5));
    wait_sent();
    repeat (200) @(posedge clk);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    repeat (50) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, 0, 5));
    // admin errors
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_HALTED);
    admin(ADMIN_INSTR_PHASE, NUM_INSTRUMENTS, 0, 0, 0, 0, PHASE_CONTINUOUS);
    admin(ADMIN_PART_CONFIG, 0, NUM_PARTICIPANTS, 0, 0, 0, 1);
    admin(15);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 0, 1, 0);
    if (instrument_count > 1) admin(ADMIN_INSTR_REF, 1, 0, 3, 0, 0, 0);
  endtask

  // a cancel sequenced right behind the aggressor that fills its order
  task automatic test_cancel_fill();
    logic [31:0] handle;
    int other;
    other = 1 % NG;
    setup(1, 1);
    set_hold_w(2000);
    for (int round = 0; round < 6; round++) begin
      send(0, new_order(SIDE_SELL, 0, 0, 10, 10, TIF_DAY, 0, 'h5000 + round));
      handle_by_clord('h5000 + round, handle);
      send(other, new_order(SIDE_BUY, other, 0, 10, round < 3 ? 10 : 4), -100);
      send(0, cancel_order(0, 0, handle), -99 + round);
      wait_sent();
      repeat (50) @(posedge clk);
    end
  endtask

  task automatic test_replace_cross();
    logic [31:0] handle;
    int other;
    other = 1 % NG;
    setup(1, 1);
    set_hold_w(300);
    send(0, new_order(SIDE_SELL, 0, 0, 12, 10));
    send(0, new_order(SIDE_SELL, 0, 0, 13, 10));
    send(other, new_order(SIDE_BUY, other, 0, 10, 15, TIF_DAY, 0, 'h6001));
    handle_by_clord('h6001, handle);
    send(other, replace_order(other, 0, handle, 10, 12));
    send(other, replace_order(other, 0, handle, 13, 25));
    wait_sent();
    repeat (100) @(posedge clk);
    send(other, replace_order(other, 0, handle, 13, 20));
    send(other, replace_order(other, 0, handle, 13, 2));
  endtask

  task automatic test_fok_exact();
    int other;
    other = 1 % NG;
    setup(1, 2, PHASE_CONTINUOUS, STP_CANCEL_OLDEST);
    set_hold_w(300);
    send(0, new_order(SIDE_SELL, 0, 0, 20, 10));
    send(0, new_order(SIDE_SELL, 0, 0, 21, 7));
    send(0, new_order(SIDE_SELL, NG, 0, 21, 3, TIF_DAY, 9));
    send(0, new_order(SIDE_SELL, 0, 0, 23, 5));
    wait_sent();
    repeat (100) @(posedge clk);
    send(other, new_order(SIDE_BUY, other, 0, 23, 26, TIF_FOK));
    send(other, new_order(SIDE_BUY, other, 0, 22, 21, TIF_FOK));
    send(other, new_order(SIDE_BUY, other, 0, 23, 25, TIF_FOK, 9));
    send(other, new_order(SIDE_BUY, other, 0, 23, 22, TIF_FOK, 9));
    wait_sent();
    repeat (100) @(posedge clk);
    send(0, new_order(SIDE_SELL, 0, 0, 20, 10));
    send(0, new_order(SIDE_SELL, 0, 0, 21, 10));
    send(0, new_order(SIDE_SELL, 0, 0, 22, 10));
    wait_sent();
    repeat (100) @(posedge clk);
    send(other, new_order(SIDE_BUY, other, 0, 22, 30, TIF_FOK));
  endtask

  // fills the store, then races frees against allocations
  task automatic test_store_full();
    int other;
    int total;
    other = 1 % NG;
    setup(1, 4);
    set_hold_w(200);
    total = NUM_ORDERS + 64;
    for (int k = 0; k < total; k++) send(k % NG, new_order(SIDE_BUY, k % NG, 0, -1 - (k % 200), 1, TIF_DAY, 0, 'h10000 + k));
    wait_sent();
    repeat (400) @(posedge clk);
    for (int k = 0; k < 200; k++) begin
      ref_order o;
      int index;
      o = null;
      if (model.orders.first(index)) o = model.orders[index];
      if (o != null) send(o.participant % NG, cancel_order(o.participant, 0, o.handle), -30);
      send(other, new_order(SIDE_BUY, other, 0, -3, 1), -30);
      repeat ($urandom_range(2, 12)) @(posedge clk);
    end
  endtask

  // every port with the same timestamp, several rounds
  task automatic test_same_ts();
    longint unsigned ts;
    setup(1, 1);
    set_hold_w(3000);
    for (int round = 0; round < 8; round++) begin
      ts = sys.time_ns + 200;
      for (int p = 0; p < NG; p++) begin
        gw_item item;
        item = new(new_order(p % 2, p, 0, p % 2 == 0 ? -10 - p : 10 + p, 1 + round), 0);
        item.bits[40*8+:64] = ts;
        drivers[p].pending.push_back(item);
      end
      wait_sent();
      repeat (300 + 97 * round) @(posedge clk);
    end
  endtask

  task automatic test_ref_purge();
    setup(1, 2);
    set_hold_w(300);
    for (int k = 0; k < 24; k++) begin
      send(k % NG, new_order(SIDE_BUY, k % NG, 0, -LADDER_TICKS / 2 + 16 * k, 2));
      send(k % NG, new_order(SIDE_SELL, k % NG, 0, LADDER_TICKS / 2 - 1 - 16 * k, 2));
    end
    wait_sent();
    repeat (300) @(posedge clk);
    admin(ADMIN_INSTR_REF, 0, 0, 200, 0, 0, 0);
    repeat (300) @(posedge clk);
    admin(ADMIN_INSTR_REF, 0, 0, -150, 0, 0, 0);
    repeat (300) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, -100, 3));
    send(0, new_order(SIDE_SELL, 0, 0, 100, 3));
    wait_sent();
    repeat (300) @(posedge clk);
    admin(ADMIN_INSTR_REF, 0, 0, 10 * LADDER_TICKS, 0, 0, 0);
    repeat (300) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, 10 * LADDER_TICKS - 5, 3));
  endtask

  task automatic run_random(longint unsigned messages, int instruments, int gap, int ready);
    int per_port;
    traffic = new(model, NG, instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    void'($value$plusargs("cross=%d", traffic.cross_percent));
    void'($value$plusargs("bad=%d", traffic.bad_percent));
    traffic.mass_percent = 1;
    void'($value$plusargs("mass=%d", traffic.mass_percent));
    per_port = int'((messages + NG - 1) / NG);
    foreach (drivers[p]) begin
      drivers[p].source = traffic;
      drivers[p].source_left = per_port;
      drivers[p].gap_percent = gap;
    end
    foreach (reports[p]) reports[p].ready_percent = ready;
    md_out.ready_percent = ready;
    jnl_out.ready_percent = ready + (100 - ready) / 2;
  endtask

  // self-trade modes drawn per participant (+stp_modes), at set-up and again while orders rest
  task automatic write_mode(int participant, int mode);
    admin(ADMIN_PART_CONFIG, 0, participant, 0, 0, 0, ((participant % NG) << 4) | (mode << 1) | 1);
    modes_drawn[mode]++;
  endtask

  task automatic draw_modes_all(int participants_per_port);
    for (int k = 0; k < participants_per_port; k++)
      for (int p = 0; p < NG; p++)
        if (p + NG * k < NUM_PARTICIPANTS) write_mode(p + NG * k, $urandom_range(2));
    repeat (20) @(posedge clk);
  endtask

  // A participant's mode changes every 40 to 120 cycles until the traffic has been sent. The home stays
  // where the set-up put it, so no report moves.
  task automatic change_modes(int participants_per_port);
    bit busy;
    do begin
      repeat ($urandom_range(40, 120)) @(posedge clk);
      write_mode(($urandom_range(NG - 1) + NG * $urandom_range(participants_per_port - 1)) % NUM_PARTICIPANTS,
               $urandom_range(2));
      mode_changes++;
      busy = 0;
      foreach (drivers[p]) if (!drivers[p].idle()) busy = 1;
    end while (busy);
  endtask

  // the first cycle of the random traffic and its gap and ready shares, for the figure of a run with stops
  longint unsigned random_start = 0;
  int random_gap = 20;
  int random_ready = 70;

  task automatic test_random();
    longint unsigned messages;
    int instruments;
    int iceberg_percent;
    int stop_percent;
    messages = 2000;
    instruments = NUM_INSTRUMENTS >= 8 ? 8 : NUM_INSTRUMENTS;
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("instruments=%d", instruments));
    setup(instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    set_hold_w(1000);
    iceberg_percent = 0;
    void'($value$plusargs("iceberg_pct=%d", iceberg_percent));
    // with icebergs the last instrument trades in lots of 2, so that a display quantity can be off the lot
    if (iceberg_percent > 0 && instruments > 1) begin
      admin(ADMIN_INSTR_PHASE, instruments - 1, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_TICK, instruments - 1, 0, 0, 1, 2, 0);
      admin(ADMIN_INSTR_PHASE, instruments - 1, 0, 0, 0, 0, PHASE_CONTINUOUS);
      repeat (20) @(posedge clk);
    end
    stop_percent = 0;
    void'($value$plusargs("stop_pct=%d", stop_percent));
    void'($value$plusargs("gap=%d", random_gap));
    void'($value$plusargs("ready=%d", random_ready));
    draw_modes = $test$plusargs("stp_modes");
    if (draw_modes) draw_modes_all(NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    random_start = cycle;
    run_random(messages, instruments, random_gap, random_ready);
    traffic.bad_percent = 3;
    void'($value$plusargs("bad=%d", traffic.bad_percent));
    traffic.iceberg_percent = iceberg_percent;
    traffic.stop_percent = stop_percent;
    if (iceberg_percent > 0 && instruments > 1) traffic.lot[instruments - 1] = 2;
    if ($test$plusargs("phases")) walk_phases(instruments);
    if (draw_modes) change_modes(NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    wait_sent();
  endtask

  task automatic test_reset_mid();
    int instruments;
    instruments = NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS;
    setup(instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    set_hold_w(500);
    run_random(1500, instruments, 10, 80);
    repeat (2000 + $urandom_range(1000)) @(posedge clk);
    $display("note: reset at cycle %0d after %0d journal records", cycle, jnl_out.records);
    reset_dut();
    setup(instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG);
    set_hold_w(500);
    run_random(800, instruments, 10, 80);
    wait_sent();
  endtask

  // an access and a beat in the first cycle after reset ends
  task automatic test_first_access();
    logic [31:0] status;
    logic [1:0] resp;
    longint unsigned start;
    int waited;
    sys.rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    send(0, new_order(SIDE_BUY, 0, 0, 1, 1));
    sys.rst_n <= 1'b1;
    start = cycle;
    fork
      host.read(REG_STATUS, status, resp);
      begin
        waited = 0;
        @(posedge clk);
        while (!axil.arready) begin
          foreach (gw_vif[p])
            if (gw_vif[p].rx_ready) fail($sformatf("port %0d ready before initialization ended", p));
          if (axil.awready || axil.wready) fail("register write ready before initialization ended");
          waited++;
          @(posedge clk);
        end
      end
    join
    if (!status[0]) fail("STATUS read after the sweep shows INIT_DONE low");
    if (waited == 0) fail("read accepted in the first cycle after reset");
    if (waited > SWEEP_CYCLES) fail($sformatf("sweep took %0d cycles, limit %0d", waited, SWEEP_CYCLES));
    $display("note: first access waited %0d cycles for the sweep", waited);
  endtask

  task automatic test_latency();
    longint unsigned last_beat;
    longint unsigned ack;
    setup(1, 1);
    set_hold_w(0);
    foreach (reports[p]) reports[p].ready_percent = 100;
    // idle engine: nothing sent since the set-up
    repeat (600) @(posedge clk);
    reports[0].first_beat_cycle = 0;
    send(0, new_order(SIDE_BUY, 0, 0, -10, 5));
    wait_sent();
    last_beat = monitors[0].last_beat_cycle;
    while (reports[0].first_beat_cycle == 0 && cycle < last_beat + 1000) @(posedge clk);
    ack = reports[0].first_beat_cycle;
    if (ack == 0) fail("no ack");
    else begin
      $display("latency: %0d cycles from the last ingress beat to the first ack beat (limit 64)", ack - last_beat);
      if (ack - last_beat > 64) fail($sformatf("ack latency %0d cycles above 64", ack - last_beat));
    end
  endtask

  // one aggressor against `fills` resting orders, each alone in its report stream's turn
  task automatic test_fill_sweep();
    int count;
    int other;
    int port;
    int resting;
    longint unsigned first;
    longint unsigned last;
    longint unsigned rest_first;
    longint unsigned rest_last;
    other = 1 % NG;
    count = 200;
    void'($value$plusargs("fills=%d", count));
    setup(1, 4);
    set_hold_w(200);
    // resting orders rotate over the ports other than the aggressor's, in fill order
    port = 0;
    for (int k = 0; k < count; k++) begin
      if (port == other) port = (port + 1) % NG;
      send(port, new_order(SIDE_SELL, port, 0, 1 + (k * 64) / count, 1));
      port = (port + 1) % NG;
    end
    wait_sent();
    drain(300);
    first = 0;
    last = 0;
    rest_first = 0;
    rest_last = 0;
    resting = 0;
    send(other, new_order(SIDE_BUY, other, 0, 64, count));
    wait_sent();
    while (scoreboard.outstanding() != 0 || model.pending_inputs() != 0) begin
      @(posedge clk);
      if (gw_vif[other].tx_valid && gw_vif[other].tx_ready) begin
        if (first == 0) first = cycle;
        last = cycle;
      end
      foreach (gw_vif[p])
        if (p != other && gw_vif[p].tx_valid && gw_vif[p].tx_ready && gw_vif[p].tx_last) begin
          if (rest_first == 0) rest_first = cycle;
          rest_last = cycle;
          resting++;
        end
    end
    $display("fill sweep: %0d fills, %0d cycles at the aggressor's egress, %0.2f cycles a fill (six beats a report)",
             count, last - first, real'(last - first) / count);
    if (resting > 1)
      $display("fill sweep: %0d resting fill reports on the other ports over %0d cycles, %0.2f cycles a fill (target 2)",
               resting, rest_last - rest_first, real'(rest_last - rest_first) / (resting - 1));
  endtask

  task automatic test_throughput();
    longint unsigned messages;
    longint unsigned start;
    real per_message;
    messages = 1_000_000;
    void'($value$plusargs("messages=%d", messages));
    invariants.enabled = 0;
    setup(64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS, 4);
    set_hold_w(500);
    run_random(messages, 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS, 0, 100);
    traffic.cancel_percent = 20;
    traffic.replace_percent = 10;
    traffic.mass_percent = 0;
    // the book is held well below the store so that new orders keep resting and matching
    traffic.live_cap = NUM_ORDERS / 4;
    start = cycle;
    measuring = 1;
    fill_watch = 1;
    wait_sent();
    measuring = 0;
    drain(200);
    fill_watch = 0;
    fill_fold(0);
    per_message = real'(jnl_out.last_record_cycle - start) / real'(messages);
    $display("throughput: %0d messages in %0d cycles, %0.3f cycles a message (target 4)", messages,
             jnl_out.last_record_cycle - start, per_message);
    $display("throughput: while sending, %0d cycles, %0d with a port held off, %0d journal beats, %0d md beats",
             busy_cycles, held_off_cycles, journal_beats, md_beats);
    fill_print(fill_all, "beyond the first at the resting orders' egress");
    fill_print(fill_clean, "between unqueued resting fill reports");
    fill_print(fill_alone, "between unqueued resting fill reports with no other cause's output between");
    fill_print(fill_alone_level, "as above, the first and last at one price");
    if (per_message > 4.0) fail($sformatf("throughput %0.3f cycles a message, above 4", per_message));
  endtask

  // a participant with many resting orders mass-cancels beside the throughput mix of the others
  task automatic test_mass_rate();
    int resting;
    int heavy;
    int instruments;
    longint unsigned span;
    resting = 5000;
    void'($value$plusargs("resting=%d", resting));
    instruments = 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS;
    heavy = 4 * NG;
    setup(instruments, 5);
    set_hold_w(500);
    for (int k = 0; k < resting; k++) begin
      send(0, new_order(k % 2, heavy, (k / 2) % instruments, k % 2 ? 300 + k % 97 : -300 - k % 97, 1 + k % 5));
    end
    wait_sent();
    drain();
    run_random(resting * 2, instruments, 0, 100);
    traffic.cancel_percent = 20;
    traffic.replace_percent = 10;
    traffic.mass_percent = 0;
    traffic.live_cap = NUM_ORDERS / 4 + resting;
    repeat (3000) @(posedge clk);
    walk_watch = 1;
    send(0, mass_cancel(heavy));
    while (!walk_done && cycle < max_cycles - 1000) @(posedge clk);
    walk_watch = 0;
    span = walk_last - walk_first + 1;
    if (!walk_done) fail("the mass cancel did not complete");
    $display("mass rate: %0d walker cancels in %0d cycles to the closing acknowledgement, %0.2f cycles a cancel (limit 4)",
             walk_cancels, span,
             real'(span) / real'(walk_cancels));
    $display("mass rate: %0d messages taken meanwhile, %0.2f cycles a message (limit 8)", walk_takes,
             walk_takes == 0 ? 0.0 : real'(span) / real'(walk_takes));
    $display("mass rate: %0d md beats, %0d cycles with the core stopped", walk_md_beats, walk_stopped);
    if (real'(span) / real'(walk_cancels) > 4.0) fail("walker slower than one cancel every four cycles");
    if (walk_takes == 0 || real'(span) / real'(walk_takes) > 8.0) fail("messages slower than one every eight cycles");
    wait_sent();
  endtask

  // state hash at checkpoints, against images worked out here
  // a plain order's image of 32 bytes, an iceberg's or an instrument's of 40, or a stop type's of 48
  function automatic logic [63:0] image_crc(logic [383:0] image, int bytes = 32);
    logic [63:0] state;
    state = '1;
    for (int i = 0; i < 8 * bytes; i++) state = (state >> 1) ^ ((state[0] ^ image[i]) ? 64'hC96C_5795_D787_0F42 : 64'h0);
    return ~state;
  endfunction

  function automatic logic [319:0] instrument_image(int instrument, bit enable, int phase, longint last = 0);
    logic [319:0] image;
    image = '0;
    image[0] = enable;
    image[3:1] = 3'(phase);
    image[31:16] = 16'(instrument);
    image[60:48] = 13'(LADDER_TICKS / 2);
    image[191:128] = -64'(LADDER_TICKS / 2);
    image[223:192] = 32'd1;
    image[255:224] = 32'd1;
    image[319:256] = 64'(last);
    return image;
  endfunction

  // a checkpoint, then HASH_INSTR written until HASH_EPOCH shows it
  task automatic read_hash(int instrument, int epoch, output logic [63:0] value);
    logic [31:0] word;
    admin(ADMIN_CHECKPOINT);
    repeat (200) begin
      reg_write(16'h180, 32'(instrument));
      reg_read(16'h18C, word);
      if (word == 32'(epoch)) break;
    end
    if (word != 32'(epoch)) fail($sformatf("HASH_EPOCH reads %0d, expected %0d", word, epoch));
    reg_read(16'h184, word);
    value[31:0] = word;
    reg_read(16'h188, word);
    value[63:32] = word;
  endtask

  task automatic test_hash_regs();
    logic [31:0] word;
    logic [63:0] value;
    logic [63:0] expected;
    logic [255:0] order;
    logic [31:0] handle;
    for (int r = 0; r < 4; r++) begin
      reg_read(16'h180 + 16'(4 * r), word);
      if (word != 0) fail($sformatf("hash register %0d reads %08h before any load", r, word));
    end
    setup(1, 1);
    expected = image_crc(instrument_image(0, 1, PHASE_CONTINUOUS), 40) ^
        image_crc(instrument_image(0, 0, PHASE_CLOSED), 40);
    read_hash(0, 1, value);
    if (value != expected) fail($sformatf("hash of the enabled instrument %016h, expected %016h", value, expected));
    send(0, new_order(SIDE_SELL, 0, 0, 40, 7, TIF_DAY, 3, 'h4a11));
    drain();
    handle_by_clord('h4a11, handle);
    order = {32'd7, 32'd7, 64'h4a11, 64'd40, 16'd3, 1'b1, 15'd0, handle};
    expected ^= image_crc(order);
    read_hash(NUM_INSTRUMENTS, 2, value);
    if (value != expected) fail($sformatf("hash with one resting order %016h, expected %016h", value, expected));
    reg_read(16'h180, word);
    if (word != 32'(NUM_INSTRUMENTS)) fail($sformatf("HASH_INSTR reads %0d", word));
    send(0, new_order(SIDE_BUY, 0, 0, 40, 3, TIF_DAY, 0, 'h4a12));
    drain();
    order[255:224] = 32'd4;
    expected = image_crc(instrument_image(0, 1, PHASE_CONTINUOUS, 40), 40) ^
        image_crc(instrument_image(0, 0, PHASE_CLOSED), 40) ^ image_crc(order);
    read_hash(0, 3, value);
    if (value != expected) fail($sformatf("hash after a partial fill %016h, expected %016h", value, expected));
    $display("note: state hash %016h at epoch 3", value);
  endtask

  task automatic test_disconnect();
    int down;
    longint unsigned drop_ns;
    down = 1 % NG;
    setup(1, 2);
    set_hold_w(300);
    for (int k = 0; k < 8; k++) send(k % NG, new_order(k % 2, k % NG, 0, k % 2 ? 20 + k : -20 - k, 5));
    wait_sent();
    repeat (400) @(posedge clk);
    scoreboard.lossy_port[down] = 1;
    drop_ns = sys.time_ns;
    link_ctl[down] <= 1'b0;
    repeat (2000) @(posedge clk);
    link_ctl[down] <= 1'b1;
    repeat (100) @(posedge clk);
    send(down, new_order(SIDE_BUY, down, 0, -3, 5));
    send(0, new_order(SIDE_SELL, 0, 0, -3, 2));
    // stamped below the marker, which is now the last accepted stamp: a TS_REGRESSION reject
    send_at(down, new_order(SIDE_BUY, down, 0, -4, 1, TIF_DAY, 0, 'h7601), drop_ns - 300);
  endtask

  covergroup admin_error_cover with function sample (logic [7:0] cause);
    admin_cause: coverpoint cause {
      bins field = {RSN_FIELD};
      bins participant = {RSN_PARTICIPANT};
      bins instrument = {RSN_INSTRUMENT};
      bins phase = {RSN_PHASE};
      bins tick = {RSN_TICK};
    }
  endgroup

  admin_error_cover admin_errors_seen = new();

  // each admin error cause in ADMIN_ERROR[7:0], read after every command
  task automatic expect_admin_error(string where);
    logic [31:0] value;
    drain();
    reg_read(REG_ADMIN_ERROR, value);
    admin_errors_seen.sample(value[7:0]);
    if (value != model.admin_error_reg) fail($sformatf("%s: ADMIN_ERROR %08h, model %08h", where, value, model.admin_error_reg));
    reg_read(REG_IRQ_STATUS, value);
    if (!value[1]) fail($sformatf("%s: IRQ_STATUS bit 1 low after an admin error", where));
  endtask

  task automatic test_admin_errors();
    setup(NUM_INSTRUMENTS >= 2 ? 2 : 1, 1);
    set_hold_w(200);
    admin(15);
    expect_admin_error("unknown op");
    admin(0);
    expect_admin_error("op 0");
    admin(ADMIN_INSTR_PHASE, NUM_INSTRUMENTS, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_admin_error("instrument out of range");
    admin(ADMIN_PART_CONFIG, 0, NUM_PARTICIPANTS, 0, 0, 0, 1);
    expect_admin_error("participant out of range");
    admin(ADMIN_PART_CANCEL, NUM_INSTRUMENTS, 0, 0, 0, 0, SCOPE_PART_INSTR);
    expect_admin_error("participant cancel in an instrument out of range");
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    expect_admin_error("refused phase step");
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 2, 1, 0);
    expect_admin_error("tick change outside closed");
    admin(ADMIN_INSTR_REF, 0, 0, 7, 0, 0, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 0, 1, 0);
    expect_admin_error("zero tick");
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 2, 0, 0);
    expect_admin_error("zero lot");
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 2, 1, 0);
    expect_admin_error("reference not a multiple of the new tick");
    admin(ADMIN_INSTR_REF, 0, 0, 8, 0, 0, 0);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 4, 1, 0);
    admin(ADMIN_INSTR_REF, 0, 0, 10, 0, 0, 0);
    expect_admin_error("reference off the tick");
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    send(0, new_order(SIDE_BUY, 0, 0, 4, 2));
  endtask

  // the disconnect marker behind a message stamped ahead of the time input takes that stamp
  task automatic test_marker_ts();
    int down;
    int early;
    int late_port;
    down = 1 % NG;
    early = 0;
    late_port = 2 % NG;
    setup(1, 1);
    set_hold_w(200);
    for (int round = 0; round < 4; round++) begin
      send(down, new_order(SIDE_BUY, down, 0, -50 - round, 3, TIF_IOC), 3000 + 200 * round);
      send(early, new_order(SIDE_SELL, early, 0, 50 + round, 2, TIF_IOC), 1500);
      wait_sent();
      scoreboard.lossy_port[down] = 1;
      link_ctl[down] <= 1'b0;
      repeat (3) @(posedge clk);
      if (late_port != down && late_port != early)
        send(late_port, new_order(SIDE_SELL, late_port, 0, 60 + round, 1, TIF_IOC), 4000 + 200 * round);
      repeat (2500) @(posedge clk);
      link_ctl[down] <= 1'b1;
      repeat (200) @(posedge clk);
    end
  endtask

  // after reset an order handle from before it names no live order
  task automatic test_reset_handle();
    logic [31:0] old[4];
    logic [31:0] fresh;
    setup(1, 1);
    set_hold_w(200);
    for (int k = 0; k < 4; k++) send(0, new_order(SIDE_SELL, 0, 0, 20 + k, 5, TIF_DAY, 0, 'h7000 + k));
    for (int k = 0; k < 4; k++) handle_by_clord('h7000 + k, old[k]);
    drain();
    $display("note: reset with %0d live orders", model.live_orders());
    reset_dut();
    setup(1, 1);
    set_hold_w(200);
    for (int k = 0; k < 4; k++) send(0, cancel_order(0, 0, old[k]));
    send(0, replace_order(0, 0, old[1], 21, 8));
    wait_sent();
    drain();
    send(0, new_order(SIDE_SELL, 0, 0, 30, 5, TIF_DAY, 0, 'h7100));
    handle_by_clord('h7100, fresh);
    send(0, cancel_order(0, 0, old[0]));
    send(1 % NG, new_order(SIDE_BUY, 1 % NG, 0, 30, 2));
    send(0, new_order(SIDE_SELL, 0, 0, 31, 5, TIF_DAY, 0, 'h7101));
    wait_sent();
    drain();
    send(0, cancel_order(0, 0, fresh));
  endtask

  // a mass cancel taken while the walker is busy must not cancel an order sequenced after it
  task automatic test_walk_busy();
    int other;
    longint unsigned ts;
    other = 1 % NG;
    setup(1, 1);
    set_hold_w(200);
    for (int k = 0; k < 40; k++) send(0, new_order(SIDE_SELL, 0, 0, 20 + k % 30, 1));
    for (int k = 0; k < 3; k++) send(other, new_order(SIDE_BUY, other, 0, -20 - k, 1));
    wait_sent();
    drain();
    for (int round = 0; round < 3; round++) begin
      ts = slot_zero_ts(1000);
      send_at(0, mass_cancel(0), ts);
      send_at(other, mass_cancel(other), ts);
      send_at(other, new_order(SIDE_BUY, other, 0, -30 - round, 1, TIF_DAY, 0, 'h7200 + round), ts);
      wait_sent();
      drain();
      for (int k = 0; k < 20; k++) send(0, new_order(SIDE_SELL, 0, 0, 20 + k, 1));
      wait_sent();
      drain();
    end
  endtask

  // the walker holds an order as its next step while the core fills and unlinks it
  task automatic test_walk_unlink();
    int other;
    int third;
    int depth;
    longint unsigned ts;
    other = 1 % NG;
    third = 2 % NG;
    depth = 120;
    setup(2, 1);
    set_hold_w(200);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < depth; k++) send(other, new_order(SIDE_SELL, other, 1, 100 + k, 1));
      for (int k = 0; k < 6; k++) send(0, new_order(SIDE_SELL, 0, 0, 50 + k, 1));
      send(0, new_order(SIDE_SELL, 0, 1, 100 + depth, 1));
      for (int k = 0; k < 6; k++) send(0, new_order(SIDE_SELL, 0, 0, 60 + k, 1));
      wait_sent();
      drain();
      ts = slot_zero_ts(1000);
      send_at(third, new_order(SIDE_BUY, third, 1, 100 + depth, depth + 1, TIF_IOC), ts - 10 - 20 * round);
      send_at(0, mass_cancel(0), ts);
      wait_sent();
      drain();
    end
  endtask

  // a later aggressor reaches the participant's newest orders before the walker, which must skip the one it filled
  task automatic test_walk_fill();
    int other;
    longint unsigned ts;
    other = 1 % NG;
    setup(2, 1);
    set_hold_w(200);
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 150; k++) send(0, new_order(SIDE_SELL, 0, 1, 100 + k, 1));
      send(0, new_order(SIDE_SELL, 0, 0, 50, 2));
      send(0, new_order(SIDE_SELL, 0, 0, 51, 2));
      send(0, new_order(SIDE_SELL, 0, 0, 52, 2));
      wait_sent();
      drain();
      // the walker has 150 older orders of instrument 1 to cancel first
      model.walk_late_instrument = 0;
      ts = slot_zero_ts(1000);
      send_at(0, mass_cancel(0), ts);
      send_at(other, new_order(SIDE_BUY, other, 0, 51, 3, TIF_IOC, 0, 'h7700 + round), ts);
      wait_sent();
      drain();
      model.walk_late_instrument = -1;
    end
  endtask

  // a home change while the participant's reports are still being produced
  task automatic test_home_move();
    int other;
    int new_home;
    int depth;
    longint unsigned taken;
    other = 1 % NG;
    new_home = 2 % NG;
    depth = 150;
    setup(2, 1);
    set_hold_w(200);
    for (int k = 0; k < depth; k++) send(0, new_order(SIDE_SELL, 0, 0, 100 + k, 1));
    for (int k = 0; k < 4; k++) send(0, new_order(SIDE_SELL, 0, 1, 100 + k, 2, TIF_DAY, 0, 'h7300 + k));
    wait_sent();
    drain();
    taken = jnl_out.records;
    send(other, new_order(SIDE_BUY, other, 0, 100 + depth, depth, TIF_IOC));
    wait_records(taken + 1);
    admin(ADMIN_PART_CONFIG, 0, 0, 0, 0, 0, (new_home << 4) | 1);
    wait_sent();
    drain();
    begin
      logic [31:0] handle;
      handle_by_clord('h7300, handle);
      send(new_home, cancel_order(0, 1, handle));
    end
    send(other, new_order(SIDE_BUY, other, 1, 103, 6));
  endtask

  // a link drop in the middle of a report, with more of the sweep's reports still buffered
  task automatic test_link_cut();
    int down;
    int aggressor;
    int reconnect_at;
    longint unsigned sweep_seq;
    down = 1 % NG;
    aggressor = 0;
    scoreboard.keep_reports = 1;
    setup(1, 1);
    set_hold_w(200);
    reports[down].ready_percent = 30;
    for (int k = 0; k < 60; k++) send(down, new_order(SIDE_SELL, down, 0, 10 + k % 5, 1));
    wait_sent();
    drain();
    send(aggressor, new_order(SIDE_BUY, aggressor, 0, 14, 60, TIF_IOC, 0, 'h7400));
    while (reports[down].taken < 70) @(posedge clk);
    while (reports[down].beat == 0) @(posedge clk);
    scoreboard.lossy_port[down] = 1;
    link_ctl[down] <= 1'b0;
    repeat (600) @(posedge clk);
    link_ctl[down] <= 1'b1;
    reconnect_at = scoreboard.all_reports.size();
    repeat (50) @(posedge clk);
    send(down, new_order(SIDE_SELL, down, 0, 20, 3, TIF_DAY, 0, 'h7401));
    wait_sent();
    repeat (300) @(posedge clk);
    send(aggressor, new_order(SIDE_BUY, aggressor, 0, 20, 2));
    wait_sent();
    drain();
    if (reports[down].cut == 0) fail("the link drop cut no report");
    sweep_seq = 0;
    foreach (scoreboard.all_reports[i])
      if (scoreboard.all_reports[i].image.clord_id == 'h7400) sweep_seq = scoreboard.all_reports[i].image.seq;
    for (int i = reconnect_at; i < scoreboard.all_reports.size(); i++)
      if (scoreboard.all_reports[i].port == down && scoreboard.all_reports[i].image.seq == sweep_seq)
        fail($sformatf("a report of seq %0d buffered before the drop arrived after the link returned", sweep_seq));
  endtask

  // late heads of two ports in one cycle leave round-robin, from the port after the last late one taken
  task automatic test_late_order();
    int low;
    int high;
    int first;
    setup(1, 1);
    set_hold_w(200);
    drain();
    model.log_ports = 1;
    for (int round = 0; round < 8; round++) begin
      low = round % (NG - 1);
      high = NG - 1 - (round % 2);
      if (high <= low) high = NG - 1;
      model.logged_port.delete();
      model.logged_late.delete();
      first = model.late_first(low, high);
      send(high, new_order(SIDE_BUY, high, 0, -40 - round, 1, TIF_IOC), -2000);
      send(low, new_order(SIDE_SELL, low, 0, 40 + round, 1, TIF_IOC), -2000);
      wait_sent();
      drain();
      if (model.logged_port.size() != 2 || !model.logged_late[0] || !model.logged_late[1])
        fail($sformatf("round %0d: expected two late records, journal shows %0d", round, model.logged_port.size()));
      else if (model.logged_port[0] != first)
        fail($sformatf("round %0d: late heads of ports %0d and %0d, last beats at cycles %0d and %0d, left port %0d first, expected %0d",
                       round, low, high, monitors[low].last_beat_cycle, monitors[high].last_beat_cycle,
                       model.logged_port[0], first));
    end
    model.log_ports = 0;
  endtask

  // snapshot, protection, instrument cancel, checkpoint and the call phases without an uncross
  task automatic test_admin_book();
    int other;
    int third;
    bit snapshots;
    snapshots = !$test$plusargs("no_snapshot");
    other = 1 % NG;
    third = 2 % NG;
    setup(2, 1);
    set_hold_w(200);
    send(0, new_order(SIDE_BUY, 0, 0, -5, 4));
    send(0, new_order(SIDE_BUY, 0, 0, -3, 6));
    send(other, new_order(SIDE_BUY, other, 0, -3, 2));
    send(other, new_order(SIDE_BUY, other, 0, -1, 3));
    send(0, new_order(SIDE_SELL, 0, 0, 4, 5));
    send(other, new_order(SIDE_SELL, other, 0, 2, 7));
    send(0, new_order(SIDE_SELL, 0, 1, 30, 5));
    send(other, new_order(SIDE_BUY, other, 1, 10, 5));
    wait_sent();
    drain();
    if (snapshots) admin(ADMIN_SNAPSHOT, 0);
    admin(ADMIN_CHECKPOINT);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 2, 0);
    drain();
    send(third, order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(third), 0, 64'h7500, 0, 20, 0, 0, 0, 0));
    send(third, order_image(MSG_NEW, SIDE_SELL, ORD_MARKET, TIF_FOK, 16'(third), 0, 64'h7501, 0, 6, 0, 0, 0, 0));
    wait_sent();
    drain();
    if (snapshots) admin(ADMIN_SNAPSHOT, 0);
    admin(ADMIN_INSTR_CANCEL, 1);
    if (snapshots) admin(ADMIN_SNAPSHOT, 1);
    drain();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_HALTED);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    drain();
    send(0, new_order(SIDE_SELL, 0, 0, 6, 2));
    send(other, new_order(SIDE_BUY, other, 0, -2, 2));
    wait_sent();
    drain();
    if (snapshots) admin(ADMIN_SNAPSHOT, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    if (snapshots) admin(ADMIN_SNAPSHOT, 0);
    drain();
    send(0, new_order(SIDE_SELL, 0, 0, 3, 2));
    send(other, new_order(SIDE_BUY, other, 0, 3, 1));
  endtask

  // an admin mass cancel of one participant in one instrument, then of all its instruments
  task automatic test_part_cancel();
    int other;
    other = 1 % NG;
    setup(2, 1);
    set_hold_w(200);
    for (int k = 0; k < 6; k++) send(0, new_order(SIDE_SELL, 0, k % 2, 10 + k, 2));
    for (int k = 0; k < 3; k++) send(other, new_order(SIDE_SELL, other, 0, 10 + k, 1));
    wait_sent();
    drain();
    admin(ADMIN_PART_CANCEL, 1, 0, 0, 0, 0, SCOPE_PART_INSTR);
    drain();
    admin(ADMIN_PART_CANCEL, 0, 0, 0, 0, 0, SCOPE_PARTICIPANT);
    drain();
    send(other, new_order(SIDE_BUY, other, 0, 20, 4));
  endtask

  `include "tb_prorata_tests.svh"

`include "tb_lme_top_auction.svh"
  `include "tb_replay_tests.svh"
`include "tb_lme_mass.svh"

  // ---------------------------------------------------------------- main

  initial begin
    // the virtual interface handles are set by their own initial blocks
    #1;
    failures = 0;
    time_base = 64'd1_000_000_000;
    max_cycles = 400_000;
    call_phases_used = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("print_limit=%d", ref_log::print_limit));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";

    model = new(NUM_GATEWAYS, NUM_INSTRUMENTS, NUM_ORDERS, NUM_LEVELS, LADDER_TICKS, NUM_PARTICIPANTS, ALLOC_MODE);
    scoreboard = new(model, NUM_GATEWAYS);
    scoreboard.trace = $test$plusargs("trace");
    begin
      scoreboard_md_view view;
      view = new(scoreboard);
      model.walks.view = view;
      model.walks.trace = scoreboard.trace;
    end
    invariants = new(model, NUM_ORDERS);
    invariants.time_priority = ALLOC_MODE == ALLOC_PRICE_TIME;
    scoreboard.invariants = invariants;
    host = new(axil);
    host.idle_pins();
    link_ctl = '1;
    foreach (drivers[p]) begin
      drivers[p] = new(gw_vif[p], sys, p);
      monitors[p] = new(gw_vif[p], sys, model, p);
      reports[p] = new(gw_vif[p], sys, scoreboard, p);
    end
    md_out = new(md, sys, scoreboard);
    jnl_out = new(jnl, sys, model, scoreboard);
    foreach (drivers[p]) begin
      automatic int q = p;
      fork
        drivers[q].run();
        monitors[q].run();
        reports[q].run();
      join_none
    end
    fork
      md_out.run();
      jnl_out.run();
    join_none

    if (test_name == "first_access") begin
      @(posedge clk);
      test_first_access();
    end else begin
      repeat (4) @(posedge clk);
      reset_dut();
      case (test_name)
        "smoke": `LME_TEST_PROCESS(test_smoke())
        "ingress_rejects": `LME_TEST_PROCESS(test_ingress_rejects())
        "pretrade_rejects": `LME_TEST_PROCESS(test_pretrade_rejects())
        "cancel_fill": `LME_TEST_PROCESS(test_cancel_fill())
        "replace_cross": `LME_TEST_PROCESS(test_replace_cross())
        "fok_exact": `LME_TEST_PROCESS(test_fok_exact())
        "prorata": `LME_TEST_PROCESS(test_prorata())
        "store_full": `LME_TEST_PROCESS(test_store_full())
        "same_ts": `LME_TEST_PROCESS(test_same_ts())
        "ref_purge": `LME_TEST_PROCESS(test_ref_purge())
        "random": `LME_TEST_PROCESS(test_random())
        "reset_mid": `LME_TEST_PROCESS(test_reset_mid())
        "latency": `LME_TEST_PROCESS(test_latency())
        "fill_sweep": `LME_TEST_PROCESS(test_fill_sweep())
        "throughput": `LME_TEST_PROCESS(test_throughput())
        "mass_rate": `LME_TEST_PROCESS(test_mass_rate())
        "hash_regs": `LME_TEST_PROCESS(test_hash_regs())
        "disconnect": `LME_TEST_PROCESS(test_disconnect())
        "marker_ts": `LME_TEST_PROCESS(test_marker_ts())
        "reset_handle": `LME_TEST_PROCESS(test_reset_handle())
        "walk_busy": `LME_TEST_PROCESS(test_walk_busy())
        "walk_unlink": `LME_TEST_PROCESS(test_walk_unlink())
        "walk_fill": `LME_TEST_PROCESS(test_walk_fill())
        "home_move": `LME_TEST_PROCESS(test_home_move())
        "link_cut": `LME_TEST_PROCESS(test_link_cut())
        "late_order": `LME_TEST_PROCESS(test_late_order())
        "admin_book": `LME_TEST_PROCESS(test_admin_book())
        "part_cancel": `LME_TEST_PROCESS(test_part_cancel())
        "admin_errors": `LME_TEST_PROCESS(test_admin_errors())
        "auction_rules": `LME_TEST_PROCESS(test_auction_rules())
        "auction_one_side": `LME_TEST_PROCESS(test_auction_one_side())
        "auction_market": `LME_TEST_PROCESS(test_auction_market())
        "auction_levels": `LME_TEST_PROCESS(test_auction_levels())
        "auction_cancel": `LME_TEST_PROCESS(test_auction_cancel())
        "auction_busy": `LME_TEST_PROCESS(test_auction_busy())
        "auction_close": `LME_TEST_PROCESS(test_auction_close())
        "auction_empty": `LME_TEST_PROCESS(test_auction_empty())
        "auction_reset": `LME_TEST_PROCESS(test_auction_reset())
        "replay": `LME_TEST_PROCESS(test_replay())
        "replay_fault": `LME_TEST_PROCESS(test_replay_fault())
        "replay_home_move": `LME_TEST_PROCESS(test_replay_home_move())
        "replay_reset": `LME_TEST_PROCESS(test_replay_reset())
        "replay_seq": `LME_TEST_PROCESS(test_replay_seq())
        "replay_cmd_full": `LME_TEST_PROCESS(test_replay_cmd_full())
        "replay_cmd_live": `LME_TEST_PROCESS(test_replay_cmd_live())
        "replay_cmd_probe": `LME_TEST_PROCESS(test_replay_cmd_probe())
        "cmd_live_hold": `LME_TEST_PROCESS(test_cmd_live_hold())
        "probe_hold": `LME_TEST_PROCESS(test_probe_hold())
        "probe_early": `LME_TEST_PROCESS(test_probe_early())
        "probe_split": `LME_TEST_PROCESS(test_probe_split())
        "probe_error": `LME_TEST_PROCESS(test_probe_error())
        "probe_alloc": `LME_TEST_PROCESS(test_probe_alloc())
        "probe_flood_replay": `LME_TEST_PROCESS(test_probe_flood_replay())
        "probe_flood_live": `LME_TEST_PROCESS(test_probe_flood_live())
        "mass_walk": `LME_TEST_PROCESS(test_mass_walk())
        "mass_alone": `LME_TEST_PROCESS(test_mass_alone(0))
        "disconnect_alone": `LME_TEST_PROCESS(test_mass_alone(1))
        "mass_instr": `LME_TEST_PROCESS(test_mass_instr())
        "mass_reuse": `LME_TEST_PROCESS(test_mass_reuse())
        "mass_chain": `LME_TEST_PROCESS(test_mass_chain())
        "iceberg": `LME_TEST_PROCESS(test_iceberg())
        "iceberg_edge": `LME_TEST_PROCESS(test_iceberg_edge())
        "stop": `LME_TEST_PROCESS(test_stop())
        "wide": `LME_TEST_PROCESS(test_wide())
        "marker_stamp": `LME_TEST_PROCESS(test_marker_stamp())
        "hold_raise": `LME_TEST_PROCESS(test_hold_raise())
        "hold_fall": `LME_TEST_PROCESS(test_hold_fall())
        "hold_bounce": `LME_TEST_PROCESS(test_hold_bounce())
        "idle_status": `LME_TEST_PROCESS(test_idle_status())
        "regbus_random": `LME_TEST_PROCESS(test_regbus_random())
        "tbl_index_pair": `LME_TEST_PROCESS(test_tbl_index_pair())
        "table_stall_live": `LME_TEST_PROCESS(test_table_stall_live())
        "table_stall_admin": `LME_TEST_PROCESS(test_table_stall_admin())
        "table_stall_replay": `LME_TEST_PROCESS(test_table_stall_replay())
        "table_stall_flip": `LME_TEST_PROCESS(test_table_stall_flip())
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end
    finish();
  end

  // fill-cost watch, placed after every other process so that those keep their random seeds
  always @(posedge clk)
    if (!sys.rst_n || !fill_watch) begin
      foreach (fill_beat[p]) begin
        fill_beat[p] = 0;
        fill_idle[p] = 0;
      end
      fill_md_beat = 0;
    end else begin
      foreach (gw_vif[p]) begin
        if (gw_vif[p].tx_valid && gw_vif[p].tx_ready && gw_vif[p].link_up) begin
          if (fill_beat[p] == 0) begin
            fill_start[p] = cycle;
            fill_unqueued[p] = fill_idle[p] >= FILL_IDLE;
          end
          fill_bits[p][64*fill_beat[p]+:64] = gw_vif[p].tx_data;
          fill_beat[p]++;
          if (gw_vif[p].tx_last || fill_beat[p] == RPT_BEATS) begin
            report_wire_t image;
            image = report_wire_t'(fill_bits[p]);
            if (image.rpt_type == RPT_FILL && !image.aggressor) begin
              fill_seen[image.seq].push_back('{event_index: image.event_index, at: cycle,
                                                price: image.price, unqueued: fill_unqueued[p]});
              fill_last[image.seq] = cycle;
            end
            output_at.push_back(cycle);
            output_seq.push_back(image.seq);
            fill_beat[p] = 0;
          end
        end
        fill_idle[p] = gw_vif[p].tx_valid ? 0 : fill_idle[p] + 1;
      end
      if (md.valid && md.ready) begin
        if (fill_md_beat == 0) begin
          output_at.push_back(cycle);
          output_seq.push_back(md.data[127:64]);
        end
        fill_md_beat = md.last ? 0 : fill_md_beat + 1;
      end
      if (cycle % 4096 == 0) fill_fold(20_000);
    end

  // The iceberg cover points from the journal, the market data and the invariant replay. This comes last,
  // so that the processes above keep their random seeds.
  longint unsigned watch_records = 0;
  initial begin
    #2;
    ice_watch = new(model, ALLOC_MODE == ALLOC_PRO_RATA);
    invariants.watch = ice_watch;
  end
  longint unsigned watch_md = 0;
  always @(negedge clk)
    if (ice_watch != null) begin
      if (jnl_out.records != watch_records) begin
        watch_records = jnl_out.records;
        ice_watch.journal(jnl_record_t'(jnl_out.bits));
      end
      if (scoreboard.md_seen != watch_md) begin
        watch_md = scoreboard.md_seen;
        ice_watch.md(md_wire_t'(md_out.bits));
      end
    end

`include "tb_lme_iceberg_tests.svh"
`include "tb_lme_iceberg_edge.svh"
`include "tb_lme_prorata_arith.svh"
`include "tb_lme_stop_tests.svh"
`include "tb_lme_wide_tests.svh"
`include "tb_lme_sequencing_tests.svh"
`include "tb_lme_idle_tests.svh"
`include "tb_lme_replay_cmd_tests.svh"
`include "tb_lme_replay_cmd_probe.svh"
`include "tb_lme_replay_probe_tests.svh"
`include "tb_lme_regbus_tests.svh"
`include "tb_lme_table_tests.svh"
`include "tb_lme_table_stall_tests.svh"

endmodule
