module lme_top
  import lme_pkg::*;
#(
    parameter int ALLOC_MODE       = ALLOC_PRICE_TIME,
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_ORDERS       = 65536,
    parameter int NUM_LEVELS       = 16384,
    parameter int LADDER_TICKS     = 2048,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int NUM_CONTEXTS     = 8,
    parameter int HOLD_DEPTH       = 512,
    parameter int PENDING_DEPTH    = 256,
    parameter int REPORT_DEPTH     = 1024
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  time_ns_t                                    i_time,
    // gateway order streams
    input  logic     [ NUM_GATEWAYS-1:0]                i_gw_rx_tvalid,
    output logic     [ NUM_GATEWAYS-1:0]                o_gw_rx_tready,
    input  logic     [ NUM_GATEWAYS-1:0][GW_DATA_W-1:0] i_gw_rx_tdata,
    input  logic     [ NUM_GATEWAYS-1:0]                i_gw_rx_tlast,
    input  logic     [ NUM_GATEWAYS-1:0]                i_gw_link_up,
    // gateway report streams
    output logic     [ NUM_GATEWAYS-1:0]                o_gw_tx_tvalid,
    input  logic     [ NUM_GATEWAYS-1:0]                i_gw_tx_tready,
    output logic     [ NUM_GATEWAYS-1:0][GW_DATA_W-1:0] o_gw_tx_tdata,
    output logic     [ NUM_GATEWAYS-1:0]                o_gw_tx_tlast,
    // market data
    output logic                                        o_md_tvalid,
    input  logic                                        i_md_tready,
    output logic     [    MD_DATA_W-1:0]                o_md_tdata,
    output logic                                        o_md_tlast,
    // journal
    output logic                                        o_jnl_tvalid,
    input  logic                                        i_jnl_tready,
    output logic     [   JNL_DATA_W-1:0]                o_jnl_tdata,
    output logic                                        o_jnl_tlast,
    // replay
    input  logic                                        i_rpl_tvalid,
    output logic                                        o_rpl_tready,
    input  logic     [   JNL_DATA_W-1:0]                i_rpl_tdata,
    input  logic                                        i_rpl_tlast,
    // axi4-lite
    input  logic                                        i_axil_awvalid,
    output logic                                        o_axil_awready,
    input  logic     [  AXIL_ADDR_W-1:0]                i_axil_awaddr,
    input  logic                                        i_axil_wvalid,
    output logic                                        o_axil_wready,
    input  logic     [  AXIL_DATA_W-1:0]                i_axil_wdata,
    input  logic     [AXIL_DATA_W/8-1:0]                i_axil_wstrb,
    output logic                                        o_axil_bvalid,
    input  logic                                        i_axil_bready,
    output logic     [              1:0]                o_axil_bresp,
    input  logic                                        i_axil_arvalid,
    output logic                                        o_axil_arready,
    input  logic     [  AXIL_ADDR_W-1:0]                i_axil_araddr,
    output logic                                        o_axil_rvalid,
    input  logic                                        i_axil_rready,
    output logic     [  AXIL_DATA_W-1:0]                o_axil_rdata,
    output logic     [              1:0]                o_axil_rresp,
    output logic                                        o_irq
);

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int CTX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;
  localparam int NUM_ROOMS = 3;

  // initialization
  logic init_done;
  logic ingress_enable;
  logic [NUM_GATEWAYS-1:0] ingress_init_done;
  logic [NUM_GATEWAYS-1:0] ingress_busy;
  logic seq_init_done;
  logic freelist_init_done;
  logic pretrade_init_done;
  logic dispatch_init_done;
  logic match_init_done;
  logic pchain_init_done;
  logic evgen_init_done;
  logic mdtx_init_done;
  logic hash_init_done;

  // register file
  logic [HOLD_W_BITS-1:0] hold_w;
  logic [NUM_GATEWAYS-1:0][RATE_WINDOW_W-1:0] rate_window;
  logic [NUM_GATEWAYS-1:0][RATE_LIMIT_W-1:0] rate_limit;
  logic home_wr_valid;
  part_t home_wr_part;
  port_t home_wr_port;
  logic admin_valid;
  logic admin_ready;
  logic admin_room;
  msg_t admin_msg;
  logic tbl_rd_valid;
  logic tbl_rd_select;
  logic [TBL_INDEX_W-1:0] tbl_rd_index;
  logic tbl_rd_done;
  logic [TBL_DATA_W-1:0] tbl_rd_data;
  logic hash_rd_valid;
  instr_t hash_rd_instr;
  logic hash_rd_done;
  state_hash_t hash_rd_value;
  logic [HASH_EPOCH_W-1:0] hash_rd_epoch;
  logic replay;

  // ingress to sequencer
  logic [NUM_GATEWAYS-1:0] hold_valid;
  logic [NUM_GATEWAYS-1:0] hold_ready;
  msg_t [NUM_GATEWAYS-1:0] hold_msg;
  logic [NUM_GATEWAYS-1:0] rej_valid;
  logic [NUM_GATEWAYS-1:0] rej_ready;
  msg_t [NUM_GATEWAYS-1:0] rej_msg;

  // sequencer to allocator
  logic seq_valid;
  logic seq_ready;
  seq_msg_t seq_msg;
  logic seq_late;
  logic seq_idle;

  // replay reader
  logic rpl_tready;
  logic replay_valid;
  logic replay_ready;
  alloc_msg_t replay_msg;
  logic replay_error;
  replay_error_e replay_error_code;
  logic replay_active;
  logic replay_due_valid;
  logic [JNL_CYCLE_W-1:0] replay_due_cycle;
  logic front_valid;
  logic front_ready;
  alloc_msg_t front_msg;

  // allocator to pre-trade
  logic alloc_valid;
  logic alloc_ready;
  alloc_msg_t alloc_msg;
  logic free_valid;
  logic [ORDER_W-1:0] free_index;

  // pre-trade to dispatcher
  logic pretrade_valid;
  logic pretrade_ready;
  core_msg_t pretrade_msg;
  logic pretrade_reject;
  logic admin_error;
  reason_e admin_error_reason;
  seq_t admin_error_seq;

  // core domain
  logic core_en;
  cycle_t core_cycle;
  logic [NUM_ROOMS-1:0] rooms;
  logic replay_hold;
  logic jnl_valid;
  core_msg_t jnl_msg;
  cycle_t jnl_cycle;
  logic jnl_room;
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  core_msg_t start_msg;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic link_valid;
  part_t link_part;
  logic [ORDER_W-1:0] link_index;
  seq_t link_seq;
  logic drop_valid;
  instr_t link_instr;
  logic walk_valid;
  logic walk_ready;
  core_msg_t walk_msg;
  logic walk_cancel_valid;
  logic walk_cancel_ready;
  core_msg_t walk_cancel_msg;
  logic walk_end_valid;
  logic walk_end_ready;
  report_t walk_end_rpt;
  logic done_gone;
  logic [ORDER_W-1:0] drop_index;
  logic disp_rpt_valid;
  report_t disp_rpt;
  logic core_home_wr_valid;
  part_t core_home_wr_part;
  port_t core_home_wr_port;
  logic dispatch_idle;
  logic [1:0] unlink_valid;
  logic [1:0][ORDER_W-1:0] unlink_index;
  logic [1:0] match_rpt_valid;
  report_t [1:0] match_rpt;
  logic match_md_valid;
  md_event_t match_md;
  logic match_fill;
  logic hash_upd_valid;
  hash_upd_t hash_upd;
  logic checkpoint;
  logic pchain_room;
  logic [NUM_GATEWAYS-1:0] gw_rpt_valid;
  report_t [NUM_GATEWAYS-1:0] gw_rpt;
  logic [NUM_GATEWAYS-1:0] gw_room;
  logic [NUM_GATEWAYS-1:0] gw_discard;
  logic evgen_md_valid;
  md_event_t evgen_md;
  logic md_room;
  logic evgen_room;

  assign init_done = (&ingress_init_done) && seq_init_done && freelist_init_done
      && pretrade_init_done && dispatch_init_done && match_init_done && pchain_init_done
      && evgen_init_done && mdtx_init_done && hash_init_done;
  assign ingress_enable = init_done && !replay;

  // register file, status and counters
  lme_host #(
      .ALLOC_MODE      (ALLOC_MODE),
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS)
  ) u_host (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (init_done),
      .i_axil_awvalid      (i_axil_awvalid),
      .o_axil_awready      (o_axil_awready),
      .i_axil_awaddr       (i_axil_awaddr),
      .i_axil_wvalid       (i_axil_wvalid),
      .o_axil_wready       (o_axil_wready),
      .i_axil_wdata        (i_axil_wdata),
      .i_axil_wstrb        (i_axil_wstrb),
      .o_axil_bvalid       (o_axil_bvalid),
      .i_axil_bready       (i_axil_bready),
      .o_axil_bresp        (o_axil_bresp),
      .i_axil_arvalid      (i_axil_arvalid),
      .o_axil_arready      (o_axil_arready),
      .i_axil_araddr       (i_axil_araddr),
      .o_axil_rvalid       (o_axil_rvalid),
      .i_axil_rready       (i_axil_rready),
      .o_axil_rdata        (o_axil_rdata),
      .o_axil_rresp        (o_axil_rresp),
      .o_irq               (o_irq),
      .o_hold_w            (hold_w),
      .o_rate_window       (rate_window),
      .o_rate_limit        (rate_limit),
      .o_home_wr_valid     (home_wr_valid),
      .o_home_wr_part      (home_wr_part),
      .o_home_wr_port      (home_wr_port),
      .o_admin_valid       (admin_valid),
      .i_admin_ready       (admin_ready),
      .i_admin_room        (admin_room),
      .o_admin_msg         (admin_msg),
      .o_tbl_rd_valid      (tbl_rd_valid),
      .o_tbl_rd_select     (tbl_rd_select),
      .o_tbl_rd_index      (tbl_rd_index),
      .i_tbl_rd_done       (tbl_rd_done),
      .i_tbl_rd_data       (tbl_rd_data),
      .o_hash_rd_valid     (hash_rd_valid),
      .o_hash_rd_instr     (hash_rd_instr),
      .i_hash_rd_done      (hash_rd_done),
      .i_hash_rd_value     (hash_rd_value),
      .i_hash_rd_epoch     (hash_rd_epoch),
      .o_replay            (replay),
      .i_replay_active     (replay_active),
      .i_replay_error      (replay_error),
      .i_replay_error_code (replay_error_code),
      .i_admin_error       (admin_error),
      .i_admin_error_reason(admin_error_reason),
      .i_admin_error_seq   (admin_error_seq),
      .i_core_en           (core_en),
      .i_seq_take          (seq_valid && seq_ready),
      .i_seq_reject        (seq_msg.msg.kind == KIND_REJECT),
      .i_seq_late          (seq_late),
      .i_seq_idle          (seq_idle),
      .i_ingress_busy      (ingress_busy),
      .i_replay_valid      (replay_valid),
      .i_front_take        (front_valid && front_ready),
      .i_pretrade_take     (pretrade_valid && pretrade_ready),
      .i_pretrade_reject   (pretrade_reject),
      .i_dispatch_idle     (dispatch_idle),
      .i_fill              (match_fill),
      .i_discard           (gw_discard)
  );

  // ingress ports
  for (genvar p = 0; p < NUM_GATEWAYS; p++) begin : g_ingress
    lme_ingress #(
        .PORT            (p),
        .NUM_GATEWAYS    (NUM_GATEWAYS),
        .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
        .NUM_INSTRUMENTS (NUM_INSTRUMENTS)
    ) u_ingress (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_enable       (ingress_enable),
        .i_time         (i_time),
        .i_link_up      (i_gw_link_up[p]),
        .i_rx_tvalid    (i_gw_rx_tvalid[p]),
        .o_rx_tready    (o_gw_rx_tready[p]),
        .i_rx_tdata     (i_gw_rx_tdata[p]),
        .i_rx_tlast     (i_gw_rx_tlast[p]),
        .i_rate_window  (rate_window[p]),
        .i_rate_limit   (rate_limit[p]),
        .i_home_wr_valid(home_wr_valid),
        .i_home_wr_part (home_wr_part),
        .i_home_wr_port (home_wr_port),
        .o_hold_valid   (hold_valid[p]),
        .i_hold_ready   (hold_ready[p]),
        .o_hold_msg     (hold_msg[p]),
        .o_rej_valid    (rej_valid[p]),
        .i_rej_ready    (rej_ready[p]),
        .o_rej_msg      (rej_msg[p]),
        .o_busy         (ingress_busy[p]),
        .o_init_done    (ingress_init_done[p])
    );
  end

  // sequencer
  lme_seq #(
      .NUM_GATEWAYS(NUM_GATEWAYS),
      .HOLD_DEPTH  (HOLD_DEPTH)
  ) u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (i_time),
      .i_hold_w     (hold_w),
      .i_replay     (replay),
      .i_rpl_take   (replay_valid && replay_ready),
      .i_rpl_seq    (replay_msg.sm.seq),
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
      .o_valid      (seq_valid),
      .i_ready      (seq_ready),
      .o_msg        (seq_msg),
      .o_late       (seq_late),
      .o_idle       (seq_idle),
      .o_init_done  (seq_init_done)
  );

  // replay reader replaces the sequencer while CTRL.REPLAY is set
  lme_replay u_replay (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_replay     (replay),
      .i_rpl_tvalid (i_rpl_tvalid),
      .o_rpl_tready (rpl_tready),
      .i_rpl_tdata  (i_rpl_tdata),
      .i_rpl_tlast  (i_rpl_tlast),
      .o_valid      (replay_valid),
      .i_ready      (replay_ready),
      .o_msg        (replay_msg),
      .i_core_cycle (core_cycle),
      .i_taken_valid(jnl_valid),
      .i_taken_cycle(jnl_cycle),
      .o_due_valid  (replay_due_valid),
      .o_due_cycle  (replay_due_cycle),
      .o_error      (replay_error),
      .o_error_code (replay_error_code),
      .o_active     (replay_active)
  );

  assign o_rpl_tready = rpl_tready && init_done;

  assign front_valid  = replay ? replay_valid : seq_valid;
  assign front_msg    = replay ? replay_msg : '{sm: seq_msg, default: '0};
  assign seq_ready    = !replay && front_ready;
  assign replay_ready = replay && front_ready;

  // handle allocator
  lme_freelist #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_freelist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_replay    (replay),
      .i_valid     (front_valid),
      .o_ready     (front_ready),
      .i_msg       (front_msg),
      .o_valid     (alloc_valid),
      .i_ready     (alloc_ready),
      .o_msg       (alloc_msg),
      .i_free_valid(free_valid),
      .i_free_index(free_index),
      .o_init_done (freelist_init_done)
  );

  // pre-trade
  lme_pretrade #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .LADDER_TICKS    (LADDER_TICKS)
  ) u_pretrade (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_valid             (alloc_valid),
      .o_ready             (alloc_ready),
      .i_msg               (alloc_msg),
      .o_valid             (pretrade_valid),
      .i_ready             (pretrade_ready),
      .o_msg               (pretrade_msg),
      .i_tbl_rd_valid      (tbl_rd_valid),
      .i_tbl_rd_select     (tbl_rd_select),
      .i_tbl_rd_index      (tbl_rd_index),
      .o_tbl_rd_done       (tbl_rd_done),
      .o_tbl_rd_data       (tbl_rd_data),
      .o_reject            (pretrade_reject),
      .o_admin_error       (admin_error),
      .o_admin_error_reason(admin_error_reason),
      .o_admin_error_seq   (admin_error_seq),
      .o_init_done         (pretrade_init_done)
  );

  // core domain enable
  assign rooms = {evgen_room, md_room, pchain_room};

  lme_core_ctl #(
      .N_ROOM(NUM_ROOMS)
  ) u_core_ctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_room       (rooms),
      .i_replay_hold(replay_hold),
      .o_core_en    (core_en),
      .o_core_cycle (core_cycle)
  );

  // dispatcher
  lme_dispatch #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .PENDING_DEPTH   (PENDING_DEPTH)
  ) u_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_core_en       (core_en),
      .i_core_cycle    (core_cycle),
      .i_replay        (replay),
      .i_due_valid     (replay_due_valid),
      .i_due_cycle     (replay_due_cycle),
      .i_valid         (pretrade_valid),
      .o_ready         (pretrade_ready),
      .i_msg           (pretrade_msg),
      .o_jnl_valid     (jnl_valid),
      .o_jnl_msg       (jnl_msg),
      .o_jnl_cycle     (jnl_cycle),
      .i_jnl_room      (jnl_room),
      .o_start_valid   (start_valid),
      .o_start_ctx     (start_ctx),
      .o_start_msg     (start_msg),
      .i_done_valid    (done_valid),
      .i_done_ctx      (done_ctx),
      .o_link_valid    (link_valid),
      .o_link_part     (link_part),
      .o_link_index    (link_index),
      .o_link_seq      (link_seq),
      .o_link_instr    (link_instr),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk_msg      (walk_msg),
      .i_cancel_valid  (walk_cancel_valid),
      .o_cancel_ready  (walk_cancel_ready),
      .i_cancel_msg    (walk_cancel_msg),
      .i_walk_end_valid(walk_end_valid),
      .o_walk_end_ready(walk_end_ready),
      .i_walk_end_rpt  (walk_end_rpt),
      .i_done_gone     (done_gone),
      .o_drop_valid    (drop_valid),
      .o_drop_index    (drop_index),
      .o_rpt_valid     (disp_rpt_valid),
      .o_rpt           (disp_rpt),
      .o_home_wr_valid (core_home_wr_valid),
      .o_home_wr_part  (core_home_wr_part),
      .o_home_wr_port  (core_home_wr_port),
      .o_replay_hold   (replay_hold),
      .o_checkpoint    (checkpoint),
      .o_idle          (dispatch_idle),
      .o_init_done     (dispatch_init_done)
  );

  // journal
  lme_journal u_journal (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_replay(replay),
      .i_valid (jnl_valid),
      .i_msg   (jnl_msg),
      .i_cycle (jnl_cycle),
      .o_room  (jnl_room),
      .o_tvalid(o_jnl_tvalid),
      .i_tready(i_jnl_tready),
      .o_tdata (o_jnl_tdata),
      .o_tlast (o_jnl_tlast)
  );

  // matching core
  lme_match #(
      .ALLOC_MODE      (ALLOC_MODE),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_LEVELS      (NUM_LEVELS),
      .LADDER_TICKS    (LADDER_TICKS),
      .NUM_CONTEXTS    (NUM_CONTEXTS)
  ) u_match (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_en     (core_en),
      .i_start_valid (start_valid),
      .i_start_ctx   (start_ctx),
      .i_start_msg   (start_msg),
      .o_done_valid  (done_valid),
      .o_done_ctx    (done_ctx),
      .o_done_gone   (done_gone),
      .o_unlink_valid(unlink_valid),
      .o_unlink_index(unlink_index),
      .o_rpt_valid   (match_rpt_valid),
      .o_rpt         (match_rpt),
      .o_md_valid    (match_md_valid),
      .o_md          (match_md),
      .o_fill        (match_fill),
      .o_hash_valid  (hash_upd_valid),
      .o_hash_upd    (hash_upd),
      .o_init_done   (match_init_done)
  );

  // state hash
  lme_hash #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_hash (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_core_en        (core_en),
      .i_upd_valid      (hash_upd_valid),
      .i_upd_instr      (hash_upd.instrument),
      .i_upd_old_valid  (hash_upd.old_valid),
      .i_upd_old_stop   (hash_upd.old_stop),
      .i_upd_old_image  (hash_upd.old_image),
      .i_upd_new_valid  (hash_upd.new_valid),
      .i_upd_new_stop   (hash_upd.new_stop),
      .i_upd_new_image  (hash_upd.new_image),
      .i_upd_direct     (hash_upd.direct),
      .i_upd_delta      (hash_upd.delta),
      .i_upd_last_change(hash_upd.last_change),
      .i_checkpoint     (checkpoint),
      .i_rd_valid       (hash_rd_valid),
      .i_rd_instr       (hash_rd_instr),
      .o_rd_done        (hash_rd_done),
      .o_rd_value       (hash_rd_value),
      .o_rd_epoch       (hash_rd_epoch),
      .o_init_done      (hash_init_done)
  );

  // participant chains
  lme_pchain #(
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS)
  ) u_pchain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_core_en       (core_en),
      .i_link_valid    (link_valid),
      .i_link_part     (link_part),
      .i_link_index    (link_index),
      .i_link_seq      (link_seq),
      .i_link_instr    (link_instr),
      .i_walk_valid    (walk_valid),
      .o_walk_ready    (walk_ready),
      .i_walk_msg      (walk_msg),
      .o_cancel_valid  (walk_cancel_valid),
      .i_cancel_ready  (walk_cancel_ready),
      .o_cancel_msg    (walk_cancel_msg),
      .o_walk_end_valid(walk_end_valid),
      .i_walk_end_ready(walk_end_ready),
      .o_walk_end_rpt  (walk_end_rpt),
      .i_drop_valid    (drop_valid),
      .i_drop_index    (drop_index),
      .i_unlink_valid  (unlink_valid),
      .i_unlink_index  (unlink_index),
      .o_free_valid    (free_valid),
      .o_free_index    (free_index),
      .o_room          (pchain_room),
      .o_init_done     (pchain_init_done)
  );

  // event generator
  lme_evgen #(
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS)
  ) u_evgen (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_core_en        (core_en),
      .i_disp_rpt_valid (disp_rpt_valid),
      .i_disp_rpt       (disp_rpt),
      .i_match_rpt_valid(match_rpt_valid),
      .i_match_rpt      (match_rpt),
      .i_md_valid       (match_md_valid),
      .i_md             (match_md),
      .i_home_wr_valid  (core_home_wr_valid),
      .i_home_wr_part   (core_home_wr_part),
      .i_home_wr_port   (core_home_wr_port),
      .o_gw_valid       (gw_rpt_valid),
      .o_gw_rpt         (gw_rpt),
      .i_gw_room        (gw_room),
      .o_md_valid       (evgen_md_valid),
      .o_md             (evgen_md),
      .i_md_room        (md_room),
      .o_room           (evgen_room),
      .o_init_done      (evgen_init_done)
  );

  // report egress
  for (genvar g = 0; g < NUM_GATEWAYS; g++) begin : g_egress
    lme_egress #(
        .REPORT_DEPTH(REPORT_DEPTH)
    ) u_egress (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (gw_rpt_valid[g]),
        .i_rpt      (gw_rpt[g]),
        .o_room     (gw_room[g]),
        .i_link_up  (i_gw_link_up[g]),
        .o_tx_tvalid(o_gw_tx_tvalid[g]),
        .i_tx_tready(i_gw_tx_tready[g]),
        .o_tx_tdata (o_gw_tx_tdata[g]),
        .o_tx_tlast (o_gw_tx_tlast[g]),
        .o_discard  (gw_discard[g])
    );
  end

  // market data
  lme_mdtx #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_mdtx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_core_en  (core_en),
      .i_valid    (evgen_md_valid),
      .i_md       (evgen_md),
      .o_room     (md_room),
      .o_tvalid   (o_md_tvalid),
      .i_tready   (i_md_tready),
      .o_tdata    (o_md_tdata),
      .o_tlast    (o_md_tlast),
      .o_init_done(mdtx_init_done)
  );

  // assertions
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> (o_gw_rx_tready == '0) && !o_rpl_tready);

endmodule
