module tb_gate_lme_freelist;

  localparam int CONTROLS = 3;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  lme_freelist u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_replay    ('0),
      .i_valid     ('0),
      .o_ready     (controls[0]),
      .i_msg       ('0),
      .o_valid     (controls[1]),
      .i_ready     ('0),
      .o_msg       (),
      .i_free_valid('0),
      .i_free_index('0),
      .o_init_done (controls[2])
  );

  initial run_reset_check("lme_freelist", controls);

endmodule
