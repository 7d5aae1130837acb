module lme_regs_proof (
    input clk
);
  wire assume_ok;
  wire bad_answer;
  wire bad_ready;
  wire bad_refused;
  wire bad_queued;
  wire bad_hold;
  wire bad_response;
  wire bad_room;
  wire bad_ctrl;

  lme_regs_env u_env (
      .i_clk            (clk),
      .o_assume_ok      (assume_ok),
      .o_bad_answer     (bad_answer),
      .o_bad_ready      (bad_ready),
      .o_bad_refused    (bad_refused),
      .o_bad_queued     (bad_queued),
      .o_bad_hold       (bad_hold),
      .o_bad_response   (bad_response),
      .o_bad_room       (bad_room),
      .o_bad_ctrl       (bad_ctrl),
      .o_refused_answer (),
      .o_queued_answer  (),
      .o_slowest_answer (),
      .o_slowest_command()
  );

  always @(*) begin
    assume (assume_ok);
    assert (!bad_answer);
    assert (!bad_ready);
    assert (!bad_refused);
    assert (!bad_queued);
    assert (!bad_hold);
    assert (!bad_response);
    assert (!bad_room);
    assert (!bad_ctrl);
  end
endmodule
