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
    output logic      o_done,
    output logic      o_gone
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);

  ctx_t c;
  ctx_t n;
  core_msg_t m;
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

  assign c = i_ctx;
  assign m = i_ctx.msg;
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

  always_comb begin
    qty_t filled;
    logic known;

    n = c;
    o_enter = 1'b0;
    o_rpt_valid = 1'b0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_done = 1'b0;
    o_gone = 1'b0;
    filled = '0;
    known = 1'b0;

    n.hdr = i_rd.hdr;
    if (m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW) begin
      n.side = m.side;
      n.stp_group = m.stp_group;
      n.handle = m.handle;
      n.clord_id = m.clord_id;
      n.price = m.price;
      n.cidx = m.cidx;
      n.rel = relative_pos(m.cidx, i_rd.hdr.base_index, LADDER_W);
      n.qty = m.qty;
      n.remaining = m.qty;
      n.market = m.ord_type == ORD_MARKET;
      n.tif = m.tif;
      n.acked = 1'b0;
      // pre-trade made a market order of a call phase a day order at its protection limit
      if (n.market && (m.phase == PHASE_PRE_OPEN || m.phase == PHASE_CLOSING)) begin
        n.price = m.call_price;
        n.market = 1'b0;
        n.tif = TIF_DAY;
      end
      if (m.phase == PHASE_CONTINUOUS && (n.market || m.tif == TIF_FOK || head_crosses)) begin
        n = start_walk(n, m.tif == TIF_FOK);
        // the best opposite word was read with the header, so the scan starts with it
        if (!n.market && head_first) begin
          n.scan.prefetch_valid = 1'b1;
          n.scan.prefetch_word = widx_t'(head_rel[LADDER_W-1:WORD_BITS]);
          n.scan.prefetch_bits = head_word;
        end
      end else if (m.phase == PHASE_CONTINUOUS && m.tif != TIF_DAY) begin
        n.step = STEP_FINISH;
      end else begin
        o_enter = 1'b1;
      end
    end else if (m.kind == KIND_GATEWAY
        && (m.msg_type == MSG_CANCEL || m.msg_type == MSG_REPLACE)) begin
      n.named_record = i_rd.ord;
      n.crosses = head_crosses;
      n.named_prev = i_rd.prev;
      n.named_next = i_rd.next;
      filled = i_rd.ord.qty - i_rd.ord.leaves;
      known = i_rd.ord.live && i_rd.ord.handle == m.handle
          && i_rd.ord.participant == m.participant
          && i_rd.ord.instrument == m.instrument;
      if (!known && walker) begin
        o_gone = 1'b1;
        o_done = 1'b1;
      end else if (!known || (m.msg_type == MSG_REPLACE && m.qty <= filled)) begin
        o_rpt_valid = 1'b1;
        o_rpt = make_report(
          m,
          RPT_REJECT,
          known ? RSN_REPLACE_FILLED : RSN_UNKNOWN_HANDLE,
          known ? i_rd.ord.side : m.side,
          1'b0,
          1'b0,
          1'b0,
          m.participant,
          m.clord_id,
          m.handle,
          m.price,
          m.qty,
          known ? i_rd.ord.leaves : '0
        );
        o_done = 1'b1;
      end else if (m.msg_type == MSG_REPLACE && m.price == i_rd.ord.price
          && m.qty < i_rd.ord.qty) begin
        n.step = STEP_INPLACE;
      end else begin
        n.step = STEP_REMOVE;
      end
    end else if (m.kind == KIND_ADMIN && m.reason == RSN_NONE
        && m.admin_op == ADMIN_INSTR_PHASE && !c.auctioned
        && ((m.pos[2:0] == PHASE_PRE_OPEN && m.phase == PHASE_CONTINUOUS)
        || (m.pos[2:0] == PHASE_CLOSING && m.phase == PHASE_CLOSED))) begin
      // the auction walk uncrosses first, then the head step runs again for the phase
      // record and the expiry
      n.step = STEP_AUCTION;
      n.auctioned = 1'b1;
    end else if (m.kind == KIND_ADMIN && m.reason == RSN_NONE
        && (m.admin_op == ADMIN_INSTR_CANCEL
        || (m.admin_op == ADMIN_INSTR_PHASE && m.phase == PHASE_CLOSED)
        || (m.admin_op == ADMIN_INSTR_REF && m.ref_shift != '0))) begin
      // resting orders leave, the sell side first, then the buy side
      n.side = SIDE_BUY;
      n.market = 1'b0;
      n.acked = 1'b1;
      n.clear = 1'b1;
      n.clear_reason = (m.admin_op == ADMIN_INSTR_PHASE) ? RSN_EXPIRY
          : (m.admin_op == ADMIN_INSTR_REF) ? RSN_PURGE : RSN_INSTR_CANCEL;
      n.clear_second = 1'b0;
      n.new_base = i_rd.hdr.base_index;
      n.rel = pos_t'(LADDER_TICKS - 1);
      n.reverse = 1'b0;
      n.second_limit = '0;
      n.second_reverse = 1'b0;
      if (m.admin_op == ADMIN_INSTR_REF && !purge_all) begin
        // a move purges the words that leave the ladder, at the low end for a move up
        n.new_base = pos_t'(moved_base);
        n.rel = pos_t'(purge_limit);
        n.reverse = m.ref_shift[POS_W];
        n.second_limit = n.rel;
        n.second_reverse = !m.ref_shift[POS_W];
      end
      n = start_walk(n, 1'b0);
      // the phase record goes ahead of the expiries
      if (m.admin_op == ADMIN_INSTR_PHASE) begin
        o_md_valid = 1'b1;
        o_md = make_md(m, MD_PHASE, SIDE_BUY, '0, qty_t'(m.phase), '0, '0, '0);
      end
    end else if (m.kind == KIND_ADMIN && m.reason == RSN_NONE && m.admin_op == ADMIN_SNAPSHOT) begin
      // a walk that writes nothing: the bids from low to high, then the asks
      n.side = SIDE_SELL;
      n.market = 1'b0;
      n.acked = 1'b1;
      n.clear = 1'b1;
      n.clear_reason = RSN_NONE;
      n.clear_second = 1'b0;
      n.new_base = i_rd.hdr.base_index;
      n.rel = pos_t'(LADDER_TICKS - 1);
      n.reverse = 1'b1;
      n.second_limit = pos_t'(LADDER_TICKS - 1);
      n.second_reverse = 1'b0;
      n = start_walk(n, 1'b1);
      o_md_valid = 1'b1;
      o_md = make_md(m, MD_SNAPSHOT_BEGIN, SIDE_BUY, '0, '0, '0, '0, '0);
    end else if (m.kind == KIND_ADMIN && m.reason == RSN_NONE
        && m.admin_op == ADMIN_INSTR_PHASE) begin
      o_md_valid = 1'b1;
      o_md = make_md(m, MD_PHASE, SIDE_BUY, '0, qty_t'(m.phase), '0, '0, '0);
      o_done = 1'b1;
    end else begin
      o_done = 1'b1;
    end

    o_ctx = n;
  end

endmodule
