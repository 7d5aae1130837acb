// Stands in for lme_div inside the allocation unit: the same valid and tag pipeline, with a
// free quotient. The harness gives a bound for each entry it takes: the entry's shown
// quantity q where the real divider's result is floor(Q' x q / T) with Q' < T, which is below
// q, 1 where Q' = 0, and 0 where it gives none. The quotient stays below the bound, so the
// real quotient is always one of the values this model can give, and the operands need no
// modelling.
module lme_div
  import lme_pkg::*;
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
    // the operands are not modelled
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     TAG_W-1:0] i_tag,
    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic [ DIVISOR_W-1:0] o_remainder,
    output logic                  o_overflow,
    output logic [     TAG_W-1:0] o_tag
);

  localparam int STAGES = (QUOTIENT_W + BITS_PER_STAGE - 1) / BITS_PER_STAGE;

  logic [STAGES:0] valid_r;
  logic [STAGES:0][TAG_W-1:0] tag_r;
  logic [STAGES:0][QTY_W-1:0] bound_r;

  // left undriven, so free in every cycle
  logic [QUOTIENT_W-1:0] pick;
  qty_t bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else if (i_en) begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      tag_r[0]   <= i_tag;
      bound_r[0] <= lme_alloc_prorata_head_env.divide_bound;
      for (int s = 0; s < STAGES; s++) begin
        tag_r[s+1]   <= tag_r[s];
        bound_r[s+1] <= bound_r[s];
      end
    end
  end

  assign bound = bound_r[STAGES];
  assign o_valid = valid_r[STAGES];
  assign o_tag = tag_r[STAGES];
  assign o_quotient = (bound == '0 || QTY_W'(pick) < bound) ? pick : QUOTIENT_W'(bound - 1'b1);
  assign o_remainder = '0;
  assign o_overflow = 1'b0;

endmodule
