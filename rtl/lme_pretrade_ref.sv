module lme_pretrade_ref
  import lme_pkg::*;
#(
    parameter  int LADDER_TICKS = 2048,
    localparam int LADDER_W     = $clog2(LADDER_TICKS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  admin_op_e              i_op,
    input  instr_entry_t           i_entry,
    input  price_t                 i_price,
    input  qty_t                   i_arg_a,
    input  qty_t                   i_arg_b,
    input  logic                   i_clear,
    output logic                   o_done,
    output logic                   o_error,
    output reason_e                o_error_reason,
    output instr_entry_t           o_entry,
    output logic         [POS_W:0] o_shift
);

  localparam int DIVIDEND_W = PRICE_W + 1;
  localparam int SHIFT_W = LADDER_W - 5;
  localparam int HALF_WORDS = LADDER_TICKS / (2 * WORD_TICKS);
  localparam int WORD_BITS = $clog2(WORD_TICKS);

  typedef logic signed [DIVIDEND_W-1:0] wide_t;

  // operands, held from the start until the next start
  logic is_ref_r;
  instr_entry_t entry_r;
  price_t price_r;
  qty_t arg_a_r;
  qty_t arg_b_r;
  logic negative_r;

  wide_t difference;
  wide_t dividend_signed;
  logic [DIVIDEND_W-1:0] dividend;
  qty_t divisor;

  assign difference = wide_t'(i_price) - wide_t'(i_entry.ladder_base);
  assign dividend_signed = (i_op == ADMIN_INSTR_REF) ? difference : wide_t'(i_entry.ref_price);
  assign dividend = dividend_signed[DIVIDEND_W-1] ? DIVIDEND_W'(-dividend_signed)
      : DIVIDEND_W'(dividend_signed);
  assign divisor = (i_op == ADMIN_INSTR_REF) ? i_entry.tick_size : i_arg_a;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      is_ref_r   <= i_op == ADMIN_INSTR_REF;
      entry_r    <= i_entry;
      price_r    <= i_price;
      arg_a_r    <= i_arg_a;
      arg_b_r    <= i_arg_b;
      negative_r <= dividend_signed[DIVIDEND_W-1];
    end
  end

  // exact division of the price difference or of the reference price
  logic div_valid;
  logic [DIVIDEND_W-1:0] quotient;
  qty_t remainder;
  logic overflow;
  // one division is in flight at a time, so the divider's tag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic div_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  lme_div #(
      .DIVIDEND_W    (DIVIDEND_W),
      .DIVISOR_W     (QTY_W),
      .QUOTIENT_W    (DIVIDEND_W),
      .BITS_PER_STAGE(2),
      .TAG_W         (1)
  ) u_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_en       (1'b1),
      .i_valid    (i_start),
      .i_dividend (dividend),
      .i_divisor  (divisor),
      .i_tag      (1'b0),
      .o_valid    (div_valid),
      .o_quotient (quotient),
      .o_remainder(remainder),
      .o_overflow (overflow),
      .o_tag      (div_tag)
  );

  // verdict and word move
  logic verdict_valid_r;
  logic exact_r;
  logic in_ladder_r;
  logic signed [SHIFT_W-1:0] shift_r;
  pos_t ref_pos_r;
  logic signed [SHIFT_W-1:0] shift_nxt;
  logic in_ladder;

  assign in_ladder = !negative_r && (quotient >> LADDER_W) == '0;
  assign shift_nxt = $signed(
      SHIFT_W'(quotient[LADDER_W-1:WORD_BITS])
  ) - $signed(
      SHIFT_W'(HALF_WORDS)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= 1'b0;
    end else begin
      verdict_valid_r <= div_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_valid) begin
      exact_r     <= !overflow && remainder == '0;
      in_ladder_r <= in_ladder;
      shift_r     <= shift_nxt;
      ref_pos_r   <= pos_t'(quotient[WORD_BITS-1:0]) + pos_t'(LADDER_TICKS / 2);
    end
  end

  // new entry
  localparam int MOVE_W = QTY_W + SHIFT_W + 1;

  logic signed [MOVE_W-1:0] move_ticks;
  price_t move_price;
  price_t centred_base;
  qty_t new_tick;
  instr_entry_t entry_nxt;
  logic error_nxt;
  reason_e reason_nxt;
  logic [POS_W:0] shift_out_nxt;

  assign move_ticks = $signed({1'b0, entry_r.tick_size}) * shift_r;
  assign move_price = price_t'(move_ticks) <<< WORD_BITS;
  assign new_tick = is_ref_r ? entry_r.tick_size : arg_a_r;
  assign centred_base = (is_ref_r ? price_r : entry_r.ref_price)
      - (price_t'(new_tick) << (LADDER_W - 1));

  always_comb begin
    entry_nxt = entry_r;
    error_nxt = 1'b0;
    reason_nxt = RSN_NONE;
    shift_out_nxt = '0;
    if (is_ref_r) begin
      entry_nxt.ref_price = price_r;
      if (!exact_r) begin
        error_nxt  = 1'b1;
        reason_nxt = RSN_TICK;
      end else if (in_ladder_r) begin
        entry_nxt.ladder_base = entry_r.ladder_base + move_price;
        entry_nxt.base_index = entry_r.base_index + (pos_t'(shift_r) << WORD_BITS);
        entry_nxt.base_index = entry_nxt.base_index & pos_t'(LADDER_TICKS - 1);
        entry_nxt.ref_pos = ref_pos_r;
        shift_out_nxt = (POS_W + 1)'(shift_r);
      end else begin
        // full purge, signalled by the most negative shift
        entry_nxt.ladder_base = centred_base;
        entry_nxt.ref_pos = pos_t'(LADDER_TICKS / 2);
        shift_out_nxt = {1'b1, {POS_W{1'b0}}};
      end
    end else begin
      entry_nxt.tick_size = arg_a_r;
      entry_nxt.lot_size = arg_b_r;
      entry_nxt.ladder_base = centred_base;
      entry_nxt.ref_pos = pos_t'(LADDER_TICKS / 2);
      if (entry_r.phase != PHASE_CLOSED) begin
        error_nxt  = 1'b1;
        reason_nxt = RSN_PHASE;
      end else if (arg_a_r == '0 || arg_b_r == '0 || !exact_r) begin
        error_nxt  = 1'b1;
        reason_nxt = RSN_TICK;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else if (i_clear || i_start) begin
      o_done <= 1'b0;
    end else if (verdict_valid_r) begin
      o_done <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (verdict_valid_r) begin
      o_error        <= error_nxt;
      o_error_reason <= reason_nxt;
      o_entry        <= error_nxt ? entry_r : entry_nxt;
      o_shift        <= error_nxt ? '0 : shift_out_nxt;
    end
  end

  // assertions
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (verdict_valid_r) begin
      busy_r <= 1'b0;
    end
  end

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
