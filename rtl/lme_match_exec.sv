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
    input  word_t     [            1:0]           i_bmp_data,
    input  alloc_t                                i_alloc,
    // step of the auction walk, registered in lme_auction_walk
    input  auction_step_t                         i_auction,
    output ctx_t                                  o_ctx,
    output writes_t                               o_writes,
    output logic      [            1:0]           o_rpt_valid,
    output report_t   [            1:0]           o_rpt,
    output logic                                  o_md_valid,
    output md_event_t                             o_md,
    output logic      [            1:0]           o_unlink_valid,
    output oidx_t     [            1:0]           o_unlink_index,
    output logic                                  o_fill,
    output logic                                  o_done,
    output logic                                  o_gone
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
  oidx_t self_index;
  oidx_t named_index;
  logic purge_all;
  logic walker;
  logic [LADDER_W-1:0] move_ticks;
  logic [LADDER_W-1:0] moved_base;
  logic [LADDER_W-1:0] purge_limit;

  // bucket lookup
  logic bucket_hit;
  lidx_t hit_index;
  logic [3:0] hit_count;
  logic [2:0] used[BUCKET_RAMS];
  logic [1:0] free_way[BUCKET_RAMS];
  logic new_ram;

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
  logic walk_done;

  int rpt_count;

  // crossing test of a new order or a replace at its head step
  side_e head_side;
  side_e head_opposite;
  logic [WORD_W-1:0] head_base_word;
  logic [LADDER_W-1:0] head_rel;
  logic [WORDS-1:0] head_summary_rel;
  word_t head_word;
  logic head_crosses;
  logic head_before;
  logic head_first;

  // entry of a resting order: at the head step or after a walk or a replace
  logic enter;
  ctx_t entering;
  logic entering_top;

  // helpers take whole fields and use the low bits of this build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bmp_addr_t bitmap_addr(instr_t instrument, side_e side, pos_t cidx);
    return bmp_addr_t'({instrument[INSTR_IDX_W-1:0], side, cidx[LADDER_W-1:6]});
  endfunction

  // record of the order being entered
  function automatic ord_rec_t entry_record(ctx_t from);
    ord_rec_t record;
    record = '0;
    record.live = 1'b1;
    record.handle = from.handle;
    record.participant = from.msg.participant;
    record.instrument = from.msg.instrument;
    record.side = from.side;
    record.stp_group = from.stp_group;
    record.clord_id = from.clord_id;
    record.price = from.price;
    record.qty = from.qty;
    record.leaves = from.rem;
    record.cidx = from.cidx;
    return record;
  endfunction

  function automatic pos_t relative(pos_t cidx, pos_t base_index);
    logic [LADDER_W-1:0] offset;
    offset = cidx[LADDER_W-1:0] - base_index[LADDER_W-1:0];
    return pos_t'(offset);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  assign c = i_ctx;
  assign m = i_ctx.msg;
  assign self_index = oidx_t'(i_ctx.handle[ORDER_W-1:0]);
  assign named_index = oidx_t'(i_ctx.msg.handle[ORDER_W-1:0]);

  // a walker cancel reports nothing and returns gone when its order has ended
  assign walker = i_ctx.msg.kind == KIND_GATEWAY && i_ctx.msg.msg_type == MSG_CANCEL
      && i_ctx.msg.scope == WALK_SCOPE;

  // reference move in ticks, whole words, modulo the ladder
  assign purge_all = i_ctx.msg.ref_shift == {1'b1, {POS_W{1'b0}}};
  assign move_ticks = LADDER_W'(i_ctx.msg.ref_shift) << 6;
  assign moved_base = i_hdr_data.base_index[LADDER_W-1:0] + move_ticks;
  assign purge_limit = i_ctx.msg.ref_shift[POS_W] ? move_ticks : move_ticks - 1'b1;

  // opposite orders at or better than the new order's price: summary words before its own
  // word in walk order, then the bits of its own word
  assign head_side = (i_ctx.msg.msg_type == MSG_REPLACE) ? i_ord_data.side : i_ctx.msg.side;
  assign head_opposite = side_e'(~head_side);
  assign head_base_word = i_hdr_data.base_index[LADDER_W-1:6];
  assign head_rel = i_ctx.msg.cidx[LADDER_W-1:0] - i_hdr_data.base_index[LADDER_W-1:0];
  assign head_word = i_hdr_data.summary[head_opposite][widx_t'(i_ctx.msg.cidx[LADDER_W-1:6])]
      ? i_bmp_data[head_opposite] : '0;

  always_comb begin
    logic [WORD_W-1:0] circular;
    logic [WORD_W-1:0] own_word;
    logic up;
    up = head_side == SIDE_BUY;
    own_word = head_rel[LADDER_W-1:6];
    head_before = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      circular = WORD_W'(i) + head_base_word;
      head_summary_rel[i] = i_hdr_data.summary[head_opposite][widx_t'(circular)];
      if (head_summary_rel[i] && (up ? (WORD_W'(i) < own_word) : (WORD_W'(i) > own_word))) begin
        head_before = 1'b1;
      end
    end
    head_first   = !head_before && head_word != '0;
    head_crosses = head_before || (head_word & ~beyond_mask(head_rel[5:0], up)) != '0;
  end

  // bucket lookup: hit, used ways, chosen way
  always_comb begin
    bucket_hit = 1'b0;
    hit_index  = '0;
    hit_count  = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      used[r] = '0;
      free_way[r] = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (i_way_data[r][w].valid) begin
          used[r] = used[r] + 3'd1;
          if (i_way_data[r][w].key == i_plan.key) begin
            bucket_hit = 1'b1;
            hit_count  = hit_count + 4'd1;
            hit_index  = lidx_t'({1'(r), i_plan.bkt_addr[r][BUCKET_W-1:0], 2'(w)});
          end
        end else begin
          free_way[r] = 2'(w);
        end
      end
    end
    new_ram = used[1] < used[0];
  end

  // a new level is the top level of its side when nothing on that side is better
  if (ALLOC_MODE == ALLOC_PRO_RATA) begin : g_top
    lme_match_top_order #(
        .LADDER_TICKS(LADDER_TICKS)
    ) u_top_order (
        .i_ctx     (i_ctx),
        .i_hdr_data(i_hdr_data),
        .i_bmp_data(i_bmp_data),
        .o_top     (entering_top)
    );
  end else begin : g_no_top
    assign entering_top = 1'b0;
  end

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
      .i_ord_data    (i_ord_data),
      .i_next_data   (i_next_data),
      .i_lvl_data    (i_lvl_data),
      .i_bmp_data    (i_bmp_data[1'(~i_ctx.side)]),
      .i_hit_index   (hit_index),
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
      .o_done        (walk_done)
  );

  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    qty_t filled;
    qty_t leaves;
    logic known;
    logic [WORD_W-1:0] word;
    word_t bits;
    lidx_t index;
    oidx_t entry_index;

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
    o_gone = 1'b0;
    enter = 1'b0;
    entering = c;
    rpt_count = 0;
    record = '0;
    level = '0;
    filled = '0;
    leaves = '0;
    known = 1'b0;
    word = '0;
    bits = '0;
    index = '0;
    entry_index = '0;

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
              n.scan.pf_valid = 1'b1;
              n.scan.pf_rw = widx_t'(head_rel[LADDER_W-1:6]);
              n.scan.pf_bits = head_word;
            end
          end else if (m.phase == PHASE_CONTINUOUS && m.tif != TIF_DAY) begin
            n.step = STEP_FINISH;
          end else begin
            enter = 1'b1;
            entering = n;
          end
        end else if (m.kind == KIND_GATEWAY
            && (m.msg_type == MSG_CANCEL || m.msg_type == MSG_REPLACE)) begin
          n.orec = i_ord_data;
          n.crosses = head_crosses;
          n.oprev = i_prev_data;
          n.onext = i_next_data;
          filled = i_ord_data.qty - i_ord_data.leaves;
          known = i_ord_data.live && i_ord_data.handle == m.handle
              && i_ord_data.participant == m.participant
              && i_ord_data.instrument == m.instrument;
          if (!known && walker) begin
            o_gone = 1'b1;
            o_done = 1'b1;
          end else if (!known || (m.msg_type == MSG_REPLACE && m.qty <= filled)) begin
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
          // the phase record goes ahead of the expiries
          if (m.admin_op == ADMIN_INSTR_PHASE) begin
            o_md_valid = 1'b1;
            o_md = make_md(m, MD_PHASE, SIDE_BUY, '0, qty_t'(m.phase), '0, '0, '0);
          end
        end else if (m.kind == KIND_ADMIN && m.reason == RSN_NONE && m.admin_op == ADMIN_SNAPSHOT)
            begin
          // a walk that writes nothing: the bids from low to high, then the asks
          n.side = SIDE_SELL;
          n.market = 1'b0;
          n.acked = 1'b1;
          n.clear = 1'b1;
          n.clear_reason = RSN_NONE;
          n.clear_second = 1'b0;
          n.new_base = i_hdr_data.base_index;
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
          o_writes.way_sel = way_select(c.orec.level, LEVEL_W);
          o_writes.way_addr = way_bucket(c.orec.level, LEVEL_W);
          o_writes.way_data = '0;
          bits = i_bmp_data[c.orec.side] & ~(word_t'(1) << c.orec.cidx[5:0]);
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
            level.top  = 1'b0;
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
          o_rpt_valid[0] = !walker;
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
          rpt_count = walker ? 0 : 1;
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
          if (m.phase == PHASE_CONTINUOUS && c.crosses) begin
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
        enter = 1'b1;
      end

      // join an existing level at its tail
      STEP_JOIN: begin
        record = entry_record(c);
        record.level = c.ins_idx;
        level = i_lvl_data;
        level.tail = self_index;
        {level.wide, level.qty} = {1'b0, i_lvl_data.qty} + {1'b0, c.rem};
        level.wide = level.wide || i_lvl_data.wide;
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
          end
          if (c.dry) begin
            o_md_valid = 1'b1;
            o_md = make_md(m, MD_SNAPSHOT_END, SIDE_BUY, '0, '0, '0, '0, '0);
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

      // a step of the auction walk
      STEP_AUCTION: begin
        n.hdr = i_auction.hdr;
        o_writes = i_auction.writes;
        o_rpt_valid = i_auction.rpt_valid;
        o_rpt = i_auction.rpt;
        o_md_valid = i_auction.md_valid;
        o_md = i_auction.md;
        o_unlink_valid = i_auction.unlink_valid;
        o_unlink_index = i_auction.unlink_index;
        o_fill = i_auction.fill;
        if (i_auction.back) begin
          n.step = STEP_HEAD;
        end
      end

      // one step of the walk across crossing levels
      STEP_WALK: begin
        n = walk_ctx;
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

      default: begin
        o_done = 1'b1;
      end
    endcase

    // level lookup of a resting order, creating the level on a miss
    if (enter) begin
      record = entry_record(entering);
      entry_index = oidx_t'(entering.handle[ORDER_W-1:0]);
      if (bucket_hit) begin
        n.ins_idx = hit_index;
        n.step = STEP_JOIN;
      end else if (used[0] == 3'(WAYS) && used[1] == 3'(WAYS)) begin
        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = own_report(
          entering,
          entering.acked ? RPT_UNSOLICITED : RPT_REJECT,
          RSN_LEVELS_FULL,
          1'b1,
          entering.acked ? entering.rem : entering.qty,
          '0
        );
        rpt_count = 1;
        o_unlink_valid[0] = 1'b1;
        o_unlink_index[0] = entry_index;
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
            price: entering.price,
            qty: entering.rem,
            count: qty_t'(1),
            head: entry_index,
            tail: entry_index,
            top: entering_top,
            wide: 1'b0
        };
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = entry_index;
        o_writes.ord_data = record;
        word = entering.cidx[LADDER_W-1:6];
        bits = (entering.hdr.summary[entering.side][widx_t'(word)] ? i_bmp_data[entering.side] : '0)
            | (word_t'(1) << entering.cidx[5:0]);
        o_writes.bmp_wr = 1'b1;
        o_writes.bmp_addr = bitmap_addr(m.instrument, entering.side, entering.cidx);
        o_writes.bmp_data = bits;
        if (!entering.hdr.summary[entering.side][widx_t'(word)]) begin
          n.hdr.summary[entering.side][widx_t'(word)] = 1'b1;
          o_writes.hdr_wr = 1'b1;
        end
        if (!entering.acked) begin
          o_rpt_valid[0] = 1'b1;
          o_rpt[0] = own_report(entering, RPT_ACK, RSN_NONE, 1'b0, entering.qty, entering.rem);
          rpt_count = 1;
        end
        o_md_valid = 1'b1;
        o_md = make_md(m, MD_LEVEL_ADD, entering.side, entering.price, entering.rem, qty_t'(1), '0,
                       '0);
        o_done = 1'b1;
      end
    end

    for (int i = 0; i < 2; i++) begin
      o_rpt[i].event_index = c.evidx + evidx_t'(i);
    end
    n.evidx = c.evidx + evidx_t'($countones(o_rpt_valid));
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
      o_gone = 1'b0;
    end
    o_writes.hdr_data = n.hdr;
    o_ctx = n;
  end

  // assertions
  a_walk_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_WALK && i_plan.bkt_rd |-> bucket_hit);

  a_new_level_way_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_ctx.step == STEP_INSERT || i_ctx.step == STEP_HEAD) && !bucket_hit
      && o_writes.way_wr
      |-> !i_way_data[o_writes.way_sel[2]][o_writes.way_sel[1:0]].valid);

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.bkt_rd |-> hit_count <= 1);

endmodule
