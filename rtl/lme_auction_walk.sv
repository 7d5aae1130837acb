module lme_auction_walk
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    parameter  int NUM_CONTEXTS    = 8,
    localparam int CTX_W           = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_en,
    input  logic                                  i_start,
    input  logic      [      CTX_W-1:0]           i_start_ctx,
    input  core_msg_t                             i_start_msg,
    input  hdr_t                                  i_start_hdr,
    input  logic                                  i_issued,
    input  logic                                  i_exec,
    input  ord_rec_t                              i_ord_data,
    input  oidx_t                                 i_next_data,
    input  lvl_rec_t                              i_lvl_data,
    input  way_t      [BUCKET_RAMS-1:0][WAYS-1:0] i_way_data,
    input  word_t     [            1:0]           i_bmp_data,
    output logic                                  o_busy,
    output logic                                  o_req,
    output logic      [      CTX_W-1:0]           o_ctx,
    output plan_t                                 o_plan,
    output writes_t                               o_writes,
    output hdr_t                                  o_hdr,
    output logic      [            1:0]           o_rpt_valid,
    output report_t   [            1:0]           o_rpt,
    output logic                                  o_md_valid,
    output md_event_t                             o_md,
    output logic      [            1:0]           o_unlink_valid,
    output oidx_t     [            1:0]           o_unlink_index,
    output logic                                  o_fill,
    output logic                                  o_back
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / 8);
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  typedef logic [LADDER_W-1:0] rel_t;
  typedef logic [WORD_W-1:0] rword_t;

  // a step is prepared, hashed, requested, then executed
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_HASH,
    ST_REQ,
    ST_EXEC,
    ST_WAIT,
    ST_SEARCH
  } state_e;

  // book work of the walk
  typedef enum logic [2:0] {
    WORK_BEST,
    WORK_RECORD,
    WORK_FILL,
    WORK_STOP,
    WORK_END
  } work_e;

  // what the executed step read
  typedef enum logic [2:0] {
    READ_NONE,
    READ_BEST,
    READ_WORD,
    READ_LOOKUP,
    READ_LEVEL,
    READ_ORDER
  } read_e;

  // scan of the fill cursor of one side
  typedef struct packed {
    logic loaded;
    logic started;
    rword_t word;
    word_t [1:0] bits;
    word_t [1:0] orig;
  } scan_t;

  // level and order under a fill cursor
  typedef struct packed {
    logic level_valid;
    logic level_changed;
    logic level_delete;
    lidx_t level_index;
    lvl_rec_t level;
    rel_t pos;
    logic order_valid;
    logic order_changed;
    oidx_t order_index;
    ord_rec_t order;
    oidx_t order_next;
    logic found_valid;
    lidx_t found_index;
  } cursor_t;

  state_e state_r;
  work_e work_r;
  read_e read_r;

  // the context and its command
  logic [CTX_W-1:0] ctx_r;
  core_msg_t msg_r;
  hdr_t hdr_r;
  logic lookup_side_r;
  logic both_ended_r;
  logic [1:0] ask_bid_valid_r;
  rel_t best_ask_r;
  rel_t best_bid_r;

  // best ask and bid words at the start
  logic start_ask;
  logic start_bid;
  rword_t start_ask_word;
  rword_t start_bid_word;

  // step bundle, held from the request to the end of the execute cycle
  plan_t plan_r;
  writes_t writes_r;
  logic [1:0] rpt_valid_r;
  report_t [1:0] rpt_r;
  logic md_valid_r;
  md_event_t md_r;
  logic [1:0] unlink_valid_r;
  oidx_t [1:0] unlink_index_r;
  logic fill_r;
  logic back_r;

  // price search and its reader
  logic search_start_r;
  logic search_cross_r;
  logic search_done;
  auc_result_t search_result;
  auc_result_t result_r;
  logic search_busy;
  logic reader_start_r;
  logic reader_req;
  plan_t reader_plan;
  logic reader_busy;
  logic [1:0] item_valid;
  logic [1:0] item_ready;
  auc_level_t [1:0] item;

  // fills, index 0 the buy side from the best bid down, 1 the sell side from the best ask up
  scan_t [1:0] fill_scan_r;
  cursor_t [1:0] cursor_r;
  vol_t left_r;

  // read data of the last step
  word_t [1:0] bmp_r;
  way_t [BUCKET_RAMS-1:0][WAYS-1:0] way_r;
  lvl_rec_t lvl_r;
  ord_rec_t ord_r;
  oidx_t next_r;

  // next step, decided in the prepare cycle
  work_e work_nxt;
  read_e read_nxt;
  plan_t plan_nxt;
  writes_t writes_nxt;
  logic [1:0] rpt_valid_nxt;
  report_t [1:0] rpt_nxt;
  logic md_valid_nxt;
  md_event_t md_nxt;
  logic [1:0] unlink_valid_nxt;
  oidx_t [1:0] unlink_index_nxt;
  logic fill_nxt;
  logic back_nxt;
  logic step_nxt;
  logic both_ended_nxt;
  hdr_t hdr_nxt;
  scan_t [1:0] fill_scan_nxt;
  cursor_t [1:0] cursor_nxt;
  vol_t left_nxt;
  logic lookup_side_nxt;

  // best bid at or above the best ask
  logic crossed;

  // lookup of the last step
  logic hit;
  lidx_t hit_index;

  // summary bit of a relative word
  function automatic logic summary_bit(hdr_t hdr, side_e side, rword_t relative);
    return hdr.summary[side][circular_word(widx_t'(relative), hdr.base_index, WORD_W)];
  endfunction

  // next relative word in the walk direction with a summary bit set on one of the sides
  function automatic logic next_word(hdr_t hdr, logic [1:0] sides, logic started, rword_t from,
                                     logic up, output rword_t found);
    logic any;
    logic [1:0] side_bits;
    any   = 1'b0;
    found = '0;
    if (up) begin
      for (int i = WORDS - 1; i >= 0; i--) begin
        side_bits[0] = summary_bit(hdr, SIDE_BUY, rword_t'(i));
        side_bits[1] = summary_bit(hdr, SIDE_SELL, rword_t'(i));
        if (|(side_bits & sides) && (!started || rword_t'(i) > from)) begin
          any   = 1'b1;
          found = rword_t'(i);
        end
      end
    end else begin
      for (int i = 0; i < WORDS; i++) begin
        side_bits[0] = summary_bit(hdr, SIDE_BUY, rword_t'(i));
        side_bits[1] = summary_bit(hdr, SIDE_SELL, rword_t'(i));
        if (|(side_bits & sides) && (!started || rword_t'(i) < from)) begin
          any   = 1'b1;
          found = rword_t'(i);
        end
      end
    end
    return any;
  endfunction

  // bits of a word that lie on the walk's side of a bound, the bound included
  function automatic word_t bound_mask(rword_t word, rel_t bound, logic up);
    word_t mask;
    if (word == bound[LADDER_W-1:6]) begin
      mask = beyond_mask(bound[5:0], !up) | (word_t'(1) << bound[5:0]);
    end else begin
      mask = '1;
    end
    return mask;
  endfunction

  assign o_busy = state_r != ST_IDLE;
  assign o_req = (state_r == ST_REQ) || (state_r == ST_SEARCH && reader_req);
  assign o_ctx = ctx_r;
  assign o_plan = (state_r == ST_SEARCH) ? reader_plan : plan_r;
  assign o_hdr = hdr_r;

  // the bundle holds from the prepare cycle to the execute cycle of its step, and the core takes
  // it only in that cycle
  assign o_writes = writes_r;
  assign o_rpt_valid = rpt_valid_r;
  assign o_rpt = rpt_r;
  assign o_md_valid = md_valid_r;
  assign o_md = md_r;
  assign o_unlink_valid = unlink_valid_r;
  assign o_unlink_index = unlink_index_r;
  assign o_fill = fill_r;
  assign o_back = back_r;

  always_comb begin
    start_ask = next_word(i_start_hdr, 2'b10, 1'b0, '0, 1'b1, start_ask_word);
    start_bid = next_word(i_start_hdr, 2'b01, 1'b0, '0, 1'b0, start_bid_word);
  end

  assign crossed = {best_bid_r[LADDER_W-1:6], first_bit(
      bmp_r[SIDE_BUY], 1'b0
  )} >= {best_ask_r[LADDER_W-1:6], first_bit(
      bmp_r[SIDE_SELL], 1'b1
  )};

  // level found by the lookup of the last step
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (way_r[r][w].valid && way_r[r][w].key == plan_r.key) begin
          hit = 1'b1;
          hit_index = lidx_t'({1'(r), plan_r.bkt_addr[r][BUCKET_W-1:0], 2'(w)});
        end
      end
    end
  end

  lme_auction u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_start     (search_start_r),
      .i_cross     (search_cross_r),
      .i_ref_pos   (msg_r.cidx),
      .i_ref_price (msg_r.call_price),
      .i_low_valid (item_valid[0]),
      .o_low_ready (item_ready[0]),
      .i_low       (item[0]),
      .i_high_valid(item_valid[1]),
      .o_high_ready(item_ready[1]),
      .i_high      (item[1]),
      .o_busy      (search_busy),
      .o_done      (search_done),
      .o_result    (search_result)
  );

  lme_auction_read #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_start     (reader_start_r),
      .i_instrument(msg_r.instrument),
      .i_hdr       (hdr_r),
      .i_best_ask  (best_ask_r),
      .i_best_bid  (best_bid_r),
      .i_stop      (search_done),
      .i_issued    (i_issued && state_r == ST_SEARCH),
      .i_exec      (i_exec && state_r == ST_SEARCH),
      .i_way_data  (i_way_data),
      .i_lvl_data  (i_lvl_data),
      .i_bmp_data  (i_bmp_data),
      .o_req       (reader_req),
      .o_plan      (reader_plan),
      .o_busy      (reader_busy),
      .o_item_valid(item_valid),
      .i_item_ready(item_ready),
      .o_item      (item)
  );

  // prepare the next step from the state and the data of the last one
  always_comb begin
    rword_t word;
    widx_t circular;
    logic found;
    logic up;
    logic [5:0] bit_index;
    word_t bits;
    qty_t quantity;
    logic [1:0] ends;
    side_e side;
    cursor_t cur;
    logic delete_level;
    logic [1:0] stopping;

    work_nxt = work_r;
    read_nxt = READ_NONE;
    plan_nxt = '0;
    writes_nxt = '0;
    rpt_valid_nxt = '0;
    rpt_nxt = '0;
    md_valid_nxt = 1'b0;
    md_nxt = '0;
    unlink_valid_nxt = '0;
    unlink_index_nxt = '0;
    fill_nxt = 1'b0;
    back_nxt = 1'b0;
    step_nxt = 1'b0;
    hdr_nxt = hdr_r;
    fill_scan_nxt = fill_scan_r;
    cursor_nxt = cursor_r;
    left_nxt = left_r;
    lookup_side_nxt = lookup_side_r;
    both_ended_nxt = both_ended_r;
    word = '0;
    circular = '0;
    found = 1'b0;
    up = 1'b0;
    bit_index = '0;
    bits = '0;
    quantity = '0;
    ends = '0;
    side = SIDE_BUY;
    cur = '0;
    delete_level = 1'b0;
    stopping = '0;

    case (work_r)
      // the words of the best bid and ask
      WORK_BEST: begin
        if (!ask_bid_valid_r[0] || !ask_bid_valid_r[1]) begin
          work_nxt = WORK_RECORD;
        end else begin
          plan_nxt.bmp_rd = 2'b11;
          plan_nxt.bmp_addr[SIDE_BUY] = bitmap_addr(
            msg_r.instrument,
            SIDE_BUY,
            circular_word(
              widx_t'(best_bid_r[LADDER_W-1:6]), hdr_r.base_index, WORD_W
            ),
            INSTR_IDX_W,
            WORD_W
          );
          plan_nxt.bmp_addr[SIDE_SELL] = bitmap_addr(
            msg_r.instrument,
            SIDE_SELL,
            circular_word(
              widx_t'(best_ask_r[LADDER_W-1:6]), hdr_r.base_index, WORD_W
            ),
            INSTR_IDX_W,
            WORD_W
          );
          read_nxt = READ_BEST;
          step_nxt = 1'b1;
        end
      end

      // the auction record
      WORK_RECORD: begin
        md_valid_nxt = 1'b1;
        md_nxt = make_md(
          msg_r,
          MD_AUCTION,
          SIDE_BUY,
          result_r.price,
          result_r.volume[31:0],
          result_r.imbalance[31:0],
          qty_t'(result_r.surplus),
          '0
        );
        md_nxt.qty_e = qty_t'(result_r.volume >> 32);
        md_nxt.qty_f = qty_t'(result_r.imbalance >> 32);
        left_nxt = result_r.volume;
        work_nxt = (result_r.volume == '0) ? WORK_END : WORK_FILL;
        step_nxt = 1'b1;
      end

      // one fill of the two cursors, or the reads and writes around it
      WORK_FILL: begin
        if (both_ended_r) begin
          // both orders ended in the last fill: the sell order's record is written here, and
          // its unlink goes with the write so that its handle cannot come back before it
          writes_nxt.ord_wr = 1'b1;
          writes_nxt.ord_addr = cursor_r[SIDE_SELL].order_index;
          writes_nxt.ord_data = cursor_r[SIDE_SELL].order;
          unlink_valid_nxt[SIDE_SELL] = 1'b1;
          unlink_index_nxt[SIDE_SELL] = cursor_r[SIDE_SELL].order_index;
          both_ended_nxt = 1'b0;
          step_nxt = 1'b1;
        end else if (left_r == '0) begin
          work_nxt = WORK_STOP;
        end else if (cursor_r[SIDE_BUY].level_delete || cursor_r[SIDE_SELL].level_delete) begin
          delete_level = 1'b1;
          side = side_e'(!cursor_r[SIDE_BUY].level_delete);
        end else if (cursor_r[SIDE_BUY].order_valid && cursor_r[SIDE_SELL].order_valid) begin
          // the fill at the auction price, the buy order's report first
          quantity = (cursor_r[SIDE_BUY].order.leaves < cursor_r[SIDE_SELL].order.leaves)
              ? cursor_r[SIDE_BUY].order.leaves : cursor_r[SIDE_SELL].order.leaves;
          fill_nxt = 1'b1;
          left_nxt = left_r - vol_t'(quantity);
          for (int s = 0; s < 2; s++) begin
            cur = cursor_r[s];
            cur.order.leaves = cursor_r[s].order.leaves - quantity;
            cur.order_changed = 1'b1;
            cur.level.qty = cursor_r[s].level.qty - quantity;
            cur.level_changed = 1'b1;
            rpt_valid_nxt[s] = 1'b1;
            rpt_nxt[s] = rest_report(
              cursor_r[s].order,
              msg_r,
              RPT_FILL,
              RSN_NONE,
              1'b0,
              cur.order.leaves == '0,
              result_r.price,
              quantity,
              cur.order.leaves
            );
            if (cur.order.leaves == '0) begin
              ends[s] = 1'b1;
              cur.order.live = 1'b0;
              cur.order_valid = 1'b0;
              cur.level.count = cursor_r[s].level.count - 1;
              cur.level.head = cursor_r[s].order_next;
              cur.level.top = 1'b0;
              cur.level_delete = cur.level.count == '0;
              unlink_valid_nxt[s] = 1'b1;
              unlink_index_nxt[s] = cursor_r[s].order_index;
            end
            cursor_nxt[s] = cur;
          end
          // one order record a step, the buy order's first
          side = ends[SIDE_BUY] ? SIDE_BUY : SIDE_SELL;
          writes_nxt.ord_wr = |ends;
          writes_nxt.ord_addr = cursor_r[side].order_index;
          writes_nxt.ord_data = cursor_nxt[side].order;
          both_ended_nxt = &ends;
          unlink_valid_nxt[SIDE_SELL] = ends[SIDE_SELL] && !ends[SIDE_BUY];
          step_nxt = 1'b1;
        end else begin
          // a cursor without an order reads the next one, from its level or a new level
          side = side_e'(cursor_r[SIDE_BUY].order_valid);
          cur = cursor_r[side];
          up = side == SIDE_SELL;
          lookup_side_nxt = side;
          bits = fill_scan_r[side].bits[side] &
              bound_mask(fill_scan_r[side].word, result_r.pos[LADDER_W-1:0], up);
          if (cur.level_valid) begin
            plan_nxt.ord_rd = 1'b1;
            plan_nxt.next_rd = 1'b1;
            plan_nxt.ord_addr = cur.level.head;
            plan_nxt.link_addr = cur.level.head;
            cursor_nxt[side].order_index = cur.level.head;
            read_nxt = READ_ORDER;
            step_nxt = 1'b1;
          end else if (cur.found_valid) begin
            plan_nxt.lvl_rd = 1'b1;
            plan_nxt.lvl_addr = cur.found_index;
            cursor_nxt[side].level_index = cur.found_index;
            read_nxt = READ_LEVEL;
            step_nxt = 1'b1;
          end else if (fill_scan_r[side].loaded && bits != '0) begin
            bit_index = first_bit(bits, up);
            fill_scan_nxt[side].bits[side][bit_index] = 1'b0;
            cursor_nxt[side].pos = {fill_scan_r[side].word, bit_index};
            plan_nxt.bkt_rd = 1'b1;
            plan_nxt.key = {
              msg_r.instrument,
              side,
              circular_pos(pos_t'({fill_scan_r[side].word, bit_index}), hdr_r.base_index, LADDER_W)
            };
            read_nxt = READ_LOOKUP;
            step_nxt = 1'b1;
          end else begin
            found = next_word(
              hdr_r,
              (side == SIDE_BUY) ? 2'b01 : 2'b10,
              fill_scan_r[side].started,
              fill_scan_r[side].word,
              up,
              word
            );
            fill_scan_nxt[side].word = word;
            fill_scan_nxt[side].started = 1'b1;
            circular = circular_word(widx_t'(word), hdr_r.base_index, WORD_W);
            plan_nxt.bmp_rd[side] = 1'b1;
            plan_nxt.bmp_addr[side] =
                bitmap_addr(msg_r.instrument, side, circular, INSTR_IDX_W, WORD_W);
            read_nxt = READ_WORD;
            step_nxt = found;
          end
        end
      end

      // the cursors stop: a partly filled order and its level are written back
      WORK_STOP: begin
        stopping[SIDE_BUY] = cursor_r[SIDE_BUY].level_delete
            || (cursor_r[SIDE_BUY].level_valid && cursor_r[SIDE_BUY].level_changed);
        stopping[SIDE_SELL] = cursor_r[SIDE_SELL].level_delete
            || (cursor_r[SIDE_SELL].level_valid && cursor_r[SIDE_SELL].level_changed);
        side = side_e'(!stopping[SIDE_BUY]);
        cur = cursor_r[side];
        if (!(|stopping)) begin
          work_nxt = WORK_END;
        end else if (cur.level_delete) begin
          delete_level = 1'b1;
        end else begin
          if (cur.order_valid && cur.order_changed) begin
            writes_nxt.ord_wr   = 1'b1;
            writes_nxt.ord_addr = cur.order_index;
            writes_nxt.ord_data = cur.order;
          end
          writes_nxt.lvl_wr = 1'b1;
          writes_nxt.lvl_addr = cur.level_index;
          writes_nxt.lvl_data = cur.level;
          md_valid_nxt = 1'b1;
          md_nxt = make_md(msg_r, MD_LEVEL_CHANGE, side, cur.level.price, cur.level.qty,
                           cur.level.count, '0, '0);
          cursor_nxt[side].level_changed = 1'b0;
          step_nxt = 1'b1;
        end
      end

      // back to the context, which sends the phase record and any expiry
      default: begin
        back_nxt = 1'b1;
        step_nxt = 1'b1;
      end
    endcase

    // a level that lost its last order leaves the book, the buy side's first
    if (delete_level) begin
      cur = cursor_r[side];
      up = side == SIDE_SELL;
      writes_nxt.way_wr = 1'b1;
      writes_nxt.way_sel = way_select(cur.level_index, LEVEL_W);
      writes_nxt.way_addr = way_bucket(cur.level_index, LEVEL_W);
      writes_nxt.way_data = '0;
      bits = fill_scan_r[side].orig[side] & beyond_mask(cur.pos[5:0], up);
      circular = circular_word(widx_t'(cur.pos[LADDER_W-1:6]), hdr_r.base_index, WORD_W);
      writes_nxt.bmp_wr = 1'b1;
      writes_nxt.bmp_addr = bitmap_addr(msg_r.instrument, side, circular, INSTR_IDX_W, WORD_W);
      writes_nxt.bmp_data = bits;
      if (bits == '0) begin
        hdr_nxt.summary[side][circular] = 1'b0;
        writes_nxt.hdr_wr = 1'b1;
      end
      md_valid_nxt = 1'b1;
      md_nxt = make_md(msg_r, MD_LEVEL_DELETE, side, cur.level.price, '0, '0, '0, '0);
      cursor_nxt[side].level_delete = 1'b0;
      cursor_nxt[side].level_valid = 1'b0;
      step_nxt = 1'b1;
    end

    // a step that writes an order record also reads it, so the old record is seen at its write
    if (writes_nxt.ord_wr) begin
      plan_nxt.ord_rd   = 1'b1;
      plan_nxt.ord_addr = writes_nxt.ord_addr;
    end
    writes_nxt.hdr_data = hdr_nxt;
  end

  // data of the executed step
  always_ff @(posedge i_clk) begin
    if (i_en && i_exec) begin
      bmp_r  <= i_bmp_data;
      way_r  <= i_way_data;
      lvl_r  <= i_lvl_data;
      ord_r  <= i_ord_data;
      next_r <= i_next_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      work_r <= WORK_BEST;
      read_r <= READ_NONE;
      ctx_r <= '0;
      msg_r <= '0;
      hdr_r <= '0;
      lookup_side_r <= 1'b0;
      both_ended_r <= '0;
      ask_bid_valid_r <= '0;
      best_ask_r <= '0;
      best_bid_r <= '0;
      plan_r <= '0;
      writes_r <= '0;
      rpt_valid_r <= '0;
      rpt_r <= '0;
      md_valid_r <= 1'b0;
      md_r <= '0;
      unlink_valid_r <= '0;
      unlink_index_r <= '0;
      fill_r <= 1'b0;
      back_r <= 1'b0;
      search_start_r <= 1'b0;
      reader_start_r <= 1'b0;
      search_cross_r <= 1'b0;
      result_r <= '0;
      fill_scan_r <= '0;
      cursor_r <= '0;
      left_r <= '0;
    end else if (i_en) begin
      search_start_r <= 1'b0;
      reader_start_r <= 1'b0;
      if (search_done) begin
        result_r <= search_result;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_PREP;
            work_r <= WORK_BEST;
            ctx_r <= i_start_ctx;
            msg_r <= i_start_msg;
            hdr_r <= i_start_hdr;
            both_ended_r <= 1'b0;
            fill_scan_r <= '0;
            cursor_r <= '0;
            result_r <= '0;
            result_r.pos <= i_start_msg.cidx;
            result_r.price <= i_start_msg.call_price;
            ask_bid_valid_r <= {start_ask, start_bid};
            best_ask_r <= {start_ask_word, 6'd0};
            best_bid_r <= {start_bid_word, 6'd0};
          end
        end

        ST_PREP: begin
          if (step_nxt) begin
            state_r <= ST_HASH;
          end
          work_r <= work_nxt;
          read_r <= read_nxt;
          plan_r <= plan_nxt;
          writes_r <= writes_nxt;
          rpt_valid_r <= rpt_valid_nxt;
          rpt_r <= rpt_nxt;
          md_valid_r <= md_valid_nxt;
          md_r <= md_nxt;
          unlink_valid_r <= unlink_valid_nxt;
          unlink_index_r <= unlink_index_nxt;
          fill_r <= fill_nxt;
          back_r <= back_nxt;
          hdr_r <= hdr_nxt;
          fill_scan_r <= fill_scan_nxt;
          cursor_r <= cursor_nxt;
          left_r <= left_nxt;
          lookup_side_r <= lookup_side_nxt;
          both_ended_r <= both_ended_nxt;
        end

        // bucket addresses, in a cycle of their own for the multiplies
        ST_HASH: begin
          plan_r.bkt_addr[0] <= bidx_t'(level_hash(plan_r.key, HASH_MUL_0) >> (32 - BUCKET_W));
          plan_r.bkt_addr[1] <= bidx_t'(level_hash(plan_r.key, HASH_MUL_1) >> (32 - BUCKET_W));
          state_r <= ST_REQ;
        end

        ST_REQ: begin
          if (i_issued) begin
            state_r <= ST_EXEC;
          end
        end

        ST_EXEC: begin
          state_r <= back_r ? ST_IDLE : ST_WAIT;
        end

        // the reader has the steps until the price is found and its last step is back
        ST_SEARCH: begin
          if (!search_busy && !search_start_r && !reader_busy && !reader_start_r) begin
            state_r <= ST_PREP;
            work_r  <= WORK_RECORD;
          end
        end

        // the data of the executed step is taken in
        default: begin
          state_r <= ST_PREP;
          case (read_r)
            READ_BEST: begin
              best_bid_r[5:0] <= first_bit(bmp_r[SIDE_BUY], 1'b0);
              best_ask_r[5:0] <= first_bit(bmp_r[SIDE_SELL], 1'b1);
              search_start_r <= 1'b1;
              search_cross_r <= crossed;
              reader_start_r <= crossed;
              state_r <= ST_SEARCH;
            end
            READ_WORD: begin
              fill_scan_r[lookup_side_r].loaded <= 1'b1;
              fill_scan_r[lookup_side_r].bits[lookup_side_r] <= bmp_r[lookup_side_r];
              fill_scan_r[lookup_side_r].orig[lookup_side_r] <= bmp_r[lookup_side_r];
            end
            READ_LOOKUP: begin
              cursor_r[lookup_side_r].found_valid <= 1'b1;
              cursor_r[lookup_side_r].found_index <= hit_index;
            end
            READ_LEVEL: begin
              cursor_r[lookup_side_r].found_valid <= 1'b0;
              cursor_r[lookup_side_r].level_valid <= 1'b1;
              cursor_r[lookup_side_r].level_changed <= 1'b0;
              cursor_r[lookup_side_r].level <= lvl_r;
            end
            READ_ORDER: begin
              cursor_r[lookup_side_r].order_valid <= 1'b1;
              cursor_r[lookup_side_r].order_changed <= 1'b0;
              cursor_r[lookup_side_r].order <= ord_r;
              cursor_r[lookup_side_r].order_next <= next_r;
            end
            default: begin
            end
          endcase
        end
      endcase
    end
  end

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_start |-> state_r == ST_IDLE);

  a_issue_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_issued |-> state_r == ST_REQ || state_r == ST_SEARCH);

  a_exec_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_exec |-> state_r == ST_EXEC || state_r == ST_SEARCH);

  a_fill_level_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_PREP && work_r == WORK_FILL && !step_nxt |-> work_nxt != WORK_FILL);

  a_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WAIT && read_r == READ_LOOKUP |-> hit);

  a_fill_orders_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WAIT && read_r == READ_ORDER |-> ord_r.live);

endmodule
