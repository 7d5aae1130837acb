module tb_lme_dispatch
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS  = 64,
    parameter int NUM_ORDERS       = 1024,
    parameter int NUM_PARTICIPANTS = 16,
    parameter int NUM_CONTEXTS     = 4,
    parameter int PENDING_DEPTH    = 32
);

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int CTX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;
  localparam int BIND_SLACK = 2 * NUM_CONTEXTS + 8;
  localparam int STALL_LIMIT = 6;

  typedef struct {
    core_msg_t msg;
    longint    taken;
  } pending_t;

  // settings, from plusargs
  int msgs = 3000;
  int instr_used = 12;
  int hot_pct = 40;
  int maxdur = 12;
  int long_pct = 0;
  int longdur = 300;
  int gap_pct = 20;
  int src_gap_pct = 30;
  int jnl_pct = 10;
  int barrier_pct = 1;
  int book_pct = 75;
  int do_replay = 1;
  int expect_full = 0;

  logic clk = 1'b0;
  logic rst_n;
  logic replay;
  logic replay_end;
  logic gap_room;
  logic core_en;
  cycle_t core_cycle;
  logic in_valid;
  logic in_ready;
  core_msg_t in_msg;
  logic jnl_valid;
  logic checkpoint;
  core_msg_t jnl_msg;
  cycle_t jnl_cycle;
  logic jnl_room;
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  core_msg_t start_msg;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic link_valid;
  part_t link_part;
  logic [ORDER_W-1:0] link_index;
  seq_t link_seq;
  logic drop_valid;
  logic [ORDER_W-1:0] drop_index;
  logic rpt_valid;
  report_t rpt;
  logic home_wr_valid;
  part_t home_wr_part;
  port_t home_wr_port;
  logic replay_hold;
  instr_t link_instr;
  logic walk_valid;
  logic walk_ready;
  core_msg_t walk_msg;
  logic cancel_ready;
  logic walk_end_valid;
  logic walk_end_ready;
  // walker stand-in: requests end after a delay drawn from their sequence number, in core
  // cycles, so replay repeats every take
  longint walk_due[$];
  logic idle;
  logic init_done;

  always #5 clk = !clk;

  lme_core_ctl #(
      .N_ROOM(1)
  ) u_ctl (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_room       (gap_room),
      .i_replay_hold(replay_hold),
      .o_core_en    (core_en),
      .o_core_cycle (core_cycle)
  );

  lme_dispatch #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .PENDING_DEPTH   (PENDING_DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_core_en       (core_en),
      .i_core_cycle    (core_cycle),
      .i_replay        (replay && !replay_end),
      .i_due_valid     (1'b0),
      .i_due_cycle     ('0),
      .i_valid         (in_valid),
      .o_ready         (in_ready),
      .i_msg           (in_msg),
      .o_jnl_valid     (jnl_valid),
      .o_jnl_msg       (jnl_msg),
      .o_jnl_cycle     (jnl_cycle),
      .i_jnl_room      (jnl_room),
      .o_start_valid   (start_valid),
      .o_start_ctx     (start_ctx),
      .o_start_msg     (start_msg),
      .i_done_valid    (done_valid),
      .i_done_ctx      (done_ctx),
      .o_link_valid    (link_valid),
      .o_link_part     (link_part),
      .o_link_index    (link_index),
      .o_link_seq      (link_seq),
      .o_link_instr    (link_instr),
      .o_drop_valid    (drop_valid),
      .o_drop_index    (drop_index),
      .o_rpt_valid     (rpt_valid),
      .o_rpt           (rpt),
      .o_home_wr_valid (home_wr_valid),
      .o_home_wr_part  (home_wr_part),
      .o_home_wr_port  (home_wr_port),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk_msg      (walk_msg),
      .i_cancel_valid  (1'b0),
      .o_cancel_ready  (cancel_ready),
      .i_cancel_msg    ('0),
      .i_walk_end_valid(walk_end_valid),
      .o_walk_end_ready(walk_end_ready),
      .i_walk_end_rpt  ('0),
      .i_done_gone     (1'b0),
      .o_replay_hold   (replay_hold),
      .o_checkpoint    (checkpoint),
      .o_idle          (idle),
      .o_init_done     (init_done)
  );

  // source
  core_msg_t src[$];
  int src_next;
  bit taken;

  // model state
  pending_t pend[NUM_INSTRUMENTS][$];
  int inflight_instr[NUM_CONTEXTS];
  longint due[NUM_CONTEXTS];
  bit bound[NUM_INSTRUMENTS];
  longint deadline[NUM_INSTRUMENTS];
  int duration[longint];
  int outstanding;
  longint enabled_cycles;
  longint seq_counter = 0;
  int stall_run;
  string events[$];
  string live_events[$];
  core_msg_t journal[$];
  int errors = 0;

  // coverage
  int buffer_full = 0;
  int binds_waiting = 0;
  int ctx_reused = 0;
  int max_busy = 0;
  int max_outstanding = 0;
  int reports = 0;
  int link_count = 0;
  int drop_count = 0;
  int barriers = 0;
  int stop_links = 0;
  int stop_starts = 0;
  int last_ctx_instr[NUM_CONTEXTS];
  longint min_latency = -1;

  task automatic fail(string message);
    errors++;
    if (errors <= 12) begin
      $display("ERROR %s cycle %0d: %s", replay ? "replay" : "live", core_cycle, message);
    end
  endtask

  // expected behaviour of a message at the take
  function automatic bit is_book(core_msg_t m);
    if (m.reason != RSN_NONE) return 1'b0;
    if (m.kind == KIND_GATEWAY) return m.msg_type inside {MSG_NEW, MSG_CANCEL, MSG_REPLACE};
    if (m.kind == KIND_ADMIN) begin
      return m.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_PHASE,
                                ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT};
    end
    return 1'b0;
  endfunction

  function automatic bit is_barrier(core_msg_t m);
    return m.reason == RSN_NONE && m.kind == KIND_ADMIN && m.admin_op == ADMIN_CHECKPOINT;
  endfunction

  function automatic bit is_home_write(core_msg_t m);
    return m.reason == RSN_NONE && m.kind == KIND_ADMIN && m.admin_op == ADMIN_PART_CONFIG;
  endfunction

  function automatic bit is_stop_type(core_msg_t m);
    return m.ord_type inside {ORD_STOP, ORD_STOP_LIMIT};
  endfunction

  // every accepted new order with a handle, a stop type as much as a limit order
  function automatic bit is_link(core_msg_t m);
    return m.reason == RSN_NONE && m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW
        && m.handle_valid;
  endfunction

  function automatic bit expect_report(core_msg_t m, output report_t r);
    r = '0;
    r.port = m.port;
    r.late = m.late;
    r.seq = m.seq;
    if (m.kind == KIND_DISCONNECT) begin
      r.route_by_port = 1'b1;
      r.rpt_type = RPT_MASS_ACK;
      return 1'b1;
    end
    r.participant = m.participant;
    r.instrument = m.instrument;
    r.clord_id = m.clord_id;
    if (m.reason == RSN_NONE && ((m.kind == KIND_GATEWAY && m.msg_type == MSG_MASS_CANCEL)
        || (m.kind == KIND_ADMIN && m.admin_op == ADMIN_PART_CANCEL))) begin
      r.rpt_type = RPT_MASS_ACK;
      return 1'b1;
    end
    if (m.kind == KIND_REJECT || (m.kind == KIND_GATEWAY && m.reason != RSN_NONE)) begin
      r.route_by_port = m.kind == KIND_REJECT;
      r.rpt_type = RPT_REJECT;
      r.reason = m.reason;
      r.side = m.side;
      r.done = m.msg_type == MSG_NEW;
      r.handle = m.handle;
      r.price = m.price;
      r.qty = m.qty;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the fields a context receives; the journal-only times stay behind, and so do the hash
  // delta and reference shift of an order and the trigger and its position of an admin command
  function automatic core_msg_t start_view(core_msg_t m);
    core_msg_t v = m;
    v.timestamp = '0;
    v.release_time = '0;
    v.replay_cycle = '0;
    if (m.kind == KIND_ADMIN) begin
      v.trigger = '0;
      v.trigger_pos = '0;
    end else begin
      v.hash_delta = '0;
      v.ref_shift = '0;
    end
    return v;
  endfunction

  // random messages
  function automatic core_msg_t make_msg();
    core_msg_t m;
    int pick;
    m = '0;
    seq_counter++;
    m.seq = seq_t'(seq_counter);
    m.late = 1'($urandom_range(7) == 0);
    m.port = port_t'($urandom());
    m.side = side_e'($urandom_range(1));
    m.ord_type = ord_type_e'($urandom_range(3));
    m.tif = tif_e'($urandom_range(2));
    m.participant = part_t'($urandom_range(NUM_PARTICIPANTS - 1));
    if ($urandom_range(99) < hot_pct) begin
      m.instrument = instr_t'($urandom_range((instr_used + 3) / 4 - 1));
    end else begin
      m.instrument = instr_t'($urandom_range(instr_used - 1));
    end
    m.clord_id = {$urandom(), $urandom()};
    m.price = {$urandom(), $urandom()};
    m.qty = $urandom_range(1, 1000);
    m.display = ($urandom_range(3) == 0) ? qty_t'($urandom_range(1, 999)) : '0;
    // a stop type carries its trigger and its ladder place, and no display quantity
    if (is_stop_type(m)) begin
      m.display = '0;
      m.trigger = {$urandom(), $urandom()};
      m.trigger_pos = pos_t'($urandom());
      m.trigger_cidx = pos_t'($urandom());
    end
    m.stp_group = stp_group_t'($urandom_range(3));
    m.timestamp = {$urandom(), $urandom()};
    m.release_time = m.timestamp + $urandom_range(10000);
    m.phase = phase_e'($urandom_range(4));
    m.pos = pos_t'($urandom());
    m.cidx = pos_t'($urandom());
    m.protect_ticks = $urandom();
    m.min_alloc = $urandom();
    m.stp_mode = stp_mode_e'($urandom_range(2));
    m.home = port_t'($urandom());
    m.ref_shift = (POS_W + 1)'($urandom());
    m.hash_delta = {$urandom(), $urandom()};
    m.call_price = {$urandom(), $urandom()};
    pick = $urandom_range(99);
    if (pick < barrier_pct) begin
      m.kind = KIND_ADMIN;
      m.admin_op = $urandom_range(1) ? ADMIN_CHECKPOINT : ADMIN_PART_CONFIG;
      m.scope = 8'($urandom());
    end else if (pick < book_pct) begin
      // order messages, mostly accepted
      m.kind = KIND_GATEWAY;
      pick = $urandom_range(99);
      m.msg_type = (pick < 60) ? MSG_NEW : (pick < 85) ? MSG_CANCEL : MSG_REPLACE;
      if ($urandom_range(99) < 12) m.reason = reason_e'($urandom_range(16, 23));
      if (m.msg_type == MSG_NEW) begin
        m.handle_valid = 1'($urandom_range(9) != 0);
        if (m.reason == RSN_NONE && !m.handle_valid) m.reason = RSN_STORE_FULL;
        if (m.handle_valid) m.handle = make_handle(ORDER_W, $urandom(), m.seq[31:0]);
      end else begin
        m.handle = $urandom();
      end
    end else if (pick < book_pct + 8) begin
      m.kind = KIND_REJECT;
      m.reason = reason_e'($urandom_range(1, 9));
      m.msg_type = msg_type_e'($urandom_range(0, 5));
      m.handle = $urandom();
    end else if (pick < book_pct + 12) begin
      m.kind = KIND_GATEWAY;
      m.msg_type = MSG_MASS_CANCEL;
      m.scope = 8'($urandom_range(1));
      if ($urandom_range(9) == 0) m.reason = RSN_PHASE;
    end else if (pick < book_pct + 14) begin
      m.kind = KIND_DISCONNECT;
    end else begin
      m.kind = KIND_ADMIN;
      m.admin_op = admin_op_e'($urandom_range(1, 10));
      if (m.admin_op inside {ADMIN_CHECKPOINT, ADMIN_PART_CONFIG}) m.admin_op = ADMIN_SNAPSHOT;
      if ($urandom_range(9) == 0) m.reason = RSN_ADMIN;
      m.scope = 8'($urandom());
      m.price = {$urandom(), $urandom()};
    end
    return m;
  endfunction

  function automatic string report_text(report_t r);
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h %0d %h",
        r.route_by_port,
        r.port,
        r.rpt_type,
        r.reason,
        r.side,
        r.late,
        r.done,
        r.participant,
        r.instrument,
        r.seq,
        r.clord_id,
        r.handle,
        r.price,
        r.qty
    );
  endfunction

  function automatic int busy_instruments();
    int count = 0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      if (bound[i]) count++;
    end
    return count;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      pend[i].delete();
      bound[i] = 1'b0;
      deadline[i] = -1;
    end
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      inflight_instr[c] = -1;
      last_ctx_instr[c] = -1;
    end
    outstanding = 0;
    enabled_cycles = 0;
    stall_run = 0;
    events.delete();
  endfunction

  // take checks
  task automatic check_take();
    core_msg_t m = in_msg;
    report_t expected;
    bit want_report;
    int instr = int'(m.instrument);
    if (!jnl_valid || jnl_msg !== m || jnl_cycle !== core_cycle)
      fail("journal tap differs from the take");
    if (replay && m.replay_cycle != core_cycle)
      fail($sformatf("replay record %0d taken off its cycle", m.seq));
    if (!replay && !jnl_room) fail("take without journal room");
    if (!replay) journal.push_back(m);
    events.push_back($sformatf("%0d take %0d", core_cycle, m.seq));
    // chain
    if (link_valid != is_link(m)) fail($sformatf("link of %0d is %0d", m.seq, link_valid));
    if (link_valid && (link_part !== m.participant || 32'(link_index) != 32'(m.handle[ORDER_W-1:0])
        || link_seq !== m.seq)) begin
      fail("link fields");
    end
    if (drop_valid != (m.handle_valid && !is_link(m)))
      fail($sformatf("drop of %0d is %0d", m.seq, drop_valid));
    if (drop_valid && 32'(drop_index) != 32'(m.handle[ORDER_W-1:0])) fail("drop index");
    if (link_valid) begin
      link_count++;
      if (is_stop_type(m)) stop_links++;
      events.push_back($sformatf("%0d link %0d %0d %0d", core_cycle, link_part, link_index, link_seq
                       ));
    end
    if (drop_valid) begin
      drop_count++;
      events.push_back($sformatf("%0d drop %0d", core_cycle, drop_index));
    end
    // report
    want_report = expect_report(m, expected);
    if (rpt_valid != want_report) begin
      fail($sformatf("report of %0d is %0d, expected %0d", m.seq, rpt_valid, want_report));
    end else if (rpt_valid && rpt !== expected) begin
      fail($sformatf(
           "report of %0d: %s, expected %s", m.seq, report_text(rpt), report_text(expected)));
    end
    if (rpt_valid) begin
      reports++;
      events.push_back($sformatf("%0d rpt %s", core_cycle, report_text(rpt)));
    end
    // home gateway
    if (home_wr_valid != is_home_write(m)) fail("home write");
    if (home_wr_valid && (home_wr_part !== m.participant || home_wr_port !== m.scope[7:4])) begin
      fail("home write fields");
    end
    if (home_wr_valid)
      events.push_back($sformatf("%0d home %0d %0d", core_cycle, home_wr_part, home_wr_port));
    if (checkpoint != is_barrier(m)) fail("checkpoint at the take");
    // barrier: every earlier message has finished
    if (is_barrier(m)) begin
      barriers++;
      if (outstanding != 0 || busy_instruments() != 0)
        fail($sformatf("barrier %0d passed work in flight", m.seq));
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (inflight_instr[c] >= 0) fail("barrier passed a running context");
      end
    end
    if (is_book(m)) begin
      pending_t p;
      p.msg   = m;
      p.taken = enabled_cycles;
      pend[instr].push_back(p);
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > PENDING_DEPTH + 2) fail("more messages held than the buffer has entries");
    end
  endtask

  task automatic check_done();
    int c = int'(done_ctx);
    int instr = inflight_instr[c];
    if (instr < 0) begin
      fail($sformatf("done for idle context %0d", c));
      return;
    end
    inflight_instr[c] = -1;
    events.push_back($sformatf("%0d done %0d", core_cycle, c));
    // the context keeps its instrument when a message for it was taken by now
    bound[instr] = pend[instr].size() > 0;
  endtask

  task automatic check_start();
    int c = int'(start_ctx);
    int instr = int'(start_msg.instrument);
    pending_t p;
    if (instr >= NUM_INSTRUMENTS || pend[instr].size() == 0) begin
      fail($sformatf("start of %0d, instrument %0d has nothing pending", start_msg.seq, instr));
      return;
    end
    p = pend[instr].pop_front();
    outstanding--;
    if (p.msg.kind == KIND_GATEWAY && is_stop_type(p.msg) && p.msg.trigger != '0) stop_starts++;
    if (start_msg !== start_view(p.msg)) begin
      fail($sformatf("start of %0d, expected %0d of instrument %0d", start_msg.seq, p.msg.seq, instr
           ));
    end
    if (inflight_instr[c] >= 0) fail($sformatf("start on busy context %0d", c));
    for (int d = 0; d < NUM_CONTEXTS; d++) begin
      if (inflight_instr[d] == instr) fail($sformatf("instrument %0d started twice", instr));
    end
    if (p.taken >= enabled_cycles) fail("start in the take cycle");
    if (min_latency < 0 || enabled_cycles - p.taken < min_latency) begin
      min_latency = enabled_cycles - p.taken;
    end
    // a new binding must not pass an older waiting instrument for long
    if (!bound[instr]) begin
      for (int j = 0; j < NUM_INSTRUMENTS; j++) begin
        if (j != instr && !bound[j] && pend[j].size() > 0 && pend[j][0].taken < p.taken
            && deadline[j] < 0) begin
          deadline[j] = enabled_cycles + BIND_SLACK;
        end
      end
      deadline[instr] = -1;
      bound[instr] = 1'b1;
    end
    if (last_ctx_instr[c] >= 0 && last_ctx_instr[c] != instr) ctx_reused++;
    last_ctx_instr[c] = instr;
    inflight_instr[c] = instr;
    if (!duration.exists(p.msg.seq)) begin
      duration[p.msg.seq] = ($urandom_range(99) < long_pct) ? $urandom_range(longdur / 2, longdur) :
          $urandom_range(1, maxdur);
    end
    due[c] = longint'(core_cycle) + duration[p.msg.seq];
    events.push_back($sformatf("%0d start %0d %0d", core_cycle, c, start_msg.seq));
  endtask

  // monitor
  always @(posedge clk) begin
    taken = 1'b0;
    if (rst_n && core_en && init_done) begin
      enabled_cycles++;
      if (in_valid && in_ready) begin
        taken = 1'b1;
        check_take();
      end else if (jnl_valid || link_valid || drop_valid || rpt_valid || home_wr_valid || checkpoint)
          begin
        fail("take outputs without a take");
      end
      if (u_dut.bind_exec_r) binds_waiting++;
      if (walk_valid) begin
        if (!(walk_msg.kind == KIND_DISCONNECT || (walk_msg.reason == RSN_NONE
              && (walk_msg.msg_type == MSG_MASS_CANCEL && walk_msg.kind == KIND_GATEWAY
              || walk_msg.kind == KIND_ADMIN && walk_msg.admin_op inside
              {ADMIN_PART_CANCEL, ADMIN_PART_CONFIG})))) begin
          fail($sformatf("walker request for %0d", walk_msg.seq));
        end
        if (!(in_valid && in_ready) || walk_msg !== in_msg) fail("walker request without its take");
        walk_due.push_back(longint'(core_cycle) + longint'(walk_msg.seq % 7) * 3);
      end
      if (walk_end_valid && walk_end_ready) void'(walk_due.pop_front());
      if (link_valid && link_instr !== in_msg.instrument) fail("link instrument");
      if (done_valid) check_done();
      if (start_valid) check_start();
      // stopped taking while the buffer has room
      if (!replay && in_valid && !in_ready && jnl_room && is_book(
              in_msg
          ) && !is_barrier(
              in_msg
          ) && outstanding < PENDING_DEPTH - 1) begin
        stall_run++;
        if (stall_run > STALL_LIMIT)
          fail($sformatf("take refused with %0d of %0d entries held", outstanding, PENDING_DEPTH));
      end else begin
        stall_run = 0;
      end
      if (!replay && in_valid && !in_ready && is_book(
              in_msg
          ) && outstanding >= PENDING_DEPTH - 1) begin
        buffer_full++;
      end
      for (int j = 0; j < NUM_INSTRUMENTS; j++) begin
        if (deadline[j] >= 0 && !bound[j] && enabled_cycles > deadline[j]) begin
          fail($sformatf("instrument %0d waited behind a younger instrument", j));
          deadline[j] = -1;
        end
      end
      if (busy_instruments() > NUM_CONTEXTS) fail("more instruments bound than contexts");
      if (busy_instruments() > max_busy) max_busy = busy_instruments();
    end else if (rst_n && !core_en) begin
      if (in_ready) fail("ready while stopped");
    end
  end

  // drivers, for the edge ahead; the enable and the core cycle are registers, so they are known here
  task automatic drive();
    int pick_ctx;
    walk_ready = walk_due.size() < 4;
    walk_end_valid = walk_due.size() > 0 && walk_due[0] <= longint'(core_cycle);
    gap_room = $urandom_range(99) >= gap_pct;
    jnl_room = $urandom_range(99) >= jnl_pct;
    if (!in_valid || taken) begin
      in_valid = 1'b0;
      if (src_next < src.size() && $urandom_range(99) >= src_gap_pct) begin
        in_valid = 1'b1;
        in_msg   = src[src_next];
        src_next++;
      end
    end
    // match: the lowest context whose time is up finishes
    done_valid = 1'b0;
    done_ctx   = '0;
    pick_ctx   = -1;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (inflight_instr[c] >= 0 && due[c] <= longint'(core_cycle)) pick_ctx = c;
    end
    if (core_en && pick_ctx >= 0) begin
      done_valid = 1'b1;
      done_ctx   = CTX_W'(pick_ctx);
    end
  endtask

  task automatic run_phase(bit replay_mode);
    longint quiet;
    rst_n = 1'b0;
    replay = replay_mode;
    replay_end = 1'b0;
    in_valid = 1'b0;
    in_msg = '0;
    done_valid = 1'b0;
    done_ctx = '0;
    walk_due.delete();
    walk_ready = 1'b1;
    walk_end_valid = 1'b0;
    gap_room = 1'b1;
    jnl_room = 1'b1;
    src_next = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    quiet = 0;
    while (quiet < 50) begin
      @(negedge clk);
      drive();
      // the journal has ended, so replay mode is left and the core finishes what it holds
      if (replay && src_next >= src.size() && !in_valid) replay_end = 1'b1;
      if (src_next >= src.size() && !in_valid && outstanding == 0 && busy_instruments() == 0 && idle) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (inflight_instr[c] >= 0) fail("context still running at the end");
    end
  endtask

  int watchdog = 0;

  initial begin
    wait (watchdog > 0);
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog);
    $fatal(1);
  end

  initial begin
    void'($value$plusargs("msgs=%d", msgs));
    void'($value$plusargs("instr_used=%d", instr_used));
    void'($value$plusargs("hot_pct=%d", hot_pct));
    void'($value$plusargs("maxdur=%d", maxdur));
    void'($value$plusargs("long_pct=%d", long_pct));
    void'($value$plusargs("longdur=%d", longdur));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("src_gap_pct=%d", src_gap_pct));
    void'($value$plusargs("jnl_pct=%d", jnl_pct));
    void'($value$plusargs("barrier_pct=%d", barrier_pct));
    void'($value$plusargs("book_pct=%d", book_pct));
    void'($value$plusargs("replay=%d", do_replay));
    void'($value$plusargs("expect_full=%d", expect_full));
    if (instr_used > NUM_INSTRUMENTS) instr_used = NUM_INSTRUMENTS;
    watchdog = msgs * (20 + maxdur + long_pct * longdur / 10) + 20 * NUM_INSTRUMENTS + 50000;

    for (int i = 0; i < msgs; i++) begin
      src.push_back(make_msg());
    end

    // live run
    run_phase(1'b0);
    live_events = events;
    $display("live: %0d events, %0d reports, %0d links, %0d drops, %0d barriers",
             live_events.size(), reports, link_count, drop_count, barriers);
    $display("live: buffer full in %0d cycles, most held %0d, most busy instruments %0d,",
             buffer_full, max_outstanding, max_busy);
    $display("live: %0d contexts reused for another instrument, %0d waiting instruments bound",
             ctx_reused, binds_waiting);
    $display("live: take to start at least %0d core cycles", min_latency);
    $display("live: %0d stop types linked, %0d started with their trigger", stop_links, stop_starts);
    if (book_pct > 0 && msgs >= 1000 && (stop_links == 0 || stop_starts == 0)) begin
      fail("no stop type linked, or none carried its trigger through the buffer");
    end
    if (min_latency != 3) fail("take to start is not three core cycles on an idle context");
    if (journal.size() != msgs) fail($sformatf("%0d of %0d messages taken", journal.size(), msgs));
    if (max_busy < NUM_CONTEXTS && instr_used > NUM_CONTEXTS) fail("never every context busy");
    if (instr_used > 1 && ctx_reused == 0) fail("no context reused");
    if (instr_used > NUM_CONTEXTS && binds_waiting == 0) fail("no waiting instrument was bound");
    if (expect_full != 0 && buffer_full == 0) fail("the pending buffer never filled");

    // replay of the journal, each record at its core cycle
    if (do_replay != 0) begin
      src = journal;
      run_phase_replay();
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // the records carry the core cycle of their live take
  task automatic run_phase_replay();
    int index = 0;
    foreach (live_events[i]) begin
      cycle_t cycle;
      longint unsigned seq;
      string word;
      if ($sscanf(live_events[i], "%d %s %d", cycle, word, seq) == 3 && word == "take") begin
        if (src[index].seq != seq_t'(seq)) fail("journal and events disagree");
        src[index].replay_cycle = cycle;
        index++;
      end
    end
    run_phase(1'b1);
    if (events.size() != live_events.size()) begin
      fail($sformatf("replay gave %0d events, live %0d", events.size(), live_events.size()));
    end
    foreach (live_events[i]) begin
      if (i < events.size() && events[i] != live_events[i]) begin
        fail($sformatf("replay event %0d '%s', live '%s'", i, events[i], live_events[i]));
        break;
      end
    end
    $display("replay: %0d events compared", events.size());
  endtask

endmodule
