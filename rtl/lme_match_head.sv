module lme_match_head
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter int LADDER_TICKS = 2048
) (
    // records are sized for the largest build and the head step reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t      i_ctx,
    input  book_rd_t  i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output ctx_t      o_ctx,
    output logic      o_enter,
    output logic      o_rpt_valid,
    output report_t   o_rpt,
    output logic      o_md_valid,
    output md_event_t o_md,
    output logic      o_hdr_wr,
    output logic      o_unlink_valid,
    output logic      o_done,
    output logic      o_gone
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);

  ctx_t current;
  ctx_t next_context;
  core_msg_t message;
  logic purge_all;
  logic walker;
  logic [LADDER_W-1:0] move_ticks;
  logic [LADDER_W-1:0] moved_base;
  logic [LADDER_W-1:0] purge_limit;

  // crossing test of a new order or a replace
  side_e head_side;
  side_e head_opposite;
  logic [WORD_W-1:0] head_base_word;
  logic [LADDER_W-1:0] head_rel;
  logic [WORDS-1:0] head_summary_rel;
  word_t head_word;
  logic head_crosses;
  logic head_before;
  logic head_first;

  // stops: a new stop's trigger, or a replace's new trigger, already reached by the last price
  logic new_stop;
  logic stop_price;
  logic replace_stop_price;
  logic type_differs;

  assign current = i_ctx;
  assign message = i_ctx.msg;
  assign walker = walker_cancel(i_ctx.msg);

  // reference move in ticks, whole words, modulo the ladder
  assign purge_all = i_ctx.msg.ref_shift == {1'b1, {POS_W{1'b0}}};
  assign move_ticks = LADDER_W'(i_ctx.msg.ref_shift) << WORD_BITS;
  assign moved_base = i_rd.hdr.base_index[LADDER_W-1:0] + move_ticks;
  assign purge_limit = i_ctx.msg.ref_shift[POS_W] ? move_ticks : move_ticks - 1'b1;

  // opposite orders at or better than the new order's price: summary words before its own
  // word in walk order, then the bits of its own word
  assign head_side = (i_ctx.msg.msg_type == MSG_REPLACE) ? i_rd.ord.side : i_ctx.msg.side;
  assign head_opposite = side_e'(~head_side);
  assign head_base_word = i_rd.hdr.base_index[LADDER_W-1:WORD_BITS];
  assign head_rel = i_ctx.msg.cidx[LADDER_W-1:0] - i_rd.hdr.base_index[LADDER_W-1:0];
  assign head_word = i_rd.hdr.summary[head_opposite][widx_t'(i_ctx.msg.cidx[LADDER_W-1:WORD_BITS])]
      ? i_rd.bmp[head_opposite] : '0;

  always_comb begin
    logic [WORD_W-1:0] circular;
    logic [WORD_W-1:0] own_word;
    logic up;
    up = head_side == SIDE_BUY;
    own_word = head_rel[LADDER_W-1:WORD_BITS];
    head_before = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      circular = WORD_W'(i) + head_base_word;
      head_summary_rel[i] = i_rd.hdr.summary[head_opposite][widx_t'(circular)];
      if (head_summary_rel[i] && (up ? (WORD_W'(i) < own_word) : (WORD_W'(i) > own_word))) begin
        head_before = 1'b1;
      end
    end
    head_first   = !head_before && head_word != '0;
    head_crosses = head_before || (head_word & ~beyond_mask(head_rel[WORD_BITS-1:0], up)) != '0;
  end

  assign new_stop = i_ctx.msg.kind == KIND_GATEWAY && i_ctx.msg.msg_type == MSG_NEW
      && is_stop(i_ctx.msg.ord_type);
  assign stop_price = stop_reached(i_rd.hdr, i_ctx.msg.side, i_ctx.msg.trigger_cidx,
                                   i_rd.hdr.last_cidx, LADDER_W);
  assign replace_stop_price = is_stop(i_rd.ord.ord_type)
      && stop_reached(i_rd.hdr, i_rd.ord.side, i_ctx.msg.trigger_cidx, i_rd.hdr.last_cidx, LADDER_W);
  assign type_differs = i_ctx.msg.msg_type == MSG_REPLACE && i_ctx.msg.ord_type != i_rd.ord.ord_type;

  always_comb begin
    qty_t filled;
    logic known;
    reason_e replace_reason;

    next_context = current;
    o_enter = 1'b0;
    o_rpt_valid = 1'b0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_hdr_wr = 1'b0;
    o_unlink_valid = 1'b0;
    o_done = 1'b0;
    o_gone = 1'b0;
    filled = '0;
    known = 1'b0;
    replace_reason = RSN_NONE;

    next_context.hdr = i_rd.hdr;
    if (message.kind == KIND_GATEWAY && message.msg_type == MSG_NEW) begin
      next_context.side = message.side;
      next_context.stp_group = message.stp_group;
      next_context.handle = message.handle;
      next_context.clord_id = message.clord_id;
      next_context.price = message.price;
      next_context.cidx = message.cidx;
      next_context.rel = relative_pos(message.cidx, i_rd.hdr.base_index, LADDER_W);
      next_context.qty = message.qty;
      next_context.remaining = message.qty;
      next_context.market = message.ord_type == ORD_MARKET;
      next_context.tif = message.tif;
      // a triggered stop was acknowledged as a stop
      next_context.acked = current.triggered;
      // pre-trade made a market order of a call phase a day order at its protection limit
      if (next_context.market && (message.phase == PHASE_PRE_OPEN || message.phase == PHASE_CLOSING)) begin
        next_context.price = message.call_price;
        next_context.market = 1'b0;
        next_context.tif = TIF_DAY;
      end
      if (new_stop) begin
        // a stop rests at its trigger in the stop book, in any phase, unless already reached
        next_context.cidx = message.trigger_cidx;
        next_context.rel = relative_pos(message.trigger_cidx, i_rd.hdr.base_index, LADDER_W);
        next_context.market = 1'b0;
        next_context.tif = TIF_DAY;
        if (stop_price) begin
          o_rpt_valid = 1'b1;
          o_rpt = own_report(next_context, RPT_REJECT, RSN_STOP_PRICE, 1'b1, message.qty, '0);
          o_unlink_valid = 1'b1;
          o_done = 1'b1;
        end else begin
          o_enter = 1'b1;
        end
      end else if (message.phase == PHASE_CONTINUOUS
          && (next_context.market || message.tif == TIF_FOK || head_crosses)) begin
        next_context = start_walk(next_context, message.tif == TIF_FOK);
        // the best opposite word was read with the header, so the scan starts with it
        if (!next_context.market && head_first) begin
          next_context.scan.prefetch_valid = 1'b1;
          next_context.scan.prefetch_word = widx_t'(head_rel[LADDER_W-1:WORD_BITS]);
          next_context.scan.prefetch_bits = head_word;
        end
      end else if (message.phase == PHASE_CONTINUOUS && message.tif != TIF_DAY) begin
        next_context.step = STEP_FINISH;
      end else begin
        o_enter = 1'b1;
      end
    end else if (message.kind == KIND_GATEWAY
        && (message.msg_type == MSG_CANCEL || message.msg_type == MSG_REPLACE)) begin
      next_context.named_record = i_rd.ord;
      next_context.crosses = head_crosses;
      next_context.named_prev = i_rd.prev;
      next_context.named_next = i_rd.next;
      filled = i_rd.ord.qty - i_rd.ord.leaves;
      known = i_rd.ord.live && i_rd.ord.handle == message.handle
          && i_rd.ord.participant == message.participant
          && i_rd.ord.instrument == message.instrument;
      // a replace is checked as the type of the order it names, and its new trigger against the
      // last price, before the filled quantity
      if (!known) begin
        replace_reason = RSN_UNKNOWN_HANDLE;
      end else if (type_differs) begin
        replace_reason = RSN_FIELD;
      end else if (message.msg_type == MSG_REPLACE && replace_stop_price) begin
        replace_reason = RSN_STOP_PRICE;
      end else if (message.msg_type == MSG_REPLACE && message.qty <= filled) begin
        replace_reason = RSN_REPLACE_FILLED;
      end
      if (!known && walker) begin
        o_gone = 1'b1;
        o_done = 1'b1;
      end else if (replace_reason != RSN_NONE) begin
        o_rpt_valid = 1'b1;
        o_rpt = make_report(
          message,
          RPT_REJECT,
          replace_reason,
          (replace_reason == RSN_REPLACE_FILLED) ? i_rd.ord.side : message.side,
          1'b0,
          1'b0,
          1'b0,
          message.participant,
          message.clord_id,
          message.handle,
          message.price,
          message.qty,
          (replace_reason == RSN_REPLACE_FILLED) ? i_rd.ord.leaves : '0
        );
        o_done = 1'b1;
      end else if (message.msg_type == MSG_REPLACE && message.price == i_rd.ord.price
          && message.qty < i_rd.ord.qty && message.display == i_rd.ord.display
          && (!is_stop(i_rd.ord.ord_type) || message.trigger_cidx == i_rd.ord.cidx)) begin
        next_context.step = STEP_INPLACE;
      end else begin
        next_context.step = STEP_REMOVE;
      end
    end else if (message.kind == KIND_ADMIN && message.reason == RSN_NONE
        && message.admin_op == ADMIN_INSTR_PHASE && !current.auctioned
        && ((message.pos[2:0] == PHASE_PRE_OPEN && message.phase == PHASE_CONTINUOUS)
        || (message.pos[2:0] == PHASE_CLOSING && message.phase == PHASE_CLOSED))) begin
      // the auction walk uncrosses first, then the head step runs again for the phase
      // record and the expiry
      next_context.step = STEP_AUCTION;
      next_context.auctioned = 1'b1;
    end else if (message.kind == KIND_ADMIN && message.reason == RSN_NONE
        && (message.admin_op == ADMIN_INSTR_CANCEL
        || (message.admin_op == ADMIN_INSTR_PHASE && message.phase == PHASE_CLOSED)
        || (message.admin_op == ADMIN_INSTR_REF && message.ref_shift != '0))) begin
      // resting orders leave, the sell side first, then the buy side
      next_context.side = SIDE_BUY;
      next_context.market = 1'b0;
      next_context.acked = 1'b1;
      next_context.clear = 1'b1;
      next_context.clear_reason = (message.admin_op == ADMIN_INSTR_PHASE) ? RSN_EXPIRY
          : (message.admin_op == ADMIN_INSTR_REF) ? RSN_PURGE : RSN_INSTR_CANCEL;
      next_context.clear_second = 1'b0;
      next_context.clear_stops = 1'b0;
      next_context.stop_book = 1'b0;
      next_context.new_base = i_rd.hdr.base_index;
      next_context.rel = pos_t'(LADDER_TICKS - 1);
      next_context.reverse = 1'b0;
      next_context.second_limit = '0;
      next_context.second_reverse = 1'b0;
      if (message.admin_op == ADMIN_INSTR_REF && !purge_all) begin
        // a move purges the words that leave the ladder, at the low end for a move up
        next_context.new_base = pos_t'(moved_base);
        next_context.rel = pos_t'(purge_limit);
        next_context.reverse = message.ref_shift[POS_W];
        next_context.second_limit = next_context.rel;
        next_context.second_reverse = !message.ref_shift[POS_W];
      end
      next_context.first_limit = next_context.rel;
      next_context.first_reverse = next_context.reverse;
      next_context = start_walk(next_context, 1'b0);
      // the phase record goes ahead of the expiries
      if (message.admin_op == ADMIN_INSTR_PHASE) begin
        o_md_valid = 1'b1;
        o_md = make_md(message, MD_PHASE, SIDE_BUY, '0, qty_t'(message.phase), '0, '0, '0);
      end
    end else if (message.kind == KIND_ADMIN && message.reason == RSN_NONE && message.admin_op == ADMIN_SNAPSHOT) begin
      // a walk that writes nothing: the bids from low to high, then the asks
      next_context.side = SIDE_SELL;
      next_context.market = 1'b0;
      next_context.acked = 1'b1;
      next_context.clear = 1'b1;
      next_context.clear_reason = RSN_NONE;
      next_context.clear_second = 1'b0;
      next_context.clear_stops = 1'b0;
      next_context.stop_book = 1'b0;
      next_context.new_base = i_rd.hdr.base_index;
      next_context.rel = pos_t'(LADDER_TICKS - 1);
      next_context.reverse = 1'b1;
      next_context.second_limit = pos_t'(LADDER_TICKS - 1);
      next_context.second_reverse = 1'b0;
      next_context = start_walk(next_context, 1'b1);
      o_md_valid = 1'b1;
      o_md = make_md(message, MD_SNAPSHOT_BEGIN, SIDE_BUY, '0, '0, '0, '0, '0);
    end else if (message.kind == KIND_ADMIN && message.reason == RSN_NONE
        && message.admin_op == ADMIN_INSTR_PHASE) begin
      o_md_valid = 1'b1;
      o_md = make_md(message, MD_PHASE, SIDE_BUY, '0, qty_t'(message.phase), '0, '0, '0);
      o_done = 1'b1;
    end else begin
      o_done = 1'b1;
    end

    // the last price becomes the reference price, at its position in the new base
    if (message.kind == KIND_ADMIN && message.reason == RSN_NONE && !current.auctioned
        && (message.admin_op == ADMIN_INSTR_REF || message.admin_op == ADMIN_INSTR_TICK
        || message.admin_op == ADMIN_INSTR_ENABLE)) begin
      next_context.hdr.last_price = message.call_price;
      next_context.hdr.last_cidx =
          (message.admin_op == ADMIN_INSTR_REF && !purge_all)
          ? circular_pos(message.pos, pos_t'(moved_base), LADDER_W)
          : circular_pos(message.pos, i_rd.hdr.base_index, LADDER_W);
      o_hdr_wr = 1'b1;
    end

    o_ctx = next_context;
  end

endmodule
