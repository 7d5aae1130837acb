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
  wire bad_table_load;
  wire bad_table_request;
  wire bad_table_entry;
  wire bad_table_data;
  wire bad_table_answer;

  lme_regs_env u_env (
      .i_clk                 (clk),
      .o_assume_ok           (assume_ok),
      .o_bad_answer          (bad_answer),
      .o_bad_ready           (bad_ready),
      .o_bad_refused         (bad_refused),
      .o_bad_queued          (bad_queued),
      .o_bad_hold            (bad_hold),
      .o_bad_response        (bad_response),
      .o_bad_room            (bad_room),
      .o_bad_ctrl            (bad_ctrl),
      .o_bad_table_load      (bad_table_load),
      .o_bad_table_request   (bad_table_request),
      .o_bad_table_entry     (bad_table_entry),
      .o_bad_table_data      (bad_table_data),
      .o_bad_table_answer    (bad_table_answer),
      .o_refused_answer      (),
      .o_queued_answer       (),
      .o_slowest_answer      (),
      .o_slowest_command     (),
      .o_slowest_table_live  (),
      .o_slowest_table_replay(),
      .o_table_read_checked  ()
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
    assert (!bad_table_load);
    assert (!bad_table_request);
    assert (!bad_table_entry);
    assert (!bad_table_data);
    assert (!bad_table_answer);
  end
endmodule
