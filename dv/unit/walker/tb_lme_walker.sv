module tb_lme_walker
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS = 16,
    parameter int NUM_ORDERS = 4096,
    parameter int NUM_PARTICIPANTS = 16,
    parameter int NUM_CONTEXTS = 4,
    parameter int PENDING_DEPTH = 64,
    parameter int NUM_GATEWAYS = 4
);

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int CTX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;
  localparam logic [7:0] WALK_SCOPE = 8'hFF;
  // walker state read through the hierarchy
  localparam int WALKER_IDLE = 0;

  typedef enum int {
    ORD_POOL,
    ORD_HELD,
    ORD_LINKED,
    ORD_LIVE,
    ORD_ENDING,
    ORD_DROPPED
  } ord_state_e;

  typedef enum int {
    REQ_PART,
    REQ_DISCONNECT
  } req_kind_e;

  typedef struct {
    req_kind_e kind;
    int part;
    int instr;
    bit one_instr;
    int port;
    longint seq;
    longint clord;
    bit late;
    bit target[NUM_PARTICIPANTS];
    int cancelled;
    int gone;
    int issued;
    longint first_cancel;
    longint last_cancel;
    longint walk_cycles;
    longint visited;
    longint take_at;
  } req_rec_t;

  // settings
  string mode = "random";
  int msgs = 4000;
  int gap_pct = 0;
  int src_gap_pct = 30;
  int mc_pct = 3;
  int disc_pct = 1;
  int config_pct = 2;
  int cancel_pct = 10;
  int fill_pct = 3;
  int ioc_pct = 10;
  int reject_pct = 3;
  int maxdur = 3;
  int resets = 0;
  int orders_per_part = 0;
  int rate_check = 0;
  real rate_limit = 2.0;
  int beside = 1;
  int share_min = 0;

  logic clk = 1'b0;
  logic rst_n;
  logic gap_room;
  logic core_en;
  cycle_t core_cycle;

  logic in_valid;
  logic in_ready;
  core_msg_t in_msg;
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  core_msg_t start_msg;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic done_gone;
  logic link_valid;
  part_t link_part;
  logic [ORDER_W-1:0] link_index;
  seq_t link_seq;
  instr_t link_instr;
  logic drop_valid;
  logic [ORDER_W-1:0] drop_index;
  logic rpt_valid;
  report_t rpt;
  logic walk_valid;
  logic walk_ready;
  core_msg_t walk_msg;
  logic cancel_valid;
  logic cancel_ready;
  core_msg_t cancel_msg;
  logic walk_end_valid;
  logic walk_end_ready;
  report_t walk_end_rpt;
  logic [1:0] unlink_valid;
  logic [1:0][ORDER_W-1:0] unlink_index;
  logic free_valid;
  logic [ORDER_W-1:0] free_index;
  logic chain_room;
  logic disp_idle;
  logic disp_init_done;
  logic chain_init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  core_msg_t jnl_msg;
  cycle_t jnl_cycle;
  logic jnl_valid;
  logic home_wr_valid;
  part_t home_wr_part;
  port_t home_wr_port;
  logic replay_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  bit replaying;
  logic replay_on;

  always #5 clk = !clk;

  lme_core_ctl #(
      .N_ROOM(2)
  ) u_ctl (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_room       ({gap_room, chain_room}),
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
  ) u_disp (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_core_en       (core_en),
      .i_core_cycle    (core_cycle),
      .i_replay        (replay_on),
      .i_due_valid     (1'b0),
      .i_due_cycle     ('0),
      .i_valid         (in_valid),
      .o_ready         (in_ready),
      .i_msg           (in_msg),
      .o_jnl_valid     (jnl_valid),
      .o_jnl_msg       (jnl_msg),
      .o_jnl_cycle     (jnl_cycle),
      .i_jnl_room      (1'b1),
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
      .i_cancel_valid  (cancel_valid),
      .o_cancel_ready  (cancel_ready),
      .i_cancel_msg    (cancel_msg),
      .i_walk_end_valid(walk_end_valid),
      .o_walk_end_ready(walk_end_ready),
      .i_walk_end_rpt  (walk_end_rpt),
      .i_done_gone     (done_gone),
      .o_replay_hold   (replay_hold),
      .o_checkpoint    (),
      .o_idle          (disp_idle),
      .o_init_done     (disp_init_done)
  );

  lme_pchain #(
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS)
  ) u_chain (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_core_en       (core_en),
      .i_link_valid    (link_valid),
      .i_link_part     (link_part),
      .i_link_index    (link_index),
      .i_link_seq      (link_seq),
      .i_link_instr    (link_instr),
      .i_drop_valid    (drop_valid),
      .i_drop_index    (drop_index),
      .i_unlink_valid  (unlink_valid),
      .i_unlink_index  (unlink_index),
      .o_free_valid    (free_valid),
      .o_free_index    (free_index),
      .o_room          (chain_room),
      .i_walk_valid    (walk_valid),
      .o_walk_ready    (walk_ready),
      .i_walk_msg      (walk_msg),
      .o_cancel_valid  (cancel_valid),
      .i_cancel_ready  (cancel_ready),
      .o_cancel_msg    (cancel_msg),
      .o_walk_end_valid(walk_end_valid),
      .i_walk_end_ready(walk_end_ready),
      .o_walk_end_rpt  (walk_end_rpt),
      .o_init_done     (chain_init_done)
  );

  // replay: the live run's takes, dones and unlinks by core cycle, and the events both runs make
  core_msg_t journal[$];
  int journal_next;
  logic [CTX_W+1:0] done_log[longint];
  logic [2*ORDER_W+1:0] unlink_log[longint];
  string events_live[$];
  string events_replay[$];
  longint last_live_cycle;

  // order model, by index
  ord_state_e ostate[NUM_ORDERS];
  int opart[NUM_ORDERS];
  int oinstr[NUM_ORDERS];
  longint oseq[NUM_ORDERS];
  handle_t ohandle[NUM_ORDERS];
  int pool[$];
  int unlink_queue[$];
  int home[NUM_PARTICIPANTS];
  req_rec_t reqs[$];
  // every handle ever given, with its owner, for gone cancels
  int handle_part[handle_t];
  int handle_instr[handle_t];
  longint handle_seq[handle_t];

  // match stand-in
  int ctx_busy[NUM_CONTEXTS];
  longint ctx_due[NUM_CONTEXTS];
  bit ctx_gone[NUM_CONTEXTS];

  // source
  core_msg_t src_msg;
  bit src_has;
  longint seq_counter;
  bit taken;

  // counters
  int errors = 0;
  int takes = 0;
  int first_acks = 0;
  int final_acks = 0;
  int walk_cancels = 0;
  int walk_gone = 0;
  int gateway_cancels = 0;
  int disconnects = 0;
  int part_walks = 0;
  int instr_walks = 0;
  int config_takes = 0;
  int next_moves = 0;
  int cursor_moves = 0;
  int waiting_moves = 0;
  int waiting_drops = 0;
  int survivors_checked = 0;
  longint enabled_cycles = 0;
  longint walk_cycles = 0;
  longint walk_steps = 0;
  real best_rate = 0.0;
  real worst_rate = 0.0;
  int rated_walks = 0;
  longint last_span = 0;
  int last_span_cancels = 0;
  int total_resets = 0;
  int mid_walk_resets = 0;

  // directed: orders that must survive
  int keep_index[$];
  handle_t keep_handle[$];

  task automatic fail(string message);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d: %s", enabled_cycles, message);
  endtask

  function automatic void model_reset();
    pool.delete();
    unlink_queue.delete();
    reqs.delete();
    handle_part.delete();
    handle_instr.delete();
    handle_seq.delete();
    keep_index.delete();
    keep_handle.delete();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      ostate[i] = ORD_POOL;
      pool.push_back(i);
    end
    pool.shuffle();
    for (int p = 0; p < NUM_PARTICIPANTS; p++) home[p] = 0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      ctx_busy[c] = 0;
      ctx_gone[c] = 0;
    end
    src_has = 0;
    seq_counter = 0;
  endfunction

  // message builders; the sequence number is given when the message reaches the input
  // the walker's share of the dispatcher's entry: walker cancels since the last take
  int share_count = 0;
  int share_yields = 0;
  int share_firsts = 0;

  function automatic bit book_work(core_msg_t m);
    if (m.reason != RSN_NONE) return 1'b0;
    if (m.kind == KIND_GATEWAY) return m.msg_type inside {MSG_NEW, MSG_CANCEL, MSG_REPLACE};
    if (m.kind == KIND_ADMIN)
      return m.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE,
                                ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT};
    return 1'b0;
  endfunction

  function automatic core_msg_t msg_new(int part, int instr, bit reject);
    core_msg_t m = '0;
    int index;
    m.kind = KIND_GATEWAY;
    m.msg_type = MSG_NEW;
    m.participant = part_t'(part);
    m.instrument = instr_t'(instr);
    m.qty = 100;
    m.clord_id = clord_t'($urandom());
    index = pool.pop_front();
    ostate[index] = ORD_HELD;
    m.handle_valid = 1'b1;
    m.handle = handle_t'(index);
    if (reject) m.reason = RSN_PHASE;
    return m;
  endfunction

  function automatic core_msg_t msg_mass(int part, int instr, bit one_instr, bit admin);
    core_msg_t m = '0;
    m.participant = part_t'(part);
    m.clord_id = clord_t'($urandom());
    m.port = port_t'(home[part]);
    if (one_instr) begin
      m.instrument = instr_t'(instr);
      m.scope = 8'd1;
    end
    if (admin) begin
      m.kind = KIND_ADMIN;
      m.admin_op = ADMIN_PART_CANCEL;
      m.port = '0;
      m.clord_id = '0;
    end else begin
      m.kind = KIND_GATEWAY;
      m.msg_type = MSG_MASS_CANCEL;
    end
    return m;
  endfunction

  function automatic core_msg_t msg_disconnect(int port);
    core_msg_t m = '0;
    m.kind = KIND_DISCONNECT;
    m.port = port_t'(port);
    return m;
  endfunction

  function automatic core_msg_t msg_config(int part, int port);
    core_msg_t m = '0;
    m.kind = KIND_ADMIN;
    m.admin_op = ADMIN_PART_CONFIG;
    m.participant = part_t'(part);
    m.scope = {4'(port), 4'b0001};
    return m;
  endfunction

  function automatic core_msg_t msg_cancel(int index);
    core_msg_t m = '0;
    m.kind = KIND_GATEWAY;
    m.msg_type = MSG_CANCEL;
    m.participant = part_t'(opart[index]);
    m.instrument = instr_t'(oinstr[index]);
    m.handle = ohandle[index];
    return m;
  endfunction

  function automatic int pick_open_order();
    for (int tries = 0; tries < 16; tries++) begin
      int index = $urandom_range(NUM_ORDERS - 1);
      if (ostate[index] inside {ORD_LINKED, ORD_LIVE}) return index;
    end
    return -1;
  endfunction

  // random traffic
  function automatic core_msg_t random_msg();
    int pick = $urandom_range(99);
    int part = $urandom_range(NUM_PARTICIPANTS - 1);
    int instr = $urandom_range(NUM_INSTRUMENTS - 1);
    int index;
    if (pick < mc_pct) return msg_mass(part, instr, $urandom_range(1), $urandom_range(3) == 0);
    pick -= mc_pct;
    if (pick < disc_pct) return msg_disconnect($urandom_range(NUM_GATEWAYS - 1));
    pick -= disc_pct;
    if (pick < config_pct) return msg_config(part, $urandom_range(NUM_GATEWAYS - 1));
    pick -= config_pct;
    if (pick < cancel_pct) begin
      index = pick_open_order();
      if (index >= 0) return msg_cancel(index);
    end
    if (pool.size() < 8) return msg_mass(part, instr, 1'b0, 1'b0);
    return msg_new(part, instr, $urandom_range(99) < reject_pct);
  endfunction

  // the take: the model follows the message in sequence order
  task automatic on_take();
    core_msg_t m = in_msg;
    int index;
    req_rec_t r;
    takes++;
    if (m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW) begin
      index = int'(m.handle[ORDER_W-1:0]);
      if (m.reason == RSN_NONE) begin
        ostate[index] = ORD_LINKED;
        opart[index] = int'(m.participant);
        oinstr[index] = int'(m.instrument);
        oseq[index] = longint'(m.seq);
        ohandle[index] = m.handle;
        handle_part[m.handle] = opart[index];
        handle_instr[m.handle] = oinstr[index];
        handle_seq[m.handle] = oseq[index];
        if (!link_valid || 32'(link_index) != index || link_instr !== m.instrument)
          fail("link of a new order");
      end else begin
        ostate[index] = ORD_DROPPED;
        if (!drop_valid) fail("drop of a rejected order");
      end
    end
    if (m.kind == KIND_GATEWAY && m.msg_type == MSG_CANCEL) gateway_cancels++;
    if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_PART_CONFIG) begin
      home[m.participant] = int'(m.scope[7:4]);
      config_takes++;
    end
    if (m.kind == KIND_DISCONNECT || (m.kind == KIND_GATEWAY && m.msg_type == MSG_MASS_CANCEL)
        || (m.kind == KIND_ADMIN && m.admin_op == ADMIN_PART_CANCEL)) begin
      r.kind = (m.kind == KIND_DISCONNECT) ? REQ_DISCONNECT : REQ_PART;
      r.part = int'(m.participant);
      r.instr = int'(m.instrument);
      r.one_instr = m.scope == 8'd1;
      r.port = int'(m.port);
      r.seq = longint'(m.seq);
      r.clord = longint'(m.clord_id);
      r.late = m.late;
      for (int p = 0; p < NUM_PARTICIPANTS; p++) begin
        r.target[p] = (r.kind == REQ_DISCONNECT) ? (home[p] == r.port) : (p == r.part);
      end
      r.cancelled = 0;
      r.gone = 0;
      r.issued = 0;
      r.first_cancel = -1;
      r.last_cancel = -1;
      r.walk_cycles = 0;
      r.visited = 0;
      r.take_at = enabled_cycles;
      reqs.push_back(r);
      if (r.kind == REQ_DISCONNECT) disconnects++;
      else if (r.one_instr) instr_walks++;
      else part_walks++;
      // first acknowledgement at the take
      if (!rpt_valid || rpt.rpt_type != RPT_MASS_ACK || rpt.done || rpt.qty != 0
          || rpt.seq != m.seq) begin
        fail($sformatf("first acknowledgement of %0d", m.seq));
      end
      first_acks++;
    end
  endtask

  // the match stand-in applies a message when it starts
  task automatic on_start();
    core_msg_t m = start_msg;
    int c = int'(start_ctx);
    int index = int'(m.handle[ORDER_W-1:0]);
    bit hit;
    if (ctx_busy[c]) fail("start on a busy context");
    ctx_busy[c] = 1;
    ctx_gone[c] = 0;
    ctx_due[c]  = enabled_cycles + $urandom_range(1, maxdur);
    if (m.kind != KIND_GATEWAY) return;
    hit = ostate[index] inside {ORD_LINKED, ORD_LIVE} && ohandle[index] == m.handle
        && opart[index] == int'(m.participant) && oinstr[index] == int'(m.instrument);
    case (m.msg_type)
      MSG_NEW: begin
        if (ostate[index] != ORD_LINKED) fail($sformatf("new order %0d started twice", index));
        if ($urandom_range(99) < ioc_pct) begin
          ostate[index] = ORD_ENDING;
          unlink_queue.push_back(index);
        end else begin
          ostate[index] = ORD_LIVE;
        end
      end
      MSG_CANCEL: begin
        if (m.scope == WALK_SCOPE) begin
          check_walk_cancel(m, hit);
          ctx_gone[c] = !hit;
        end
        if (hit) begin
          if (ostate[index] == ORD_LINKED) fail("cancel of an order its new has not reached");
          ostate[index] = ORD_ENDING;
          unlink_queue.push_back(index);
        end
      end
      default: ;
    endcase
  endtask

  task automatic check_walk_cancel(core_msg_t m, bit hit);
    int part;
    int instr;
    longint order_seq;
    if (reqs.size() == 0) begin
      fail("walker cancel without a request");
      return;
    end
    if (longint'(m.seq) != reqs[0].seq) fail("walker cancel carries another request's number");
    if (!handle_part.exists(m.handle)) begin
      fail($sformatf("walker cancel of handle %0h never given", m.handle));
      return;
    end
    part = handle_part[m.handle];
    instr = handle_instr[m.handle];
    order_seq = handle_seq[m.handle];
    if (part != int'(m.participant) || instr != int'(m.instrument))
      fail("walker cancel fields differ from the order");
    if (!reqs[0].target[part]) fail($sformatf("walker cancel of participant %0d not walked", part));
    if (reqs[0].one_instr && instr != reqs[0].instr) fail("walker cancel outside the instrument");
    if (order_seq > reqs[0].seq)
      fail($sformatf(
           "walker cancel of order %0d sequenced after request %0d", order_seq, reqs[0].seq));
    foreach (keep_handle[k]) begin
      if (keep_handle[k] == m.handle) fail("walker cancel of an order that must survive");
    end
    if (hit) begin
      reqs[0].cancelled++;
      walk_cancels++;
    end else begin
      reqs[0].gone++;
      walk_gone++;
    end
  endtask

  // closing acknowledgement: every older order of the walked set has ended
  task automatic on_final_ack();
    req_rec_t r;
    real rate;
    real walk_rate;
    if (reqs.size() == 0) begin
      fail("closing acknowledgement without a request");
      return;
    end
    r = reqs.pop_front();
    final_acks++;
    last_span = enabled_cycles - r.take_at;
    last_span_cancels = r.cancelled;
    if (rpt.seq != seq_t'(r.seq) || !rpt.done || rpt.qty != qty_t'(r.cancelled)
        || rpt.event_index != 1 || rpt.late != r.late || rpt.rpt_type != RPT_MASS_ACK
        || rpt.route_by_port != (r.kind == REQ_DISCONNECT) || rpt.port != port_t'(r.port)) begin
      fail($sformatf(
           "closing acknowledgement of %0d: seq %0d qty %0d done %0d, expected qty %0d",
           r.seq,
           rpt.seq,
           rpt.qty,
           rpt.done,
           r.cancelled
           ));
    end
    if (r.kind == REQ_DISCONNECT) begin
      if (rpt.participant != 0 || rpt.instrument != 0 || rpt.clord_id != 0)
        fail("disconnect acknowledgement fields");
    end else if (int'(rpt.participant) != r.part || rpt.clord_id != clord_t'(r.clord)) begin
      fail("mass cancel acknowledgement fields");
    end
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (ostate[i] inside {ORD_LINKED, ORD_LIVE} && oseq[i] < r.seq && r.target[opart[i]]
          && (!r.one_instr || oinstr[i] == r.instr)) begin
        fail($sformatf(
             "order %0d of participant %0d, number %0d, survived request %0d",
             i,
             opart[i],
             oseq[i],
             r.seq
             ));
        break;
      end
    end
    // rate of a long walk: cycles the walker spent in its chains for each order it reached, and
    // core cycles between its first and last cancel for each cancel at the dispatcher
    if (r.issued >= 200 && r.last_cancel > r.first_cancel) begin
      rate = real'(r.last_cancel - r.first_cancel) / real'(r.issued - 1);
      walk_rate = real'(r.walk_cycles) / real'(r.visited);
      rated_walks++;
      if (rated_walks == 1 || walk_rate < best_rate) best_rate = walk_rate;
      if (rated_walks == 1 || walk_rate > worst_rate) worst_rate = walk_rate;
      $display(
          "walk of %0d orders, %0d cancels: %0.4f cycles an order, %0.4f core cycles a cancel, %0d cycles between the acks",
          r.visited, r.issued, walk_rate, rate, last_span);
    end
  endtask

  task automatic log_event(string text);
    string line;
    line = $sformatf("%0d %s", core_cycle, text);
    if (replaying) events_replay.push_back(line);
    else events_live.push_back(line);
  endtask

  // events by core cycle, for the replay comparison
  always @(posedge clk) begin
    if (rst_n && core_en) begin
      if (in_valid && in_ready) log_event($sformatf("take %0d", in_msg.seq));
      if (cancel_valid && cancel_ready)
        log_event(
            $sformatf(
            "cancel %0h %0d %0d", cancel_msg.handle, cancel_msg.instrument, cancel_msg.participant
            ));
      if (rpt_valid)
        log_event($sformatf("rpt %0d %0d %0d %0d", rpt.rpt_type, rpt.seq, rpt.qty, rpt.done));
      if (start_valid)
        log_event($sformatf("start %0d %0d %0h", start_ctx, start_msg.seq, start_msg.handle));
      if (walk_end_valid && walk_end_ready) log_event("end");
      if (link_valid) log_event($sformatf("link %0d", link_index));
      if (!replaying) begin
        if (in_valid && in_ready) begin
          core_msg_t record;
          record = in_msg;
          record.replay_cycle = core_cycle;
          journal.push_back(record);
        end
        if (done_valid) done_log[longint'(core_cycle)] = {done_gone, 1'b1, done_ctx};
        if (unlink_valid != '0) begin
          unlink_log[longint'(core_cycle)] = {unlink_valid, unlink_index};
        end
        last_live_cycle = longint'(core_cycle);
      end
    end
  end

  // monitor
  always @(posedge clk) begin
    taken = 1'b0;
    if (replaying) begin
      if (rst_n && core_en && in_valid && in_ready) taken = 1'b1;
    end else if (rst_n && core_en && disp_init_done && chain_init_done) begin
      enabled_cycles++;
      if (rpt_valid && rpt.rpt_type == RPT_MASS_ACK && rpt.done) on_final_ack();
      // two walker cancels, then a take goes ahead; a take with book work never passes a
      // waiting cancel before that
      if (in_valid && in_ready && cancel_valid && cancel_ready)
        fail("a take and a walker cancel in one cycle");
      if (in_valid && in_ready && cancel_valid && share_count < 2 && book_work(in_msg))
        fail($sformatf("a take went ahead of a waiting walker cancel after %0d cancels", share_count
             ));
      if (cancel_valid && cancel_ready && in_valid && book_work(in_msg) && share_count == 2)
        fail("a walker cancel went ahead of a take after two walker cancels");
      if (in_valid && in_ready && cancel_valid && share_count == 2) share_yields++;
      if (cancel_valid && cancel_ready && in_valid && book_work(in_msg) && share_count < 2)
        share_firsts++;
      if (in_valid && in_ready) share_count = 0;
      else if (cancel_valid && cancel_ready && share_count < 2) share_count++;
      if (in_valid && in_ready) begin
        taken = 1'b1;
        on_take();
      end
      if (cancel_valid && cancel_ready) begin
        if (reqs.size() == 0) begin
          fail("walker cancel with nothing requested");
        end else begin
          if (reqs[0].first_cancel < 0) reqs[0].first_cancel = enabled_cycles;
          reqs[0].last_cancel = enabled_cycles;
          reqs[0].issued++;
        end
      end
      if (done_valid) begin
        ctx_busy[done_ctx] = 0;
      end
      if (start_valid) on_start();
    end
    if (!rst_n) share_count = 0;
    if (rst_n && u_chain.advance) begin
      if (u_chain.u_walker.walking_r) begin
        walk_cycles++;
        if (u_chain.u_walker.decide) walk_steps++;
        if (reqs.size() > 0) begin
          reqs[0].walk_cycles++;
          if (u_chain.u_walker.decide || u_chain.u_walker.cur_unlinked) reqs[0].visited++;
        end
        if (u_chain.u_walker.decide && u_chain.u_walker.next_unlinked) next_moves++;
        if (u_chain.u_walker.cur_unlinked) cursor_moves++;
      end
      // the next participant's head ends while it waits for the cursor
      if (u_chain.u_walker.slot_head_unlinked) begin
        if (u_chain.u_walker.slot_emptied) waiting_drops++;
        else waiting_moves++;
      end
    end
    if (rst_n && free_valid && !replaying) begin
      if (!(ostate[free_index] inside {ORD_ENDING, ORD_DROPPED}))
        fail($sformatf("free of %0d in state %0d", free_index, ostate[free_index]));
      ostate[free_index] = ORD_POOL;
      pool.push_back(int'(free_index));
    end
  end

  // drivers for the edge ahead
  task automatic drive_replay();
    longint cycle = longint'(core_cycle);
    gap_room = $urandom_range(99) >= gap_pct;
    if (taken) journal_next++;
    in_valid = journal_next < journal.size();
    in_msg = in_valid ? journal[journal_next] : '0;
    replay_on = in_valid;
    done_valid = 1'b0;
    done_ctx = '0;
    done_gone = 1'b0;
    unlink_valid = '0;
    unlink_index = '0;
    if (core_en && done_log.exists(cycle)) begin
      {done_gone, done_valid, done_ctx} = done_log[cycle];
    end
    if (core_en && unlink_log.exists(cycle)) begin
      {unlink_valid, unlink_index} = unlink_log[cycle];
    end
  endtask

  // the live run's journal, dones and unlinks again from reset, with other enable gaps
  task automatic run_replay();
    int mismatches = 0;
    rst_n = 1'b0;
    replaying = 1;
    journal_next = 0;
    in_valid = 1'b0;
    done_valid = 1'b0;
    unlink_valid = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (journal_next < journal.size() || longint'(core_cycle) <= last_live_cycle + 200) begin
      @(negedge clk);
      drive_replay();
    end
    if (events_live.size() != events_replay.size()) begin
      fail($sformatf(
           "replay made %0d events, the live run %0d", events_replay.size(), events_live.size()));
    end
    for (int i = 0; i < events_live.size() && i < events_replay.size(); i++) begin
      if (events_live[i] != events_replay[i]) begin
        mismatches++;
        if (mismatches <= 3)
          fail($sformatf("replay event %0d: %s, live %s", i, events_replay[i], events_live[i]));
      end
    end
    $display("replay: %0d takes, %0d events compared", journal.size(), events_live.size());
  endtask

  task automatic drive(bit allow_new);
    int pick;
    gap_room = $urandom_range(99) >= gap_pct;
    // source
    if (taken) src_has = 0;
    if (!src_has && allow_new && $urandom_range(99) >= src_gap_pct && pool.size() > 0) begin
      src_msg = random_msg();
      src_has = 1;
      seq_counter++;
      src_msg.seq = seq_t'(seq_counter);
      if (src_msg.kind == KIND_GATEWAY && src_msg.msg_type == MSG_NEW) begin
        src_msg.handle = make_handle(ORDER_W, src_msg.handle, src_msg.seq[31:0]);
      end
    end
    in_valid = src_has;
    in_msg = src_msg;
    // match: the lowest context whose time is up finishes
    done_valid = 1'b0;
    done_ctx = '0;
    done_gone = 1'b0;
    pick = -1;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_busy[c] && ctx_due[c] <= enabled_cycles) pick = c;
    end
    if (core_en && pick >= 0) begin
      done_valid = 1'b1;
      done_ctx   = CTX_W'(pick);
      done_gone  = ctx_gone[pick];
    end
    // orders that end: up to two unlinks a cycle, and now and then a fill by other traffic
    unlink_valid = '0;
    unlink_index = '0;
    if (core_en && rst_n) begin
      if ($urandom_range(999) < fill_pct * 10) begin
        int index = pick_open_order();
        if (index >= 0 && ostate[index] == ORD_LIVE && !(index inside {keep_index})) begin
          ostate[index] = ORD_ENDING;
          unlink_queue.push_back(index);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (unlink_queue.size() > 0 && $urandom_range(3) != 0) begin
          unlink_valid[k] = 1'b1;
          unlink_index[k] = ORDER_W'(unlink_queue.pop_front());
        end
      end
    end
  endtask

  // one message through the input, waiting for its take
  task automatic send(core_msg_t m);
    while (src_has) begin
      @(negedge clk);
      drive(1'b0);
    end
    src_msg = m;
    seq_counter++;
    src_msg.seq = seq_t'(seq_counter);
    if (m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW) begin
      src_msg.handle = make_handle(ORDER_W, m.handle, src_msg.seq[31:0]);
    end
    src_has = 1;
    do begin
      @(negedge clk);
      drive(1'b0);
    end while (src_has);
  endtask

  task automatic idle_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      drive(1'b0);
    end
  endtask

  function automatic bit quiet();
    return !src_has && reqs.size() == 0 && unlink_queue.size() == 0 && disp_idle && !walk_end_valid;
  endfunction

  task automatic settle();
    int n = 0;
    int spent = 0;
    while (n < 40) begin
      @(negedge clk);
      drive(1'b0);
      n = quiet() ? n + 1 : 0;
      spent++;
      if (spent > 400000) begin
        fail("requests never completed");
        return;
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    in_valid = 1'b0;
    done_valid = 1'b0;
    unlink_valid = '0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    total_resets++;
    while (!(disp_init_done && chain_init_done)) begin
      @(negedge clk);
      drive(1'b0);
    end
  endtask

  // rests orders for one participant, spread over the instruments
  task automatic rest_orders(int part, int count);
    for (int k = 0; k < count && pool.size() >= 8; k++) begin
      send(msg_new(part, k % NUM_INSTRUMENTS, 1'b0));
    end
  endtask

  // counterexample: a request taken while the walker is busy, then a new order of its
  // participant, which must survive
  task automatic case_busy();
    int keep;
    int saved_fill = fill_pct;
    int saved_ioc = ioc_pct;
    fill_pct = 0;
    ioc_pct  = 0;
    rest_orders(1, 400);
    rest_orders(2, 3);
    settle();
    send(msg_mass(1, 0, 1'b0, 1'b0));
    send(msg_mass(2, 0, 1'b0, 1'b0));
    send(msg_mass(3, 0, 1'b0, 1'b0));
    keep = pool[0];
    send(msg_new(2, 5, 1'b0));
    keep_index.push_back(keep);
    keep_handle.push_back(ohandle[keep]);
    send(msg_new(3, 6, 1'b0));
    if (int'(u_chain.u_walker.state_r) == WALKER_IDLE)
      fail("walker idle before the second request");
    settle();
    if (ostate[keep] != ORD_LIVE || ohandle[keep] != keep_handle[0])
      fail("the new order taken after a waiting mass cancel was cancelled");
    else survivors_checked++;
    fill_pct = saved_fill;
    ioc_pct  = saved_ioc;
  endtask

  function automatic void end_order(int index);
    if (index >= 0 && ostate[index] == ORD_LIVE) begin
      ostate[index] = ORD_ENDING;
      unlink_queue.push_back(index);
    end
  endfunction

  function automatic int oldest_order(int part);
    int index = -1;
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (ostate[i] == ORD_LIVE && opart[i] == part && (index < 0 || oseq[i] < oseq[index]))
        index = i;
    end
    return index;
  endfunction

  // counterexample: an order ends while the walker steps onto it; the delay of the end after
  // the request sweeps across the walker's read and step cycles, and in the first sixteen rounds
  // order 1 ends as the request is offered, so that its unlink meets the walker's first step
  task automatic case_unlink_next();
    int saved_fill = fill_pct;
    int saved_ioc = ioc_pct;
    int orders[$];
    fill_pct = 0;
    ioc_pct  = 0;
    for (int delay = 0; delay < 64; delay++) begin
      int late = delay - 16;
      orders.delete();
      for (int k = 0; k < 6; k++) begin
        orders.push_back(pool[0]);
        send(msg_new(4, k, 1'b0));
      end
      settle();
      if (late < 0) end_order(orders[1]);
      send(msg_mass(4, 0, 1'b0, 1'b0));
      idle_cycles(late < 0 ? delay % 4 : late / 8);
      // end orders 1 to 3 one after another
      for (int k = (late < 0) ? 2 : 1; k <= 3; k++) begin
        end_order(orders[k]);
        idle_cycles(late < 0 ? delay / 4 % 3 : late % 8 / 3);
      end
      settle();
    end
    fill_pct = saved_fill;
    ioc_pct  = saved_ioc;
  endtask

  // disconnect over several participants, with homes moved before and after the marker
  task automatic case_disconnect();
    send(msg_config(5, 2));
    send(msg_config(6, 2));
    send(msg_config(7, 2));
    send(msg_config(8, 1));
    rest_orders(5, 50);
    rest_orders(6, 1);
    rest_orders(8, 40);
    rest_orders(7, 30);
    send(msg_mass(9, 0, 1'b0, 1'b0));
    rest_orders(9, 30);
    send(msg_disconnect(2));
    // while participant 5 is walked, the only order of participant 6 ends as it waits for the
    // cursor, and then the oldest order of participant 7, which waits next
    idle_cycles(16);
    end_order(oldest_order(6));
    idle_cycles(24);
    end_order(oldest_order(7));
    // moved onto the port after the marker: participant 8 keeps its orders
    send(msg_config(8, 2));
    rest_orders(5, 5);
    settle();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (ostate[i] == ORD_LIVE && opart[i] == 8) begin
        survivors_checked++;
        break;
      end
    end
    if (survivors_checked == 0) fail("participant moved after the marker lost its orders");
    send(msg_disconnect(2));
    settle();
  endtask

  // a long walk of one participant with its own new orders, fills and other traffic alongside
  task automatic case_long_walk(int count);
    int saved_mc = mc_pct;
    int saved_disc = disc_pct;
    int saved_config = config_pct;
    mc_pct = 0;
    disc_pct = 0;
    config_pct = 0;
    rest_orders(10, count);
    settle();
    send(msg_mass(10, 0, 1'b0, 1'b0));
    for (int k = 0; k < count / 2 && beside; k++) begin
      if (pool.size() < 16) break;
      if ($urandom_range(3) == 0) begin
        send(msg_new(10, $urandom_range(NUM_INSTRUMENTS - 1), 1'b0));
      end else begin
        send(random_msg());
      end
    end
    settle();
    mc_pct = saved_mc;
    disc_pct = saved_disc;
    config_pct = saved_config;
  endtask

  // a disconnect of four participants, with one without orders among them, against a participant
  // mass cancel of as many orders; between its acks the disconnect may take longer only by the
  // scan up to its first participant
  task automatic case_overlap(int count);
    int walked[4] = '{6, 7, 9, 10};
    longint part_span;
    int part_count;
    int saved_fill = fill_pct;
    int saved_ioc = ioc_pct;
    fill_pct = 0;
    ioc_pct  = 0;
    rest_orders(3, 4 * count);
    settle();
    send(msg_mass(3, 0, 1'b0, 1'b0));
    settle();
    part_span  = last_span;
    part_count = last_span_cancels;
    foreach (walked[k]) send(msg_config(walked[k], 3));
    send(msg_config(8, 3));
    for (int k = 0; k < 4 * count && pool.size() >= 8; k++) begin
      send(msg_new(walked[k%4], k % NUM_INSTRUMENTS, 1'b0));
    end
    settle();
    send(msg_disconnect(3));
    settle();
    $display(
        "overlap: mass cancel of %0d orders in %0d cycles, disconnect of %0d orders in %0d cycles",
        part_count, part_span, last_span_cancels, last_span);
    if (last_span_cancels != part_count || part_count == 0)
      fail($sformatf(
           "the disconnect cancelled %0d orders, the mass cancel %0d", last_span_cancels, part_count
           ));
    // the scan reaches the first pair with a participant on the port one pair a cycle after pair 0
    if (last_span > part_span + walked[0] / 2)
      fail(
          "the disconnect took longer than a mass cancel of as many orders and its scan to the first");
    fill_pct = saved_fill;
    ioc_pct  = saved_ioc;
  endtask

  initial begin
    int reset_at;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("msgs=%d", msgs));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("src_gap_pct=%d", src_gap_pct));
    void'($value$plusargs("mc_pct=%d", mc_pct));
    void'($value$plusargs("disc_pct=%d", disc_pct));
    void'($value$plusargs("config_pct=%d", config_pct));
    void'($value$plusargs("cancel_pct=%d", cancel_pct));
    void'($value$plusargs("fill_pct=%d", fill_pct));
    void'($value$plusargs("ioc_pct=%d", ioc_pct));
    void'($value$plusargs("maxdur=%d", maxdur));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("orders_per_part=%d", orders_per_part));
    void'($value$plusargs("rate_check=%d", rate_check));
    void'($value$plusargs("rate_limit=%f", rate_limit));
    void'($value$plusargs("beside=%d", beside));
    void'($value$plusargs("share_min=%d", share_min));

    rst_n = 1'b0;
    replaying = 0;
    replay_on = 1'b0;
    gap_room = 1'b1;
    in_valid = 1'b0;
    done_valid = 1'b0;
    done_gone = 1'b0;
    unlink_valid = '0;
    unlink_index = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!(disp_init_done && chain_init_done)) begin
      @(negedge clk);
      drive(1'b0);
    end

    case (mode)
      "busy": case_busy();
      "unlink_next": case_unlink_next();
      "disconnect": case_disconnect();
      "long": case_long_walk(orders_per_part);
      "overlap": case_overlap(orders_per_part);
      default: begin
        reset_at = (resets > 0) ? $urandom_range(msgs / 4, 3 * msgs / 4) : -1;
        for (int t = 0; t < msgs; t++) begin
          @(negedge clk);
          if (t == reset_at) begin
            // the reset falls in the middle of a walk
            for (int w = 0; w < 100000 && !u_chain.u_walker.walking_r; w++) begin
              drive(1'b1);
              @(negedge clk);
            end
            if (u_chain.u_walker.walking_r) begin
              mid_walk_resets++;
              $display("reset in mid-walk with %0d requests pending", reqs.size());
            end
            do_reset();
            continue;
          end
          drive(1'b1);
          if (orders_per_part > 0 && t % 1000 == 0) begin
            rest_orders($urandom_range(NUM_PARTICIPANTS - 1), orders_per_part);
            send(msg_mass($urandom_range(NUM_PARTICIPANTS - 1), 0, 1'b0, 1'b0));
          end
        end
      end
    endcase
    settle();
    if (mode == "replay") begin
      repeat (200) begin
        @(negedge clk);
        drive(1'b0);
      end
      run_replay();
    end

    $display("takes %0d, requests: %0d participant, %0d one instrument, %0d disconnect, %0d home",
             takes, part_walks, instr_walks, disconnects, config_takes);
    $display("acks %0d first %0d closing, walker cancels %0d, gone %0d, gateway cancels %0d",
             first_acks, final_acks, walk_cancels, walk_gone, gateway_cancels);
    $display("walker: %0d steps in %0d cycles, cursor moves %0d, step-target moves %0d, resets %0d",
             walk_steps, walk_cycles, cursor_moves, next_moves, total_resets);
    $display("walker: waiting heads moved %0d, waiting participants emptied %0d", waiting_moves,
             waiting_drops);
    if (rated_walks > 0)
      $display(
          "rate over %0d long walks: best %0.4f, worst %0.4f cycles an order",
          rated_walks,
          best_rate,
          worst_rate
      );
    if (first_acks != final_acks + 0 && total_resets == 0) fail("a request was never closed");
    if (mode == "unlink_next" && (next_moves == 0 || cursor_moves == 0))
      fail("the unlink never met the walker's cursor or step");
    if (mode == "busy" && survivors_checked == 0) fail("survivor not checked");
    if (mode == "disconnect" && (waiting_moves == 0 || waiting_drops == 0))
      fail("no order of a waiting participant ended while it waited");
    $display(
        "cover: %0d takes went ahead of a waiting walker cancel, %0d walker cancels ahead of a take",
        share_yields, share_firsts);
    if (rate_check && (rated_walks == 0 || worst_rate > rate_limit))
      fail($sformatf("walk slower than %0.2f cycles an order", rate_limit));
    if (share_yields < share_min || share_firsts < share_min)
      fail($sformatf("the walker's share was exercised fewer than %0d times each way", share_min));
    if (walk_cancels == 0) fail("no walker cancel");
    if (resets > 0 && mid_walk_resets == 0) fail("no reset fell in a walk");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (4_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog after 4,000,000 cycles");
    $fatal(1);
  end

endmodule
