module lme_regs_cover (
    input clk
);
  wire assume_ok;
  wire refused_answer;
  wire queued_answer;
  wire slowest_answer;
  wire slowest_command;
  wire slowest_table_live;
  wire slowest_table_replay;
  wire table_read_checked;

  lme_regs_env u_env (
      .i_clk                 (clk),
      .o_assume_ok           (assume_ok),
      .o_bad_answer          (),
      .o_bad_ready           (),
      .o_bad_refused         (),
      .o_bad_queued          (),
      .o_bad_hold            (),
      .o_bad_response        (),
      .o_bad_room            (),
      .o_bad_ctrl            (),
      .o_bad_table_load      (),
      .o_bad_table_request   (),
      .o_bad_table_entry     (),
      .o_bad_table_data      (),
      .o_bad_table_answer    (),
      .o_refused_answer      (refused_answer),
      .o_queued_answer       (queued_answer),
      .o_slowest_answer      (slowest_answer),
      .o_slowest_command     (slowest_command),
      .o_slowest_table_live  (slowest_table_live),
      .o_slowest_table_replay(slowest_table_replay),
      .o_table_read_checked  (table_read_checked)
  );

  always @(*) begin
    assume (assume_ok);
    cover (refused_answer);
    cover (queued_answer);
    cover (slowest_answer);
    cover (slowest_command);
    cover (slowest_table_live);
    cover (slowest_table_replay);
    cover (table_read_checked);
  end
endmodule
