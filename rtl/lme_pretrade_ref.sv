module lme_pretrade_ref
  import lme_pkg::*;
  import lme_div_pkg::*;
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
  // a word index of the ladder with its sign
  localparam int SHIFT_W = LADDER_W - WORD_BITS + 1;
  localparam int HALF_WORDS = LADDER_TICKS / (2 * WORD_TICKS);

  // divider, two quotient bits a cycle over the dividend padded to whole steps
  localparam int DIV_STEP = 2;
  localparam int DIV_STEPS = (DIVIDEND_W + DIV_STEP - 1) / DIV_STEP;
  localparam int WORK_W = DIV_STEPS * DIV_STEP;
  localparam int STEP_COUNT_W = $clog2(DIV_STEPS + 1);
  localparam int TRIAL_W = QTY_W + DIV_STEP;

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

  // exact division of the price difference or of the reference price, one division at a time
  logic [STEP_COUNT_W-1:0] steps_left_r;
  logic div_valid_r;
  logic [WORK_W-1:0] work_r;
  qty_t remainder_r;
  qty_t divisor_r;
  logic [TRIAL_W-1:0] triple_r;
  logic divisor_zero_r;

  logic [TRIAL_W-1:0] trial;
  // the divisor is narrower than the step's, so the upper remainder bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV_STEP-1:0] step_digit;
  logic [DIV_STEP_MAX_W-1:0] step_remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORK_W-1:0] work_nxt;
  qty_t remainder_nxt;

  logic [DIVIDEND_W-1:0] quotient;

  // the remainder stays below the divisor, so the trial is below four times it
  assign trial = {remainder_r, work_r[WORK_W-1-:DIV_STEP]};
  assign {step_digit, step_remainder} = div_radix4_step(
      DIV_TRIAL_MAX_W'(trial), DIV_STEP_MAX_W'(divisor_r), DIV_TRIAL_MAX_W'(triple_r)
  );
  assign work_nxt = (work_r << DIV_STEP) | WORK_W'(step_digit);
  assign remainder_nxt = step_remainder[QTY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_left_r <= '0;
      div_valid_r  <= 1'b0;
    end else if (i_start) begin
      steps_left_r <= STEP_COUNT_W'(DIV_STEPS);
      div_valid_r  <= 1'b0;
    end else begin
      steps_left_r <= (steps_left_r != '0) ? steps_left_r - 1'b1 : '0;
      div_valid_r  <= steps_left_r == STEP_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      work_r <= WORK_W'(dividend);
      remainder_r <= '0;
      divisor_r <= divisor;
      triple_r <= TRIAL_W'(divisor) + (TRIAL_W'(divisor) << 1);
      divisor_zero_r <= divisor == '0;
    end else if (steps_left_r != '0) begin
      work_r <= work_nxt;
      remainder_r <= remainder_nxt;
    end
  end

  assign quotient = work_r[DIVIDEND_W-1:0];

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
      verdict_valid_r <= div_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_valid_r) begin
      // the quotient of the padded dividend always fits, so only a zero divisor overflows
      exact_r     <= !divisor_zero_r && remainder_r == '0;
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

  // result
  logic done_r;
  logic error_r;
  reason_e error_reason_r;
  instr_entry_t result_entry_r;
  logic [POS_W:0] result_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else if (i_clear || i_start) begin
      done_r <= 1'b0;
    end else if (verdict_valid_r) begin
      done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (verdict_valid_r) begin
      error_r        <= error_nxt;
      error_reason_r <= reason_nxt;
      result_entry_r <= error_nxt ? entry_r : entry_nxt;
      result_shift_r <= error_nxt ? '0 : shift_out_nxt;
    end
  end

  assign o_done = done_r;
  assign o_error = error_r;
  assign o_error_reason = error_reason_r;
  assign o_entry = result_entry_r;
  assign o_shift = result_shift_r;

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
