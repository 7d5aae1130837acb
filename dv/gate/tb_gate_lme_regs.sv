module tb_gate_lme_regs;

  localparam int CONTROLS = 11;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  // the netlist's o_axil is axil_rsp_t flattened: awready, wready, bvalid, bresp,
  // arready, rvalid, rdata and rresp from bit 40 down
  logic [40:0] axil_response;

  assign controls[0] = axil_response[40];
  assign controls[1] = axil_response[39];
  assign controls[2] = axil_response[38];
  assign controls[3] = axil_response[35];
  assign controls[4] = axil_response[34];

  lme_regs u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_init_done         ('0),
      .i_axil              ('0),
      .o_axil              (axil_response),
      .o_hold_w            (),
      .o_rate_window       (),
      .o_rate_limit        (),
      .o_home_wr_valid     (controls[5]),
      .o_home_wr_part      (),
      .o_home_wr_port      (),
      .o_admin_valid       (controls[6]),
      .i_admin_ready       ('0),
      .i_admin_room        ('0),
      .o_admin_msg         (),
      .o_tbl_rd_valid      (controls[7]),
      .o_tbl_rd_select     (),
      .o_tbl_rd_index      (),
      .i_tbl_rd_done       ('0),
      .i_tbl_rd_data       ('0),
      .o_hash_rd_valid     (controls[10]),
      .o_hash_rd_instr     (),
      .i_hash_rd_done      ('0),
      .i_hash_rd_value     ('0),
      .i_hash_rd_epoch     ('0),
      .o_replay            (controls[8]),
      .i_idle              ('0),
      .i_replay_active     ('0),
      .i_replay_error      ('0),
      .i_replay_error_code ('0),
      .i_admin_error       ('0),
      .i_admin_error_reason('0),
      .i_admin_error_seq   ('0),
      .i_count_add         ('0),
      .o_irq               (controls[9])
  );

  initial run_reset_check("lme_regs", controls);

endmodule
