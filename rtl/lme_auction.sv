module lme_auction
  import lme_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_en,
    input  logic        i_start,
    input  logic        i_cross,
    input  pos_t        i_ref_pos,
    input  price_t      i_ref_price,
    input  logic        i_low_valid,
    output logic        o_low_ready,
    input  auc_level_t  i_low,
    input  logic        i_high_valid,
    output logic        o_high_ready,
    input  auc_level_t  i_high,
    output logic        o_busy,
    output logic        o_done,
    output auc_result_t o_result
);

  localparam int DIFF_W = VOL_W + 1;
  localparam int TEST_W = VOL_W + 3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_SUM,
    ST_PICK
  } state_e;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TEST_W-1:0] test_t;

  // best candidate of a run of equal buy and sell volumes
  typedef struct packed {
    pos_t   pos;
    price_t price;
  } pick_t;

  state_e state_r;
  state_e state_nxt;

  // ref price and position of the instrument
  pos_t ref_pos_r;
  price_t ref_price_r;

  // head of each cursor
  logic low_valid_r;
  auc_level_t low_r;
  logic high_valid_r;
  auc_level_t high_r;

  // low cursor: sells at or below its position, last buy quantity
  logic low_seen_r;
  logic low_end_r;
  pos_t low_pos_r;
  vol_t sells_r;
  level_qty_t low_buy_r;
  pick_t low_pick_r;

  // high cursor: buys at or above its position, last sell quantity
  logic high_seen_r;
  logic high_end_r;
  pos_t high_pos_r;
  vol_t buys_r;
  level_qty_t high_sell_r;
  pick_t high_pick_r;

  // buys_r - sells_r
  diff_t gap_r;

  // sums of the meeting point
  vol_t low_imbalance_r;
  vol_t high_imbalance_r;

  // decision
  logic met;
  logic single;
  logic decide;
  test_t test;
  logic take_low;
  logic take_high;
  logic low_same_run;
  logic high_same_run;
  logic choose_low;
  logic done_nxt;
  logic done_r;
  auc_result_t result_nxt;
  auc_result_t result_r;

  function automatic pos_t distance(pos_t a, pos_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  // the cursors meet when nothing lies strictly between their positions
  assign met = low_end_r || high_end_r || (low_valid_r && high_seen_r && low_r.pos >= high_pos_r)
      || (high_valid_r && low_seen_r && high_r.pos <= low_pos_r);
  assign single = low_r.pos == high_r.pos;
  assign decide = state_r == ST_RUN && !met && low_valid_r && high_valid_r;

  // the low head is taken when its imbalance is surely positive, and otherwise the high head,
  // whose imbalance is then surely at or below zero. A last single position is tested exactly.
  assign test = test_t'(gap_r) + test_t'(low_r.buy_qty) - test_t'(low_r.sell_qty)
      + (single ? test_t'(0) : test_t'(high_r.buy_qty));
  assign take_low = i_en && decide && (test > test_t'(0));
  assign take_high = i_en && decide && !(test > test_t'(0));

  // equal buy and sell volumes with the last position taken on the same side
  assign low_same_run = low_seen_r && (low_buy_r == '0) && (low_r.sell_qty == '0);
  assign high_same_run = high_seen_r && (high_r.buy_qty == '0) && (high_sell_r == '0);

  assign o_low_ready = state_r == ST_RUN && !low_valid_r;
  assign o_high_ready = state_r == ST_RUN && !high_valid_r;
  assign o_busy = state_r != ST_IDLE;
  assign o_done = done_r;
  assign o_result = result_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = i_cross ? ST_RUN : ST_PICK;
        end
      end
      ST_RUN: begin
        if (met) begin
          state_nxt = ST_SUM;
        end
      end
      ST_SUM: begin
        state_nxt = ST_PICK;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // the two runs at the meeting point, then volume, imbalance, distance and the lower price
  always_comb begin
    choose_low = 1'b0;
    if (!high_seen_r) begin
      choose_low = 1'b1;
    end else if (!low_seen_r) begin
      choose_low = 1'b0;
    end else if (sells_r != buys_r) begin
      choose_low = sells_r > buys_r;
    end else if (low_imbalance_r != high_imbalance_r) begin
      choose_low = low_imbalance_r < high_imbalance_r;
    end else begin
      choose_low = distance(low_pick_r.pos, ref_pos_r) <= distance(high_pick_r.pos, ref_pos_r);
    end

    result_nxt = '0;
    if (!low_seen_r && !high_seen_r) begin
      result_nxt.pos   = ref_pos_r;
      result_nxt.price = ref_price_r;
    end else if (choose_low) begin
      result_nxt.pos = low_pick_r.pos;
      result_nxt.price = low_pick_r.price;
      result_nxt.volume = sells_r;
      result_nxt.imbalance = low_imbalance_r;
      result_nxt.surplus = SIDE_BUY;
    end else begin
      result_nxt.pos = high_pick_r.pos;
      result_nxt.price = high_pick_r.price;
      result_nxt.volume = buys_r;
      result_nxt.imbalance = high_imbalance_r;
      result_nxt.surplus = (high_imbalance_r != '0) ? SIDE_SELL : SIDE_BUY;
    end
    done_nxt = state_r == ST_PICK;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      low_valid_r <= 1'b0;
      high_valid_r <= 1'b0;
      low_seen_r <= 1'b0;
      low_end_r <= 1'b0;
      high_seen_r <= 1'b0;
      high_end_r <= 1'b0;
      done_r <= 1'b0;
    end else if (i_en) begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      if (state_r == ST_IDLE) begin
        low_valid_r <= 1'b0;
        high_valid_r <= 1'b0;
        low_seen_r <= 1'b0;
        low_end_r <= 1'b0;
        high_seen_r <= 1'b0;
        high_end_r <= 1'b0;
      end else begin
        if (i_low_valid && o_low_ready) begin
          low_valid_r <= 1'b1;
        end else if (take_low || state_r != ST_RUN) begin
          low_valid_r <= 1'b0;
        end
        if (i_high_valid && o_high_ready) begin
          high_valid_r <= 1'b1;
        end else if (take_high || state_r != ST_RUN) begin
          high_valid_r <= 1'b0;
        end
        if (take_low) begin
          low_seen_r <= 1'b1;
          low_end_r  <= low_r.last;
        end
        if (take_high) begin
          high_seen_r <= 1'b1;
          high_end_r  <= high_r.last;
        end
      end
    end
  end

  // datapath, reset at the start of every auction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_pos_r <= '0;
      ref_price_r <= '0;
      low_r <= '0;
      high_r <= '0;
      low_pos_r <= '0;
      sells_r <= '0;
      low_buy_r <= '0;
      low_pick_r <= '0;
      high_pos_r <= '0;
      buys_r <= '0;
      high_sell_r <= '0;
      high_pick_r <= '0;
      gap_r <= '0;
      low_imbalance_r <= '0;
      high_imbalance_r <= '0;
      result_r <= '0;
    end else if (i_en) begin
      if (state_r == ST_IDLE && i_start) begin
        ref_pos_r <= i_ref_pos;
        ref_price_r <= i_ref_price;
        sells_r <= '0;
        buys_r <= '0;
        gap_r <= '0;
        low_buy_r <= '0;
        high_sell_r <= '0;
      end

      if (i_low_valid && o_low_ready) begin
        low_r <= i_low;
      end
      if (i_high_valid && o_high_ready) begin
        high_r <= i_high;
      end

      // take the low head
      if (take_low) begin
        low_pos_r <= low_r.pos;
        sells_r <= sells_r + vol_t'(low_r.sell_qty);
        gap_r <= gap_r - diff_t'(low_r.sell_qty);
        low_buy_r <= low_r.buy_qty;
        if (!low_same_run || distance(
                low_r.pos, ref_pos_r
            ) < distance(
                low_pick_r.pos, ref_pos_r
            )) begin
          low_pick_r <= '{pos: low_r.pos, price: low_r.price};
        end
      end

      // take the high head, the lower position wins a tie of distance
      if (take_high) begin
        high_pos_r <= high_r.pos;
        buys_r <= buys_r + vol_t'(high_r.buy_qty);
        gap_r <= gap_r + diff_t'(high_r.buy_qty);
        high_sell_r <= high_r.sell_qty;
        if (!high_same_run || distance(
                high_r.pos, ref_pos_r
            ) <= distance(
                high_pick_r.pos, ref_pos_r
            )) begin
          high_pick_r <= '{pos: high_r.pos, price: high_r.price};
        end
      end

      // imbalance of each run: buys less sells, positive below the meeting point
      if (state_r == ST_SUM) begin
        low_imbalance_r  <= vol_t'(gap_r + diff_t'(low_buy_r));
        high_imbalance_r <= vol_t'(diff_t'(high_sell_r) - gap_r);
      end

      if (state_r == ST_PICK) begin
        result_r <= result_nxt;
      end
    end
  end

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_start |-> state_r == ST_IDLE);

  a_gap_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE |-> gap_r == diff_t'(buys_r) - diff_t'(sells_r));

  a_low_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_low && low_seen_r |-> low_r.pos > low_pos_r);

  a_high_descends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_high && high_seen_r |-> high_r.pos < high_pos_r);

  a_level_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_low && low_r.buy_qty == '0 |-> low_r.sell_qty != '0)
      and (take_high && high_r.buy_qty == '0 |-> high_r.sell_qty != '0));

  // below the meeting point buys exceed sells, at and above it they do not
  a_low_side_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SUM && low_seen_r |-> gap_r + diff_t'(low_buy_r) > diff_t'(0));

  a_high_side_not_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SUM && high_seen_r |-> diff_t'(high_sell_r) - gap_r >= diff_t'(0));

  a_first_low_sells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_low && !low_seen_r |-> low_r.sell_qty != '0);

  a_first_high_buys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_high && !high_seen_r |-> high_r.buy_qty != '0);

endmodule
