module lme_seq_cover (
    input clk
);
  wire assume_ok;
  wire bad;
  wire on_time_release;

  lme_seq_env u_env (
      .i_clk            (clk),
      .o_assume_ok      (assume_ok),
      .o_bad            (bad),
      .o_on_time_release(on_time_release)
  );

  always @(*) begin
    assume (assume_ok);
    cover (on_time_release);
  end
endmodule
