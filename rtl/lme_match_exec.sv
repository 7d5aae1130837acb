module lme_match_exec
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int ORDER_W         = $clog2(NUM_ORDERS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    // records are sized for the largest build and a step reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                                  i_ctx,
    input  plan_t                                 i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hdr_t                                  i_hdr_data,
    input  ord_rec_t                              i_ord_data,
    input  oidx_t                                 i_next_data,
    input  oidx_t                                 i_prev_data,
    input  lvl_rec_t                              i_lvl_data,
    input  way_t      [BUCKET_RAMS-1:0][WAYS-1:0] i_way_data,
    input  word_t                                 i_bmp_data,
    output ctx_t                                  o_ctx,
    output writes_t                               o_writes,
    output logic      [            1:0]           o_rpt_valid,
    output report_t   [            1:0]           o_rpt,
    output logic                                  o_md_valid,
    output md_event_t                             o_md,
    output logic      [            1:0]           o_unlink_valid,
    output oidx_t     [            1:0]           o_unlink_index,
    output logic                                  o_fill,
    output logic                                  o_done
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / 8);
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  ctx_t c;
  ctx_t n;
  core_msg_t m;
  logic up;
  side_e opposite;
  oidx_t self_index;
  oidx_t named_index;
  logic [WORD_W-1:0] base_word;
  logic purge_all;
  logic [LADDER_W-1:0] move_ticks;
  logic [LADDER_W-1:0] moved_base;
  logic [LADDER_W-1:0] purge_limit;

  // bucket lookup
  logic bucket_hit;
  lidx_t hit_index;
  logic [2:0] used[BUCKET_RAMS];
  logic [1:0] free_way[BUCKET_RAMS];
  logic new_ram;

  // resting order against the aggressor
  ord_rec_t rest;
  logic self_trade;
  logic alloc_fill;
  qty_t fill_qty;
  qty_t agg_rem;
  qty_t rest_leaves;
  logic agg_cancel;
  logic rest_cancel;
  logic agg_end;
  logic rest_end;

  int rpt_count;
  ord_rec_t enter_record;

  // helpers take whole fields and use the low bits of this build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bmp_addr_t bitmap_addr(instr_t instrument, side_e side, pos_t cidx);
    return bmp_addr_t'({instrument[INSTR_IDX_W-1:0], side, cidx[LADDER_W-1:6]});
  endfunction

  function automatic logic [2:0] way_select(lidx_t idx);
    return {idx[LEVEL_W-1], idx[1:0]};
  endfunction

  function automatic bidx_t way_bucket(lidx_t idx);
    return bidx_t'(idx[LEVEL_W-2:2]);
  endfunction

  function automatic pos_t relative(pos_t cidx, pos_t base_index);
    logic [LADDER_W-1:0] offset;
    offset = cidx[LADDER_W-1:0] - base_index[LADDER_W-1:0];
    return pos_t'(offset);
  endfunction

  // report on the order being entered
  function automatic report_t own_report(ctx_t from, rpt_type_e rpt_type, reason_e reason,
                                         logic done, qty_t qty, qty_t leaves);
    return make_report(
        from.msg,
        rpt_type,
        reason,
        from.side,
        1'b0,
        1'b0,
        done,
        from.msg.participant,
        from.clord_id,
        from.handle,
        from.price,
        qty,
        leaves
    );
  endfunction

  // report on a resting order
  function automatic report_t rest_report(ord_rec_t record, core_msg_t msg, rpt_type_e rpt_type,
                                          reason_e reason, logic aggressor, logic done,
                                          price_t price, qty_t qty, qty_t leaves);
    return make_report(
        msg,
        rpt_type,
        reason,
        record.side,
        aggressor,
        1'b0,
        done,
        record.participant,
        record.clord_id,
        record.handle,
        price,
        qty,
        leaves
    );
  endfunction

  function automatic ctx_t start_walk(ctx_t from, logic dry);
    ctx_t to;
    to = from;
    to.step = STEP_WALK;
    to.dry = dry;
    to.dry_sum = '0;
    to.q = '0;
    to.traded = '0;
    to.orders = '0;
    to.changed = 1'b0;
    to.scan = '0;
    to.scan.limit_set = !from.market;
    to.scan.limit_rel = from.rel;
    return to;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  assign c = i_ctx;
  assign m = i_ctx.msg;
  assign up = (i_ctx.side == SIDE_BUY) ^ i_ctx.reverse;
  assign opposite = side_e'(~i_ctx.side);
  assign self_index = oidx_t'(i_ctx.handle[ORDER_W-1:0]);
  assign named_index = oidx_t'(i_ctx.msg.handle[ORDER_W-1:0]);
  assign base_word = i_ctx.hdr.base_index[LADDER_W-1:6];

  // reference move in ticks, whole words, modulo the ladder
  assign purge_all = i_ctx.msg.ref_shift == {1'b1, {POS_W{1'b0}}};
  assign move_ticks = LADDER_W'(i_ctx.msg.ref_shift) << 6;
  assign moved_base = i_hdr_data.base_index[LADDER_W-1:0] + move_ticks;
  assign purge_limit = i_ctx.msg.ref_shift[POS_W] ? move_ticks : move_ticks - 1'b1;

  // record of the order being entered
  always_comb begin
    enter_record = '0;
    enter_record.live = 1'b1;
    enter_record.handle = i_ctx.handle;
    enter_record.participant = i_ctx.msg.participant;
    enter_record.instrument = i_ctx.msg.instrument;
    enter_record.side = i_ctx.side;
    enter_record.stp_group = i_ctx.stp_group;
    enter_record.clord_id = i_ctx.clord_id;
    enter_record.price = i_ctx.price;
    enter_record.qty = i_ctx.qty;
    enter_record.leaves = i_ctx.rem;
    enter_record.cidx = i_ctx.cidx;
  end

  // bucket lookup: hit, used ways, chosen way
  always_comb begin
    bucket_hit = 1'b0;
    hit_index  = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      used[r] = '0;
      free_way[r] = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (i_way_data[r][w].valid) begin
          used[r] = used[r] + 3'd1;
          if (i_way_data[r][w].key == i_plan.key) begin
            bucket_hit = 1'b1;
            hit_index  = lidx_t'({1'(r), i_plan.bkt_addr[r][BUCKET_W-1:0], 2'(w)});
          end
        end else begin
          free_way[r] = 2'(w);
        end
      end
    end
    new_ram = used[1] < used[0];
  end

  // price-time allocation
  assign rest = i_ord_data;
  assign self_trade = (i_ctx.stp_group != '0) && (i_ord_data.stp_group == i_ctx.stp_group);

  lme_alloc_fifo u_alloc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid && i_plan.fill && !i_ctx.dry),
      .i_agg_rem    (i_ctx.rem),
      .i_rest_leaves(i_ord_data.leaves),
      .i_self_trade (self_trade || i_ctx.clear),
      .i_stp_mode   (i_ctx.clear ? STP_CANCEL_OLDEST : i_ctx.msg.stp_mode),
      .o_fill       (alloc_fill),
      .o_fill_qty   (fill_qty),
      .o_agg_rem    (agg_rem),
      .o_rest_leaves(rest_leaves),
      .o_agg_cancel (agg_cancel),
      .o_rest_cancel(rest_cancel),
      .o_agg_end    (agg_end),
      .o_rest_end   (rest_end)
  );

  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    slot_t [SLOTS-1:0] queue;
    qty_t filled;
    qty_t leaves;
    logic loaded_before;
    logic level_done;
    logic stop;
    logic dry_stop;
    logic walk_over;
    logic known;
    logic [WORD_W-1:0] word;
    word_t bits;
    lidx_t index;

    n = c;
    o_writes = '0;
    o_rpt_valid = '0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_unlink_valid = '0;
    o_unlink_index = '0;
    o_fill = 1'b0;
    o_done = 1'b0;
    rpt_count = 0;
    record = '0;
    level = '0;
    queue = c.q;
    filled = '0;
    leaves = '0;
    loaded_before = 1'b0;
    level_done = 1'b0;
    stop = 1'b0;
    dry_stop = 1'b0;
    walk_over = 1'b0;
    known = 1'b0;
    word = '0;
    bits = '0;
    index = '0;

    case (c.step)
      // header load and request check
      STEP_HEAD: begin
        n.hdr = i_hdr_data;
        if (m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW) begin
          n.side = m.side;
          n.stp_group = m.stp_group;
          n.handle = m.handle;
          n.clord_id = m.clord_id;
          n.price = m.price;
          n.cidx = m.cidx;
          n.rel = relative(m.cidx, i_hdr_data.base_index);
          n.qty = m.qty;
          n.rem = m.qty;
          n.market = m.ord_type == ORD_MARKET;
          n.tif = m.tif;
          n.acked = 1'b0;
          if (m.phase == PHASE_CONTINUOUS) begin
            n = start_walk(n, m.tif == TIF_FOK);
          end else begin
            n.step = STEP_INSERT;
          end
        end else if (m.kind == KIND_GATEWAY
            && (m.msg_type == MSG_CANCEL || m.msg_type == MSG_REPLACE)) begin
          n.orec = i_ord_data;
          n.oprev = i_prev_data;
          n.onext = i_next_data;
          filled = i_ord_data.qty - i_ord_data.leaves;
          known = i_ord_data.live && i_ord_data.handle == m.handle
              && i_ord_data.participant == m.participant
              && i_ord_data.instrument == m.instrument;
          if (!known || (m.msg_type == MSG_REPLACE && m.qty <= filled)) begin
            o_rpt_valid[0] = 1'b1;
            o_rpt[0] = make_report(
              m,
              RPT_REJECT,
              known ? RSN_REPLACE_FILLED : RSN_UNKNOWN_HANDLE,
              known ? i_ord_data.side : m.side,
              1'b0,
              1'b0,
              1'b0,
              m.participant,
              m.clord_id,
              m.handle,
              m.price,
              m.qty,
              known ? i_ord_data.leaves : '0
            );
            rpt_count = 1;
            o_done = 1'b1;
          end else if (m.msg_type == MSG_REPLACE && m.price == i_ord_data.price
              && m.qty < i_ord_data.qty) begin
            n.step = STEP_INPLACE;
          end else begin
            n.step = STEP_REMOVE;
          end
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
              : (m.admin_op == ADMIN_INSTR_REF) ? RSN_PURGE : RSN_NONE;
          n.clear_second = 1'b0;
          n.clear_count = '0;
          n.new_base = i_hdr_data.base_index;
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
        end else if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_INSTR_PHASE) begin
          o_md_valid = 1'b1;
          o_md = make_md(m, MD_PHASE, SIDE_BUY, '0, qty_t'(m.phase), '0, '0, '0);
          o_done = 1'b1;
        end else begin
          // reference moves and snapshots are not built and end without a change
          o_done = 1'b1;
        end
      end

      // order leaves its level
      STEP_REMOVE: begin
        level = i_lvl_data;
        level.count = i_lvl_data.count - 1;
        level.qty = i_lvl_data.qty - c.orec.leaves;
        record = c.orec;
        record.live = 1'b0;
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = named_index;
        o_writes.ord_data = record;
        if (level.count == '0) begin
          o_writes.way_wr = 1'b1;
          o_writes.way_sel = way_select(c.orec.level);
          o_writes.way_addr = way_bucket(c.orec.level);
          o_writes.way_data = '0;
          bits = i_bmp_data & ~(word_t'(1) << c.orec.cidx[5:0]);
          o_writes.bmp_wr = 1'b1;
          o_writes.bmp_addr = bitmap_addr(m.instrument, c.orec.side, c.orec.cidx);
          o_writes.bmp_data = bits;
          if (bits == '0) begin
            n.hdr.summary[c.orec.side][widx_t'(c.orec.cidx[LADDER_W-1:6])] = 1'b0;
            o_writes.hdr_wr = 1'b1;
          end
          o_md_valid = 1'b1;
          o_md = make_md(m, MD_LEVEL_DELETE, c.orec.side, i_lvl_data.price, '0, '0, '0, '0);
        end else begin
          if (i_lvl_data.head == named_index) begin
            level.head = c.onext;
          end else begin
            o_writes.next_wr   = 1'b1;
            o_writes.next_addr = c.oprev;
            o_writes.next_data = c.onext;
          end
          if (i_lvl_data.tail == named_index) begin
            level.tail = c.oprev;
          end else begin
            o_writes.prev_wr   = 1'b1;
            o_writes.prev_addr = c.onext;
            o_writes.prev_data = c.oprev;
          end
          o_writes.lvl_wr = 1'b1;
          o_writes.lvl_addr = c.orec.level;
          o_writes.lvl_data = level;
          o_md_valid = 1'b1;
          o_md = make_md(m, MD_LEVEL_CHANGE, c.orec.side, i_lvl_data.price, level.qty, level.count,
                         '0, '0);
        end
        if (m.msg_type == MSG_CANCEL) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = make_report(
            m,
            RPT_CANCELED,
            RSN_NONE,
            c.orec.side,
            1'b0,
            1'b0,
            1'b1,
            c.orec.participant,
            c.orec.clord_id,
            c.orec.handle,
            c.orec.price,
            c.orec.leaves,
            '0
          );
          rpt_count = 1;
          o_unlink_valid[0] = 1'b1;
          o_unlink_index[0] = named_index;
          o_done = 1'b1;
        end else begin
          // the replaced order enters again as an aggressor
          filled = c.orec.qty - c.orec.leaves;
          n.side = c.orec.side;
          n.stp_group = c.orec.stp_group;
          n.handle = c.orec.handle;
          n.clord_id = m.clord_id;
          n.price = m.price;
          n.cidx = m.cidx;
          n.rel = relative(m.cidx, c.hdr.base_index);
          n.qty = m.qty;
          n.rem = m.qty - filled;
          n.market = 1'b0;
          n.tif = TIF_DAY;
          n.acked = 1'b1;
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = make_report(
            m,
            RPT_REPLACED,
            RSN_NONE,
            c.orec.side,
            1'b0,
            1'b0,
            1'b0,
            c.orec.participant,
            m.clord_id,
            c.orec.handle,
            m.price,
            m.qty,
            m.qty - filled
          );
          rpt_count = 1;
          if (m.phase == PHASE_CONTINUOUS) begin
            n = start_walk(n, 1'b0);
          end else begin
            n.step = STEP_INSERT;
          end
        end
      end

      // quantity decrease that keeps priority
      STEP_INPLACE: begin
        filled = c.orec.qty - c.orec.leaves;
        leaves = m.qty - filled;
        level = i_lvl_data;
        level.qty = i_lvl_data.qty - c.orec.leaves + leaves;
        o_writes.lvl_wr = 1'b1;
        o_writes.lvl_addr = c.orec.level;
        o_writes.lvl_data = level;
        record = c.orec;
        record.qty = m.qty;
        record.leaves = leaves;
        record.clord_id = m.clord_id;
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = named_index;
        o_writes.ord_data = record;
        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = make_report(
          m,
          RPT_REPLACED,
          RSN_NONE,
          c.orec.side,
          1'b0,
          1'b1,
          1'b0,
          c.orec.participant,
          m.clord_id,
          c.orec.handle,
          c.orec.price,
          m.qty,
          leaves
        );
        rpt_count = 1;
        o_md_valid = 1'b1;
        o_md =
            make_md(m, MD_LEVEL_CHANGE, c.orec.side, level.price, level.qty, level.count, '0, '0);
        o_done = 1'b1;
      end

      // level lookup of a resting order, creating the level on a miss
      STEP_INSERT: begin
        record = enter_record;
        if (bucket_hit) begin
          n.ins_idx = hit_index;
          n.step = STEP_JOIN;
        end else if (used[0] == 3'(WAYS) && used[1] == 3'(WAYS)) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = own_report(
            c,
            c.acked ? RPT_UNSOLICITED : RPT_REJECT,
            RSN_LEVELS_FULL,
            1'b1,
            c.acked ? c.rem : c.qty,
            '0
          );
          rpt_count = 1;
          o_unlink_valid[0] = 1'b1;
          o_unlink_index[0] = self_index;
          o_done = 1'b1;
        end else begin
          index = lidx_t'({new_ram, i_plan.bkt_addr[new_ram][BUCKET_W-1:0], free_way[new_ram]});
          record.level = index;
          o_writes.way_wr = 1'b1;
          o_writes.way_sel = {new_ram, free_way[new_ram]};
          o_writes.way_addr = i_plan.bkt_addr[new_ram];
          o_writes.way_data = '{valid: 1'b1, key: i_plan.key};
          o_writes.lvl_wr = 1'b1;
          o_writes.lvl_addr = index;
          o_writes.lvl_data = '{
              price: c.price,
              qty: c.rem,
              count: qty_t'(1),
              head: self_index,
              tail: self_index
          };
          o_writes.ord_wr = 1'b1;
          o_writes.ord_addr = self_index;
          o_writes.ord_data = record;
          word = c.cidx[LADDER_W-1:6];
          bits = (c.hdr.summary[c.side][widx_t'(word)] ? i_bmp_data : '0) | (word_t'(1) << c.cidx[5:0]);
          o_writes.bmp_wr = 1'b1;
          o_writes.bmp_addr = bitmap_addr(m.instrument, c.side, c.cidx);
          o_writes.bmp_data = bits;
          if (!c.hdr.summary[c.side][widx_t'(word)]) begin
            n.hdr.summary[c.side][widx_t'(word)] = 1'b1;
            o_writes.hdr_wr = 1'b1;
          end
          if (!c.acked) begin
            o_rpt_valid[0] = 1'b1;
            o_rpt[0] = own_report(c, RPT_ACK, RSN_NONE, 1'b0, c.qty, c.rem);
            rpt_count = 1;
          end
          o_md_valid = 1'b1;
          o_md = make_md(m, MD_LEVEL_ADD, c.side, c.price, c.rem, qty_t'(1), '0, '0);
          o_done = 1'b1;
        end
      end

      // join an existing level at its tail
      STEP_JOIN: begin
        record = enter_record;
        record.level = c.ins_idx;
        level = i_lvl_data;
        level.tail = self_index;
        level.qty = i_lvl_data.qty + c.rem;
        level.count = i_lvl_data.count + 1;
        o_writes.lvl_wr = 1'b1;
        o_writes.lvl_addr = c.ins_idx;
        o_writes.lvl_data = level;
        o_writes.next_wr = 1'b1;
        o_writes.next_addr = i_lvl_data.tail;
        o_writes.next_data = self_index;
        o_writes.prev_wr = 1'b1;
        o_writes.prev_addr = self_index;
        o_writes.prev_data = i_lvl_data.tail;
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = self_index;
        o_writes.ord_data = record;
        if (!c.acked) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = own_report(c, RPT_ACK, RSN_NONE, 1'b0, c.qty, c.rem);
          rpt_count = 1;
        end
        o_md_valid = 1'b1;
        o_md = make_md(m, MD_LEVEL_CHANGE, c.side, level.price, level.qty, level.count, '0, '0);
        o_done = 1'b1;
      end

      // remainder of an IOC or market order, or a market order with no liquidity
      STEP_FINISH: begin
        if (c.clear) begin
          if (c.clear_reason == RSN_PURGE) begin
            n.hdr.base_index = c.new_base;
            o_writes.hdr_wr  = 1'b1;
          end else if (c.clear_reason == RSN_EXPIRY) begin
            o_md_valid = 1'b1;
            o_md = make_md(m, MD_PHASE, SIDE_BUY, '0, qty_t'(m.phase), '0, '0, '0);
          end else begin
            o_rpt_valid[0] = 1'b1;
            o_rpt[0] = make_report(
              m,
              RPT_MASS_ACK,
              RSN_INSTR_CANCEL,
              m.side,
              1'b0,
              1'b0,
              1'b1,
              m.participant,
              m.clord_id,
              '0,
              '0,
              c.clear_count,
              '0
            );
            rpt_count = 1;
          end
          o_done = 1'b1;
        end else if (c.market && !c.scan.limit_set) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = own_report(c, RPT_REJECT, RSN_NO_LIQUIDITY, 1'b1, c.qty, '0);
          rpt_count = 1;
        end else begin
          if (!c.acked) begin
            o_rpt_valid[rpt_count] = 1'b1;
            o_rpt[rpt_count] = own_report(c, RPT_ACK, RSN_NONE, 1'b0, c.qty, c.rem);
            rpt_count = rpt_count + 1;
          end
          o_rpt_valid[rpt_count] = 1'b1;
          o_rpt[rpt_count] = own_report(c, RPT_UNSOLICITED, c.market ? RSN_MARKET_REMAINDER :
                                        RSN_IOC_REMAINDER, 1'b1, c.rem, '0);
          rpt_count = rpt_count + 1;
        end
        if (!c.clear) begin
          o_unlink_valid[0] = 1'b1;
          o_unlink_index[0] = self_index;
        end
        o_done = 1'b1;
      end

      // one step of the walk across crossing levels
      STEP_WALK: begin
        n.scan = i_plan.scan;
        if (i_plan.pf_load) begin
          n.scan.pf_valid = 1'b1;
          n.scan.pf_bits  = i_bmp_data;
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
        if (i_plan.found && !c.acked && !c.dry) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = own_report(c, RPT_ACK, RSN_NONE, 1'b0, c.qty, c.rem);
          rpt_count = 1;
          n.acked = 1'b1;
        end

        loaded_before = c.q[0].state == SLOT_LOADED;
        level = c.q[0].rec;
        if (loaded_before && c.dry) begin
          // fill-or-kill count, by level or by order under a self-trade group
          if (c.stp_group == '0) begin
            n.dry_sum  = c.dry_sum + level.qty;
            level_done = 1'b1;
          end else begin
            if (self_trade && c.msg.stp_mode != STP_CANCEL_OLDEST) begin
              dry_stop = 1'b1;
            end else if (!self_trade) begin
              n.dry_sum = c.dry_sum + rest.leaves;
            end
            level_done = c.order == level.tail;
            n.order = i_next_data;
          end
        end else if (loaded_before) begin
          // fill or self-trade cancel against the oldest order
          level.qty = level.qty - (rest_cancel ? rest.leaves : fill_qty);
          if (rest_end) begin
            level.count = level.count - 1;
            level.head  = i_next_data;
          end
          if (alloc_fill) begin
            n.traded = c.traded + fill_qty;
            n.orders = c.orders + 1;
            n.rem = agg_rem;
            o_fill = 1'b1;
            o_rpt_valid = 2'b11;
            o_rpt[0] = make_report(
              m,
              RPT_FILL,
              RSN_NONE,
              c.side,
              1'b1,
              1'b0,
              agg_rem == '0,
              m.participant,
              c.clord_id,
              c.handle,
              level.price,
              fill_qty,
              agg_rem
            );
            o_rpt[1] = rest_report(
              rest,
              m,
              RPT_FILL,
              RSN_NONE,
              1'b0,
              rest_leaves == '0,
              level.price,
              fill_qty,
              rest_leaves
            );
            rpt_count = 2;
          end else begin
            n.changed = c.changed || rest_cancel;
            if (agg_cancel) begin
              o_rpt_valid[rpt_count] = 1'b1;
              o_rpt[rpt_count] = own_report(c, RPT_UNSOLICITED, RSN_SELF_TRADE, 1'b1, c.rem, '0);
              rpt_count = rpt_count + 1;
            end
            if (rest_cancel && (!c.clear || c.clear_reason != RSN_NONE)) begin
              o_rpt_valid[rpt_count] = 1'b1;
              o_rpt[rpt_count] = rest_report(
                rest,
                m,
                RPT_UNSOLICITED,
                c.clear ? c.clear_reason : RSN_SELF_TRADE,
                1'b0,
                1'b1,
                rest.price,
                rest.leaves,
                '0
              );
              rpt_count = rpt_count + 1;
            end
            n.clear_count = c.clear_count + qty_t'(c.clear);
          end
          record = rest;
          record.leaves = rest_leaves;
          record.live = !rest_end;
          o_writes.ord_wr = 1'b1;
          o_writes.ord_addr = c.order;
          o_writes.ord_data = record;
          if (rest_end) begin
            o_unlink_valid[0] = 1'b1;
            o_unlink_index[0] = c.order;
          end
          if (agg_end) begin
            o_unlink_valid[1] = 1'b1;
            o_unlink_index[1] = self_index;
          end
          n.order = rest_end ? i_next_data : c.order;
          queue[0].rec = level;
          stop = agg_end;
          level_done = level.count == '0;
          if (level_done) begin
            // the level leaves the book
            o_writes.way_wr = 1'b1;
            o_writes.way_sel = way_select(c.q[0].idx);
            o_writes.way_addr = way_bucket(c.q[0].idx);
            o_writes.way_data = '0;
            word = c.q[0].rel[LADDER_W-1:6] + base_word;
            bits = c.q[0].word & beyond_mask(c.q[0].rel[5:0], up);
            o_writes.bmp_wr = 1'b1;
            o_writes.bmp_addr = bmp_addr_t'({m.instrument[INSTR_IDX_W-1:0], opposite, word});
            o_writes.bmp_data = bits;
            if (bits == '0) begin
              n.hdr.summary[opposite][widx_t'(word)] = 1'b0;
              o_writes.hdr_wr = 1'b1;
            end
          end else if (stop) begin
            o_writes.lvl_wr   = 1'b1;
            o_writes.lvl_addr = c.q[0].idx;
            o_writes.lvl_data = level;
          end
          if (level_done || stop) begin
            if (n.traded != '0) begin
              o_md_valid = 1'b1;
              o_md = make_md(m, MD_TRADE, c.side, level.price, n.traded, n.orders, level.qty,
                             level.count);
            end else if (n.changed) begin
              o_md_valid = 1'b1;
              o_md = make_md(
                m,
                level_done ? MD_LEVEL_DELETE : MD_LEVEL_CHANGE,
                opposite,
                level.price,
                level.qty,
                level.count,
                '0,
                '0
              );
            end
          end
        end

        // advance the queue past a finished level
        if (level_done) begin
          queue[0] = queue[1];
          queue[1] = queue[2];
          queue[2] = '0;
        end
        if (queue[0].state == SLOT_LOADED && (level_done || !loaded_before)) begin
          n.order   = queue[0].rec.head;
          n.traded  = '0;
          n.orders  = '0;
          n.changed = 1'b0;
        end
        n.q = queue;

        walk_over = queue[0].state == SLOT_EMPTY && n.scan.scan_end;
        if (c.dry) begin
          if (n.dry_sum >= c.qty) begin
            n = start_walk(n, 1'b0);
            n.acked = 1'b1;
            o_rpt_valid[0] = 1'b1;
            o_rpt[0] = own_report(c, RPT_ACK, RSN_NONE, 1'b0, c.qty, c.rem);
            rpt_count = 1;
          end else if (dry_stop || walk_over) begin
            o_rpt_valid[0] = 1'b1;
            o_rpt[0] = own_report(
              c,
              RPT_REJECT,
              (c.market && !n.scan.limit_set) ? RSN_NO_LIQUIDITY : RSN_FOK_UNFILLABLE,
              1'b1,
              c.qty,
              '0
            );
            rpt_count = 1;
            o_unlink_valid[0] = 1'b1;
            o_unlink_index[0] = self_index;
            o_done = 1'b1;
          end
        end else if (stop) begin
          o_done = 1'b1;
        end else if (walk_over && c.clear && !c.clear_second) begin
          n.side = SIDE_SELL;
          n.rel = c.second_limit;
          n.reverse = c.second_reverse;
          n = start_walk(n, 1'b0);
          n.clear_second = 1'b1;
        end else if (walk_over) begin
          n.step = (c.tif == TIF_DAY && !c.market && !c.clear) ? STEP_INSERT : STEP_FINISH;
        end
      end

      default: begin
        o_done = 1'b1;
      end
    endcase

    for (int i = 0; i < 2; i++) begin
      o_rpt[i].event_index = c.evidx + evidx_t'(i);
    end
    n.evidx = c.evidx + evidx_t'(rpt_count);
    if (o_done) begin
      n.busy = 1'b0;
    end
    if (!i_valid) begin
      o_writes = '0;
      o_rpt_valid = '0;
      o_md_valid = 1'b0;
      o_unlink_valid = '0;
      o_fill = 1'b0;
      o_done = 1'b0;
    end
    o_writes.hdr_data = n.hdr;
    o_ctx = n;
  end

  // assertions
  a_walk_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_WALK && i_plan.bkt_rd |-> bucket_hit);

  a_fill_has_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill |-> i_ctx.q[0].state == SLOT_LOADED);

  a_resting_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.fill && !i_ctx.dry |-> i_ord_data.live);

  a_walk_level_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_WALK && i_plan.lvl_rd |-> i_lvl_data.count != '0);

endmodule
