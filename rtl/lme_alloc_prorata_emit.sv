module lme_alloc_prorata_emit
  import lme_pkg::*;
  import lme_alloc_prorata_pkg::*;
#(
    parameter  int NUM_ORDERS = 32768,
    parameter  int ID_W       = 3,
    localparam int ORDER_W    = $clog2(NUM_ORDERS),
    localparam int COUNT_W    = ORDER_W + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_en,
    // entry with its share, in scan order
    input  logic                       i_valid,
    input  logic         [   ID_W-1:0] i_id,
    input  logic                       i_emit,
    input  logic                       i_zero,
    input  alloc_kind_e                i_kind,
    input  logic         [ORDER_W-1:0] i_index,
    input  qty_t                       i_shown,
    input  logic                       i_hidden,
    input  logic         [ORDER_W-1:0] i_next,
    input  logic                       i_tail,
    input  logic                       i_last,
    input  qty_t                       i_share,
    // parameters of the oldest level in flight
    input  logic                       i_level_valid,
    output logic                       o_level_ready,
    input  logic         [   ID_W-1:0] i_level_id,
    input  qty_t                       i_level_qty,
    input  qty_t                       i_level_rest_qty,
    input  logic                       i_level_full,
    input  stp_mode_e                  i_level_mode,
    input  logic         [COUNT_W-1:0] i_level_group_count,
    input  qty_t                       i_level_min_alloc,
    input  logic                       i_level_agg_cancel,
    // allocation entry
    output alloc_entry_t               o_entry,
    // level finished, later entries of it are dropped
    output logic                       o_abort_valid,
    output logic         [   ID_W-1:0] o_abort_id
);

  // level state
  logic started_r;
  qty_t share_sum_r;
  qty_t qty_rem_r;
  qty_t rest_r;
  logic [COUNT_W-1:0] group_left_r;
  logic prev_valid_r;
  logic [ORDER_W-1:0] prev_r;
  logic moved_r;
  logic [ORDER_W-1:0] moved_first_r;
  logic started_nxt;
  qty_t share_sum_nxt;
  qty_t qty_rem_nxt;
  qty_t rest_nxt;
  logic [COUNT_W-1:0] group_left_nxt;
  logic prev_valid_nxt;
  logic [ORDER_W-1:0] prev_nxt;
  logic moved_nxt;
  logic [ORDER_W-1:0] moved_first_nxt;

  logic take;
  logic share_zero;
  qty_t qty_rem;
  logic final_entry;
  logic refresh;

  assign take = i_valid && i_en && i_level_valid && (i_id == i_level_id);
  assign share_zero = i_zero || i_share < i_level_min_alloc;

  // share plus min(rest, room), where room = shown - share, with each outcome summed beside the
  // compare rather than after it. The room wraps when shown < share, and rest < room is then
  // excess < 2^32 rather than excess < 0.
  function automatic alloc_fill_t fill_below_top(qty_t share, qty_t shown, qty_t rest, qty_t qty);
    logic [QTY_W+1:0] excess;
    alloc_fill_t result;

    // rest - shown is written first, because synthesis builds rest + share - shown on the
    // share + rest of the fill and puts two carry chains in a row
    excess = {2'b00, rest} - {2'b00, shown} + {2'b00, share};
    result.rest_short = (shown < share) ? !excess[QTY_W] : excess[QTY_W+1];
    result.fill = result.rest_short ? share + rest : shown;
    result.fill_nonzero = result.rest_short ? (share + rest) != '0 : shown != '0;
    result.leaves = result.rest_short ? shown - share - rest : '0;
    result.rest = result.rest_short ? '0 : excess[QTY_W-1:0];
    result.qty_rem = result.rest_short ? qty - share - rest : qty - shown;
    result.qty_empty = result.rest_short ? qty == share + rest : qty == shown;
    return result;
  endfunction

  always_comb begin
    qty_t rest;
    logic [COUNT_W-1:0] group_left;
    qty_t fill;
    qty_t leaves;
    logic fill_nonzero;
    logic fill_whole;
    logic qty_empty;
    alloc_fill_t with_share;
    alloc_fill_t without_share;
    alloc_fill_t below_top;
    logic cancel;
    logic agg_cancel;

    started_nxt = started_r;
    share_sum_nxt = share_sum_r;
    qty_rem_nxt = qty_rem_r;
    rest_nxt = rest_r;
    group_left_nxt = group_left_r;
    prev_valid_nxt = prev_valid_r;
    prev_nxt = prev_r;
    moved_nxt = moved_r;
    moved_first_nxt = moved_first_r;

    qty_rem = started_r ? qty_rem_r : i_level_qty;
    rest = started_r ? rest_r : i_level_rest_qty - share_sum_r;
    group_left = started_r ? group_left_r : i_level_group_count;
    fill = '0;
    leaves = i_shown;
    fill_nonzero = 1'b0;
    fill_whole = i_shown == '0;
    qty_empty = qty_rem == '0;
    cancel = 1'b0;
    agg_cancel = 1'b0;
    final_entry = 1'b0;
    refresh = 1'b0;

    o_entry = '0;
    o_level_ready = 1'b0;
    o_abort_valid = 1'b0;

    // both values of the share, so that the minimum allocation's compare only selects
    with_share = fill_below_top(i_share, i_shown, rest, qty_rem);
    without_share = fill_below_top('0, i_shown, rest, qty_rem);
    below_top = share_zero ? without_share : with_share;

    if (take && !i_emit) begin
      // sum of the shares
      if (i_kind == KIND_OTHER) begin
        share_sum_nxt = share_zero ? share_sum_r : share_sum_r + i_share;
      end
    end else if (take) begin
      case (i_kind)
        KIND_TOP: begin
          fill = (qty_rem < i_shown) ? qty_rem : i_shown;
          leaves = i_shown - fill;
          fill_nonzero = fill != '0;
          fill_whole = fill == i_shown;
          qty_rem = qty_rem - fill;
          qty_empty = qty_rem == '0;
        end
        KIND_OTHER: begin
          if (i_level_full) begin
            fill = i_shown;
            leaves = '0;
            fill_nonzero = i_shown != '0;
            fill_whole = 1'b1;
            qty_rem = qty_rem - i_shown;
            qty_empty = qty_rem == '0;
          end else begin
            fill = below_top.fill;
            leaves = below_top.leaves;
            fill_nonzero = below_top.fill_nonzero;
            fill_whole = !below_top.rest_short;
            qty_rem = below_top.qty_rem;
            qty_empty = below_top.qty_empty;
            rest = below_top.rest;
          end
        end
        KIND_GROUP: begin
          if (i_level_mode == STP_CANCEL_OLDEST) begin
            cancel = 1'b1;
            group_left = group_left - COUNT_W'(1);
          end else begin
            cancel = i_level_mode == STP_CANCEL_BOTH && i_level_agg_cancel;
            agg_cancel = i_level_agg_cancel;
          end
        end
        default: begin
        end
      endcase
      final_entry = i_last || (qty_empty && group_left == '0);

      o_entry.valid = fill_nonzero || cancel || agg_cancel || final_entry;

      // the previous order that stays in its place. An order whose shown quantity is filled
      // out with hidden quantity behind it refreshes and moves behind the level's tail at
      // arrival, so the first such order becomes that tail's next.
      refresh = !cancel && fill_whole && i_hidden;
      if (!cancel && !fill_whole) begin
        prev_valid_nxt = 1'b1;
        prev_nxt = i_index;
      end
      if (refresh && !(started_r && moved_r)) begin
        moved_nxt = 1'b1;
        moved_first_nxt = i_index;
      end
      started_nxt = 1'b1;
      qty_rem_nxt = qty_rem;
      rest_nxt = rest;
      group_left_nxt = group_left;

      if (final_entry) begin
        o_level_ready = 1'b1;
        o_abort_valid = 1'b1;
        started_nxt = 1'b0;
        share_sum_nxt = '0;
        prev_valid_nxt = 1'b0;
        moved_nxt = 1'b0;
      end
    end

    o_entry.rest_valid = (i_kind == KIND_GROUP) ? cancel : fill_nonzero;
    o_entry.index = ALLOC_ORDER_W'(i_index);
    o_entry.fill = fill;
    o_entry.leaves = cancel ? '0 : leaves;
    o_entry.rest_cancel = cancel;
    o_entry.agg_cancel = agg_cancel;
    o_entry.prev_valid = prev_valid_r && started_r;
    o_entry.prev = ALLOC_ORDER_W'(prev_r);
    o_entry.next_valid = !i_tail || (started_r && moved_r);
    o_entry.next = !i_tail ? ALLOC_ORDER_W'(i_next)
        : (started_r && moved_r) ? ALLOC_ORDER_W'(moved_first_r) : '0;
    o_entry.level_end = final_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      share_sum_r <= '0;
      prev_valid_r <= 1'b0;
      group_left_r <= '0;
      prev_r <= '0;
      moved_r <= 1'b0;
    end else if (i_clear) begin
      started_r <= 1'b0;
      share_sum_r <= '0;
      prev_valid_r <= 1'b0;
      group_left_r <= '0;
      moved_r <= 1'b0;
    end else if (i_en) begin
      started_r <= started_nxt;
      share_sum_r <= share_sum_nxt;
      prev_valid_r <= prev_valid_nxt;
      group_left_r <= group_left_nxt;
      prev_r <= prev_nxt;
      moved_r <= moved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      qty_rem_r <= qty_rem_nxt;
      rest_r <= rest_nxt;
      moved_first_r <= moved_first_nxt;
    end
  end

  assign o_abort_id = i_level_id;

  // assertions
  a_fill_within_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry.valid && o_entry.rest_valid |-> o_entry.fill <= i_shown);

  a_share_below_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_kind == KIND_OTHER && !i_level_full && !i_zero |-> i_share < i_shown);

  a_rest_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry.valid && final_entry && !o_entry.agg_cancel && !i_level_full |-> qty_rem == '0);

  // an entry is of the oldest level in flight, or a dropped one of an earlier level
  a_entry_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_en && i_level_valid |-> ID_W'(i_level_id - i_id) < ID_W'(1 << (ID_W - 1)));

  // every order ahead of a refresh has left its place, so a refresh is of the level's head
  a_refresh_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry.valid && refresh |-> !o_entry.prev_valid);

  a_fill_and_leaves_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry.valid && !o_entry.rest_cancel |-> qty_t'(o_entry.fill + o_entry.leaves) == i_shown);

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !started_r && !moved_r);

endmodule
