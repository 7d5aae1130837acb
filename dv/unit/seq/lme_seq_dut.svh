  // sequencer nets and instance, shared by tb_lme_seq and lme_seq_env;
  // the includer declares clk, NUM_GATEWAYS and HOLD_DEPTH
  logic rst_n;
  time_ns_t now;
  logic [13:0] hold_w;
  logic replay;
  logic rpl_take;
  seq_t rpl_seq;
  logic [NUM_GATEWAYS-1:0] hold_valid;
  logic [NUM_GATEWAYS-1:0] hold_ready;
  msg_t [NUM_GATEWAYS-1:0] hold_msg;
  logic [NUM_GATEWAYS-1:0] rej_valid;
  logic [NUM_GATEWAYS-1:0] rej_ready;
  msg_t [NUM_GATEWAYS-1:0] rej_msg;
  logic admin_valid;
  logic admin_ready;
  logic admin_room;
  msg_t admin_msg;
  logic out_valid;
  logic out_ready;
  seq_msg_t out_msg;
  logic late;
  logic idle;
  logic init_done;

  lme_seq #(
      .NUM_GATEWAYS(NUM_GATEWAYS),
      .HOLD_DEPTH  (HOLD_DEPTH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time       (now),
      .i_hold_w     (hold_w),
      .i_replay     (replay),
      .i_rpl_take   (rpl_take),
      .i_rpl_seq    (rpl_seq),
      .i_hold_valid (hold_valid),
      .o_hold_ready (hold_ready),
      .i_hold_msg   (hold_msg),
      .i_rej_valid  (rej_valid),
      .o_rej_ready  (rej_ready),
      .i_rej_msg    (rej_msg),
      .i_admin_valid(admin_valid),
      .o_admin_ready(admin_ready),
      .o_admin_room (admin_room),
      .i_admin_msg  (admin_msg),
      .o_valid      (out_valid),
      .i_ready      (out_ready),
      .o_msg        (out_msg),
      .o_late       (late),
      .o_idle       (idle),
      .o_init_done  (init_done)
  );
