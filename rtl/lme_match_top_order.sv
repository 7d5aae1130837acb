module lme_match_top_order
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int LADDER_TICKS = 2048,
    localparam int WORDS        = LADDER_TICKS / WORD_TICKS
) (
    // summary and word of the new level's own side, before the level is added; positions
    // are sized for the largest ladder
    input  summary_t i_summary,
    input  word_t    i_word,
    input  side_e    i_side,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pos_t     i_cidx,
    input  pos_t     i_base_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_top
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORD_W = $clog2(WORDS);

  logic up;
  logic [LADDER_W-1:0] rel;
  logic [WORD_W-1:0] base_word;
  logic [WORD_W-1:0] own_word;
  logic word_better;
  logic bit_better;

  // a buy level is better at a higher offset from the base, a sell level at a lower one
  assign up = i_side == SIDE_BUY;
  assign rel = i_cidx[LADDER_W-1:0] - i_base_index[LADDER_W-1:0];
  assign base_word = i_base_index[LADDER_W-1:6];
  assign own_word = rel[LADDER_W-1:6];

  always_comb begin
    logic [WORD_W-1:0] circular;
    word_better = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      circular = WORD_W'(i) + base_word;
      if (i_summary[widx_t'(circular)] && (up ? (WORD_W'(i) > own_word) : (WORD_W'(i) < own_word)))
          begin
        word_better = 1'b1;
      end
    end
  end

  assign bit_better = (i_word & beyond_mask(rel[5:0], up)) != '0;
  assign o_top = !word_better && !bit_better;

endmodule
