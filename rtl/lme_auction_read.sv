module lme_auction_read
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int LADDER_W        = $clog2(LADDER_TICKS)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  logic                                   i_start,
    input  instr_t                                 i_instrument,
    input  hdr_t                                   i_hdr,
    input  logic       [   LADDER_W-1:0]           i_best_ask,
    input  logic       [   LADDER_W-1:0]           i_best_bid,
    input  logic                                   i_stop,
    input  logic                                   i_issued,
    input  logic                                   i_exec,
    input  way_t       [BUCKET_RAMS-1:0][WAYS-1:0] i_way_data,
    // the search needs a level's price and quantity only
    /* verilator lint_off UNUSEDSIGNAL */
    input  lvl_rec_t                               i_lvl_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t      [            1:0]           i_bmp_data,
    output logic                                   o_req,
    output plan_t                                  o_plan,
    output logic                                   o_busy,
    output logic       [            1:0]           o_item_valid,
    input  logic       [            1:0]           i_item_ready,
    output auc_level_t [            1:0]           o_item
);

  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS));
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  // positions a cursor may have open ahead of the price search
  localparam int AHEAD = 6;
  localparam int COUNT_W = $clog2(AHEAD + 1);
  // indexes found and not yet read, bounded by the lookups let out
  localparam int FOUND_DEPTH = 4;
  localparam int FOUND_W = $clog2(FOUND_DEPTH + 1);

  typedef logic [LADDER_W-1:0] rel_t;
  typedef logic [WORD_W-1:0] rword_t;

  // one level of a position: cursor 0 walks up from the best ask, cursor 1 down from the best bid
  typedef struct packed {
    logic  cursor;
    rel_t  pos;
    side_e side;
    logic  both;
    logic  item_end;
    logic  last;
  } level_tag_t;

  // words of both sides under a cursor
  typedef struct packed {
    logic valid;
    rword_t word;
    word_t [1:0] bits;
  } window_t;

  logic busy_r;
  logic stop_r;
  instr_t instrument_r;
  // the order book's summaries and base
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  rel_t [1:0] start_r;
  rel_t [1:0] bound_r;

  // scans: current window, next window, and the last word asked for
  window_t [1:0] current_r;
  window_t [1:0] next_r;
  logic [1:0] asked_r;
  logic [1:0] started_r;
  rword_t [1:0] asked_word_r;
  logic [1:0][COUNT_W-1:0] open_r;
  logic turn_r;

  // a two-sided position gives its buy level in the cycle after its sell level
  logic pending_buy_r;
  level_tag_t pending_tag_r;

  // level stages: key made, hashed, looked up, index found, read
  logic key_valid_r;
  level_tag_t key_tag_r;
  key_t key_r;
  logic hashed_valid_r;
  level_tag_t hashed_tag_r;
  key_t hashed_key_r;
  bidx_t [BUCKET_RAMS-1:0] hashed_bucket_r;
  level_tag_t [FOUND_DEPTH-1:0] found_tag_r;
  lidx_t [FOUND_DEPTH-1:0] found_index_r;
  logic [FOUND_W-1:0] found_count_r;
  logic found_valid;
  logic lookup_room;

  // next step and the step in flight
  logic plan_valid_r;
  plan_t plan_r;
  logic plan_lookup_r;
  level_tag_t plan_lookup_tag_r;
  logic plan_level_r;
  level_tag_t plan_level_tag_r;
  logic plan_word_r;
  logic plan_word_cursor_r;
  logic flight_r;
  logic flight_lookup_r;
  level_tag_t flight_lookup_tag_r;
  logic flight_level_r;
  level_tag_t flight_level_tag_r;
  logic flight_word_r;
  logic flight_word_cursor_r;
  key_t flight_key_r;
  bidx_t [BUCKET_RAMS-1:0] flight_bucket_r;

  // data of the executed step, taken in the cycle after
  logic back_r;
  logic back_lookup_r;
  level_tag_t back_lookup_tag_r;
  key_t back_key_r;
  bidx_t [BUCKET_RAMS-1:0] back_bucket_r;
  way_t [BUCKET_RAMS-1:0][WAYS-1:0] back_way_r;
  logic back_level_r;
  level_tag_t back_level_tag_r;
  level_qty_t back_qty_r;
  price_t back_price_r;
  logic back_word_r;
  logic back_word_cursor_r;
  word_t [1:0] back_bmp_r;

  // sell quantity of a two-sided position until its buy level is back, and the positions
  // waiting for the price search
  level_qty_t [1:0] part_sell_r;
  auc_level_t [1:0][AHEAD-1:0] ready_r;
  logic [1:0][COUNT_W-1:0] ready_count_r;

  // combinational
  logic [1:0] item_take;
  logic gen_cursor;
  logic gen_ok;
  logic [1:0] may_gen;
  word_t gen_bits;
  logic [WORD_BITS-1:0] gen_bit;
  rel_t gen_pos;
  logic [1:0] gen_sides;
  logic gen_make;
  logic [WORDS-1:0] occupied;
  logic [1:0] want_word;
  logic word_cursor;
  logic [1:0] next_found;
  rword_t [1:0] next_word_index;
  logic hit;
  lidx_t hit_index;
  logic take_key;
  logic take_hashed;
  logic take_found;
  logic prepare;
  level_qty_t back_buy_qty;
  level_qty_t back_sell_qty;

  // bits of a word from the start of the range to its bound, in the walk direction
  function automatic word_t range_mask(rword_t word, rel_t from, rel_t to, logic up);
    word_t mask;
    mask = '1;
    if (word == from[LADDER_W-1:WORD_BITS]) begin
      mask = mask & (beyond_mask(from[WORD_BITS-1:0], up) | (word_t'(1) << from[WORD_BITS-1:0]));
    end
    if (word == to[LADDER_W-1:WORD_BITS]) begin
      mask = mask & (beyond_mask(to[WORD_BITS-1:0], !up) | (word_t'(1) << to[WORD_BITS-1:0]));
    end
    return mask;
  endfunction

  assign o_busy = busy_r;
  // no request while a step is out, so the context is always ready when asked for
  assign o_req  = plan_valid_r && !stop_r && !flight_r;
  assign o_plan = plan_r;

  for (genvar c = 0; c < 2; c++) begin : g_item
    assign o_item_valid[c] = busy_r && !stop_r && ready_count_r[c] != '0;
    assign o_item[c] = ready_r[c][0];
    assign item_take[c] = i_en && o_item_valid[c] && i_item_ready[c];
  end

  // words with a level on either side, counted from the base
  always_comb begin
    occupied = '0;
    for (int s = 0; s < 2; s++) begin
      occupied |= WORDS'(relative_summary(hdr_r.summary[s], hdr_r.base_index, WORD_W));
    end
  end

  // next word of each cursor with a level on either side, up to its bound
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      next_found[c] = 1'b0;
      next_word_index[c] = '0;
      if (!started_r[c]) begin
        next_found[c] = 1'b1;
        next_word_index[c] = start_r[c][LADDER_W-1:WORD_BITS];
      end else if (c == 0) begin
        for (int i = WORDS - 1; i >= 0; i--) begin
          if (occupied[i] && rword_t'(i) > asked_word_r[c] &&
              rword_t'(i) <= bound_r[c][LADDER_W-1:WORD_BITS]) begin
            next_found[c] = 1'b1;
            next_word_index[c] = rword_t'(i);
          end
        end
      end else begin
        for (int i = 0; i < WORDS; i++) begin
          if (occupied[i] && rword_t'(i) < asked_word_r[c] &&
              rword_t'(i) >= bound_r[c][LADDER_W-1:WORD_BITS]) begin
            next_found[c] = 1'b1;
            next_word_index[c] = rword_t'(i);
          end
        end
      end
      want_word[c] = busy_r && !stop_r && !next_r[c].valid && !asked_r[c] && next_found[c];
    end
    word_cursor = !want_word[0];
  end

  // next position of a cursor: the one with fewer positions open, the other on a tie
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      may_gen[c] = current_r[c].valid && ((current_r[c].bits[0] | current_r[c].bits[1]) != '0)
          && open_r[c] < COUNT_W'(AHEAD);
    end
    if (may_gen[0] && may_gen[1]) begin
      gen_cursor = (open_r[0] == open_r[1]) ? !turn_r : (open_r[1] < open_r[0]);
    end else begin
      gen_cursor = !may_gen[0];
    end
    gen_ok = busy_r && !stop_r && !pending_buy_r && |may_gen;
    gen_bits = current_r[gen_cursor].bits[0] | current_r[gen_cursor].bits[1];
    gen_bit = first_bit(gen_bits, gen_cursor == 1'b0);
    gen_pos = {current_r[gen_cursor].word, gen_bit};
    gen_sides = {
      current_r[gen_cursor].bits[SIDE_SELL][gen_bit], current_r[gen_cursor].bits[SIDE_BUY][gen_bit]
    };
  end

  // level found by the lookup that came back
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (back_way_r[r][w].valid && back_way_r[r][w].key == back_key_r) begin
          hit = 1'b1;
          hit_index = lidx_t'({1'(r), back_bucket_r[r][BUCKET_W-1:0], 2'(w)});
        end
      end
    end
  end

  // quantities of the position whose level came back
  assign back_buy_qty = (back_level_tag_r.side == SIDE_BUY) ? back_qty_r : '0;
  assign back_sell_qty = (back_level_tag_r.side == SIDE_SELL) ? back_qty_r
      : back_level_tag_r.both ? part_sell_r[back_level_tag_r.cursor] : '0;

  // stage moves, with a lookup let out only while its index is sure to find room
  assign found_valid = found_count_r != '0;
  assign lookup_room = {1'b0, found_count_r} + (FOUND_W + 1)'(plan_valid_r && plan_lookup_r)
      + (FOUND_W + 1)'(flight_r && flight_lookup_r) + (FOUND_W + 1)'(back_r && back_lookup_r)
      < (FOUND_W + 1)'(FOUND_DEPTH);
  assign prepare = busy_r && !stop_r && (!plan_valid_r || i_issued);
  assign take_hashed = prepare && hashed_valid_r && lookup_room;
  assign take_found = prepare && found_valid;
  assign take_key = key_valid_r && (!hashed_valid_r || take_hashed);
  assign gen_make = (gen_ok || pending_buy_r) && (!key_valid_r || take_key);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      stop_r <= 1'b0;
      plan_valid_r <= 1'b0;
      flight_r <= 1'b0;
      back_r <= 1'b0;
      key_valid_r <= 1'b0;
      hashed_valid_r <= 1'b0;
      found_count_r <= '0;
      pending_buy_r <= 1'b0;
      current_r <= '0;
      next_r <= '0;
      asked_r <= '0;
      started_r <= '0;
      open_r <= '0;
      ready_count_r <= '0;
      turn_r <= 1'b0;
    end else if (i_en) begin
      if (i_start) begin
        busy_r <= 1'b1;
        stop_r <= 1'b0;
        plan_valid_r <= 1'b0;
        key_valid_r <= 1'b0;
        hashed_valid_r <= 1'b0;
        found_count_r <= '0;
        pending_buy_r <= 1'b0;
        current_r <= '0;
        next_r <= '0;
        asked_r <= '0;
        started_r <= '0;
        open_r <= '0;
        ready_count_r <= '0;
        turn_r <= 1'b0;
      end else begin
        if (i_stop) begin
          stop_r <= 1'b1;
        end
        // the reader is done once the search has stopped and no step is out
        if (stop_r && !flight_r && !(plan_valid_r && i_issued)) begin
          busy_r <= 1'b0;
        end

        // windows: the next word moves in when the current one is used up
        for (int c = 0; c < 2; c++) begin
          if ((!current_r[c].valid || (current_r[c].bits[0] | current_r[c].bits[1]) == '0)
              && next_r[c].valid && !(gen_make && !pending_buy_r && gen_cursor == 1'(c))) begin
            current_r[c] <= next_r[c];
            next_r[c].valid <= 1'b0;
          end
        end

        // a new position, or the buy level of a two-sided one
        if (gen_make) begin
          key_valid_r <= 1'b1;
          if (pending_buy_r) begin
            key_tag_r <= pending_tag_r;
            key_r <= {
              1'b0,
              instrument_r,
              SIDE_BUY,
              circular_pos(pos_t'(pending_tag_r.pos), hdr_r.base_index, LADDER_W)
            };
            pending_buy_r <= 1'b0;
          end else begin
            current_r[gen_cursor].bits[0][gen_bit] <= 1'b0;
            current_r[gen_cursor].bits[1][gen_bit] <= 1'b0;
            open_r[gen_cursor] <= open_r[gen_cursor] + 1'b1;
            turn_r <= gen_cursor;
            key_tag_r <= '{
                cursor: gen_cursor,
                pos: gen_pos,
                side: gen_sides[SIDE_SELL] ? SIDE_SELL : SIDE_BUY,
                both: gen_sides[SIDE_SELL] && gen_sides[SIDE_BUY],
                item_end: !(gen_sides[SIDE_SELL] && gen_sides[SIDE_BUY]),
                last: gen_pos == bound_r[gen_cursor]
            };
            key_r <= {
              1'b0,
              instrument_r,
              gen_sides[SIDE_SELL] ? SIDE_SELL : SIDE_BUY,
              circular_pos(pos_t'(gen_pos), hdr_r.base_index, LADDER_W)
            };
            if (gen_sides[SIDE_SELL] && gen_sides[SIDE_BUY]) begin
              pending_buy_r <= 1'b1;
              pending_tag_r <= '{
                  cursor: gen_cursor,
                  pos: gen_pos,
                  side: SIDE_BUY,
                  both: 1'b1,
                  item_end: 1'b1,
                  last: gen_pos == bound_r[gen_cursor]
              };
            end
          end
        end else if (take_key) begin
          key_valid_r <= 1'b0;
        end

        // bucket addresses of the key, a cycle of their own for the multiplies
        if (take_key) begin
          hashed_valid_r <= 1'b1;
          hashed_tag_r <= key_tag_r;
          hashed_key_r <= key_r;
          hashed_bucket_r[0] <= bidx_t'(level_hash(key_r, HASH_MUL_0) >> (32 - BUCKET_W));
          hashed_bucket_r[1] <= bidx_t'(level_hash(key_r, HASH_MUL_1) >> (32 - BUCKET_W));
        end else if (take_hashed) begin
          hashed_valid_r <= 1'b0;
        end

        // the next step: a lookup, a level read and a word read
        if (prepare) begin
          plan_valid_r <= take_hashed || found_valid || |want_word;
          plan_r <= '0;
          plan_lookup_r <= take_hashed;
          plan_lookup_tag_r <= hashed_tag_r;
          plan_level_r <= found_valid;
          plan_level_tag_r <= found_tag_r[0];
          plan_word_r <= |want_word;
          plan_word_cursor_r <= word_cursor;
          plan_r.bkt_rd <= take_hashed;
          plan_r.key <= hashed_key_r;
          plan_r.bkt_addr <= hashed_bucket_r;
          plan_r.lvl_rd <= found_valid;
          plan_r.lvl_addr <= found_index_r[0];
          plan_r.bmp_rd <= {2{|want_word}};
          for (int s = 0; s < 2; s++) begin
            plan_r.bmp_addr[s] <= bitmap_addr(
                instrument_r,
                side_e'(s),
                circular_word(
                    widx_t'(next_word_index[word_cursor]), hdr_r.base_index, WORD_W
                ),
                INSTR_IDX_W,
                WORD_W
            );
          end
          if (|want_word) begin
            asked_r[word_cursor] <= 1'b1;
            started_r[word_cursor] <= 1'b1;
            asked_word_r[word_cursor] <= next_word_index[word_cursor];
          end
        end

        if (i_issued) begin
          flight_r <= 1'b1;
          flight_lookup_r <= plan_lookup_r;
          flight_lookup_tag_r <= plan_lookup_tag_r;
          flight_level_r <= plan_level_r;
          flight_level_tag_r <= plan_level_tag_r;
          flight_word_r <= plan_word_r;
          flight_word_cursor_r <= plan_word_cursor_r;
          flight_key_r <= plan_r.key;
          flight_bucket_r <= plan_r.bkt_addr;
        end else if (i_exec) begin
          flight_r <= 1'b0;
        end

        back_r <= i_exec && flight_r;
        if (i_exec) begin
          back_lookup_r <= flight_lookup_r;
          back_lookup_tag_r <= flight_lookup_tag_r;
          back_key_r <= flight_key_r;
          back_bucket_r <= flight_bucket_r;
          back_way_r <= i_way_data;
          back_level_r <= flight_level_r;
          back_level_tag_r <= flight_level_tag_r;
          back_qty_r <= i_lvl_data.qty;
          back_price_r <= i_lvl_data.price;
          back_word_r <= flight_word_r;
          back_word_cursor_r <= flight_word_cursor_r;
          back_bmp_r <= i_bmp_data;
        end

        // what came back
        begin
          logic [FOUND_W-1:0] count;
          count = found_count_r;
          if (take_found) begin
            for (int k = 0; k < FOUND_DEPTH - 1; k++) begin
              found_tag_r[k]   <= found_tag_r[k+1];
              found_index_r[k] <= found_index_r[k+1];
            end
            count = count - 1'b1;
          end
          if (back_r && back_lookup_r) begin
            found_tag_r[count]   <= back_lookup_tag_r;
            found_index_r[count] <= hit_index;
            count = count + 1'b1;
          end
          found_count_r <= count;
        end
        if (back_r && back_word_r) begin
          asked_r[back_word_cursor_r] <= 1'b0;
          next_r[back_word_cursor_r].valid <= 1'b1;
          next_r[back_word_cursor_r].word <= asked_word_r[back_word_cursor_r];
          // a word whose summary bit is clear holds stale bits
          for (int s = 0; s < 2; s++) begin
            next_r[back_word_cursor_r].bits[s] <= (hdr_r.summary[s][circular_word(
                widx_t'(asked_word_r[back_word_cursor_r]), hdr_r.base_index, WORD_W
            )] ? back_bmp_r[s] : '0) & range_mask(
                asked_word_r[back_word_cursor_r],
                start_r[back_word_cursor_r],
                bound_r[back_word_cursor_r],
                back_word_cursor_r == 1'b0
            );
          end
        end

        // positions put together and handed to the price search in order
        for (int c = 0; c < 2; c++) begin
          logic [COUNT_W-1:0] count;
          count = ready_count_r[c];
          if (item_take[c]) begin
            for (int k = 0; k < AHEAD - 1; k++) begin
              ready_r[c][k] <= ready_r[c][k+1];
            end
            count = count - 1'b1;
          end
          if (back_r && back_level_r && back_level_tag_r.cursor == 1'(c)) begin
            if (back_level_tag_r.side == SIDE_SELL && !back_level_tag_r.item_end) begin
              part_sell_r[c] <= back_qty_r;
            end else begin
              ready_r[c][count] <= '{
                  pos: pos_t'(back_level_tag_r.pos),
                  price: back_price_r,
                  buy_qty: back_buy_qty,
                  sell_qty: back_sell_qty,
                  last: back_level_tag_r.last
              };
              count = count + 1'b1;
            end
          end
          ready_count_r[c] <= count;
          if (item_take[c]) begin
            open_r[c] <= open_r[c] - 1'b1 + COUNT_W'(gen_make && !pending_buy_r && gen_cursor == 1'(c));
          end
        end
      end
    end
  end

  // data registers, cleared at each start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      instrument_r <= '0;
      hdr_r <= '0;
      start_r <= '0;
      bound_r <= '0;
    end else if (i_en && i_start) begin
      instrument_r <= i_instrument;
      hdr_r <= i_hdr;
      start_r[0] <= i_best_ask;
      start_r[1] <= i_best_bid;
      bound_r[0] <= i_best_bid;
      bound_r[1] <= i_best_ask;
    end
  end

  // assertions
  a_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && back_r && back_lookup_r |-> hit);

  a_issue_planned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_issued |-> o_req);

  a_found_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found_count_r <= FOUND_W'(FOUND_DEPTH));

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_count_r[0] <= COUNT_W'(AHEAD) && ready_count_r[1] <= COUNT_W'(AHEAD));

endmodule
