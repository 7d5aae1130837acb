module lme_price_time_fill
  import lme_pkg::*;
(
    input  qty_t      i_agg_rem,
    input  qty_t      i_rest_leaves,
    input  logic      i_self_trade,
    input  stp_mode_e i_stp_mode,
    output logic      o_fill,
    output qty_t      o_fill_qty,
    output qty_t      o_agg_rem,
    output qty_t      o_rest_leaves,
    output logic      o_agg_cancel,
    output logic      o_rest_cancel,
    output logic      o_agg_end,
    output logic      o_rest_end
);

  // self-trade prevention
  assign o_agg_cancel = i_self_trade && (i_stp_mode != STP_CANCEL_OLDEST);
  assign o_rest_cancel = i_self_trade && (i_stp_mode != STP_CANCEL_NEWEST);

  // price-time: the oldest order takes all it can
  assign o_fill = !i_self_trade;
  assign o_fill_qty = !o_fill ? '0 : (i_agg_rem < i_rest_leaves) ? i_agg_rem : i_rest_leaves;
  assign o_agg_rem = i_agg_rem - o_fill_qty;
  assign o_rest_leaves = o_rest_cancel ? '0 : i_rest_leaves - o_fill_qty;
  assign o_agg_end = o_agg_cancel || (o_fill && (o_agg_rem == '0));
  assign o_rest_end = o_rest_cancel || (o_fill && (o_rest_leaves == '0));

endmodule
