module lme_pretrade_divide
  import lme_pkg::*;
#(
    parameter  int LADDER_TICKS = 2048,
    localparam int LADDER_W     = $clog2(LADDER_TICKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,
    input logic i_valid,
    input qty_t i_qty,
    input qty_t i_display,
    input logic i_trigger_check,
    input price_t i_trigger,
    input qty_t i_lot_size,
    input qty_t i_tick_size,
    input price_t i_ladder_base,
    input qty_t i_stage_tick_size,
    output logic o_trigger_out_ladder,
    input logic [LADDER_W-1:0] i_last_base_index,
    input logic i_last_out_ladder,
    output logic o_valid,
    output logic o_lot_bad,
    output logic o_display_nonzero,
    output logic o_trigger_inexact,
    output pos_t o_trigger_pos,
    output pos_t o_trigger_cidx
);

  localparam int DIV_STEP = 2;
  localparam int DIFF_W = PRICE_W + 1;
  localparam int DIVIDEND_W = QTY_W + LADDER_W;

  // Trigger less the ladder base, in 17-bit segments that are each subtracted for either borrow
  // and picked by the borrow of the segment below. The display divider's overflow check follows
  // the difference in the table stage, where the price's two-way split left 12 ps of slack.
  localparam int SEGMENT_W = 17;
  localparam int SEGMENTS = (DIFF_W + SEGMENT_W - 1) / SEGMENT_W;
  localparam int WIDE_W = SEGMENTS * SEGMENT_W;

  typedef logic signed [DIFF_W-1:0] diff_t;

  logic signed [WIDE_W-1:0] trigger_wide;
  logic signed [WIDE_W-1:0] base_wide;
  logic [SEGMENTS-1:0][SEGMENT_W:0] segment_plain;
  logic [SEGMENTS-1:0][SEGMENT_W:0] segment_borrow;
  // the last borrow and the pad above the difference are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEGMENTS:0] borrow;
  logic [WIDE_W-1:0] diff_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  diff_t trigger_diff;
  diff_t trigger_diff_r;

  assign trigger_wide = WIDE_W'(i_trigger);
  assign base_wide = WIDE_W'(i_ladder_base);

  assign borrow[0] = 1'b0;

  for (genvar k = 0; k < SEGMENTS; k++) begin : g_segment
    assign segment_plain[k] = {1'b0, trigger_wide[k*SEGMENT_W+:SEGMENT_W]}
        - {1'b0, base_wide[k*SEGMENT_W+:SEGMENT_W]};
    assign segment_borrow[k] = {1'b0, trigger_wide[k*SEGMENT_W+:SEGMENT_W]}
        + {1'b1, ~base_wide[k*SEGMENT_W+:SEGMENT_W]};
    assign diff_wide[k*SEGMENT_W+:SEGMENT_W] = borrow[k] ? segment_borrow[k][SEGMENT_W-1:0]
        : segment_plain[k][SEGMENT_W-1:0];
    assign borrow[k+1] = borrow[k] ? segment_borrow[k][SEGMENT_W] : segment_plain[k][SEGMENT_W];
  end

  assign trigger_diff = diff_t'(diff_wide[DIFF_W-1:0]);

  // ladder window of the trigger, one stage after the table stage
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      trigger_diff_r <= trigger_diff;
    end
  end

  assign o_trigger_out_ladder = trigger_diff_r[DIFF_W-1]
      || trigger_diff_r >= diff_t'({i_stage_tick_size, {LADDER_W{1'b0}}});

  // outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  qty_t lot_quotient;
  logic lot_tag;
  logic display_valid;
  logic [QTY_W-1:0] shared_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  // lot divider, started from the table stage
  logic lot_valid;
  qty_t lot_remainder;
  logic lot_overflow;

  lme_div #(
      .DIVIDEND_W    (QTY_W),
      .DIVISOR_W     (QTY_W),
      .QUOTIENT_W    (QTY_W),
      .BITS_PER_STAGE(DIV_STEP),
      .TAG_W         (1)
  ) u_lot_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_en       (i_advance),
      .i_valid    (i_valid),
      .i_dividend (i_qty),
      .i_divisor  (i_lot_size),
      .i_tag      (1'b0),
      .o_valid    (lot_valid),
      .o_quotient (lot_quotient),
      .o_remainder(lot_remainder),
      .o_overflow (lot_overflow),
      .o_tag      (lot_tag)
  );

  // A stop type has no display quantity, so the display divider takes its trigger by the tick
  // size instead. An out-of-ladder trigger divides its low bits, and the result is dropped.
  logic [DIVIDEND_W-1:0] shared_dividend;
  qty_t shared_divisor;
  logic [1:0] shared_tag;
  qty_t shared_remainder;
  logic shared_overflow;
  logic trigger_result;

  assign shared_dividend = i_trigger_check ? trigger_diff[DIVIDEND_W-1:0] : DIVIDEND_W'(i_display);
  assign shared_divisor  = i_trigger_check ? i_tick_size : i_lot_size;

  lme_div #(
      .DIVIDEND_W    (DIVIDEND_W),
      .DIVISOR_W     (QTY_W),
      .QUOTIENT_W    (QTY_W),
      .BITS_PER_STAGE(DIV_STEP),
      .TAG_W         (2)
  ) u_display_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_en       (i_advance),
      .i_valid    (i_valid),
      .i_dividend (shared_dividend),
      .i_divisor  (shared_divisor),
      .i_tag      ({i_trigger_check, i_display != '0}),
      .o_valid    (display_valid),
      .o_quotient (shared_quotient),
      .o_remainder(shared_remainder),
      .o_overflow (shared_overflow),
      .o_tag      (shared_tag)
  );

  // results, in the last stage
  logic shared_inexact;
  logic [LADDER_W-1:0] trigger_quotient;
  logic [LADDER_W-1:0] trigger_index;

  assign shared_inexact = shared_overflow || shared_remainder != '0;
  assign trigger_result = shared_tag[1] && !i_last_out_ladder;
  assign o_display_nonzero = shared_tag[0];
  assign trigger_quotient = shared_quotient[LADDER_W-1:0];
  assign trigger_index = i_last_base_index + trigger_quotient;

  assign o_valid = lot_valid;
  assign o_lot_bad = lot_overflow || lot_remainder != '0 || (o_display_nonzero && shared_inexact);
  assign o_trigger_inexact = trigger_result && shared_inexact;
  assign o_trigger_pos = trigger_result ? pos_t'(trigger_quotient) : '0;
  assign o_trigger_cidx = trigger_result ? pos_t'(trigger_index) : '0;

  // assertions
  a_display_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lot_valid == display_valid);

  a_stop_without_display :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_trigger_check |-> i_display == '0);

endmodule
