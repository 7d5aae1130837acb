module lme_match_exec
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int ALLOC_MODE      = ALLOC_PRICE_TIME,
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int ORDER_W         = $clog2(NUM_ORDERS)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    // records are sized for the largest build and a step reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                i_ctx,
    input  plan_t               i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  book_rd_t            i_rd,
    input  alloc_t              i_alloc,
    // step of the auction walk, registered in lme_auction_walk
    input  auction_step_t       i_auction,
    output ctx_t                o_ctx,
    output writes_t             o_writes,
    output logic          [1:0] o_rpt_valid,
    output report_t       [1:0] o_rpt,
    output logic                o_md_valid,
    output md_event_t           o_md,
    output logic          [1:0] o_unlink_valid,
    output oidx_t         [1:0] o_unlink_index,
    output logic                o_fill,
    output price_t              o_last_change,
    output logic                o_done,
    output logic                o_gone
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam logic signed [POS_W:0] MOVE_LIMIT = (POS_W + 1)'(WORDS);

  ctx_t current;
  ctx_t next_context;
  core_msg_t message;
  oidx_t self_index;
  oidx_t named_index;
  logic walker;
  logic signed [POS_W:0] ref_move;

  // head step
  ctx_t head_ctx;
  logic head_enter;
  logic head_rpt_valid;
  report_t head_rpt;
  logic head_md_valid;
  md_event_t head_md;
  logic head_hdr_wr;
  logic head_unlink_valid;
  logic head_done;
  logic head_gone;

  // entry of a resting order: at the head step, after a walk or a replace, or joining a level
  logic enter;
  ctx_t entering;
  logic entry_hit;
  lidx_t entry_hit_index;
  ctx_t entry_ctx;
  writes_t entry_writes;
  logic entry_rpt_valid;
  report_t entry_rpt;
  logic entry_md_valid;
  md_event_t entry_md;
  logic entry_unlink_valid;
  oidx_t entry_unlink_index;
  logic entry_done;

  // walk step
  ctx_t walk_ctx;
  writes_t walk_writes;
  logic [1:0] walk_rpt_valid;
  report_t [1:0] walk_rpt;
  logic walk_md_valid;
  md_event_t walk_md;
  logic [1:0] walk_unlink_valid;
  oidx_t [1:0] walk_unlink_index;
  logic walk_fill;
  logic walk_last_fill;
  logic walk_done;

  // trigger, stop and seek steps
  ctx_t stop_ctx;
  writes_t stop_writes;
  logic [1:0] stop_rpt_valid;
  report_t [1:0] stop_rpt;
  logic stop_unlink_valid;
  oidx_t stop_unlink_index;
  logic stop_done;

  // a stop leaving its level, on a cancel or a replace
  logic named_stop;
  stop_left_t named_left;

  // the stops that the last price has reached when the message would end. A walk step takes
  // one of two results worked out from the context, with and without its fill's price.
  logic [1:0] walk_keep_sides;
  logic [1:0] walk_fill_sides;
  logic [1:0] other_sides;
  logic [1:0] triggered;
  logic trigger_next;
  price_t old_last;

  assign current = i_ctx;
  assign message = i_ctx.msg;
  assign self_index = oidx_t'(i_ctx.handle[ORDER_W-1:0]);
  assign named_index = oidx_t'(i_ctx.msg.handle[ORDER_W-1:0]);
  assign walker = walker_cancel(i_ctx.msg);
  assign ref_move = $signed(i_ctx.msg.ref_shift);

  lme_match_head #(
      .LADDER_TICKS(LADDER_TICKS)
  ) u_head (
      .i_ctx         (i_ctx),
      .i_rd          (i_rd),
      .o_ctx         (head_ctx),
      .o_enter       (head_enter),
      .o_rpt_valid   (head_rpt_valid),
      .o_rpt         (head_rpt),
      .o_md_valid    (head_md_valid),
      .o_md          (head_md),
      .o_hdr_wr      (head_hdr_wr),
      .o_unlink_valid(head_unlink_valid),
      .o_done        (head_done),
      .o_gone        (head_gone)
  );

  assign enter = (i_ctx.step == STEP_HEAD && head_enter) || i_ctx.step == STEP_INSERT;
  assign entering = (i_ctx.step == STEP_HEAD) ? head_ctx : i_ctx;

  lme_match_enter #(
      .ALLOC_MODE     (ALLOC_MODE),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_enter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_enter       (enter),
      .i_ctx         (i_ctx),
      .i_entering    (entering),
      .i_plan        (i_plan),
      .i_rd          (i_rd),
      .o_hit         (entry_hit),
      .o_hit_index   (entry_hit_index),
      .o_ctx         (entry_ctx),
      .o_writes      (entry_writes),
      .o_rpt_valid   (entry_rpt_valid),
      .o_rpt         (entry_rpt),
      .o_md_valid    (entry_md_valid),
      .o_md          (entry_md),
      .o_unlink_valid(entry_unlink_valid),
      .o_unlink_index(entry_unlink_index),
      .o_done        (entry_done)
  );


  lme_match_walk #(
      .ALLOC_MODE     (ALLOC_MODE),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid && i_ctx.step == STEP_WALK),
      .i_ctx         (i_ctx),
      .i_plan        (i_plan),
      .i_ord_data    (i_rd.ord),
      .i_next_data   (i_rd.next),
      .i_lvl_data    (i_rd.lvl),
      .i_bmp_data    (i_rd.bmp[1'(~i_ctx.side)]),
      .i_hit_index   (entry_hit_index),
      .i_alloc       (i_alloc),
      .o_ctx         (walk_ctx),
      .o_writes      (walk_writes),
      .o_rpt_valid   (walk_rpt_valid),
      .o_rpt         (walk_rpt),
      .o_md_valid    (walk_md_valid),
      .o_md          (walk_md),
      .o_unlink_valid(walk_unlink_valid),
      .o_unlink_index(walk_unlink_index),
      .o_fill        (walk_fill),
      .o_last_fill   (walk_last_fill),
      .o_done        (walk_done)
  );

  lme_match_stop #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_stop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_ctx         (i_ctx),
      .i_plan        (i_plan),
      .i_rd          (i_rd),
      .i_hit         (entry_hit),
      .i_hit_index   (entry_hit_index),
      .o_ctx         (stop_ctx),
      .o_writes      (stop_writes),
      .o_rpt_valid   (stop_rpt_valid),
      .o_rpt         (stop_rpt),
      .o_unlink_valid(stop_unlink_valid),
      .o_unlink_index(stop_unlink_index),
      .o_done        (stop_done)
  );

  assign named_stop = is_stop(i_ctx.named_record.ord_type);
  assign named_left = stop_level_left(
      i_ctx.hdr,
      i_ctx.named_record.side,
      i_ctx.named_record.cidx,
      i_rd.bmp[i_ctx.named_record.side] & ~(word_t'(1) << i_ctx.named_record.cidx[WORD_BITS-1:0]),
      LADDER_W
  );

  assign walk_keep_sides = triggered_sides(i_ctx.hdr, i_ctx.hdr.last_cidx, LADDER_W);
  assign walk_fill_sides = triggered_sides(
      i_ctx.hdr, circular_pos(i_ctx.walk_queue[0].rel, i_ctx.hdr.base_index, LADDER_W), LADDER_W
  );

  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    qty_t filled;
    qty_t leaves;
    qty_t shown;
    word_t bits;
    report_t remainder;

    next_context = current;
    o_writes = '0;
    o_rpt_valid = '0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_unlink_valid = '0;
    o_unlink_index = '0;
    o_fill = 1'b0;
    o_done = 1'b0;
    o_gone = 1'b0;
    record = '0;
    level = '0;
    filled = '0;
    leaves = '0;
    shown = '0;
    bits = '0;
    remainder = '0;

    case (current.step)
      STEP_HEAD: begin
        next_context = head_ctx;
        o_writes.hdr_wr = head_hdr_wr;
        o_rpt_valid[0] = head_rpt_valid;
        o_rpt[0] = head_rpt;
        o_md_valid = head_md_valid;
        o_md = head_md;
        o_unlink_valid[0] = head_unlink_valid;
        o_unlink_index[0] = named_index;
        o_done = head_done;
        o_gone = head_gone;
      end

      // order leaves its level
      STEP_REMOVE: begin
        level = i_rd.lvl;
        level.count = i_rd.lvl.count - 1;
        level.qty = level_less(i_rd.lvl.qty, current.named_record.leaves);
        level.shown = level_less(i_rd.lvl.shown, current.named_record.shown);
        record = current.named_record;
        record.live = 1'b0;
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = named_index;
        o_writes.ord_data = record;
        if (level.count == '0) begin
          o_writes.way_wr = 1'b1;
          o_writes.way_sel = way_select(current.named_record.level, LEVEL_W);
          o_writes.way_addr = way_bucket(current.named_record.level, LEVEL_W);
          o_writes.way_data = '0;
          bits = i_rd.bmp[current.named_record.side] & ~(word_t'(1) << current.named_record.cidx[WORD_BITS-1:0]);
          o_writes.bmp_wr = 1'b1;
          o_writes.bmp_addr = book_bitmap_addr(named_stop, message.instrument, current.named_record.side,
                                               widx_t'(current.named_record.cidx[LADDER_W-1:WORD_BITS]),
                                               INSTR_IDX_W, WORD_W);
          o_writes.bmp_data = bits;
          if (named_stop) begin
            // the best trigger moves on when its level goes
            next_context.hdr = named_left.hdr;
            o_writes.hdr_wr = 1'b1;
          end else if (bits == '0) begin
            next_context.hdr.summary[current.named_record.side][
                widx_t'(current.named_record.cidx[LADDER_W-1:WORD_BITS])] = 1'b0;
            o_writes.hdr_wr = 1'b1;
          end
          o_md_valid = !named_stop;
          o_md = make_level_md(message, MD_LEVEL_DELETE, current.named_record.side, i_rd.lvl.price, '0, '0);
        end else begin
          if (i_rd.lvl.head == named_index) begin
            level.head = current.named_next;
            level.top  = 1'b0;
          end else begin
            o_writes.next_wr   = 1'b1;
            o_writes.next_addr = current.named_prev;
            o_writes.next_data = current.named_next;
          end
          if (i_rd.lvl.tail == named_index) begin
            level.tail = current.named_prev;
          end else begin
            o_writes.prev_wr   = 1'b1;
            o_writes.prev_addr = current.named_next;
            o_writes.prev_data = current.named_prev;
          end
          o_writes.lvl_wr = 1'b1;
          o_writes.lvl_addr = current.named_record.level;
          o_writes.lvl_data = level;
          o_md_valid = !named_stop;
          o_md = make_level_md(message, MD_LEVEL_CHANGE, current.named_record.side, i_rd.lvl.price,
                               level.shown, level.count);
        end
        next_context.seek_side = current.named_record.side;
        next_context.seek_more = 1'b0;
        if (message.msg_type == MSG_CANCEL) begin
          o_rpt_valid[0] = !walker;
          o_rpt[0] = make_report(
            message,
            RPT_CANCELED,
            RSN_NONE,
            current.named_record.side,
            1'b0,
            1'b0,
            1'b1,
            current.named_record.participant,
            current.named_record.clord_id,
            current.named_record.handle,
            current.named_record.price,
            current.named_record.leaves,
            '0
          );
          o_unlink_valid[0] = 1'b1;
          o_unlink_index[0] = named_index;
          if (named_stop && level.count == '0 && named_left.seek) begin
            next_context.step = STEP_SEEK;
            next_context.resume_end = 1'b1;
          end else begin
            o_done = 1'b1;
          end
        end else begin
          // the replaced order enters again as an aggressor
          filled = current.named_record.qty - current.named_record.leaves;
          next_context.side = current.named_record.side;
          next_context.stp_group = current.named_record.stp_group;
          next_context.handle = current.named_record.handle;
          next_context.clord_id = message.clord_id;
          next_context.price = message.price;
          next_context.cidx = message.cidx;
          next_context.rel = relative_pos(message.cidx, current.hdr.base_index, LADDER_W);
          next_context.qty = message.qty;
          next_context.remaining = message.qty - filled;
          next_context.market = 1'b0;
          next_context.tif = TIF_DAY;
          next_context.acked = 1'b1;
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = make_report(
            message,
            RPT_REPLACED,
            RSN_NONE,
            current.named_record.side,
            1'b0,
            1'b0,
            1'b0,
            current.named_record.participant,
            message.clord_id,
            current.named_record.handle,
            message.price,
            message.qty,
            message.qty - filled
          );
          if (named_stop) begin
            // a stop moves to the tail of its new trigger's level and never trades
            next_context.cidx = message.trigger_cidx;
            next_context.rel = relative_pos(message.trigger_cidx, current.hdr.base_index, LADDER_W);
            next_context.stop_book = 1'b1;
            next_context.resume = STEP_INSERT;
            next_context.resume_end = 1'b0;
            next_context.step = (level.count == '0 && named_left.seek) ? STEP_SEEK : STEP_INSERT;
          end else if (message.phase == PHASE_CONTINUOUS && current.crosses) begin
            next_context = start_walk(next_context, 1'b0);
          end else begin
            next_context.step = STEP_INSERT;
          end
        end
      end

      // Quantity decrease that keeps priority. The level loses the decreases of the order's
      // total and shown quantities, found from the context alone, so that one subtraction each
      // follows the level read.
      STEP_INPLACE: begin
        filled = current.named_record.qty - current.named_record.leaves;
        leaves = message.qty - filled;
        shown = (current.named_record.shown < leaves) ? current.named_record.shown : leaves;
        level = i_rd.lvl;
        level.qty = level_less(i_rd.lvl.qty, current.named_record.qty - message.qty);
        level.shown = level_less(i_rd.lvl.shown, current.named_record.shown - shown);
        o_writes.lvl_wr = 1'b1;
        o_writes.lvl_addr = current.named_record.level;
        o_writes.lvl_data = level;
        record = current.named_record;
        record.qty = message.qty;
        record.leaves = leaves;
        record.shown = shown;
        record.clord_id = message.clord_id;
        if (is_stop(current.named_record.ord_type)) begin
          record.protect = (message.protect_ticks > TICKS_W'(LADDER_TICKS)) ? ticks_t'(LADDER_TICKS)
              : ticks_t'(message.protect_ticks);
          record.stp_mode = message.stp_mode;
        end
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = named_index;
        o_writes.ord_data = record;
        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = make_report(
          message,
          RPT_REPLACED,
          RSN_NONE,
          current.named_record.side,
          1'b0,
          1'b1,
          1'b0,
          current.named_record.participant,
          message.clord_id,
          current.named_record.handle,
          current.named_record.price,
          message.qty,
          leaves
        );
        // an iceberg that lost hidden quantity alone publishes nothing
        o_md_valid = shown != current.named_record.shown && !is_stop(current.named_record.ord_type);
        o_md = make_level_md(message, MD_LEVEL_CHANGE, current.named_record.side, level.price, level.shown,
                             level.count);
        o_done = 1'b1;
      end

      // entry of a resting order, below
      STEP_INSERT, STEP_JOIN: begin
      end

      // end of a clearing walk or snapshot, remainder of an IOC or market order, or a market
      // order with no liquidity
      STEP_FINISH: begin
        if (current.clear) begin
          if (current.clear_reason == RSN_PURGE) begin
            next_context.hdr.base_index = current.new_base;
            o_writes.hdr_wr  = 1'b1;
          end
          if (current.dry) begin
            o_md_valid = 1'b1;
            o_md = make_md(message, MD_SNAPSHOT_END, SIDE_BUY, '0, '0, '0, '0, '0);
          end else if (current.hdr.best_valid != '0 || current.hdr.stop_summary != '0) begin
            // the stops that a purge leaves give the best triggers in the new base
            next_context.hdr.best_valid = '0;
            o_writes.hdr_wr = 1'b1;
            next_context.resume_end = 1'b1;
            next_context.seek_side = (current.hdr.stop_summary[SIDE_BUY] != '0) ? SIDE_BUY : SIDE_SELL;
            next_context.seek_more = current.hdr.stop_summary[SIDE_BUY] != '0
                && current.hdr.stop_summary[SIDE_SELL] != '0;
          end
        end else if (current.market && !current.scan.limit_set) begin
          // a triggered stop was acknowledged, so its cancel is unsolicited
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = current.triggered
              ? own_report(current, RPT_UNSOLICITED, RSN_NO_LIQUIDITY, 1'b1, current.remaining, '0)
              : own_report(current, RPT_REJECT, RSN_NO_LIQUIDITY, 1'b1, current.qty, '0);
        end else begin
          // an order not yet acknowledged gets its ack ahead of the cancel
          remainder = own_report(current, RPT_UNSOLICITED, current.market ? RSN_MARKET_REMAINDER :
                                 RSN_IOC_REMAINDER, 1'b1, current.remaining, '0);
          o_rpt_valid = current.acked ? 2'b01 : 2'b11;
          o_rpt[0] = current.acked ? remainder
              : own_report(current, RPT_ACK, RSN_NONE, 1'b0, current.qty, current.remaining);
          o_rpt[1] = remainder;
        end
        if (!current.clear) begin
          o_unlink_valid[0] = 1'b1;
          o_unlink_index[0] = self_index;
        end
        if (current.clear && !current.dry && current.hdr.stop_summary != '0) begin
          next_context.step = STEP_SEEK;
        end else begin
          o_done = 1'b1;
        end
      end

      // a step of the auction walk
      STEP_AUCTION: begin
        next_context.hdr = i_auction.hdr;
        o_writes = i_auction.writes;
        o_rpt_valid = i_auction.rpt_valid;
        o_rpt = i_auction.rpt;
        o_md_valid = i_auction.md_valid;
        o_md = i_auction.md;
        o_unlink_valid = i_auction.unlink_valid;
        o_unlink_index = i_auction.unlink_index;
        o_fill = i_auction.fill;
        if (i_auction.back) begin
          next_context.step = STEP_HEAD;
        end
      end

      // one step of the walk across crossing levels, below
      STEP_WALK: begin
      end

      STEP_LOOKUP, STEP_LEVEL, STEP_TRIGGER, STEP_SEEK: begin
        next_context = stop_ctx;
        o_writes = stop_writes;
        o_rpt_valid = stop_rpt_valid;
        o_rpt = stop_rpt;
        o_unlink_valid[0] = stop_unlink_valid;
        o_unlink_index[0] = stop_unlink_index;
        o_done = stop_done;
      end

      default: begin
        o_done = 1'b1;
      end
    endcase

    // entry outputs replace the step's, which are empty where an entry runs
    if (enter || current.step == STEP_JOIN) begin
      next_context = entry_ctx;
      o_writes = entry_writes;
      o_rpt_valid[0] = entry_rpt_valid;
      o_rpt[0] = entry_rpt;
      o_md_valid = entry_md_valid;
      o_md = entry_md;
      o_unlink_valid[0] = entry_unlink_valid;
      o_unlink_index[0] = entry_unlink_index;
      o_done = entry_done;
    end

    // The walk step's outputs pass one select after the others are chosen, because they end
    // the fill path.
    if (current.step == STEP_WALK) begin
      next_context = walk_ctx;
      o_writes = walk_writes;
      o_rpt_valid = walk_rpt_valid;
      o_rpt = walk_rpt;
      o_md_valid = walk_md_valid;
      o_md = walk_md;
      o_unlink_valid = walk_unlink_valid;
      o_unlink_index = walk_unlink_index;
      o_fill = walk_fill;
      o_done = walk_done;
    end

    // In continuous trading a message that ends with a stop triggered goes on with the stop,
    // buy side first, in the same context and with the same sequence number.
    other_sides = triggered_sides(next_context.hdr, next_context.hdr.last_cidx, LADDER_W);
    if (current.step == STEP_WALK) begin
      triggered = walk_last_fill ? walk_fill_sides : walk_keep_sides;
    end else begin
      triggered = other_sides;
    end
    trigger_next = message.phase == PHASE_CONTINUOUS && !o_gone && (triggered != '0);
    if (o_done && trigger_next) begin
      o_done = 1'b0;
      next_context.step = STEP_LOOKUP;
      next_context.stop_book = 1'b1;
      next_context.side = triggered[SIDE_BUY] ? SIDE_BUY : SIDE_SELL;
      next_context.cidx = next_context.hdr.best_trigger[triggered[SIDE_BUY] ? SIDE_BUY : SIDE_SELL];
    end

    for (int i = 0; i < 2; i++) begin
      o_rpt[i].event_index = current.evidx + evidx_t'(i);
    end
    next_context.evidx = current.evidx + evidx_t'($countones(o_rpt_valid));
    if (o_done) begin
      next_context.busy = 1'b0;
    end
    if (!i_valid) begin
      o_writes = '0;
      o_rpt_valid = '0;
      o_md_valid = 1'b0;
      o_unlink_valid = '0;
      o_fill = 1'b0;
      o_done = 1'b0;
      o_gone = 1'b0;
    end
    o_writes.hdr_data = next_context.hdr;
    o_ctx = next_context;
  end

  // change of the last price for the state hash, against the header the step started from
  assign old_last = (i_ctx.step == STEP_HEAD) ? i_rd.hdr.last_price : i_ctx.hdr.last_price;
  assign o_last_change = (i_valid && o_writes.hdr_wr) ? (o_writes.hdr_data.last_price ^ old_last) : '0;

  // assertions
  // the head step takes a reference move modulo the ladder, and pre-trade sends a move of the
  // whole ladder or more as a full purge
  a_ref_move_in_ladder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_HEAD && message.kind == KIND_ADMIN && message.admin_op == ADMIN_INSTR_REF
      && message.ref_shift != {1'b1, {POS_W{1'b0}}} |-> ref_move > -MOVE_LIMIT && ref_move < MOVE_LIMIT);

  // stops trigger only in continuous trading, and only the best trigger's level
  a_trigger_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_ctx.busy && o_ctx.step == STEP_LOOKUP |-> message.phase == PHASE_CONTINUOUS);

  a_trigger_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_ctx.busy && o_ctx.step == STEP_LOOKUP
      |-> o_ctx.hdr.best_valid[o_ctx.side] && o_ctx.cidx == o_ctx.hdr.best_trigger[o_ctx.side]
      && o_ctx.hdr.stop_summary[o_ctx.side][widx_t'(o_ctx.cidx[LADDER_W-1:WORD_BITS])]);

  // between messages the best trigger of a side is valid exactly when its stop ladder holds
  // stops, and its word is marked in the summary
  for (genvar s = 0; s < 2; s++) begin : g_best_check
    a_best_at_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && o_done |-> (o_ctx.hdr.stop_summary[s] != '0) == o_ctx.hdr.best_valid[s]
        && (!o_ctx.hdr.best_valid[s]
        || o_ctx.hdr.stop_summary[s][widx_t'(o_ctx.hdr.best_trigger[s][LADDER_W-1:WORD_BITS])]));
  end

  a_walk_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_WALK && i_plan.bkt_rd |-> entry_hit);

endmodule
