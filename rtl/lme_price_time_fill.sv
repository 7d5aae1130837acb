module lme_price_time_fill
  import lme_pkg::*;
  import lme_match_pkg::*;
(
    input  qty_t       i_agg_rem,
    input  qty_t       i_rest_leaves,
    input  qty_t       i_rest_shown,
    input  qty_t       i_rest_display,
    input  level_qty_t i_level_shown,
    input  logic       i_hidden,
    input  logic       i_self_trade,
    input  stp_mode_e  i_stp_mode,
    output logic       o_fill,
    output qty_t       o_fill_qty,
    output qty_t       o_agg_rem,
    output qty_t       o_rest_leaves,
    output qty_t       o_rest_shown,
    output level_qty_t o_level_shown,
    output logic       o_refresh,
    output logic       o_agg_cancel,
    output logic       o_rest_cancel,
    output logic       o_agg_end,
    output logic       o_rest_end
);

  logic short_shown;
  logic short_leaves;
  logic short;
  logic agg_out;
  logic display_below;
  logic shown_kept;
  logic rest_out;
  // Each candidate sum is kept apart. Shared behind the selects, one subtraction would follow
  // the compares and put the level's shown sum two adders after the read data.
  (* keep *) level_qty_t level_less_agg;
  (* keep *) level_qty_t level_less_shown;
  (* keep *) level_qty_t level_refreshed;
  (* keep *) level_qty_t level_refreshed_rest;
  (* keep *) level_qty_t level_hidden_cut;
  level_delta_t refreshed_delta;
  level_delta_t refreshed_rest_delta;
  level_delta_t hidden_cut_delta;
  logic [QTY_W:0] display_sum;
  logic [QTY_W:0] kept_sum;

  // self-trade prevention
  assign o_agg_cancel = i_self_trade && (i_stp_mode != STP_CANCEL_OLDEST);
  assign o_rest_cancel = i_self_trade && (i_stp_mode != STP_CANCEL_NEWEST);
  assign o_fill = !i_self_trade;

  // the compares start from the read data and the context side by side
  assign short_shown = i_agg_rem < i_rest_shown;
  assign short_leaves = i_agg_rem < i_rest_leaves;
  assign short = i_hidden ? short_leaves : short_shown;
  assign agg_out = i_hidden ? (i_agg_rem <= i_rest_leaves) : (i_agg_rem <= i_rest_shown);
  assign display_sum = {1'b0, i_rest_display} + {1'b0, i_rest_shown};
  assign display_below = display_sum < {1'b0, i_rest_leaves};
  assign kept_sum = {1'b0, i_rest_shown} + {1'b0, i_agg_rem};
  assign shown_kept = kept_sum <= {1'b0, i_rest_leaves};

  // the shown pass takes up to the shown quantity, the hidden pass up to the whole remainder
  always_comb begin
    if (!o_fill) begin
      o_fill_qty = '0;
    end else if (short) begin
      o_fill_qty = i_agg_rem;
    end else if (i_hidden) begin
      o_fill_qty = i_rest_leaves;
    end else begin
      o_fill_qty = i_rest_shown;
    end
  end

  always_comb begin
    if (!o_fill) begin
      o_agg_rem = i_agg_rem;
    end else if (short) begin
      o_agg_rem = '0;
    end else if (i_hidden) begin
      o_agg_rem = i_agg_rem - i_rest_leaves;
    end else begin
      o_agg_rem = i_agg_rem - i_rest_shown;
    end
  end

  // refresh when the shown quantity is used up and hidden quantity is left
  assign o_refresh = o_fill && !i_hidden && !short_shown && (i_rest_leaves != i_rest_shown);

  // resting order after the step, where a hidden-pass fill takes hidden quantity first
  always_comb begin
    if (o_rest_cancel) begin
      o_rest_leaves = '0;
      o_rest_shown  = '0;
    end else if (!o_fill) begin
      o_rest_leaves = i_rest_leaves;
      o_rest_shown  = i_rest_shown;
    end else if (short) begin
      o_rest_leaves = i_rest_leaves - i_agg_rem;
      if (!i_hidden) begin
        o_rest_shown = i_rest_shown - i_agg_rem;
      end else if (shown_kept) begin
        o_rest_shown = i_rest_shown;
      end else begin
        o_rest_shown = i_rest_leaves - i_agg_rem;
      end
    end else if (i_hidden) begin
      o_rest_leaves = '0;
      o_rest_shown  = '0;
    end else begin
      o_rest_leaves = i_rest_leaves - i_rest_shown;
      o_rest_shown  = display_below ? i_rest_display : i_rest_leaves - i_rest_shown;
    end
  end

  // the level's shown sum after the step, one candidate per case, with the changes of the
  // refresh and hidden-pass cases formed from the order alone
  assign refreshed_delta = level_delta(i_rest_display, i_rest_shown);
  assign refreshed_rest_delta = {2'b00, i_rest_leaves} - {1'b0, i_rest_shown, 1'b0};
  assign hidden_cut_delta = level_delta(i_rest_leaves, i_rest_shown) - level_delta_t'(i_agg_rem);
  assign level_less_agg = level_less(i_level_shown, i_agg_rem);
  assign level_less_shown = level_less(i_level_shown, i_rest_shown);
  assign level_refreshed = level_offset(i_level_shown, refreshed_delta);
  assign level_refreshed_rest = level_offset(i_level_shown, refreshed_rest_delta);
  assign level_hidden_cut = level_offset(i_level_shown, hidden_cut_delta);

  always_comb begin
    if (o_rest_cancel) begin
      o_level_shown = level_less_shown;
    end else if (!o_fill) begin
      o_level_shown = i_level_shown;
    end else if (short) begin
      if (!i_hidden) begin
        o_level_shown = level_less_agg;
      end else if (shown_kept) begin
        o_level_shown = i_level_shown;
      end else begin
        o_level_shown = level_hidden_cut;
      end
    end else if (i_hidden) begin
      o_level_shown = level_less_shown;
    end else if (display_below) begin
      o_level_shown = level_refreshed;
    end else begin
      o_level_shown = level_refreshed_rest;
    end
  end

  assign rest_out = i_hidden ? !short_leaves : !short_shown && (i_rest_leaves == i_rest_shown);
  assign o_agg_end = o_agg_cancel || (o_fill && agg_out);
  assign o_rest_end = o_rest_cancel || (o_fill && rest_out);

endmodule
