module lme_seq_proof (
    input clk
);
  wire assume_ok;
  wire bad;

  lme_seq_env u_env (
      .i_clk            (clk),
      .o_assume_ok      (assume_ok),
      .o_bad            (bad),
      .o_on_time_release()
  );

  always @(*) begin
    assume (assume_ok);
    assert (!bad);
  end
endmodule
