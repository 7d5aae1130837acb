module lme_auction_fill
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int LADDER_W        = $clog2(LADDER_TICKS),
    localparam int WORD_W          = $clog2(LADDER_TICKS / WORD_TICKS)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_en,
    // the auction reads only the order book's summaries
    /* verilator lint_off UNUSEDSIGNAL */
    input  hdr_t                                     i_start_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [         1:0]             o_best_valid,
    output logic          [         1:0][WORD_W-1:0] o_best_word,
    input  logic                                     i_start,
    input  logic                                     i_record,
    input  vol_t                                     i_volume,
    input  logic                                     i_prepare,
    input  logic                                     i_fill,
    input  logic                                     i_stop,
    input  logic                                     i_take,
    input  core_msg_t                                i_msg,
    input  hdr_t                                     i_hdr,
    input  logic          [LADDER_W-1:0]             i_pos,
    input  price_t                                   i_price,
    input  word_t         [         1:0]             i_bmp_data,
    input  logic                                     i_hit,
    input  lidx_t                                    i_hit_index,
    input  lvl_rec_t                                 i_lvl_data,
    input  ord_rec_t                                 i_ord_data,
    input  oidx_t                                    i_next_data,
    output logic                                     o_request,
    output logic                                     o_stop,
    output logic                                     o_end,
    output plan_t                                    o_plan,
    output auction_step_t                            o_step
);

  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  typedef logic [LADDER_W-1:0] rel_t;
  typedef logic [WORD_W-1:0] rword_t;

  // what the executed step read
  typedef enum logic [2:0] {
    READ_NONE,
    READ_WORD,
    READ_LOOKUP,
    READ_LEVEL,
    READ_ORDER
  } read_e;

  // bitmap scan of the fill cursor of one side
  typedef struct packed {
    logic   loaded;
    logic   started;
    rword_t word;
    word_t  remaining;
    word_t  as_read;
  } side_scan_t;

  // level and order under a fill cursor. A level whose total is above the volume still to
  // trade is taken in two passes: shown quantities up to its tail at arrival, then hidden ones.
  // chunk is what the order gives in the current pass.
  typedef struct packed {
    logic level_valid;
    logic level_changed;
    logic level_delete;
    lidx_t level_index;
    lvl_rec_t level;
    rel_t pos;
    logic passes;
    logic hidden_pass;
    oidx_t arrival_tail;
    logic order_valid;
    logic order_changed;
    oidx_t order_index;
    ord_rec_t order;
    oidx_t order_next;
    qty_t chunk;
    logic refreshes;
    qty_t refresh_shown;
    logic found_valid;
    lidx_t found_index;
  } cursor_t;

  read_e read_r;
  logic lookup_side_r;
  logic both_left_r;

  // index 0 the buy side from the best bid down, 1 the sell side from the best ask up
  side_scan_t [1:0] fill_scan_r;
  cursor_t [1:0] cursor_r;
  vol_t left_r;
  // a fill's quantity comes off the volume left in the cycle after its prepare, which is
  // never a prepare, so that the compare of the chunks does not feed a 50-bit subtraction
  logic traded_valid_r;
  qty_t traded_r;

  read_e read_nxt;
  logic both_left_nxt;
  logic [1:0] refresh;
  side_scan_t [1:0] fill_scan_nxt;
  cursor_t [1:0] cursor_nxt;
  vol_t left_nxt;
  qty_t quantity;
  logic lookup_side_nxt;
  logic [1:0][WORDS-1:0] start_relative;
  logic [1:0][WORDS-1:0] relative;

  // an order read for a cursor: its pass and what a refresh would show
  logic take_shown_pass;
  qty_t hidden_left;
  qty_t take_chunk;
  qty_t other_chunk;

  // which chunk the next fill uses up, compared when the last order before it is read, so that
  // the fill's prepare starts from a register rather than a 32-bit compare. Every fill follows
  // an order read, because a fill leaves at least one cursor without its order.
  logic [1:0] chunk_end_r;

  // each cursor's order and level as a stop writes them back, formed before the side is chosen
  qty_t [1:0] stop_shown;
  level_qty_t [1:0] stop_level_shown;

  // next relative word in the walk direction with its summary bit set
  function automatic logic next_word(logic [WORDS-1:0] occupied, logic started, rword_t from,
                                     logic up, output rword_t found);
    logic any;
    any   = 1'b0;
    found = '0;
    if (up) begin
      for (int i = WORDS - 1; i >= 0; i--) begin
        if (occupied[i] && (!started || rword_t'(i) > from)) begin
          any   = 1'b1;
          found = rword_t'(i);
        end
      end
    end else begin
      for (int i = 0; i < WORDS; i++) begin
        if (occupied[i] && (!started || rword_t'(i) < from)) begin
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
    if (word == bound[LADDER_W-1:WORD_BITS]) begin
      mask = beyond_mask(bound[WORD_BITS-1:0], !up) | (word_t'(1) << bound[WORD_BITS-1:0]);
    end else begin
      mask = '1;
    end
    return mask;
  endfunction

  // summaries by relative word, at the start and as the walk keeps them
  for (genvar s = 0; s < 2; s++) begin : g_relative
    assign start_relative[s] = WORDS'(relative_summary(
        i_start_hdr.summary[s], i_start_hdr.base_index, WORD_W
    ));
    assign relative[s] = WORDS'(relative_summary(i_hdr.summary[s], i_hdr.base_index, WORD_W));
  end

  assign take_shown_pass = cursor_r[lookup_side_r].passes && !cursor_r[lookup_side_r].hidden_pass;
  assign hidden_left = i_ord_data.leaves - i_ord_data.shown;
  assign take_chunk = take_shown_pass ? i_ord_data.shown : i_ord_data.leaves;
  assign other_chunk = cursor_r[!lookup_side_r].chunk;

  // a hidden fill can leave an order with less than its shown quantity. The level's shown sum
  // takes the offset in parallel with the compare, so that the compare only selects.
  for (genvar s = 0; s < 2; s++) begin : g_stop
    assign stop_shown[s] = (cursor_r[s].order.leaves < cursor_r[s].order.shown)
        ? cursor_r[s].order.leaves : cursor_r[s].order.shown;
    assign stop_level_shown[s] = (cursor_r[s].order.leaves < cursor_r[s].order.shown)
        ? level_offset(
        cursor_r[s].level.shown, level_delta(cursor_r[s].order.leaves, cursor_r[s].order.shown)
    ) : cursor_r[s].level.shown;
  end

  // words of the best bid and ask at the start
  always_comb begin
    o_best_valid[SIDE_BUY] =
        next_word(start_relative[SIDE_BUY], 1'b0, '0, 1'b0, o_best_word[SIDE_BUY]);
    o_best_valid[SIDE_SELL] =
        next_word(start_relative[SIDE_SELL], 1'b0, '0, 1'b1, o_best_word[SIDE_SELL]);
  end

  // prepare the next fill or stop step from the cursors and the data of the last step
  always_comb begin
    rword_t word;
    widx_t circular;
    logic found;
    logic up;
    logic [WORD_BITS-1:0] bit_index;
    word_t bits;
    logic [1:0] ends;
    logic [1:0] chunk_end;
    logic [1:0] leave;
    logic shown_pass;
    side_e side;
    side_e delete_side;
    cursor_t cur;
    logic delete_level;
    logic [1:0] stopping;

    read_nxt = READ_NONE;
    o_request = 1'b0;
    o_stop = 1'b0;
    o_end = 1'b0;
    o_plan = '0;
    o_step = '0;
    o_step.hdr = i_hdr;
    fill_scan_nxt = fill_scan_r;
    cursor_nxt = cursor_r;
    left_nxt = left_r;
    lookup_side_nxt = lookup_side_r;
    both_left_nxt = both_left_r;
    word = '0;
    circular = '0;
    found = 1'b0;
    up = 1'b0;
    bit_index = '0;
    bits = '0;
    quantity = '0;
    ends = '0;
    chunk_end = '0;
    leave = '0;
    refresh = '0;
    shown_pass = 1'b0;
    side = SIDE_BUY;
    delete_side = SIDE_BUY;
    cur = '0;
    delete_level = 1'b0;
    stopping = '0;

    // the auction record's step loads the volume to fill
    if (i_record) begin
      left_nxt = i_volume;
    end

    // one fill of the two cursors, or the reads and writes around it
    if (i_fill) begin
      if (both_left_r) begin
        // both orders left the cursors in the last fill: the sell order's record is written
        // here, and an unlink goes with the write so that its handle cannot come back before it
        o_step.writes.ord_wr = 1'b1;
        o_step.writes.ord_addr = cursor_r[SIDE_SELL].order_index;
        o_step.writes.ord_data = cursor_r[SIDE_SELL].order;
        o_step.unlink_valid[SIDE_SELL] = !cursor_r[SIDE_SELL].order.live;
        o_step.unlink_index[SIDE_SELL] = cursor_r[SIDE_SELL].order_index;
        both_left_nxt = 1'b0;
        o_request = 1'b1;
      end else if (left_r == '0) begin
        o_stop = 1'b1;
      end else if (cursor_r[SIDE_BUY].level_delete || cursor_r[SIDE_SELL].level_delete) begin
        delete_level = 1'b1;
        delete_side  = side_e'(!cursor_r[SIDE_BUY].level_delete);
      end else if (cursor_r[SIDE_BUY].order_valid && cursor_r[SIDE_SELL].order_valid) begin
        // the fill at the auction price, the buy order's report first. The smaller chunk is the
        // fill, as compared when the last order was read.
        chunk_end = chunk_end_r;
        quantity = chunk_end[SIDE_BUY] ? cursor_r[SIDE_BUY].chunk : cursor_r[SIDE_SELL].chunk;
        o_step.fill = 1'b1;
        for (int s = 0; s < 2; s++) begin
          cur = cursor_r[s];
          shown_pass = cursor_r[s].passes && !cursor_r[s].hidden_pass;
          ends[s] = chunk_end[s] && !cursor_r[s].refreshes;
          refresh[s] = chunk_end[s] && cursor_r[s].refreshes;
          leave[s] = chunk_end[s];
          if (chunk_end[s]) begin
            cur.chunk = '0;
            cur.order.leaves = cursor_r[s].order.leaves - cursor_r[s].chunk;
            cur.level.qty = level_less(cursor_r[s].level.qty, cursor_r[s].chunk);
          end else begin
            cur.chunk = cursor_r[s].chunk - cursor_r[1-s].chunk;
            cur.order.leaves = cursor_r[s].order.leaves - cursor_r[1-s].chunk;
            cur.level.qty = level_less(cursor_r[s].level.qty, cursor_r[1-s].chunk);
          end
          cur.order_changed = 1'b1;
          cur.level_changed = 1'b1;

          // the shown sum: a shown pass fills shown quantity and adds a refresh's, a whole or
          // hidden fill takes an order's shown quantity only when the order ends
          if (shown_pass) begin
            cur.order.shown = cur.chunk;
            if (chunk_end[s]) begin
              cur.level.shown = level_offset(cursor_r[s].level.shown, level_delta(
                                             cursor_r[s].refresh_shown, cursor_r[s].chunk));
            end else begin
              cur.level.shown = level_less(cursor_r[s].level.shown, cursor_r[1-s].chunk);
            end
          end else if (ends[s]) begin
            cur.level.shown = level_less(cursor_r[s].level.shown, cursor_r[s].order.shown);
          end

          o_step.rpt_valid[s] = 1'b1;
          o_step.rpt[s] = rest_report(
            cursor_r[s].order,
            i_msg,
            RPT_FILL,
            RSN_NONE,
            1'b0,
            ends[s],
            i_price,
            quantity,
            cur.order.leaves
          );
          if (ends[s]) begin
            cur.order.live = 1'b0;
            cur.order.shown = '0;
            cur.order_valid = 1'b0;
            cur.level.count = cursor_r[s].level.count - 1;
            cur.level.head = cursor_r[s].order_next;
            cur.level.top = 1'b0;
            cur.level_delete = cur.level.count == '0;
            o_step.unlink_valid[s] = 1'b1;
            o_step.unlink_index[s] = cursor_r[s].order_index;
          end

          // refresh: new shown quantity, and the order moves behind the tail unless it is alone
          if (refresh[s]) begin
            cur.order.shown = cursor_r[s].refresh_shown;
            cur.order_valid = 1'b0;
            cur.level.top   = 1'b0;
            if (cursor_r[s].level.count != qty_t'(1)) begin
              cur.level.head = cursor_r[s].order_next;
              cur.level.tail = cursor_r[s].order_index;
              o_step.writes.next_wr = 1'b1;
              o_step.writes.next_addr = cursor_r[s].level.tail;
              o_step.writes.next_data = cursor_r[s].order_index;
              o_step.writes.prev_wr = 1'b1;
              o_step.writes.prev_addr = cursor_r[s].order_index;
              o_step.writes.prev_data = cursor_r[s].level.tail;
            end
          end

          // the shown pass ends with the tail the level had when the cursor reached it
          if (shown_pass && chunk_end[s]
              && cursor_r[s].order_index == cursor_r[s].arrival_tail) begin
            cur.hidden_pass = 1'b1;
          end
          cursor_nxt[s] = cur;
        end

        // one order record a step, the buy order's first
        side = leave[SIDE_BUY] ? SIDE_BUY : SIDE_SELL;
        o_step.writes.ord_wr = |leave;
        o_step.writes.ord_addr = cursor_r[side].order_index;
        o_step.writes.ord_data = cursor_nxt[side].order;
        both_left_nxt = &leave;
        o_step.unlink_valid[SIDE_SELL] = ends[SIDE_SELL] && !leave[SIDE_BUY];
        o_request = 1'b1;
      end else begin
        // a cursor without an order reads the next one, from its level or a new level
        side = side_e'(cursor_r[SIDE_BUY].order_valid);
        cur = cursor_r[side];
        up = side == SIDE_SELL;
        lookup_side_nxt = side;
        bits = fill_scan_r[side].remaining & bound_mask(fill_scan_r[side].word, i_pos, up);
        if (cur.level_valid) begin
          o_plan.ord_rd = 1'b1;
          o_plan.next_rd = 1'b1;
          o_plan.ord_addr = cur.level.head;
          o_plan.link_addr = cur.level.head;
          cursor_nxt[side].order_index = cur.level.head;
          read_nxt = READ_ORDER;
          o_request = 1'b1;
        end else if (cur.found_valid) begin
          o_plan.lvl_rd = 1'b1;
          o_plan.lvl_addr = cur.found_index;
          cursor_nxt[side].level_index = cur.found_index;
          read_nxt = READ_LEVEL;
          o_request = 1'b1;
        end else if (fill_scan_r[side].loaded && bits != '0) begin
          bit_index = first_bit(bits, up);
          fill_scan_nxt[side].remaining[bit_index] = 1'b0;
          cursor_nxt[side].pos = {fill_scan_r[side].word, bit_index};
          o_plan.bkt_rd = 1'b1;
          o_plan.key = {
            1'b0,
            i_msg.instrument,
            side,
            circular_pos(pos_t'({fill_scan_r[side].word, bit_index}), i_hdr.base_index, LADDER_W)
          };
          read_nxt = READ_LOOKUP;
          o_request = 1'b1;
        end else begin
          found = next_word(relative[side], fill_scan_r[side].started, fill_scan_r[side].word, up,
                            word);
          fill_scan_nxt[side].word = word;
          fill_scan_nxt[side].started = 1'b1;
          circular = circular_word(widx_t'(word), i_hdr.base_index, WORD_W);
          o_plan.bmp_rd[side] = 1'b1;
          o_plan.bmp_addr[side] =
              bitmap_addr(i_msg.instrument, side, circular, INSTR_IDX_W, WORD_W);
          read_nxt = READ_WORD;
          o_request = found;
        end
      end
    end

    // the cursors stop: a partly filled order and its level are written back
    if (i_stop) begin
      stopping[SIDE_BUY] = cursor_r[SIDE_BUY].level_delete
          || (cursor_r[SIDE_BUY].level_valid && cursor_r[SIDE_BUY].level_changed);
      stopping[SIDE_SELL] = cursor_r[SIDE_SELL].level_delete
          || (cursor_r[SIDE_SELL].level_valid && cursor_r[SIDE_SELL].level_changed);
      side = side_e'(!stopping[SIDE_BUY]);
      cur = cursor_r[side];
      if (!(|stopping)) begin
        o_end = 1'b1;
      end else if (cur.level_delete) begin
        delete_level = 1'b1;
        delete_side  = side;
      end else begin
        if (cur.order_valid && cur.order_changed) begin
          cur.level.shown = stop_level_shown[side];
          cur.order.shown = stop_shown[side];
          o_step.writes.ord_wr = 1'b1;
          o_step.writes.ord_addr = cur.order_index;
          o_step.writes.ord_data = cur.order;
        end
        o_step.writes.lvl_wr = 1'b1;
        o_step.writes.lvl_addr = cur.level_index;
        o_step.writes.lvl_data = cur.level;
        o_step.md_valid = 1'b1;
        o_step.md = make_level_md(i_msg, MD_LEVEL_CHANGE, side, cur.level.price, cur.level.shown,
                                  cur.level.count);
        cursor_nxt[side].level_changed = 1'b0;
        o_request = 1'b1;
      end
    end

    // a level that lost its last order leaves the book, the buy side's first. Its side has a
    // variable of its own, so that the fill's compare does not reach the summary bits.
    if (delete_level) begin
      cur = cursor_r[delete_side];
      up = delete_side == SIDE_SELL;
      o_step.writes.way_wr = 1'b1;
      o_step.writes.way_sel = way_select(cur.level_index, LEVEL_W);
      o_step.writes.way_addr = way_bucket(cur.level_index, LEVEL_W);
      o_step.writes.way_data = '0;
      bits = fill_scan_r[delete_side].as_read & beyond_mask(cur.pos[WORD_BITS-1:0], up);
      circular = circular_word(widx_t'(cur.pos[LADDER_W-1:WORD_BITS]), i_hdr.base_index, WORD_W);
      o_step.writes.bmp_wr = 1'b1;
      o_step.writes.bmp_addr =
          bitmap_addr(i_msg.instrument, delete_side, circular, INSTR_IDX_W, WORD_W);
      o_step.writes.bmp_data = bits;
      if (bits == '0) begin
        o_step.hdr.summary[delete_side][circular] = 1'b0;
        o_step.writes.hdr_wr = 1'b1;
      end
      o_step.md_valid = 1'b1;
      o_step.md = make_md(i_msg, MD_LEVEL_DELETE, delete_side, cur.level.price, '0, '0, '0, '0);
      cursor_nxt[delete_side].level_delete = 1'b0;
      cursor_nxt[delete_side].level_valid = 1'b0;
      o_request = 1'b1;
    end

    // a step that writes an order record also reads it, so the old record is seen at its write
    if (o_step.writes.ord_wr) begin
      o_plan.ord_rd   = 1'b1;
      o_plan.ord_addr = o_step.writes.ord_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= READ_NONE;
      lookup_side_r <= 1'b0;
      both_left_r <= '0;
      fill_scan_r <= '0;
      cursor_r <= '0;
      left_r <= '0;
      chunk_end_r <= '0;
      traded_valid_r <= 1'b0;
      traded_r <= '0;
    end else if (i_en) begin
      if (i_start) begin
        both_left_r <= 1'b0;
        fill_scan_r <= '0;
        cursor_r <= '0;
      end

      if (i_prepare) begin
        read_r <= read_nxt;
        fill_scan_r <= fill_scan_nxt;
        cursor_r <= cursor_nxt;
        left_r <= left_nxt;
        lookup_side_r <= lookup_side_nxt;
        both_left_r <= both_left_nxt;
        traded_valid_r <= o_step.fill;
        traded_r <= quantity;
      end else if (traded_valid_r) begin
        left_r <= left_r - vol_t'(traded_r);
        traded_valid_r <= 1'b0;
      end

      // the data of the executed step is taken in
      if (i_take) begin
        case (read_r)
          READ_WORD: begin
            fill_scan_r[lookup_side_r].loaded <= 1'b1;
            fill_scan_r[lookup_side_r].remaining <= i_bmp_data[lookup_side_r];
            fill_scan_r[lookup_side_r].as_read <= i_bmp_data[lookup_side_r];
          end
          READ_LOOKUP: begin
            cursor_r[lookup_side_r].found_valid <= 1'b1;
            cursor_r[lookup_side_r].found_index <= i_hit_index;
          end
          READ_LEVEL: begin
            cursor_r[lookup_side_r].found_valid <= 1'b0;
            cursor_r[lookup_side_r].level_valid <= 1'b1;
            cursor_r[lookup_side_r].level_changed <= 1'b0;
            cursor_r[lookup_side_r].level <= i_lvl_data;
            cursor_r[lookup_side_r].passes <= vol_t'(i_lvl_data.qty) > left_r;
            cursor_r[lookup_side_r].hidden_pass <= 1'b0;
            cursor_r[lookup_side_r].arrival_tail <= i_lvl_data.tail;
          end
          READ_ORDER: begin
            cursor_r[lookup_side_r].order_valid <= 1'b1;
            cursor_r[lookup_side_r].order_changed <= 1'b0;
            cursor_r[lookup_side_r].order <= i_ord_data;
            cursor_r[lookup_side_r].order_next <= i_next_data;
            cursor_r[lookup_side_r].chunk <= take_chunk;
            chunk_end_r[lookup_side_r] <= !(other_chunk < take_chunk);
            chunk_end_r[!lookup_side_r] <= !(take_chunk < other_chunk);
            cursor_r[lookup_side_r].refreshes <=
                take_shown_pass && i_ord_data.leaves != i_ord_data.shown;
            cursor_r[lookup_side_r].refresh_shown <= shown_at_rest(i_ord_data.display, hidden_left);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // assertions
  a_start_or_prepare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_start && (i_prepare || i_take)) && !(i_prepare && i_take));

  a_chunk_end_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_prepare && o_step.fill |->
      chunk_end_r[SIDE_BUY] == !(cursor_r[SIDE_SELL].chunk < cursor_r[SIDE_BUY].chunk)
      && chunk_end_r[SIDE_SELL] == !(cursor_r[SIDE_BUY].chunk < cursor_r[SIDE_SELL].chunk));

  a_left_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_prepare |-> !traded_valid_r);

  a_fill_or_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fill && i_stop));

  a_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take && read_r == READ_LOOKUP |-> i_hit);

  a_plain_shown_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && read_r == READ_ORDER && i_ord_data.display == '0 |-> i_ord_data.shown == i_ord_data.leaves);

  a_one_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_prepare |-> !(&refresh));

  a_whole_levels_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_prepare && i_stop |-> !(cursor_r[SIDE_BUY].order_valid && !cursor_r[SIDE_BUY].passes)
      && !(cursor_r[SIDE_SELL].order_valid && !cursor_r[SIDE_SELL].passes));

  a_fill_orders_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && read_r == READ_ORDER |-> i_ord_data.live);

endmodule
