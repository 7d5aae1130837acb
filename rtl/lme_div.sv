module lme_div
  import lme_div_pkg::*;
#(
    parameter int DIVIDEND_W     = 64,
    parameter int DIVISOR_W      = 32,
    parameter int QUOTIENT_W     = 32,
    parameter int BITS_PER_STAGE = 1,
    parameter bit CARRY_SELECT   = 1'b0,
    parameter int TAG_W          = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_en,
    input  logic                  i_valid,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    input  logic [     TAG_W-1:0] i_tag,
    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic [ DIVISOR_W-1:0] o_remainder,
    output logic                  o_overflow,
    output logic [     TAG_W-1:0] o_tag
);

  localparam int STAGES = (QUOTIENT_W + BITS_PER_STAGE - 1) / BITS_PER_STAGE;
  localparam int PAD_W = (DIVIDEND_W > QUOTIENT_W) ? DIVIDEND_W : QUOTIENT_W;
  localparam int HIGH_W = (PAD_W - QUOTIENT_W > 0) ? PAD_W - QUOTIENT_W : 1;
  localparam int COMPARE_W = (HIGH_W > DIVISOR_W) ? HIGH_W : DIVISOR_W;

  // stage 0 holds the checked operands, stage s+1 the result of step s;
  // work holds the dividend bits still to shift in, then the quotient bits
  logic [STAGES:0] valid_r;
  logic overflow_r[STAGES+1];
  logic [TAG_W-1:0] tag_r[STAGES+1];
  logic [DIVISOR_W-1:0] divisor_r[STAGES+1];
  logic [DIVISOR_W-1:0] remainder_r[STAGES+1];
  logic [QUOTIENT_W-1:0] work_r[STAGES+1];

  // two quotient bits a stage, by the radix-4 step of lme_div_pkg
  localparam bit RADIX4 = BITS_PER_STAGE == 2;
  localparam int TRIAL_W = DIVISOR_W + 2;

  // halves of a carry-select trial
  localparam int LOW_W = (DIVISOR_W + 1) / 2;
  localparam int UPPER_W = DIVISOR_W + 1 - LOW_W;

  // input check: the quotient fits when dividend >> QUOTIENT_W is below the divisor
  logic [PAD_W-1:0] dividend_pad;
  logic [HIGH_W-1:0] dividend_high;
  logic overflow;

  assign dividend_pad = PAD_W'(i_dividend);
  assign dividend_high = (PAD_W > QUOTIENT_W) ? HIGH_W'(dividend_pad >> QUOTIENT_W) : '0;
  assign overflow = (i_divisor == '0) || (COMPARE_W'(dividend_high) >= COMPARE_W'(i_divisor));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else if (i_clear) begin
      valid_r[0] <= 1'b0;
    end else if (i_en) begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      overflow_r[0] <= overflow;
      tag_r[0] <= i_tag;
      divisor_r[0] <= i_divisor;
      remainder_r[0] <= DIVISOR_W'(dividend_high);
      work_r[0] <= dividend_pad[QUOTIENT_W-1:0];
    end
  end

  // three times the divisor, carried beside it
  if (RADIX4) begin : g_triple
    logic [TRIAL_W-1:0] triple_r[STAGES+1];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        triple_r[0] <= TRIAL_W'(i_divisor) + (TRIAL_W'(i_divisor) << 1);
        for (int s = 0; s < STAGES; s++) begin
          triple_r[s+1] <= triple_r[s];
        end
      end
    end
  end

  // compare-subtract stages
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int STEPS = (QUOTIENT_W - s * BITS_PER_STAGE < BITS_PER_STAGE) ?
        QUOTIENT_W - s * BITS_PER_STAGE : BITS_PER_STAGE;

    logic [ DIVISOR_W-1:0] remainder_nxt;
    logic [QUOTIENT_W-1:0] work_nxt;

    if (RADIX4 && !CARRY_SELECT && STEPS == 2) begin : g_radix4
      logic [TRIAL_W-1:0] trial;
      // a divisor narrower than the step's leaves its upper remainder bits zero
      /* verilator lint_off UNUSEDSIGNAL */
      logic [1:0] step_digit;
      logic [DIV_STEP_MAX_W-1:0] step_remainder;
      /* verilator lint_on UNUSEDSIGNAL */

      // the remainder stays below the divisor, so the trial is below four times it
      assign trial = {remainder_r[s], work_r[s][QUOTIENT_W-1-:2]};
      assign {step_digit, step_remainder} = div_radix4_step(
          DIV_TRIAL_MAX_W'(trial),
          DIV_STEP_MAX_W'(divisor_r[s]),
          DIV_TRIAL_MAX_W'(g_triple.triple_r[s])
      );
      assign work_nxt = (work_r[s] << 2) | QUOTIENT_W'(step_digit);
      assign remainder_nxt = step_remainder[DIVISOR_W-1:0];
    end else if (RADIX4 && CARRY_SELECT && STEPS == 2) begin : g_radix4_select
      localparam int TRIAL_LOW_W = TRIAL_W / 2;
      localparam int TRIAL_UPPER_W = TRIAL_W - TRIAL_LOW_W;

      logic [TRIAL_W-1:0] trial;
      logic [TRIAL_W-1:0] multiple[1:3];
      logic [3:1] borrow;
      logic [TRIAL_W-1:0] difference[1:3];
      logic [1:0] digit;

      assign trial = {remainder_r[s], work_r[s][QUOTIENT_W-1-:2]};
      assign multiple[1] = TRIAL_W'(divisor_r[s]);
      assign multiple[2] = TRIAL_W'(divisor_r[s]) << 1;
      assign multiple[3] = g_triple.triple_r[s];

      // carry-select trials, each upper half subtracted for either borrow of its lower half
      for (genvar k = 1; k <= 3; k++) begin : g_trial
        logic [TRIAL_LOW_W:0] lower;
        logic [TRIAL_UPPER_W:0] upper;
        logic [TRIAL_UPPER_W:0] upper_borrow;

        assign lower = {1'b0, trial[TRIAL_LOW_W-1:0]} - {1'b0, multiple[k][TRIAL_LOW_W-1:0]};
        assign upper = {1'b0, trial[TRIAL_W-1:TRIAL_LOW_W]}
            - {1'b0, multiple[k][TRIAL_W-1:TRIAL_LOW_W]};
        assign upper_borrow = {1'b0, trial[TRIAL_W-1:TRIAL_LOW_W]}
            + ~{1'b0, multiple[k][TRIAL_W-1:TRIAL_LOW_W]};
        assign borrow[k] = lower[TRIAL_LOW_W] ? upper_borrow[TRIAL_UPPER_W] : upper[TRIAL_UPPER_W];
        assign difference[k] = lower[TRIAL_LOW_W]
            ? {upper_borrow[TRIAL_UPPER_W-1:0], lower[TRIAL_LOW_W-1:0]}
            : {upper[TRIAL_UPPER_W-1:0], lower[TRIAL_LOW_W-1:0]};
      end

      // digit from the borrows, then the remainder
      assign digit = !borrow[3] ? 2'd3 : !borrow[2] ? 2'd2 : !borrow[1] ? 2'd1 : 2'd0;
      assign work_nxt = (work_r[s] << 2) | QUOTIENT_W'(digit);

      always_comb begin
        case (digit)
          2'd3: remainder_nxt = difference[3][DIVISOR_W-1:0];
          2'd2: remainder_nxt = difference[2][DIVISOR_W-1:0];
          2'd1: remainder_nxt = difference[1][DIVISOR_W-1:0];
          default: remainder_nxt = trial[DIVISOR_W-1:0];
        endcase
      end
    end else if (CARRY_SELECT && STEPS == 1) begin : g_select
      logic [DIVISOR_W:0] trial;
      logic [DIVISOR_W:0] divisor;
      logic [LOW_W:0] lower;
      logic [UPPER_W:0] upper;
      logic [UPPER_W:0] upper_borrow;
      logic borrow;

      // the upper half is subtracted for either borrow of the lower half, so the longest carry
      // chain of the stage spans half the trial
      assign trial = {remainder_r[s], work_r[s][QUOTIENT_W-1]};
      assign divisor = {1'b0, divisor_r[s]};
      assign lower = {1'b0, trial[LOW_W-1:0]} - {1'b0, divisor[LOW_W-1:0]};
      assign upper = {1'b0, trial[DIVISOR_W:LOW_W]} - {1'b0, divisor[DIVISOR_W:LOW_W]};
      assign upper_borrow = {1'b0, trial[DIVISOR_W:LOW_W]} + ~{1'b0, divisor[DIVISOR_W:LOW_W]};
      assign borrow = lower[LOW_W] ? upper_borrow[UPPER_W] : upper[UPPER_W];

      always_comb begin
        work_nxt = {work_r[s][QUOTIENT_W-2:0], !borrow};
        remainder_nxt = trial[DIVISOR_W-1:0];
        if (!borrow) begin
          remainder_nxt = lower[LOW_W] ? {upper_borrow[UPPER_W-2:0], lower[LOW_W-1:0]}
              : {upper[UPPER_W-2:0], lower[LOW_W-1:0]};
        end
      end
    end else begin : g_radix2
      always_comb begin
        logic [DIVISOR_W:0] trial;
        remainder_nxt = remainder_r[s];
        work_nxt = work_r[s];
        for (int step = 0; step < STEPS; step++) begin
          trial = {remainder_nxt, work_nxt[QUOTIENT_W-1]};
          work_nxt = work_nxt << 1;
          if (trial >= {1'b0, divisor_r[s]}) begin
            trial = trial - {1'b0, divisor_r[s]};
            work_nxt[0] = 1'b1;
          end
          remainder_nxt = trial[DIVISOR_W-1:0];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s+1] <= 1'b0;
      end else if (i_clear) begin
        valid_r[s+1] <= 1'b0;
      end else if (i_en) begin
        valid_r[s+1] <= valid_r[s];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        overflow_r[s+1] <= overflow_r[s];
        tag_r[s+1] <= tag_r[s];
        divisor_r[s+1] <= divisor_r[s];
        remainder_r[s+1] <= remainder_nxt;
        work_r[s+1] <= work_nxt;
      end
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_quotient = work_r[STAGES];
  assign o_remainder = remainder_r[STAGES];
  assign o_overflow = overflow_r[STAGES];
  assign o_tag = tag_r[STAGES];

  // assertions
  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_overflow |-> o_remainder < divisor_r[STAGES]);

  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> valid_r == '0);

  if (RADIX4 && DIVISOR_W > DIV_STEP_MAX_W) begin : g_bad_radix4
    $error("lme_div: a radix-4 stage takes a divisor of at most %0d bits", DIV_STEP_MAX_W);
  end

  if (CARRY_SELECT && (BITS_PER_STAGE < 1 || BITS_PER_STAGE > 2 || DIVISOR_W < 3 || QUOTIENT_W < 2))
      begin : g_bad_select
    $error("lme_div: CARRY_SELECT needs one or two bits a stage and a divisor of 3 bits or more");
  end

endmodule
