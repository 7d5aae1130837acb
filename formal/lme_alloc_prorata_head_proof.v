module lme_alloc_prorata_head_proof (
    input clk
);
  wire assume_ok;
  wire bad_head;
  wire bad_emit;

  lme_alloc_prorata_head_env u_env (
      .i_clk      (clk),
      .o_assume_ok(assume_ok),
      .o_bad_head (bad_head),
      .o_bad_emit (bad_emit)
  );

  always @(*) begin
    assume (assume_ok);
    assert (!bad_head);
    assert (!bad_emit);
  end
endmodule
