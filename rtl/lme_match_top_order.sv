module lme_match_top_order
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int LADDER_TICKS = 2048,
    localparam int WORDS        = LADDER_TICKS / WORD_TICKS
) (
    // the step's context and reads; records are sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t        i_ctx,
    input  hdr_t        i_hdr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t [1:0] i_bmp_data,
    output logic        o_top
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORD_W = $clog2(WORDS);

  side_e side;
  // positions are sized for the largest ladder
  /* verilator lint_off UNUSEDSIGNAL */
  pos_t cidx;
  hdr_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  summary_t summary;
  word_t word;
  logic up;
  logic [LADDER_W-1:0] rel;
  logic [WORD_W-1:0] base_word;
  logic [WORD_W-1:0] own_word;
  logic word_better;
  logic bit_better;

  // a new order enters at its head step, anything else at the insert step
  assign side = (i_ctx.step == STEP_HEAD) ? i_ctx.msg.side : i_ctx.side;
  assign cidx = (i_ctx.step == STEP_HEAD) ? i_ctx.msg.cidx : i_ctx.cidx;
  assign hdr = (i_ctx.step == STEP_HEAD) ? i_hdr_data : i_ctx.hdr;
  assign summary = hdr.summary[side];
  assign word = summary[widx_t'(cidx[LADDER_W-1:WORD_BITS])] ? i_bmp_data[side] : '0;

  // a buy level is better at a higher offset from the base, a sell level at a lower one
  assign up = side == SIDE_BUY;
  assign rel = cidx[LADDER_W-1:0] - hdr.base_index[LADDER_W-1:0];
  assign base_word = hdr.base_index[LADDER_W-1:WORD_BITS];
  assign own_word = rel[LADDER_W-1:WORD_BITS];

  always_comb begin
    logic [WORD_W-1:0] circular;
    word_better = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      circular = WORD_W'(i) + base_word;
      if (summary[widx_t'(circular)] && (up ? (WORD_W'(i) > own_word) : (WORD_W'(i) < own_word)))
          begin
        word_better = 1'b1;
      end
    end
  end

  assign bit_better = (word & beyond_mask(rel[WORD_BITS-1:0], up)) != '0;
  assign o_top = !word_better && !bit_better;

endmodule
