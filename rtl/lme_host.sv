module lme_host
  import lme_pkg::*;
#(
    parameter int ALLOC_MODE       = ALLOC_PRICE_TIME,
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_PARTICIPANTS = 256
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_init_done,
    // axi4-lite
    input  logic                                                 i_axil_awvalid,
    output logic                                                 o_axil_awready,
    input  logic          [  AXIL_ADDR_W-1:0]                    i_axil_awaddr,
    input  logic                                                 i_axil_wvalid,
    output logic                                                 o_axil_wready,
    input  logic          [  AXIL_DATA_W-1:0]                    i_axil_wdata,
    input  logic          [AXIL_DATA_W/8-1:0]                    i_axil_wstrb,
    output logic                                                 o_axil_bvalid,
    input  logic                                                 i_axil_bready,
    output logic          [              1:0]                    o_axil_bresp,
    input  logic                                                 i_axil_arvalid,
    output logic                                                 o_axil_arready,
    input  logic          [  AXIL_ADDR_W-1:0]                    i_axil_araddr,
    output logic                                                 o_axil_rvalid,
    input  logic                                                 i_axil_rready,
    output logic          [  AXIL_DATA_W-1:0]                    o_axil_rdata,
    output logic          [              1:0]                    o_axil_rresp,
    output logic                                                 o_irq,
    // settings
    output logic          [  HOLD_W_BITS-1:0]                    o_hold_w,
    output logic          [ NUM_GATEWAYS-1:0][RATE_WINDOW_W-1:0] o_rate_window,
    output logic          [ NUM_GATEWAYS-1:0][ RATE_LIMIT_W-1:0] o_rate_limit,
    output logic                                                 o_home_wr_valid,
    output part_t                                                o_home_wr_part,
    output port_t                                                o_home_wr_port,
    // admin commands
    output logic                                                 o_admin_valid,
    input  logic                                                 i_admin_ready,
    input  logic                                                 i_admin_room,
    output msg_t                                                 o_admin_msg,
    // table readout
    output logic                                                 o_tbl_rd_valid,
    output logic                                                 o_tbl_rd_select,
    output logic          [  TBL_INDEX_W-1:0]                    o_tbl_rd_index,
    input  logic                                                 i_tbl_rd_done,
    input  logic          [   TBL_DATA_W-1:0]                    i_tbl_rd_data,
    // state hash readout
    output logic                                                 o_hash_rd_valid,
    output instr_t                                               o_hash_rd_instr,
    input  logic                                                 i_hash_rd_done,
    input  state_hash_t                                          i_hash_rd_value,
    input  logic          [ HASH_EPOCH_W-1:0]                    i_hash_rd_epoch,
    // control and replay
    output logic                                                 o_replay,
    input  logic                                                 i_replay_active,
    input  logic                                                 i_replay_error,
    input  replay_error_e                                        i_replay_error_code,
    input  logic                                                 i_admin_error,
    input  reason_e                                              i_admin_error_reason,
    input  seq_t                                                 i_admin_error_seq,
    // sources of IDLE and the counters
    input  logic                                                 i_core_en,
    input  logic                                                 i_seq_take,
    input  logic                                                 i_seq_reject,
    input  logic                                                 i_seq_late,
    input  logic                                                 i_seq_idle,
    input  logic          [ NUM_GATEWAYS-1:0]                    i_ingress_busy,
    input  logic                                                 i_replay_valid,
    input  logic                                                 i_front_take,
    input  logic                                                 i_pretrade_take,
    input  logic                                                 i_pretrade_reject,
    input  logic                                                 i_dispatch_idle,
    input  logic                                                 i_fill,
    input  logic          [ NUM_GATEWAYS-1:0]                    i_discard
);

  localparam int NUM_COUNTERS = 8;
  localparam int COUNT_ADD_W = $clog2(NUM_GATEWAYS + 1);
  // the allocator's two stages and pre-trade's pipeline of 18 cycles hold far fewer messages than
  // this count's range, and a_in_flight_no_overflow checks it
  localparam int IN_FLIGHT_W = 8;

  typedef enum int {
    CNT_SEQUENCED = 0,
    CNT_INGRESS_REJECT = 1,
    CNT_PRETRADE_REJECT = 2,
    CNT_LATE = 3,
    CNT_FILL = 4,
    CNT_DISCARD = 5,
    CNT_CORE_CYCLE = 6,
    CNT_ADMIN_ERROR = 7
  } counter_e;

  axil_req_t axil_request;
  axil_rsp_t axil_response;
  logic idle;
  logic [NUM_COUNTERS-1:0][COUNT_ADD_W-1:0] count_add;
  logic [IN_FLIGHT_W-1:0] in_flight_r;

  // messages between the front mux and the dispatcher's take, so that IDLE also covers the
  // allocator's and pre-trade's inner pipeline stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else if (i_front_take != i_pretrade_take) begin
      in_flight_r <= i_front_take ? in_flight_r + 1'b1 : in_flight_r - 1'b1;
    end
  end

  // the ingress busy flags rise in the cycle of a last beat or a link fall, so a STATUS read or a
  // CTRL write in that same cycle already finds IDLE clear
  assign idle = !(|i_ingress_busy) && i_seq_idle && i_dispatch_idle && (in_flight_r == '0)
      && !i_replay_valid;

  // counter increments
  always_comb begin
    count_add = '0;
    count_add[CNT_SEQUENCED] = COUNT_ADD_W'(i_seq_take);
    count_add[CNT_INGRESS_REJECT] = COUNT_ADD_W'(i_seq_take && i_seq_reject);
    count_add[CNT_PRETRADE_REJECT] = COUNT_ADD_W'(i_pretrade_reject);
    count_add[CNT_LATE] = COUNT_ADD_W'(i_seq_late);
    count_add[CNT_FILL] = COUNT_ADD_W'(i_fill && i_core_en);
    count_add[CNT_DISCARD] = COUNT_ADD_W'($countones(i_discard));
    count_add[CNT_CORE_CYCLE] = COUNT_ADD_W'(i_core_en);
    count_add[CNT_ADMIN_ERROR] = COUNT_ADD_W'(i_admin_error);
  end

  // register file
  assign axil_request = '{
          awvalid: i_axil_awvalid,
          awaddr: i_axil_awaddr,
          wvalid: i_axil_wvalid,
          wdata: i_axil_wdata,
          wstrb: i_axil_wstrb,
          bready: i_axil_bready,
          arvalid: i_axil_arvalid,
          araddr: i_axil_araddr,
          rready: i_axil_rready
      };

  assign o_axil_awready = axil_response.awready;
  assign o_axil_wready = axil_response.wready;
  assign o_axil_bvalid = axil_response.bvalid;
  assign o_axil_bresp = axil_response.bresp;
  assign o_axil_arready = axil_response.arready;
  assign o_axil_rvalid = axil_response.rvalid;
  assign o_axil_rdata = axil_response.rdata;
  assign o_axil_rresp = axil_response.rresp;

  lme_regs #(
      .ALLOC_MODE      (ALLOC_MODE),
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_COUNTERS    (NUM_COUNTERS),
      .COUNT_ADD_W     (COUNT_ADD_W)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (i_init_done),
      .i_axil              (axil_request),
      .o_axil              (axil_response),
      .o_hold_w            (o_hold_w),
      .o_rate_window       (o_rate_window),
      .o_rate_limit        (o_rate_limit),
      .o_home_wr_valid     (o_home_wr_valid),
      .o_home_wr_part      (o_home_wr_part),
      .o_home_wr_port      (o_home_wr_port),
      .o_admin_valid       (o_admin_valid),
      .i_admin_ready       (i_admin_ready),
      .i_admin_room        (i_admin_room),
      .o_admin_msg         (o_admin_msg),
      .o_tbl_rd_valid      (o_tbl_rd_valid),
      .o_tbl_rd_select     (o_tbl_rd_select),
      .o_tbl_rd_index      (o_tbl_rd_index),
      .i_tbl_rd_done       (i_tbl_rd_done),
      .i_tbl_rd_data       (i_tbl_rd_data),
      .o_hash_rd_valid     (o_hash_rd_valid),
      .o_hash_rd_instr     (o_hash_rd_instr),
      .i_hash_rd_done      (i_hash_rd_done),
      .i_hash_rd_value     (i_hash_rd_value),
      .i_hash_rd_epoch     (i_hash_rd_epoch),
      .o_replay            (o_replay),
      .i_idle              (idle),
      .i_replay_active     (i_replay_active),
      .i_replay_error      (i_replay_error),
      .i_replay_error_code (i_replay_error_code),
      .i_admin_error       (i_admin_error),
      .i_admin_error_reason(i_admin_error_reason),
      .i_admin_error_seq   (i_admin_error_seq),
      .i_count_add         (count_add),
      .o_irq               (o_irq)
  );

  // assertions
  if (NUM_COUNTERS != CNT_ADMIN_ERROR + 1) begin : g_counter_check
    $error("lme_host: NUM_COUNTERS must match the counters of the register map");
  end

  a_in_flight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pretrade_take && !i_front_take && in_flight_r == '0));

  a_in_flight_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_front_take && !i_pretrade_take && in_flight_r == '1));

endmodule
