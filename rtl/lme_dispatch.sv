module lme_dispatch
  import lme_pkg::*;
  import lme_dispatch_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS  = 64,
    parameter  int NUM_ORDERS       = 1024,
    parameter  int NUM_PARTICIPANTS = 16,
    parameter  int NUM_CONTEXTS     = 8,
    parameter  int PENDING_DEPTH    = 256,
    parameter  int WALK_REQ_DEPTH   = 8,
    localparam int ORDER_W          = $clog2(NUM_ORDERS),
    localparam int CTX_W            = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_core_en,
    input  cycle_t                      i_core_cycle,
    input  logic                        i_replay,
    input  logic                        i_due_valid,
    input  logic      [JNL_CYCLE_W-1:0] i_due_cycle,
    input  logic                        i_valid,
    output logic                        o_ready,
    input  core_msg_t                   i_msg,
    output logic                        o_jnl_valid,
    output core_msg_t                   o_jnl_msg,
    output cycle_t                      o_jnl_cycle,
    input  logic                        i_jnl_room,
    output logic                        o_start_valid,
    output logic      [      CTX_W-1:0] o_start_ctx,
    output core_msg_t                   o_start_msg,
    input  logic                        i_done_valid,
    input  logic      [      CTX_W-1:0] i_done_ctx,
    output logic                        o_link_valid,
    output part_t                       o_link_part,
    output logic      [    ORDER_W-1:0] o_link_index,
    output seq_t                        o_link_seq,
    output instr_t                      o_link_instr,
    output logic                        o_drop_valid,
    output logic      [    ORDER_W-1:0] o_drop_index,
    output logic                        o_rpt_valid,
    output report_t                     o_rpt,
    output logic                        o_home_wr_valid,
    output part_t                       o_home_wr_part,
    output port_t                       o_home_wr_port,
    output logic                        o_walk_valid,
    input  logic                        i_walk_ready,
    output core_msg_t                   o_walk_msg,
    input  logic                        i_cancel_valid,
    output logic                        o_cancel_ready,
    input  core_msg_t                   i_cancel_msg,
    input  logic                        i_walk_end_valid,
    output logic                        o_walk_end_ready,
    input  report_t                     i_walk_end_rpt,
    input  logic                        i_done_gone,
    output logic                        o_replay_hold,
    output logic                        o_checkpoint,
    output logic                        o_idle,
    output logic                        o_init_done
);

  localparam int INSTR_IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int PEND_W = $clog2(PENDING_DEPTH);
  localparam int PEND_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int RING_COUNT_W = $clog2(PENDING_DEPTH + 2);
  localparam int WALK_OUT_W = $clog2(PENDING_DEPTH + NUM_CONTEXTS + 2);
  // requests from their take to their end: the walker's queue and the one it runs
  localparam int WALK_REQ_W = $clog2(WALK_REQ_DEPTH + 2);
  localparam int WALK_SHARE = 2;
  localparam int WALK_RUN_W = $clog2(WALK_SHARE + 1);

  typedef enum logic [1:0] {
    CTX_FREE = 2'd0,
    CTX_HELD = 2'd1,
    CTX_RUN  = 2'd2
  } ctx_state_e;

  // queue of an instrument that waits for a context
  typedef struct packed {
    logic              valid;
    logic [PEND_W-1:0] head;
    logic [PEND_W-1:0] tail;
  } instr_rec_t;

  localparam int INSTR_REC_W = $bits(instr_rec_t);
  localparam int PEND_REC_W = $bits(pend_rec_t);

  // init sweep of the instrument records
  logic init_done_r;

  // message decode
  logic accepted;
  logic order_msg;
  logic admin_book;
  logic book;
  logic barrier;
  logic link;
  logic drop;
  logic reject_report;
  logic mass_ack;
  logic disconnect_ack;
  logic home_write;
  // the home write takes only the home port of the scope
  /* verilator lint_off UNUSEDSIGNAL */
  part_config_t part_config;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_due;
  logic due_ahead;
  logic take_ok;
  logic take;
  logic take_book;

  // mass-cancel walker: requests, its cancels and the closing acknowledgement
  logic walk_req;
  logic cancel_room;
  logic cancel_first;
  logic take_first;
  logic [WALK_RUN_W-1:0] walk_run_r;
  logic cancel_ok;
  logic cancel_take;
  logic end_ok;
  logic end_report;
  logic [NUM_CONTEXTS-1:0] ctx_walk_r;
  logic start_walk;
  logic done_walk;
  logic [WALK_OUT_W-1:0] walk_out_r;
  logic [WALK_REQ_W-1:0] walk_reqs_r;
  qty_t gone_r;
  core_msg_t route_msg;

  // route stage
  logic route_valid_r;
  pend_rec_t route_rec_r;
  logic [INSTR_IDX_W-1:0] route_instr_r;
  logic [NUM_CONTEXTS-1:0] route_match;
  logic route_bound;
  logic [CTX_W-1:0] route_ctx;
  logic route_append_ctx;
  logic route_append_wait;
  logic route_bind;
  logic route_new_wait;

  // bind of the oldest waiting instrument
  logic bind_issue;
  logic bind_exec_r;
  logic [INSTR_IDX_W-1:0] bind_instr_r;

  // instrument records
  logic instr_rd;
  logic [INSTR_IDX_W-1:0] instr_rd_index;
  logic [INSTR_REC_W-1:0] instr_rdata;
  instr_rec_t instr_rec;
  logic instr_wr;
  logic [INSTR_IDX_W-1:0] instr_wr_index;
  instr_rec_t instr_wr_rec;
  logic [INSTR_IDX_W-1:0] exec_index;

  // entry allocation
  logic [PEND_COUNT_W-1:0] fresh_r;
  logic fresh_left;
  logic alloc;
  logic alloc_from_ring;
  logic [PEND_W-1:0] alloc_entry;
  logic free_ring_valid;
  logic [PEND_W-1:0] free_ring_data;
  logic [RING_COUNT_W-1:0] free_ring_count;
  logic [PEND_COUNT_W:0] free_total;
  logic pend_room;

  // waiting instruments
  logic wait_valid;
  logic [INSTR_IDX_W-1:0] wait_data;
  logic [RING_COUNT_W-1:0] wait_count;

  // contexts
  ctx_state_e ctx_state_r[NUM_CONTEXTS];
  logic [INSTR_IDX_W-1:0] ctx_instr_r[NUM_CONTEXTS];
  logic [PEND_W-1:0] ctx_head_r[NUM_CONTEXTS];
  logic [PEND_W-1:0] ctx_tail_r[NUM_CONTEXTS];
  logic [NUM_CONTEXTS-1:0] ctx_queued_r;
  logic [NUM_CONTEXTS-1:0] ctx_free;
  logic [NUM_CONTEXTS-1:0] ctx_ready;
  logic [NUM_CONTEXTS-1:0] ctx_grant;
  logic [CTX_W-1:0] free_ctx;
  logic free_found;
  logic [CTX_W-1:0] pop_ctx;
  logic pop;
  logic pop_last;
  logic [PEND_W-1:0] pop_entry;
  logic load_valid_r;
  logic [CTX_W-1:0] load_ctx_r;
  logic start_valid_r;
  logic [CTX_W-1:0] start_ctx_r;

  // pending buffer rams
  logic next_wr;
  logic [PEND_W-1:0] next_wr_addr;
  logic [PEND_W-1:0] next_rdata;
  logic [PEND_REC_W-1:0] msg_rdata;
  logic msg_hold;

  // message decode
  always_comb begin
    accepted = i_msg.reason == RSN_NONE;
    order_msg = (i_msg.kind == KIND_GATEWAY)
        && (i_msg.msg_type inside {MSG_NEW, MSG_CANCEL, MSG_REPLACE});
    admin_book = (i_msg.kind == KIND_ADMIN)
        && (i_msg.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_PHASE,
                                   ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT});
    book = accepted && (order_msg || admin_book);
    barrier = accepted && (i_msg.kind == KIND_ADMIN) && (i_msg.admin_op == ADMIN_CHECKPOINT);
    home_write = accepted && (i_msg.kind == KIND_ADMIN) && (i_msg.admin_op == ADMIN_PART_CONFIG);
    link = accepted && (i_msg.kind == KIND_GATEWAY) && (i_msg.msg_type == MSG_NEW)
        && i_msg.handle_valid;
    drop = i_msg.handle_valid && !link;
    reject_report = (i_msg.kind == KIND_REJECT) || ((i_msg.kind == KIND_GATEWAY) && !accepted);
    mass_ack = accepted && (((i_msg.kind == KIND_GATEWAY) && (i_msg.msg_type == MSG_MASS_CANCEL))
        || ((i_msg.kind == KIND_ADMIN) && (i_msg.admin_op == ADMIN_PART_CANCEL)));
    disconnect_ack = i_msg.kind == KIND_DISCONNECT;
    walk_req = mass_ack || disconnect_ack || home_write;
    replay_due = i_msg.replay_cycle == i_core_cycle;
  end

  // take
  // in replay a record goes in exactly at its journaled core cycle and the journal room is not
  // asked, so the take repeats whatever the journal output does
  // the walker's closing acknowledgement goes ahead of the take, and so does a walker cancel
  // unless the walker has had its share
  assign take_ok = i_core_en && init_done_r && !bind_issue && !cancel_first && !end_report
      && (!book || (pend_room && !msg_hold)) && (!barrier || o_idle)
      && (!walk_req || i_walk_ready) && (i_replay ? replay_due : i_jnl_room);
  assign o_ready = take_ok;
  assign take = i_valid && take_ok;
  assign take_book = take && book;

  // a taken record lets the core advance only once the next one is known; while the next
  // record is still on its way, the core runs up to the cycle before its own
  assign due_ahead = i_due_valid && ((i_core_cycle + cycle_t'(i_core_en)) < cycle_t'(i_due_cycle));
  assign o_replay_hold = i_replay && (take || !(i_valid || due_ahead));

  // a checkpoint starts its epoch at the take, with every context idle
  assign o_checkpoint = take && barrier;

  // journal tap
  assign o_jnl_valid = take;
  assign o_jnl_msg = i_msg;
  assign o_jnl_cycle = i_core_cycle;

  // participant chain
  assign o_link_valid = take && link;
  assign o_link_part = i_msg.participant;
  assign o_link_index = i_msg.handle[ORDER_W-1:0];
  assign o_link_seq = i_msg.seq;
  assign o_link_instr = i_msg.instrument;
  assign o_drop_valid = take && drop;
  assign o_drop_index = i_msg.handle[ORDER_W-1:0];

  // home gateway
  assign o_home_wr_valid = take && home_write;
  assign o_home_wr_part = i_msg.participant;
  assign part_config = part_config_t'(i_msg.scope);
  assign o_home_wr_port = part_config.home;

  // reports at the take: rejects, and the first acknowledgement of a mass cancel or disconnect
  always_comb begin
    o_rpt = '0;
    o_rpt.route_by_port = (i_msg.kind == KIND_REJECT) || disconnect_ack;
    o_rpt.port = i_msg.port;
    o_rpt.late = i_msg.late;
    o_rpt.seq = i_msg.seq;
    if (disconnect_ack) begin
      o_rpt.rpt_type = RPT_MASS_ACK;
    end else if (mass_ack) begin
      o_rpt.rpt_type = RPT_MASS_ACK;
      o_rpt.participant = i_msg.participant;
      o_rpt.instrument = i_msg.instrument;
      o_rpt.clord_id = i_msg.clord_id;
    end else begin
      o_rpt.rpt_type = RPT_REJECT;
      o_rpt.reason = i_msg.reason;
      o_rpt.side = i_msg.side;
      // an ingress reject is judged on the four bits of its type the journal keeps, so that
      // replay repeats it
      o_rpt.done = i_msg.msg_type[3:0] == 4'(MSG_NEW);
      o_rpt.participant = i_msg.participant;
      o_rpt.instrument = i_msg.instrument;
      o_rpt.clord_id = i_msg.clord_id;
      o_rpt.handle = i_msg.handle;
      o_rpt.price = i_msg.price;
      o_rpt.qty = i_msg.qty;
    end
    if (end_report) begin
      o_rpt = i_walk_end_rpt;
      o_rpt.qty = i_walk_end_rpt.qty - gone_r - qty_t'(done_walk && i_done_gone);
    end
  end

  assign o_rpt_valid = (take && (reject_report || mass_ack || disconnect_ack)) || end_report;

  // walker requests in take order; PART_CONFIG goes too, so a disconnect walk sees the homes
  // set before its marker
  assign o_walk_valid = take && walk_req;
  assign o_walk_msg = i_msg;

  // walker cancels enter the route stage like a taken message
  assign cancel_room = i_core_en && init_done_r && !bind_issue && pend_room && !msg_hold;
  assign cancel_ok = cancel_room && !(take_first && take);
  assign cancel_take = i_cancel_valid && cancel_ok;
  assign o_cancel_ready = cancel_ok;

  // walker share: after WALK_SHARE walker cancels in a row, a take goes ahead of the next one.
  // The count moves only with takes and cancels, which replay repeats, so the share repeats too.
  assign take_first = walk_run_r == WALK_RUN_W'(WALK_SHARE);
  assign cancel_first = i_cancel_valid && cancel_room && !take_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_run_r <= '0;
    end else if (i_core_en) begin
      if (take) begin
        walk_run_r <= '0;
      end else if (cancel_take && !take_first) begin
        walk_run_r <= walk_run_r + 1'b1;
      end
    end
  end

  // the closing acknowledgement waits until every cancel of the request has run, and is taken in
  // the cycle of the last done; the walker offers it only with its cancel queue empty, so no
  // cancel enters in that cycle
  assign end_ok = i_core_en && init_done_r && i_walk_end_valid
      && (walk_out_r == WALK_OUT_W'(done_walk));
  assign end_report = end_ok && (i_walk_end_rpt.rpt_type == RPT_MASS_ACK);
  assign o_walk_end_ready = end_ok;

  assign start_walk = (o_start_msg.kind == KIND_GATEWAY) && (o_start_msg.msg_type == MSG_CANCEL)
      && (o_start_msg.scope == WALK_SCOPE);
  assign done_walk = i_core_en && i_done_valid && ctx_walk_r[i_done_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_walk_r  <= '0;
      walk_out_r  <= '0;
      walk_reqs_r <= '0;
      gone_r      <= '0;
    end else if (i_core_en) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (start_valid_r && (start_ctx_r == CTX_W'(c))) begin
          ctx_walk_r[c] <= start_walk;
        end
      end
      walk_out_r  <= walk_out_r + WALK_OUT_W'(cancel_take) - WALK_OUT_W'(done_walk);
      walk_reqs_r <= walk_reqs_r + WALK_REQ_W'(o_walk_valid) - WALK_REQ_W'(end_ok);
      if (end_ok) begin
        gone_r <= '0;
      end else if (done_walk && i_done_gone) begin
        gone_r <= gone_r + 1'b1;
      end
    end
  end

  // route stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_valid_r <= 1'b0;
    end else if (i_core_en) begin
      route_valid_r <= take_book || cancel_take;
    end
  end

  assign route_msg = cancel_take ? i_cancel_msg : i_msg;

  always_ff @(posedge i_clk) begin
    if (take_book || cancel_take) begin
      route_rec_r   <= pack_rec(route_msg);
      route_instr_r <= route_msg.instrument[INSTR_IDX_W-1:0];
    end
  end

  // instrument record read, at the take, a walker cancel or a bind issue
  assign instr_rd = take_book || cancel_take || bind_issue;
  assign instr_rd_index = bind_issue ? wait_data : route_msg.instrument[INSTR_IDX_W-1:0];

  assign exec_index = bind_exec_r ? bind_instr_r : route_instr_r;
  assign instr_rec = instr_rec_t'(instr_rdata);

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_match
    assign route_match[c] = (ctx_state_r[c] != CTX_FREE) && (ctx_instr_r[c] == route_instr_r);
  end

  lme_prio_enc #(
      .WIDTH(NUM_CONTEXTS)
  ) u_match_enc (
      .i_bits (route_match),
      .o_index(route_ctx),
      .o_found(route_bound)
  );

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_free
    assign ctx_free[c] = ctx_state_r[c] == CTX_FREE;
  end

  lme_prio_enc #(
      .WIDTH(NUM_CONTEXTS)
  ) u_free_enc (
      .i_bits (ctx_free),
      .o_index(free_ctx),
      .o_found(free_found)
  );

  // where the routed message goes: its instrument's context, its waiting queue, a free context
  // when nobody waits, or a new waiting queue
  always_comb begin
    route_append_ctx = 1'b0;
    route_append_wait = 1'b0;
    route_bind = 1'b0;
    route_new_wait = 1'b0;
    if (i_core_en && route_valid_r) begin
      if (route_bound) begin
        route_append_ctx = 1'b1;
      end else if (instr_rec.valid) begin
        route_append_wait = 1'b1;
      end else if (free_found && (wait_count == '0)) begin
        route_bind = 1'b1;
      end else begin
        route_new_wait = 1'b1;
      end
    end
  end

  // bind the oldest waiting instrument to a free context
  assign bind_issue = i_core_en && init_done_r && wait_valid && free_found && !bind_exec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_exec_r <= 1'b0;
    end else if (i_core_en) begin
      bind_exec_r <= bind_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bind_issue) begin
      bind_instr_r <= wait_data;
    end
  end

  // instrument record writes
  always_comb begin
    instr_wr = i_core_en && (route_append_wait || route_new_wait || bind_exec_r);
    instr_wr_index = exec_index;
    instr_wr_rec.valid = !bind_exec_r;
    instr_wr_rec.head = route_new_wait ? alloc_entry : instr_rec.head;
    instr_wr_rec.tail = alloc_entry;
  end

  lme_dispatch_instr #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .WIDTH          (INSTR_REC_W)
  ) u_instr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_core_en),
      .i_rd_valid  (instr_rd),
      .i_rd_index  (instr_rd_index),
      .i_exec_index(exec_index),
      .o_rd_rec    (instr_rdata),
      .i_wr_valid  (instr_wr),
      .i_wr_index  (instr_wr_index),
      .i_wr_rec    (instr_wr_rec),
      .o_init_done (init_done_r)
  );

  // entry allocation: never-used entries first, then the ring of returned ones
  assign fresh_left = 32'(fresh_r) < PENDING_DEPTH;
  assign alloc = i_core_en && route_valid_r;
  assign alloc_from_ring = !fresh_left;
  assign alloc_entry = alloc_from_ring ? free_ring_data : PEND_W'(fresh_r);
  assign free_total = (PEND_COUNT_W + 1)'(PENDING_DEPTH) - (PEND_COUNT_W + 1)'(fresh_r)
      + (PEND_COUNT_W + 1)'(free_ring_count);
  assign pend_room = free_total > (PEND_COUNT_W + 1)'(route_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (alloc && !alloc_from_ring) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  lme_dispatch_ring #(
      .WIDTH(PEND_W),
      .DEPTH(PENDING_DEPTH)
  ) u_free_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_core_en),
      .i_push     (pop),
      .i_push_data(pop_entry),
      .i_pop      (alloc && alloc_from_ring),
      .o_valid    (free_ring_valid),
      .o_data     (free_ring_data),
      .o_count    (free_ring_count)
  );

  lme_dispatch_ring #(
      .WIDTH(INSTR_IDX_W),
      .DEPTH(PENDING_DEPTH)
  ) u_wait_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_core_en),
      .i_push     (route_new_wait),
      .i_push_data(route_instr_r),
      .i_pop      (bind_issue),
      .o_valid    (wait_valid),
      .o_data     (wait_data),
      .o_count    (wait_count)
  );

  // contexts ready to start their next message, one start a cycle
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ready
    assign ctx_ready[c] = (ctx_state_r[c] == CTX_HELD) && ctx_queued_r[c];
  end

  lme_rr_arb #(
      .N(NUM_CONTEXTS)
  ) u_start_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (ctx_ready),
      .i_advance    (i_core_en),
      .o_grant      (ctx_grant),
      .o_grant_index(pop_ctx)
  );

  assign pop = i_core_en && (|ctx_grant);
  assign pop_entry = ctx_head_r[pop_ctx];
  assign pop_last = ctx_head_r[pop_ctx] == ctx_tail_r[pop_ctx];

  // context state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        ctx_state_r[c] <= CTX_FREE;
      end
      ctx_queued_r  <= '0;
      load_valid_r  <= 1'b0;
      start_valid_r <= 1'b0;
    end else if (i_core_en) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (pop && (pop_ctx == CTX_W'(c))) begin
          ctx_state_r[c] <= CTX_RUN;
          if (pop_last && !(route_append_ctx && (route_ctx == CTX_W'(c)))) begin
            ctx_queued_r[c] <= 1'b0;
          end
        end else if (i_done_valid && (i_done_ctx == CTX_W'(c))) begin
          ctx_state_r[c] <= CTX_HELD;
        end else if ((route_bind || bind_exec_r) && (free_ctx == CTX_W'(c))) begin
          ctx_state_r[c]  <= CTX_HELD;
          ctx_queued_r[c] <= 1'b1;
        end else if ((ctx_state_r[c] == CTX_HELD) && !ctx_queued_r[c]
                     && !(route_append_ctx && (route_ctx == CTX_W'(c)))) begin
          ctx_state_r[c] <= CTX_FREE;
        end
        if (route_append_ctx && (route_ctx == CTX_W'(c))) begin
          ctx_queued_r[c] <= 1'b1;
        end
      end
      load_valid_r  <= pop && !pop_last;
      start_valid_r <= pop;
    end
  end

  // context queue pointers
  always_ff @(posedge i_clk) begin
    if (i_core_en) begin
      if (load_valid_r) begin
        ctx_head_r[load_ctx_r] <= next_rdata;
      end
      if (pop) begin
        load_ctx_r  <= pop_ctx;
        start_ctx_r <= pop_ctx;
      end
      if (route_bind) begin
        ctx_instr_r[free_ctx] <= route_instr_r;
        ctx_head_r[free_ctx]  <= alloc_entry;
        ctx_tail_r[free_ctx]  <= alloc_entry;
      end
      if (bind_exec_r) begin
        ctx_instr_r[free_ctx] <= bind_instr_r;
        ctx_head_r[free_ctx]  <= instr_rec.head;
        ctx_tail_r[free_ctx]  <= instr_rec.tail;
      end
      if (route_append_ctx) begin
        ctx_tail_r[route_ctx] <= alloc_entry;
        // an empty queue, or one whose last entry starts now, takes the entry as its head
        if (!ctx_queued_r[route_ctx] || (pop && (pop_ctx == route_ctx) && pop_last)) begin
          ctx_head_r[route_ctx] <= alloc_entry;
        end
      end
    end
  end

  // next links
  always_comb begin
    next_wr = 1'b0;
    next_wr_addr = instr_rec.tail;
    if (route_append_wait) begin
      next_wr = 1'b1;
    end else if (route_append_ctx && ctx_queued_r[route_ctx]
                 && !(pop && (pop_ctx == route_ctx) && pop_last)) begin
      next_wr = 1'b1;
      next_wr_addr = ctx_tail_r[route_ctx];
    end
  end

  lme_ram_1r1w #(
      .WIDTH(PEND_W),
      .DEPTH(PENDING_DEPTH)
  ) u_next (
      .i_clk    (i_clk),
      .i_rd_en  (pop),
      .i_rd_addr(pop_entry),
      .o_rd_data(next_rdata),
      .i_wr_en  (next_wr),
      .i_wr_addr(next_wr_addr),
      .i_wr_data(alloc_entry)
  );

  // message store
  lme_ram_pdp #(
      .WIDTH(PEND_REC_W),
      .DEPTH(PENDING_DEPTH)
  ) u_msg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_core_en),
      .i_rd_valid(pop),
      .i_rd_addr (pop_entry),
      .o_rd_data (msg_rdata),
      .i_wr_valid(alloc),
      .i_wr_addr (alloc_entry),
      .i_wr_data (route_rec_r),
      .o_hold    (msg_hold)
  );

  assign o_start_valid = start_valid_r;
  assign o_start_ctx = start_ctx_r;
  assign o_start_msg = unpack_rec(pend_rec_t'(msg_rdata));

  assign o_idle = (&ctx_free) && !route_valid_r && !bind_exec_r && (32'(free_total) == PENDING_DEPTH)
      && (walk_reqs_r == '0) && (walk_out_r == '0);
  assign o_init_done = init_done_r;

  // assertions
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_msg
  ));

  a_replay_not_past :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_replay && i_valid |-> i_msg.replay_cycle >= i_core_cycle);

  a_replay_taken_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_replay && i_valid && replay_due && init_done_r |-> take);

  a_book_instrument_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_book |-> 32'(i_msg.instrument) < NUM_INSTRUMENTS);

  a_link_participant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_link_valid |-> 32'(i_msg.participant) < NUM_PARTICIPANTS);

  a_one_exec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(route_valid_r && bind_exec_r));

  a_alloc_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> fresh_left || free_ring_valid);

  a_bind_finds_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && (route_bind || bind_exec_r) |-> free_found);

  a_bind_waiting_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && bind_exec_r |-> instr_rec.valid);

  a_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_done_valid |-> ctx_state_r[i_done_ctx] == CTX_RUN);

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_done_valid && start_valid_r |-> i_done_ctx != start_ctx_r);

  a_start_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_valid |-> ctx_state_r[o_start_ctx] == CTX_RUN);

  a_walk_requests_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid |-> 32'(walk_reqs_r) <= WALK_REQ_DEPTH);

  a_walk_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel_valid && !o_cancel_ready |=> i_cancel_valid && $stable(
      i_cancel_msg
  ));

  a_walk_cancel_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_walk |-> walk_out_r != '0);

  a_walk_end_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_ok |-> walk_reqs_r != '0);

  a_walk_end_without_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_ok |-> !i_cancel_valid);

  a_walk_cancel_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && cancel_take));

  a_walk_cancel_instrument_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cancel_take |-> 32'(i_cancel_msg.instrument) < NUM_INSTRUMENTS);

  a_checkpoint_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_checkpoint |-> !o_start_valid && !i_done_valid && !i_cancel_valid && !i_walk_end_valid);

  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_total) <= PENDING_DEPTH);

  a_load_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid_r |-> ctx_state_r[load_ctx_r] == CTX_RUN);

`ifndef SYNTHESIS
  // core cycle of the last take
  logic   took_r;
  cycle_t took_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_r <= 1'b0;
    end else if (take) begin
      took_r <= 1'b1;
      took_cycle_r <= i_core_cycle;
    end
  end

  // the journal and replay hold one take a core cycle
  a_take_cycles_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && took_r |-> i_core_cycle > took_cycle_r);
`endif

  // one context per instrument
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_unique
    for (genvar d = c + 1; d < NUM_CONTEXTS; d++) begin : g_pair
      a_instrument_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (ctx_state_r[c] != CTX_FREE) && (ctx_state_r[d] != CTX_FREE)
          |-> ctx_instr_r[c] != ctx_instr_r[d]);
    end
  end

endmodule
