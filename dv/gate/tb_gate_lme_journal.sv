module tb_gate_lme_journal;

  localparam int CONTROLS = 3;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  lme_journal u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_replay('0),
      .i_valid ('0),
      .i_msg   ('0),
      .i_cycle ('0),
      .o_room  (controls[0]),
      .o_tvalid(controls[1]),
      .i_tready('0),
      .o_tdata (),
      .o_tlast (controls[2])
  );

  initial run_reset_check("lme_journal", controls);

endmodule
