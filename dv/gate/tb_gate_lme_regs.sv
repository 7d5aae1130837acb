module tb_gate_lme_regs;

  localparam int CONTROLS = 11;

  `include "gate_reset.svh"

  logic [CONTROLS-1:0] controls;

  lme_regs u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_init_done         ('0),
      .i_axil_awvalid      ('0),
      .o_axil_awready      (controls[0]),
      .i_axil_awaddr       ('0),
      .i_axil_wvalid       ('0),
      .o_axil_wready       (controls[1]),
      .i_axil_wdata        ('0),
      .i_axil_wstrb        ('0),
      .o_axil_bvalid       (controls[2]),
      .i_axil_bready       ('0),
      .o_axil_bresp        (),
      .i_axil_arvalid      ('0),
      .o_axil_arready      (controls[3]),
      .i_axil_araddr       ('0),
      .o_axil_rvalid       (controls[4]),
      .i_axil_rready       ('0),
      .o_axil_rdata        (),
      .o_axil_rresp        (),
      .o_hold_w            (),
      .o_rate_window       (),
      .o_rate_limit        (),
      .o_home_wr_valid     (controls[5]),
      .o_home_wr_part      (),
      .o_home_wr_port      (),
      .o_admin_valid       (controls[6]),
      .i_admin_ready       ('0),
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
