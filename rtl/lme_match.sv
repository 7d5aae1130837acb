module lme_match
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int ALLOC_MODE      = ALLOC_PRICE_TIME,
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    parameter  int NUM_CONTEXTS    = 8,
    localparam int ORDER_W         = $clog2(NUM_ORDERS),
    localparam int CTX_W           = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_core_en,
    input  logic                               i_start_valid,
    input  logic      [CTX_W-1:0]              i_start_ctx,
    input  core_msg_t                          i_start_msg,
    output logic                               o_done_valid,
    output logic      [CTX_W-1:0]              o_done_ctx,
    output logic                               o_done_gone,
    output logic      [      1:0]              o_unlink_valid,
    output logic      [      1:0][ORDER_W-1:0] o_unlink_index,
    output logic      [      1:0]              o_rpt_valid,
    output report_t   [      1:0]              o_rpt,
    output logic                               o_md_valid,
    output md_event_t                          o_md,
    output logic                               o_fill,
    output logic                               o_hash_valid,
    output hash_upd_t                          o_hash_upd,
    output logic                               o_init_done
);

  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int BUCKETS = NUM_LEVELS / (BUCKET_RAMS * WAYS);
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int HDR_DEPTH = NUM_INSTRUMENTS > 1 ? NUM_INSTRUMENTS : 2;
  // both books' ladders of each side, an instrument's stop words after its book's
  localparam int BMP_DEPTH = 2 * HDR_DEPTH * WORDS;
  localparam int HDR_W = INSTR_IDX_W;
  localparam int BMP_W = 1 + INSTR_IDX_W + WORD_W;

  // read address copies of each RAM, one per group of macros
  localparam int HDR_COPIES = lme_ram_pkg::ram_pdp_groups($bits(hdr_t), HDR_DEPTH);
  localparam int ORD_COPIES = lme_ram_pkg::ram_pdp_groups($bits(ord_rec_t), NUM_ORDERS / 2);
  localparam int LINK_COPIES = lme_ram_pkg::ram_pdp_groups(ORDER_W, NUM_ORDERS);
  localparam int LVL_COPIES = lme_ram_pkg::ram_pdp_groups($bits(lvl_rec_t), NUM_LEVELS);
  localparam int BKT_COPIES = lme_ram_pkg::ram_pdp_groups($bits(way_t), BUCKETS);
  localparam int BMP_COPIES = lme_ram_pkg::ram_pdp_groups(WORD_TICKS, BMP_DEPTH);

  // contexts
  ctx_t [NUM_CONTEXTS-1:0] contexts;
  logic [NUM_CONTEXTS-1:0] busy;
  ctx_t grant_ctx;
  ctx_t issue_state;
  ctx_t ex_state_r;
  ctx_t ex_ctx;
  ctx_t start_ctx;
  logic [NUM_CONTEXTS-1:0] ready;
  logic [NUM_CONTEXTS-1:0] grant;
  logic [CTX_W-1:0] grant_index;
  logic issue;
  logic hold;

  // step pipeline
  plan_t issue_plan;
  plan_t plan;
  logic [HDR_COPIES-1:0][HDR_W-1:0] hdr_rd_addr;
  logic [ORD_COPIES-1:0][ORDER_W-1:0] issue_ord_addr;
  logic [ORD_COPIES-1:0][ORDER_W-1:0] ord_rd_addr;
  logic [LINK_COPIES-1:0][ORDER_W-1:0] link_rd_addr;
  logic [LVL_COPIES-1:0][LEVEL_W-1:0] lvl_rd_addr;
  logic [BUCKET_RAMS-1:0][BKT_COPIES-1:0][BUCKET_W-1:0] bkt_rd_addr;
  logic [1:0][BMP_COPIES-1:0][BMP_W-1:0] bmp_rd_addr;
  logic [NUM_CONTEXTS-1:0] alloc_wait;
  logic alloc_use;
  logic alloc_needs;
  alloc_t alloc_entry;
  alloc_t ex_alloc_r;
  logic alloc_hold;
  logic ex_valid_r;
  logic [CTX_W-1:0] ex_ctx_r;
  plan_t ex_plan_r;
  ctx_t ex_ctx_nxt;
  writes_t writes;
  logic [1:0] ex_rpt_valid;
  report_t [1:0] ex_rpt;
  logic ex_md_valid;
  md_event_t ex_md;
  logic [1:0] ex_unlink_valid;
  oidx_t [1:0] ex_unlink_index;
  logic ex_fill;
  price_t ex_last_change;
  logic ex_done;
  logic ex_gone;

  // completion: the late context fields of the step executed in the cycle before
  localparam logic LATE_QUEUE = ALLOC_MODE != ALLOC_PRO_RATA;
  logic late_valid_r;
  logic [CTX_W-1:0] late_ctx_r;
  logic late_end_r;
  ctx_late_t late_r;

  // book RAMs and init sweep
  book_rd_t book_rd;
  logic book_hold;
  logic init_done;

  // auction walk, one instrument at a time, ahead of the round robin
  logic auction_busy;
  logic auction_req;
  logic [CTX_W-1:0] auction_ctx;
  logic auction_first;
  logic [NUM_CONTEXTS-1:0] auction_mask;
  logic [NUM_CONTEXTS-1:0] arb_req;

  // instrument mass cancel walks, ahead of the round robin in two of every three ready cycles
  // while another context is ready
  localparam int CLEAR_SHARE = 2;
  logic [NUM_CONTEXTS-1:0] clear_walk;
  logic clear_ready;
  logic other_ready;
  logic clear_yield;
  logic [1:0] clear_run_r;
  logic auction_start;
  logic [CTX_W-1:0] auction_start_ctx;
  ctx_t auction_start_state;
  logic ex_auction_r;
  plan_t auction_plan;
  auction_step_t auction_step;

  // issue: one step per cycle, round robin over ready contexts
  // a context in the auction walk issues only when the walk asks
  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      auction_mask[i] = auction_req && auction_ctx == CTX_W'(i);
      ready[i] = busy[i] && !(ex_valid_r && (ex_ctx_r == CTX_W'(i))) && !alloc_wait[i]
          && (contexts[i].step != STEP_AUCTION || auction_mask[i]);
      clear_walk[i] = (contexts[i].step == STEP_WALK) && (contexts[i].msg.kind == KIND_ADMIN)
          && (contexts[i].msg.admin_op == ADMIN_INSTR_CANCEL);
    end
    clear_ready = |(ready & clear_walk);
    other_ready = |(ready & ~clear_walk);
    clear_yield = (clear_run_r == 2'(CLEAR_SHARE)) && clear_ready && other_ready;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      // the walk asks only when its context can issue, so its request alone masks the others
      if (auction_req) begin
        arb_req[i] = auction_mask[i];
      end else if (clear_yield) begin
        arb_req[i] = ready[i] && !clear_walk[i];
      end else begin
        arb_req[i] = ready[i] && (!clear_ready || clear_walk[i]);
      end
    end
    auction_first = auction_req;
  end

  // after two clearing steps ahead of the round robin, one step of another context goes first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_run_r <= '0;
    end else if (issue && !auction_req) begin
      if (clear_yield) begin
        clear_run_r <= '0;
      end else if (clear_ready && (clear_run_r != 2'(CLEAR_SHARE))) begin
        clear_run_r <= clear_run_r + 1'b1;
      end
    end
  end

  assign hold  = book_hold || alloc_hold;
  assign issue = i_core_en && init_done && !hold && (|ready);

  lme_rr_arb #(
      .N(NUM_CONTEXTS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (arb_req),
      .i_advance    (issue),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  lme_match_issue #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .HDR_COPIES     (HDR_COPIES),
      .ORD_COPIES     (ORD_COPIES),
      .LINK_COPIES    (LINK_COPIES),
      .LVL_COPIES     (LVL_COPIES),
      .BKT_COPIES     (BKT_COPIES),
      .BMP_COPIES     (BMP_COPIES)
  ) u_issue (
      .i_ctx         (contexts),
      .i_grant_index (grant_index),
      .i_grant       (grant),
      .i_auction_plan(auction_plan),
      .o_plan        (issue_plan),
      .o_hdr_addr    (hdr_rd_addr),
      .o_ord_addr    (issue_ord_addr),
      .o_link_addr   (link_rd_addr),
      .o_lvl_addr    (lvl_rd_addr),
      .o_bkt_addr    (bkt_rd_addr),
      .o_bmp_addr    (bmp_rd_addr)
  );

  // pro-rata build: a fill step reads the order that the allocation unit names
  if (ALLOC_MODE == ALLOC_PRO_RATA) begin : g_prorata
    lme_match_prorata #(
        .NUM_ORDERS  (NUM_ORDERS),
        .NUM_CONTEXTS(NUM_CONTEXTS)
    ) u_prorata (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_core_en     (i_core_en),
        .i_ctx         (contexts),
        .i_writes      (writes),
        .i_ex_ctx_nxt  (ex_ctx_nxt),
        .i_issue       (issue),
        .i_grant_index (grant_index),
        .o_wait        (alloc_wait),
        .o_use         (alloc_use),
        .o_needs       (alloc_needs),
        .o_entry       (alloc_entry),
        .i_ex_valid    (ex_valid_r),
        .i_ex_ctx      (ex_ctx_r),
        .i_ex_done     (ex_done),
        .i_ex_level_end(ex_alloc_r.valid && ex_alloc_r.level_end),
        .o_hold        (alloc_hold)
    );
  end else begin : g_price_time
    assign alloc_wait  = '0;
    assign alloc_use   = 1'b0;
    assign alloc_needs = 1'b0;
    assign alloc_entry = '0;
    assign alloc_hold  = 1'b0;
  end

  always_comb begin
    plan = issue_plan;
    if (alloc_use) begin
      plan.ord_rd   = alloc_entry.rest_valid;
      plan.ord_addr = alloc_entry.index;
      plan.next_rd  = 1'b0;
    end else if (alloc_needs) begin
      plan.fill = 1'b0;
      plan.ord_rd = 1'b0;
      plan.next_rd = 1'b0;
    end
  end

  // the order store's copies take the allocation unit's order as the plan does
  for (genvar k = 0; k < ORD_COPIES; k++) begin : g_ord_addr
    if (ORD_COPIES > 1) begin : g_apart
      (* dont_touch = "true" *) logic [ORDER_W-1:0] copy;
      assign copy = alloc_use ? alloc_entry.index[ORDER_W-1:0] : issue_ord_addr[k];
      assign ord_rd_addr[k] = copy;
    end else begin : g_one
      assign ord_rd_addr[k] = alloc_use ? alloc_entry.index[ORDER_W-1:0] : issue_ord_addr[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_auction_r <= 1'b0;
    end else if (i_core_en) begin
      ex_auction_r <= issue && auction_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
      ex_ctx_r   <= '0;
      ex_plan_r  <= '0;
      ex_alloc_r <= '0;
    end else if (i_core_en) begin
      ex_valid_r <= issue;
      if (issue) begin
        ex_ctx_r   <= grant_index;
        ex_plan_r  <= plan;
        ex_alloc_r <= alloc_entry;
      end
    end
  end

  // The execute stage works on a copy of its context taken at issue, so that no context
  // select sits ahead of the fill arithmetic. Nothing else writes a context between its
  // issue and its execute but the completion of its step before, which is taken along.
  always_comb begin
    issue_state = grant_ctx;
    if (late_valid_r && late_ctx_r == grant_index) begin
      issue_state = with_late(grant_ctx, late_r, LATE_QUEUE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_state_r <= '0;
    end else if (i_core_en && issue) begin
      ex_state_r <= issue_state;
    end
  end

  assign ex_ctx = ex_state_r;

  // execute
  lme_match_exec #(
      .ALLOC_MODE     (ALLOC_MODE),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_exec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (ex_valid_r),
      .i_ctx         (ex_ctx),
      .i_plan        (ex_plan_r),
      .i_rd          (book_rd),
      .i_alloc       (ex_alloc_r),
      .i_auction     (auction_step),
      .o_ctx         (ex_ctx_nxt),
      .o_writes      (writes),
      .o_rpt_valid   (ex_rpt_valid),
      .o_rpt         (ex_rpt),
      .o_md_valid    (ex_md_valid),
      .o_md          (ex_md),
      .o_unlink_valid(ex_unlink_valid),
      .o_unlink_index(ex_unlink_index),
      .o_fill        (ex_fill),
      .o_last_change (ex_last_change),
      .o_done        (ex_done),
      .o_gone        (ex_gone)
  );

  // state hash updates
  lme_match_hash u_hash (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_core_en    (i_core_en),
      .i_valid      (ex_valid_r),
      .i_ctx        (ex_ctx),
      .i_ord_rdata  (book_rd.ord),
      .i_ord_wdata  (writes.ord_data),
      .i_ord_rd     (ex_plan_r.ord_rd),
      .i_ord_rd_addr(ex_plan_r.ord_addr),
      .i_ord_wr     (writes.ord_wr),
      .i_ord_wr_addr(writes.ord_addr),
      .i_last_change(ex_last_change),
      .o_upd_valid  (o_hash_valid),
      .o_upd        (o_hash_upd)
  );

  // context state
  // the head step looks up the level at the context's side and position: a new stop's trigger
  // in the stop book, or the message's price
  always_comb begin
    start_ctx = '0;
    start_ctx.busy = 1'b1;
    start_ctx.step = STEP_HEAD;
    start_ctx.msg = i_start_msg;
    start_ctx.side = i_start_msg.side;
    start_ctx.stop_book = i_start_msg.kind == KIND_GATEWAY && i_start_msg.msg_type == MSG_NEW
        && is_stop(i_start_msg.ord_type);
    start_ctx.cidx = start_ctx.stop_book ? i_start_msg.trigger_cidx : i_start_msg.cidx;
  end

  // The late fields of a step are written one cycle after its execute, from late_r, so that
  // the fill arithmetic does not drive the long wires to every context register. A context
  // executes at most every second cycle, so its next execute reads them complete, and the
  // issue and the pro-rata hook do not read them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
      late_ctx_r   <= '0;
      late_end_r   <= 1'b0;
    end else if (i_core_en) begin
      late_valid_r <= ex_valid_r;
      if (ex_valid_r) begin
        late_ctx_r <= ex_ctx_r;
        late_end_r <= !ex_ctx_nxt.busy;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en && ex_valid_r) begin
      late_r <= late_fields(ex_ctx_nxt);
    end
  end

  // one register per context, so that synthesis keeps them as flops and reads them through muxes
  // a start wins over the completion of the message that ended on that context
  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : g_ctx
    ctx_t ctx_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctx_r <= '0;
      end else if (i_core_en) begin
        if (i_start_valid && i_start_ctx == CTX_W'(i)) begin
          ctx_r <= start_ctx;
        end else if (ex_valid_r && ex_ctx_r == CTX_W'(i)) begin
          ctx_r <= with_late(ex_ctx_nxt, late_fields(ctx_r), LATE_QUEUE);
        end else if (late_valid_r && late_ctx_r == CTX_W'(i)) begin
          ctx_r <= with_late(ctx_r, late_r, LATE_QUEUE);
        end
      end
    end

    assign contexts[i] = ctx_r;
    assign busy[i] = ctx_r.busy;
  end

  // context of the granted step
  always_comb begin
    grant_ctx = '0;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (grant_index == CTX_W'(i)) begin
        grant_ctx = grant_ctx | contexts[i];
      end
    end
  end

  // the lowest context waiting for the auction walk starts it
  always_comb begin
    auction_start = 1'b0;
    auction_start_ctx = '0;
    auction_start_state = '0;
    for (int i = NUM_CONTEXTS - 1; i >= 0; i--) begin
      if (busy[i] && contexts[i].step == STEP_AUCTION) begin
        auction_start = !auction_busy;
        auction_start_ctx = CTX_W'(i);
      end
    end
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (auction_start_ctx == CTX_W'(i)) begin
        auction_start_state = auction_start_state | contexts[i];
      end
    end
  end

  lme_auction_walk #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS),
      .NUM_CONTEXTS   (NUM_CONTEXTS)
  ) u_auction (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_core_en),
      .i_start    (auction_start),
      .i_start_ctx(auction_start_ctx),
      .i_start_msg(auction_start_state.msg),
      .i_start_hdr(auction_start_state.hdr),
      .i_issued   (issue && auction_first),
      .i_exec     (ex_valid_r && ex_auction_r),
      .i_rd       (book_rd),
      .o_busy     (auction_busy),
      .o_req      (auction_req),
      .o_ctx      (auction_ctx),
      .o_plan     (auction_plan),
      .o_step     (auction_step)
  );

  // book RAMs and init sweep
  lme_match_book #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS),
      .HDR_COPIES     (HDR_COPIES),
      .ORD_COPIES     (ORD_COPIES),
      .LINK_COPIES    (LINK_COPIES),
      .LVL_COPIES     (LVL_COPIES),
      .BKT_COPIES     (BKT_COPIES),
      .BMP_COPIES     (BMP_COPIES)
  ) u_book (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_core_en      (i_core_en),
      .i_rd_valid     (issue),
      .i_plan         (plan),
      .i_hdr_addr     (hdr_rd_addr),
      .i_ord_addr     (ord_rd_addr),
      .i_link_addr    (link_rd_addr),
      .i_lvl_addr     (lvl_rd_addr),
      .i_bkt_addr     (bkt_rd_addr),
      .i_bmp_addr     (bmp_rd_addr),
      .o_rd           (book_rd),
      .i_wr_valid     (ex_valid_r),
      .i_writes       (writes),
      .i_wr_instrument(ex_ctx.msg.instrument),
      .o_hold         (book_hold),
      .o_init_done    (init_done)
  );

  assign o_init_done = init_done;

  // outputs, registered
  logic done_valid_r;
  logic [CTX_W-1:0] done_ctx_r;
  logic done_gone_r;
  logic [1:0] unlink_valid_r;
  logic [1:0][ORDER_W-1:0] unlink_index_r;
  logic [1:0] rpt_valid_r;
  report_t [1:0] rpt_r;
  logic md_valid_r;
  md_event_t md_r;
  logic fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r   <= 1'b0;
      done_ctx_r     <= '0;
      done_gone_r    <= 1'b0;
      unlink_valid_r <= '0;
      unlink_index_r <= '0;
      rpt_valid_r    <= '0;
      rpt_r          <= '0;
      md_valid_r     <= 1'b0;
      md_r           <= '0;
      fill_r         <= 1'b0;
    end else if (i_core_en) begin
      done_valid_r   <= ex_valid_r && ex_done;
      done_ctx_r     <= ex_ctx_r;
      done_gone_r    <= ex_valid_r && ex_gone;
      unlink_valid_r <= ex_valid_r ? ex_unlink_valid : 2'b00;
      for (int i = 0; i < 2; i++) begin
        unlink_index_r[i] <= ex_unlink_index[i][ORDER_W-1:0];
      end
      rpt_valid_r <= ex_valid_r ? ex_rpt_valid : 2'b00;
      rpt_r       <= ex_rpt;
      md_valid_r  <= ex_valid_r && ex_md_valid;
      md_r        <= ex_md;
      fill_r      <= ex_valid_r && ex_fill;
    end
  end

  assign o_done_valid   = done_valid_r;
  assign o_done_ctx     = done_ctx_r;
  assign o_done_gone    = done_gone_r;
  assign o_unlink_valid = unlink_valid_r;
  assign o_unlink_index = unlink_index_r;
  assign o_rpt_valid    = rpt_valid_r;
  assign o_rpt          = rpt_r;
  assign o_md_valid     = md_valid_r;
  assign o_md           = md_r;
  assign o_fill         = fill_r;

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_start_valid |-> !busy[i_start_ctx]);

  a_start_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_start_valid |-> init_done);

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> ready[grant_index]
      && grant[grant_index]);

  a_gone_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_gone |-> o_done_valid);

  a_report_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rpt_valid != 2'b10);

  a_auction_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) auction_req |-> ready[auction_ctx]);

  a_auction_step_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ex_valid_r && ex_auction_r |-> ex_ctx.step == STEP_AUCTION && ex_ctx_r == auction_ctx);

  a_clear_yield_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && clear_yield && !auction_req |-> !clear_walk[grant_index]);

  a_issue_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !hold);

  // every copy of a read address is the address of the plan
  a_header_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && plan.hdr_rd
      |-> hdr_rd_addr == {HDR_COPIES{HDR_W'(grant_ctx.msg.instrument)}});

  a_order_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && plan.ord_rd
      |-> ord_rd_addr == {ORD_COPIES{plan.ord_addr[ORDER_W-1:0]}});

  a_link_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && (plan.next_rd || plan.prev_rd)
      |-> link_rd_addr == {LINK_COPIES{plan.link_addr[ORDER_W-1:0]}});

  a_level_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && plan.lvl_rd
      |-> lvl_rd_addr == {LVL_COPIES{plan.lvl_addr[LEVEL_W-1:0]}});

  for (genvar r = 0; r < BUCKET_RAMS; r++) begin : g_bkt_check
    a_bucket_copies_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && plan.bkt_rd
        |-> bkt_rd_addr[r] == {BKT_COPIES{plan.bkt_addr[r][BUCKET_W-1:0]}});
  end

  for (genvar s = 0; s < 2; s++) begin : g_bmp_check
    a_bitmap_copies_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && plan.bmp_rd[s]
        |-> bmp_rd_addr[s] == {BMP_COPIES{
        plan.bmp_addr[s][WORD_W+1+:INSTR_IDX_W], plan.bmp_addr[s][BMP_BOOK], plan.bmp_addr[s][WORD_W-1:0]
    }});
  end


  a_late_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && ex_valid_r && late_valid_r |-> ex_ctx_r != late_ctx_r);

  a_late_start_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_start_valid && late_valid_r && late_ctx_r == i_start_ctx |-> late_end_r);

  // case equality, because a step can carry unknown read data in fields that it never uses
  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : g_ex_copy
    a_ex_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_core_en && ex_valid_r && ex_ctx_r == CTX_W'(i) |-> ex_state_r === g_ctx[i].ctx_r);
  end

  a_late_issue_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ex_valid_r |-> grant_index != ex_ctx_r);

  if (LADDER_TICKS < 2 * WORD_TICKS) begin : g_size
    $error("lme_match: unsupported size");
  end

  // the entry step picks the less loaded of exactly two bucket RAMs
  if (BUCKET_RAMS != 2) begin : g_buckets
    $error("lme_match: the level buckets must be two RAMs");
  end

endmodule
