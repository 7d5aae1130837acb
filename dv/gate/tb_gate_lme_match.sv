module tb_gate_lme_match;

  localparam int CONTROLS = 8;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  // the core enable is held high so that the init sweep runs
  lme_match u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_core_en     (1'b1),
      .i_start_valid ('0),
      .i_start_ctx   ('0),
      .i_start_msg   ('0),
      .o_done_valid  (controls[0]),
      .o_done_ctx    (),
      .o_done_gone   (controls[1]),
      .o_unlink_valid(controls[3:2]),
      .o_unlink_index(),
      .o_rpt_valid   (controls[5:4]),
      .o_rpt         (),
      .o_md_valid    (controls[6]),
      .o_md          (),
      .o_fill        (),
      .o_init_done   (controls[7])
  );

  initial run_reset_check("lme_match", controls);

endmodule
