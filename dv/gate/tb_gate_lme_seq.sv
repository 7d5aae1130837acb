module tb_gate_lme_seq;

  // two gateways, as laid out
  localparam int CONTROLS = 10;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  lme_seq u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time       ('0),
      .i_hold_w     ('0),
      .i_replay     ('0),
      .i_rpl_take   ('0),
      .i_rpl_seq    ('0),
      .i_hold_valid ('0),
      .o_hold_ready (controls[1:0]),
      .i_hold_msg   ('0),
      .i_rej_valid  ('0),
      .o_rej_ready  (controls[3:2]),
      .i_rej_msg    ('0),
      .i_admin_valid('0),
      .o_admin_ready(controls[4]),
      .o_admin_room (controls[9]),
      .i_admin_msg  ('0),
      .o_valid      (controls[5]),
      .i_ready      ('0),
      .o_msg        (),
      .o_late       (controls[6]),
      .o_idle       (controls[7]),
      .o_init_done  (controls[8])
  );

  initial run_reset_check("lme_seq", controls);

endmodule
