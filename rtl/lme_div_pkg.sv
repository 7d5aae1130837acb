package lme_div_pkg;

  // widest divisor of a radix-4 step. A narrower divisor is zero-extended, which leaves the
  // compares and the low remainder bits unchanged.
  localparam int DIV_STEP_MAX_W = 64;
  localparam int DIV_TRIAL_MAX_W = DIV_STEP_MAX_W + 2;

  typedef struct packed {
    logic [1:0] digit;
    logic [DIV_STEP_MAX_W-1:0] remainder;
  } div_step_t;

  // two quotient bits are chosen by three compares side by side, against the divisor, twice it
  // and three times it, so that a step has one carry chain rather than two in a row
  function automatic div_step_t div_radix4_step(logic [DIV_TRIAL_MAX_W-1:0] trial,
                                                logic [DIV_STEP_MAX_W-1:0] divisor,
                                                logic [DIV_TRIAL_MAX_W-1:0] triple);
    logic [DIV_TRIAL_MAX_W:0] less_one;
    logic [DIV_TRIAL_MAX_W:0] less_two;
    logic [DIV_TRIAL_MAX_W:0] less_three;
    div_step_t step;

    less_one = {1'b0, trial} - (DIV_TRIAL_MAX_W + 1)'(divisor);
    less_two = {1'b0, trial} - ((DIV_TRIAL_MAX_W + 1)'(divisor) << 1);
    less_three = {1'b0, trial} - (DIV_TRIAL_MAX_W + 1)'(triple);

    step.digit = 2'd0;
    step.remainder = trial[DIV_STEP_MAX_W-1:0];
    if (!less_three[DIV_TRIAL_MAX_W]) begin
      step.digit = 2'd3;
      step.remainder = less_three[DIV_STEP_MAX_W-1:0];
    end else if (!less_two[DIV_TRIAL_MAX_W]) begin
      step.digit = 2'd2;
      step.remainder = less_two[DIV_STEP_MAX_W-1:0];
    end else if (!less_one[DIV_TRIAL_MAX_W]) begin
      step.digit = 2'd1;
      step.remainder = less_one[DIV_STEP_MAX_W-1:0];
    end
    return step;
  endfunction

endpackage
