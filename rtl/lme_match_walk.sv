module lme_match_walk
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
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    // records are sized for the largest build and a step reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t            i_ctx,
    input  plan_t           i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ord_rec_t        i_ord_data,
    input  oidx_t           i_next_data,
    input  lvl_rec_t        i_lvl_data,
    input  word_t           i_bmp_data,
    input  lidx_t           i_hit_index,
    input  alloc_t          i_alloc,
    output ctx_t            o_ctx,
    output writes_t         o_writes,
    output logic      [1:0] o_rpt_valid,
    output report_t   [1:0] o_rpt,
    output logic            o_md_valid,
    output md_event_t       o_md,
    output logic      [1:0] o_unlink_valid,
    output oidx_t     [1:0] o_unlink_index,
    output logic            o_fill,
    output logic            o_last_fill,
    output logic            o_done
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  ctx_t current;
  ctx_t next_context;
  core_msg_t message;
  logic up;
  side_e opposite;
  oidx_t self_index;
  logic [WORD_W-1:0] base_word;
  lidx_t hit_index;

  // resting order against the aggressor
  ord_rec_t rest;
  oidx_t rest_index;
  logic prorata;
  logic self_trade;
  logic time_fill;
  qty_t time_fill_qty;
  qty_t time_agg_rem;
  qty_t time_rest_leaves;
  qty_t time_rest_shown;
  level_qty_t time_level_shown;
  logic time_refresh;
  logic time_agg_cancel;
  logic time_rest_cancel;
  logic time_agg_end;
  logic time_rest_end;
  logic alloc_fill;
  qty_t fill_qty;
  qty_t agg_rem;
  qty_t rest_leaves;
  logic agg_cancel;
  logic rest_cancel;
  logic agg_end;
  logic rest_end;
  qty_t rest_shown;
  level_qty_t level_shown;
  logic refresh;
  logic alloc_refresh;
  logic [QTY_W:0] alloc_display_sum;
  logic alloc_display_below;
  qty_t alloc_shown;
  level_qty_t alloc_level_shown;
  (* keep *) level_qty_t alloc_level_less_fill;
  (* keep *) level_qty_t alloc_level_less_shown;
  (* keep *) level_qty_t alloc_level_refreshed;
  (* keep *) level_qty_t alloc_level_refreshed_rest;
  logic moved;
  oidx_t moved_next;
  logic pass_end;

  logic report_slot;

  // stop passes of a clearing walk
  logic stops_ahead;

  assign current = i_ctx;
  assign message = i_ctx.msg;
  assign up = (i_ctx.side == SIDE_BUY) ^ i_ctx.reverse;
  assign opposite = side_e'(~i_ctx.side);
  assign self_index = oidx_t'(i_ctx.handle[ORDER_W-1:0]);
  assign base_word = i_ctx.hdr.base_index[LADDER_W-1:WORD_BITS];
  assign hit_index = i_hit_index;

  // price-time allocation, and every order of a clearing walk as a self-trade
  assign rest = i_ord_data;
  assign self_trade = (i_ctx.stp_group != '0) && (i_ord_data.stp_group == i_ctx.stp_group);

  lme_price_time_fill u_alloc (
      .i_agg_rem     (i_ctx.remaining),
      .i_rest_leaves (i_ord_data.leaves),
      .i_rest_shown  (i_ord_data.shown),
      .i_rest_display(i_ord_data.display),
      .i_level_shown (i_ctx.walk_queue[0].rec.shown),
      .i_hidden      (i_ctx.hidden),
      .i_self_trade  (self_trade || i_ctx.clear),
      .i_stp_mode    (i_ctx.clear ? STP_CANCEL_OLDEST : i_ctx.msg.stp_mode),
      .o_fill        (time_fill),
      .o_fill_qty    (time_fill_qty),
      .o_agg_rem     (time_agg_rem),
      .o_rest_leaves (time_rest_leaves),
      .o_rest_shown  (time_rest_shown),
      .o_level_shown (time_level_shown),
      .o_refresh     (time_refresh),
      .o_agg_cancel  (time_agg_cancel),
      .o_rest_cancel (time_rest_cancel),
      .o_agg_end     (time_agg_end),
      .o_rest_end    (time_rest_end)
  );

  // pro-rata, where the allocation unit names the order and its fill. The aggressor ends only
  // at the level's last entry, because group orders after its last fill are still cancelled
  // under cancel oldest. A fill step without an entry is a level of one order, which the
  // price-time rule fills the same way.
  assign prorata = (ALLOC_MODE == ALLOC_PRO_RATA) && i_alloc.valid;
  assign rest_index = prorata ? i_alloc.index : i_ctx.order;
  assign alloc_fill = prorata ? i_alloc.rest_valid && !i_alloc.rest_cancel : time_fill;
  assign fill_qty = prorata ? i_alloc.fill : time_fill_qty;
  assign agg_rem = prorata ? i_ctx.remaining - i_alloc.fill : time_agg_rem;
  assign rest_leaves = prorata ? (i_alloc.rest_cancel ? '0 : rest.leaves - i_alloc.fill)
      : time_rest_leaves;
  assign agg_cancel = prorata ? i_alloc.agg_cancel : time_agg_cancel;
  assign rest_cancel = prorata ? i_alloc.rest_cancel : time_rest_cancel;
  assign agg_end = prorata ? i_alloc.agg_cancel || (agg_rem == '0 && i_alloc.level_end)
      : time_agg_end;
  assign rest_end = prorata
      ? i_alloc.rest_valid && (i_alloc.rest_cancel || rest.leaves == i_alloc.fill) : time_rest_end;

  // An entry that uses up the shown quantity of an order with hidden quantity refreshes it.
  // The order's new shown quantity and the level's shown sum are formed for each case beside
  // the compares, as in the price-time fill, so no subtraction follows the selects.
  assign alloc_refresh = prorata && alloc_fill && i_alloc.leaves == '0 && rest.leaves != rest.shown;
  assign alloc_display_sum = {1'b0, rest.display} + {1'b0, i_alloc.fill};
  assign alloc_display_below = alloc_display_sum < {1'b0, rest.leaves};
  assign alloc_level_less_fill = level_less(i_ctx.walk_queue[0].rec.shown, i_alloc.fill);
  assign alloc_level_less_shown = level_less(i_ctx.walk_queue[0].rec.shown, rest.shown);
  assign alloc_level_refreshed = level_offset(i_ctx.walk_queue[0].rec.shown, level_delta(rest.display, i_alloc.fill));
  assign alloc_level_refreshed_rest = level_offset(
      i_ctx.walk_queue[0].rec.shown, {2'b00, rest.leaves} - {1'b0, i_alloc.fill, 1'b0}
  );

  always_comb begin
    if (i_alloc.rest_cancel) begin
      alloc_shown = '0;
      alloc_level_shown = alloc_level_less_shown;
    end else if (!alloc_refresh) begin
      alloc_shown = i_alloc.leaves;
      alloc_level_shown = alloc_level_less_fill;
    end else if (alloc_display_below) begin
      alloc_shown = rest.display;
      alloc_level_shown = alloc_level_refreshed;
    end else begin
      alloc_shown = rest.leaves - i_alloc.fill;
      alloc_level_shown = alloc_level_refreshed_rest;
    end
  end

  assign rest_shown = prorata ? alloc_shown : time_rest_shown;
  assign level_shown = prorata ? alloc_level_shown : time_level_shown;

  // A refreshed order moves behind the level's tail, unless it is the tail. The shown pass is
  // always at the head, so its next order and the old tail are all the move needs.
  // An entry's order that refreshes is the level's head, and the entry names its next order.
  assign refresh = prorata ? alloc_refresh : time_refresh;
  assign moved = prorata ? alloc_refresh && i_alloc.next_valid
      : refresh && (i_ctx.order != i_ctx.walk_queue[0].rec.tail);
  assign moved_next = prorata ? i_alloc.next : i_next_data;
  assign pass_end = !i_ctx.hidden && (i_ctx.order == i_ctx.last);

  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    slot_t [SLOTS-1:0] queue;
    logic loaded_before;
    logic level_done;
    logic level_empty;
    logic stop;
    logic dry_stop;
    logic walk_over;
    logic [WORD_W-1:0] word;
    word_t bits;

    next_context = current;
    o_writes = '0;
    o_rpt_valid = '0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_unlink_valid = '0;
    o_unlink_index = '0;
    o_fill = 1'b0;
    o_last_fill = 1'b0;
    o_done = 1'b0;
    report_slot = 1'b0;
    stops_ahead = 1'b0;
    record = '0;
    level = '0;
    queue = current.walk_queue;
    loaded_before = 1'b0;
    level_done = 1'b0;
    level_empty = 1'b0;
    stop = 1'b0;
    dry_stop = 1'b0;
    walk_over = 1'b0;
    word = '0;
    bits = '0;

    next_context.scan = i_plan.scan;
    if (i_plan.pf_load) begin
      next_context.scan.prefetch_valid = 1'b1;
      next_context.scan.prefetch_bits  = i_bmp_data;
    end
    if (i_plan.lvl_rd) begin
      queue[i_plan.lvl_slot].rec   = i_lvl_data;
      queue[i_plan.lvl_slot].state = SLOT_LOADED;
    end
    if (i_plan.bkt_rd) begin
      queue[i_plan.found_slot] = '{
          state: SLOT_INDEXED,
          idx: hit_index,
          rel: i_plan.found_rel,
          word: i_plan.found_word,
          rec: '0
      };
    end
    if (i_plan.found && !current.acked && !current.dry) begin
      o_rpt_valid[0] = 1'b1;
      o_rpt[0] = own_report(current, RPT_ACK, RSN_NONE, 1'b0, current.qty, current.remaining);
      report_slot = 1'b1;
      next_context.acked = 1'b1;
    end

    loaded_before = current.walk_queue[0].state == SLOT_LOADED;
    level = current.walk_queue[0].rec;
    if (loaded_before && current.dry) begin
      // fill-or-kill count, by level or by order under a self-trade group
      if (current.stp_group == '0) begin
        next_context.dry_sum = level_sum(current.dry_sum, level.qty);
        level_done = 1'b1;
        if (current.clear) begin
          o_md_valid = 1'b1;
          o_md = make_level_md(message, MD_SNAPSHOT_LEVEL, opposite, level.price, level.shown, level.count);
        end
      end else begin
        // Within a level dry_sum adds the shown quantities and dry_whole the totals, because a
        // same-group order further on stops the walk before any hidden quantity of the level
        // trades. At the level's last order the totals count.
        level_done = current.order == level.tail;
        if (self_trade && current.msg.stp_mode != STP_CANCEL_OLDEST) begin
          dry_stop = 1'b1;
        end else if (level_done) begin
          next_context.dry_sum   = level_plus(current.dry_whole, self_trade ? '0 : rest.leaves);
          next_context.dry_whole = next_context.dry_sum;
        end else if (!self_trade) begin
          next_context.dry_sum   = level_plus(current.dry_sum, rest.shown);
          next_context.dry_whole = level_plus(current.dry_whole, rest.leaves);
        end
        next_context.order = i_next_data;
      end
    end else if (loaded_before && i_plan.fill) begin
      // fill or self-trade cancel against the oldest order, or the order the allocation names
      level.qty   = level_less(level.qty, rest_cancel ? rest.leaves : fill_qty);
      level.shown = level_shown;
      if (rest_end) begin
        level.count = level.count - 1;
      end
      if (rest_end && !prorata) begin
        level.head = i_next_data;
        level.top  = 1'b0;
      end
      // refresh: the order goes behind the old tail, in the step of its fill
      if (refresh) begin
        level.top = 1'b0;
      end
      if (moved) begin
        level.head = moved_next;
        level.tail = rest_index;
        o_writes.next_wr = 1'b1;
        o_writes.next_addr = current.walk_queue[0].rec.tail;
        o_writes.next_data = rest_index;
        o_writes.prev_wr = 1'b1;
        o_writes.prev_addr = rest_index;
        o_writes.prev_data = current.walk_queue[0].rec.tail;
      end
      if (rest_end && prorata) begin
        if (!i_alloc.prev_valid) begin
          level.head = i_alloc.next;
          level.top  = 1'b0;
        end else if (i_alloc.next_valid) begin
          o_writes.next_wr   = 1'b1;
          o_writes.next_addr = i_alloc.prev;
          o_writes.next_data = i_alloc.next;
        end
        if (!i_alloc.next_valid) begin
          level.tail = i_alloc.prev;
        end else if (i_alloc.prev_valid) begin
          o_writes.prev_wr   = 1'b1;
          o_writes.prev_addr = i_alloc.next;
          o_writes.prev_data = i_alloc.prev;
        end
      end
      if (alloc_fill) begin
        // the last price follows every fill
        o_last_fill = 1'b1;
        next_context.hdr.last_price = current.walk_queue[0].rec.price;
        next_context.hdr.last_cidx = circular_pos(current.walk_queue[0].rel, current.hdr.base_index, LADDER_W);
        o_writes.hdr_wr = 1'b1;
        next_context.traded = current.traded + fill_qty;
        // an order filled in both passes counts once
        next_context.orders = current.orders + (current.hidden ? '0 : qty_t'(1));
        next_context.remaining = agg_rem;
        o_fill = 1'b1;
        o_rpt_valid = 2'b11;
        o_rpt[0] = make_report(
          message,
          RPT_FILL,
          RSN_NONE,
          current.side,
          1'b1,
          1'b0,
          agg_rem == '0,
          message.participant,
          current.clord_id,
          current.handle,
          level.price,
          fill_qty,
          agg_rem
        );
        o_rpt[1] = rest_report(rest, message, RPT_FILL, RSN_NONE, 1'b0, rest_leaves == '0, level.price,
                               fill_qty, rest_leaves);
      end else begin
        // under cancel both the resting order's cancel comes first
        next_context.changed = current.changed || rest_cancel;
        if (rest_cancel) begin
          o_rpt_valid[report_slot] = 1'b1;
          o_rpt[report_slot] = rest_report(
            rest,
            message,
            RPT_UNSOLICITED,
            current.clear ? current.clear_reason : RSN_SELF_TRADE,
            1'b0,
            1'b1,
            rest.price,
            rest.leaves,
            '0
          );
          report_slot = 1'b1;
        end
        if (agg_cancel) begin
          o_rpt_valid[report_slot] = 1'b1;
          o_rpt[report_slot] = own_report(current, RPT_UNSOLICITED, RSN_SELF_TRADE, 1'b1, current.remaining, '0);
        end
      end
      record = rest;
      record.leaves = rest_leaves;
      record.shown = rest_shown;
      record.live = !rest_end;
      o_writes.ord_wr = !prorata || i_alloc.rest_valid;
      o_writes.ord_addr = rest_index;
      o_writes.ord_data = record;
      if (rest_end) begin
        o_unlink_valid[0] = 1'b1;
        o_unlink_index[0] = rest_index;
      end
      if (agg_end) begin
        o_unlink_valid[1] = 1'b1;
        o_unlink_index[1] = self_index;
      end
      next_context.order = (rest_end || moved) ? i_next_data : current.order;
      queue[0].rec = level;
      stop = agg_end;
      level_empty = level.count == '0;
      level_done = prorata ? i_alloc.level_end : level_empty;
      // a divided level that leaves the aggressor with quantity holds only refreshed orders,
      // and the hidden pass takes them before the next level
      if (prorata && i_alloc.level_end && !stop && !level_empty) begin
        level_done = 1'b0;
        next_context.hidden = 1'b1;
        next_context.order = level.head;
      end
      // past the level's tail on arrival, only refreshed orders are left for the hidden pass
      if (pass_end && !prorata && !stop && !level_empty) begin
        next_context.hidden = 1'b1;
      end
      if (level_empty) begin
        // the level leaves the book
        o_writes.way_wr = 1'b1;
        o_writes.way_sel = way_select(current.walk_queue[0].idx, LEVEL_W);
        o_writes.way_addr = way_bucket(current.walk_queue[0].idx, LEVEL_W);
        o_writes.way_data = '0;
        word = current.walk_queue[0].rel[LADDER_W-1:WORD_BITS] + base_word;
        bits = current.walk_queue[0].word & beyond_mask(current.walk_queue[0].rel[WORD_BITS-1:0], up);
        o_writes.bmp_wr = 1'b1;
        o_writes.bmp_addr = book_bitmap_addr(current.stop_book, message.instrument, opposite, widx_t'(word),
                                             INSTR_IDX_W, WORD_W);
        o_writes.bmp_data = bits;
        if (bits == '0 && current.stop_book) begin
          next_context.hdr.stop_summary[opposite][widx_t'(word)] = 1'b0;
          o_writes.hdr_wr = 1'b1;
        end else if (bits == '0) begin
          next_context.hdr.summary[opposite][widx_t'(word)] = 1'b0;
          o_writes.hdr_wr = 1'b1;
        end
      end else if (stop || level_done) begin
        o_writes.lvl_wr   = 1'b1;
        o_writes.lvl_addr = current.walk_queue[0].idx;
        o_writes.lvl_data = level;
      end
      // a clearing walk gives one level record per order, an aggression one per level
      if ((level_done || stop) && next_context.traded != '0) begin
        o_md_valid = 1'b1;
        o_md = make_trade_md(message, current.side, level.price, next_context.traded, next_context.orders,
                             level.shown, level.count);
      end else if (!current.stop_book && (current.clear || ((level_done || stop) && next_context.changed))) begin
        o_md_valid = 1'b1;
        o_md = make_level_md(
          message,
          level_empty ? MD_LEVEL_DELETE : MD_LEVEL_CHANGE,
          opposite,
          level.price,
          level.shown,
          level.count
        );
      end
    end

    // advance the queue past a finished level
    if (level_done) begin
      for (int k = 0; k < SLOTS - 1; k++) begin
        queue[k] = queue[k+1];
      end
      queue[SLOTS-1] = '0;
    end
    if (queue[0].state == SLOT_LOADED && (level_done || !loaded_before)) begin
      next_context.order   = queue[0].rec.head;
      next_context.last    = queue[0].rec.tail;
      next_context.hidden  = 1'b0;
      next_context.traded  = '0;
      next_context.orders  = '0;
      next_context.changed = 1'b0;
    end
    next_context.walk_queue = queue;

    walk_over = queue[0].state == SLOT_EMPTY && next_context.scan.scan_end;
    stops_ahead = current.clear && !current.dry && !current.clear_stops
        && (next_context.hdr.stop_summary != '0);
    if (current.dry && !current.clear) begin
      if (next_context.dry_sum >= level_qty_t'(current.qty)) begin
        next_context = start_walk(next_context, 1'b0);
        next_context.acked = 1'b1;
        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = own_report(current, RPT_ACK, RSN_NONE, 1'b0, current.qty, current.remaining);
      end else if (dry_stop || walk_over) begin
        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = own_report(
          current,
          RPT_REJECT,
          (current.market && !next_context.scan.limit_set) ? RSN_NO_LIQUIDITY : RSN_FOK_UNFILLABLE,
          1'b1,
          current.qty,
          '0
        );
        o_unlink_valid[0] = 1'b1;
        o_unlink_index[0] = self_index;
        o_done = 1'b1;
      end
    end else if (stop) begin
      o_done = 1'b1;
    end else if (walk_over && current.clear && !current.clear_second
        && !(current.clear_stops && next_context.hdr.stop_summary[SIDE_BUY] == '0)) begin
      next_context.side = side_e'(~current.side);
      next_context.rel = current.second_limit;
      next_context.reverse = current.second_reverse;
      next_context = start_walk(next_context, current.dry);
      next_context.clear_second = 1'b1;
    end else if (walk_over && stops_ahead) begin
      // after the book, the sell stops and then the buy stops, each pass only when that
      // ladder holds stops
      next_context.clear_stops = 1'b1;
      next_context.stop_book = 1'b1;
      if (next_context.hdr.stop_summary[SIDE_SELL] != '0) begin
        next_context.side = SIDE_BUY;
        next_context.rel = current.first_limit;
        next_context.reverse = current.first_reverse;
        next_context = start_walk(next_context, 1'b0);
        next_context.clear_second = 1'b0;
      end else begin
        next_context.side = SIDE_SELL;
        next_context.rel = current.second_limit;
        next_context.reverse = current.second_reverse;
        next_context = start_walk(next_context, 1'b0);
        next_context.clear_second = 1'b1;
      end
    end else if (walk_over) begin
      next_context.step = (current.tif == TIF_DAY && !current.market && !current.clear) ? STEP_INSERT : STEP_FINISH;
    end
    o_ctx = next_context;
  end

  // assertions
  a_fill_has_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill |-> i_ctx.walk_queue[0].state == SLOT_LOADED);

  a_resting_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && (!prorata || i_alloc.rest_valid) |-> i_ord_data.live);

  a_empty_level_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && prorata && i_alloc.rest_valid && i_alloc.index == i_ctx.walk_queue[0].rec.tail
      && i_alloc.index == i_ctx.walk_queue[0].rec.head && rest_end
      |-> i_alloc.level_end);

  a_walk_level_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.lvl_rd |-> i_lvl_data.count != '0);

  a_walk_reports_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_rpt_valid != 2'b10);

  // the ack comes with the first level found, before any level is loaded, so that it never
  // shares a step with a fill or a self-trade cancel
  a_ack_without_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.found && !i_ctx.acked && !i_ctx.dry |-> i_ctx.walk_queue[0].state != SLOT_LOADED);

  // price-time fill rule
  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !prorata
      |-> time_fill_qty <= i_ctx.remaining && time_fill_qty <= i_ord_data.leaves);

  a_fill_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !prorata && time_fill
      |-> time_agg_end || time_rest_end || time_refresh);

  // the shown pass takes no more than the shown quantity, and a resting order keeps showing some
  a_fill_within_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !prorata && !i_ctx.hidden |-> time_fill_qty <= i_ord_data.shown);

  a_rest_shows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !rest_end && o_writes.ord_wr
      |-> rest_shown != '0 && rest_shown <= rest_leaves);

  // an order that the walk ends is written with nothing left
  a_ended_order_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && rest_end && o_writes.ord_wr
      |-> o_writes.ord_data.leaves == '0 && o_writes.ord_data.shown == '0);

  // both passes fill at the head, and the hidden pass meets only orders that refreshed
  a_fill_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !prorata |-> i_ctx.order == i_ctx.walk_queue[0].rec.head);

  a_hidden_pass_no_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && i_ctx.hidden |-> !time_refresh && !self_trade);

  // a stop is never filled while it rests: only clearing walks go through the stop book
  a_stop_book_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.stop_book |-> i_ctx.clear && !i_ctx.dry);

  a_stop_never_fills :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && is_stop(i_ord_data.ord_type) |-> !alloc_fill && !o_fill);

  a_cancel_is_self_trade :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry && !prorata
      |-> (time_agg_cancel || time_rest_cancel) == (self_trade || i_ctx.clear));

endmodule
