module lme_regs_env
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS = 2,
    parameter int NUM_COUNTERS = 1,
    parameter int COUNT_ADD_W  = 1
) (
    input  logic i_clk,
    output logic o_assume_ok,
    output logic o_bad_answer,
    output logic o_bad_ready,
    output logic o_bad_refused,
    output logic o_bad_queued,
    output logic o_bad_hold,
    output logic o_bad_response,
    output logic o_bad_room,
    output logic o_bad_ctrl,
    output logic o_bad_table_load,
    output logic o_bad_table_request,
    output logic o_bad_table_entry,
    output logic o_bad_table_data,
    output logic o_bad_table_answer,
    output logic o_refused_answer,
    output logic o_queued_answer,
    output logic o_slowest_answer,
    output logic o_slowest_command,
    output logic o_slowest_table_live,
    output logic o_slowest_table_replay,
    output logic o_table_read_checked
);

  // second handshake to bvalid during replay, any write and a CMD write
  localparam int ANSWER_CYCLES = 5;
  localparam int CMD_ANSWER_CYCLES = 3;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 16'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CMD = 16'h118;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_INDEX = 16'h140;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_SELECT = 16'h144;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_DATA = 16'h148;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // free inputs, left undriven and made arbitrary in every cycle
  logic rst_n;
  logic init_done;
  axil_req_t axil;
  logic admin_ready;
  logic admin_room;
  logic tbl_rd_done;
  logic [TBL_DATA_W-1:0] tbl_rd_data;
  state_hash_t hash_rd_value;
  logic [HASH_EPOCH_W-1:0] hash_rd_epoch;
  logic idle;
  logic replay_active;
  logic replay_error;
  replay_error_e replay_error_code;
  logic admin_error;
  reason_e admin_error_reason;
  seq_t admin_error_seq;
  logic [NUM_COUNTERS-1:0][COUNT_ADD_W-1:0] count_add;

  axil_rsp_t axil_rsp;
  logic admin_valid;
  logic home_wr_valid;
  logic hash_rd_valid;
  logic hash_rd_done;
  logic replay;
  logic tbl_rd_valid;
  logic tbl_rd_select;
  logic [TBL_INDEX_W-1:0] tbl_rd_index;

  lme_regs #(
      .NUM_GATEWAYS(NUM_GATEWAYS),
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNT_ADD_W (COUNT_ADD_W)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_init_done         (init_done),
      .i_axil              (axil),
      .o_axil              (axil_rsp),
      .o_hold_w            (),
      .o_rate_window       (),
      .o_rate_limit        (),
      .o_home_wr_valid     (home_wr_valid),
      .o_home_wr_part      (),
      .o_home_wr_port      (),
      .o_admin_valid       (admin_valid),
      .i_admin_ready       (admin_ready),
      .i_admin_room        (admin_room),
      .o_admin_msg         (),
      .o_tbl_rd_valid      (tbl_rd_valid),
      .o_tbl_rd_select     (tbl_rd_select),
      .o_tbl_rd_index      (tbl_rd_index),
      .i_tbl_rd_done       (tbl_rd_done),
      .i_tbl_rd_data       (tbl_rd_data),
      .o_hash_rd_valid     (hash_rd_valid),
      .o_hash_rd_instr     (),
      .i_hash_rd_done      (hash_rd_done),
      .i_hash_rd_value     (hash_rd_value),
      .i_hash_rd_epoch     (hash_rd_epoch),
      .o_replay            (replay),
      .i_idle              (idle),
      .i_replay_active     (replay_active),
      .i_replay_error      (replay_error),
      .i_replay_error_code (replay_error_code),
      .i_admin_error       (admin_error),
      .i_admin_error_reason(admin_error_reason),
      .i_admin_error_seq   (admin_error_seq),
      .i_count_add         (count_add),
      .o_irq               ()
  );

  // previous cycle
  logic started_r = 1'b0;
  logic rst_n_r;
  logic init_done_r;
  axil_req_t axil_r;
  axil_rsp_t axil_rsp_r;
  logic replay_r;
  logic admin_valid_r;
  logic admin_ready_r;
  logic admin_room_r;
  logic [1:0] hash_rd_valid_r = '0;
  logic running;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= rst_n;
    init_done_r <= init_done;
    axil_r <= axil;
    axil_rsp_r <= axil_rsp;
    replay_r <= replay;
    admin_valid_r <= admin_valid;
    admin_ready_r <= admin_ready;
    admin_room_r <= admin_room;
    hash_rd_valid_r <= {hash_rd_valid_r[0], hash_rd_valid};
  end

  assign running = started_r && rst_n_r && rst_n;

  // hash readout answers two cycles after the request
  assign hash_rd_done = hash_rd_valid_r[1];

  // manager: valid held until ready, address and data stable while held
  logic aw_held_ok;
  logic w_held_ok;

  assign aw_held_ok = !(running && axil_r.awvalid && !axil_rsp_r.awready)
      || (axil.awvalid && axil.awaddr == axil_r.awaddr);
  assign w_held_ok = !(running && axil_r.wvalid && !axil_rsp_r.wready)
      || (axil.wvalid && axil.wdata == axil_r.wdata && axil.wstrb == axil_r.wstrb);

  // sequencer side
  // During replay the register file is the only source of the immediate queue, so a command
  // that finds room is taken at once, and the queue only fills by the commands it takes.
  logic ready_ok;
  logic grant_ok;
  logic room_ok;
  logic init_ok;

  assign ready_ok = !admin_ready || (admin_valid && admin_room);
  assign grant_ok = !(replay && admin_valid && admin_room) || admin_ready;
  assign room_ok = !(running && replay_r && admin_room_r && !admin_room)
      || (admin_valid_r && admin_ready_r);
  assign init_ok = !(running && init_done_r && !init_done);

  // Pre-trade's table read gives one done, one or two cycles after the request rises, and none
  // without a request. The done is tied to the request of the cycle before, because pre-trade
  // reads in that cycle.
  logic request_r;
  logic request_first_r;
  logic request_second_r;
  logic tbl_rd_done_r;
  logic table_ok;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      request_r <= 1'b0;
      request_first_r <= 1'b0;
      request_second_r <= 1'b0;
      tbl_rd_done_r <= 1'b0;
    end else begin
      request_r <= tbl_rd_valid;
      request_first_r <= tbl_rd_valid && !request_r;
      request_second_r <= tbl_rd_valid && request_first_r;
      tbl_rd_done_r <= tbl_rd_done;
    end
  end

  assign table_ok = !rst_n
      || ((!tbl_rd_done || request_first_r || (request_second_r && !tbl_rd_done_r))
      && (!(request_second_r && !tbl_rd_done_r) || tbl_rd_done));

  assign o_assume_ok = (started_r || !rst_n) && aw_held_ok && w_held_ok && ready_ok && grant_ok
      && room_ok && init_ok && table_ok;

  // write tracking
  logic aw_take;
  logic w_take;
  logic b_take;
  logic taken;
  logic admin_rise;
  logic aw_got_r;
  logic w_got_r;
  logic cmd_r;
  logic [2:0] wait_r;
  logic raised_r;
  logic queued_r;
  logic answered_r;
  logic fire;
  logic fire_r;
  logic fired_r;
  logic full_r;
  logic ctrl_r;
  logic ctrl_strobe_r;
  logic ctrl_data_r;
  logic replay_expected_r;
  logic table_r;
  logic select_r;
  logic [2:0] table_wait_r;
  logic request_rise;
  logic [1:0] requests_r;
  logic [1:0] loads_r;
  logic [TBL_INDEX_W-1:0] index_model_r;
  logic select_model_r;
  logic [AXIL_DATA_W-1:0] write_data_r;
  logic [AXIL_DATA_W/8-1:0] write_strobes_r;
  logic [TBL_DATA_W-1:0] load_data_r;
  logic loaded_r;

  assign aw_take = axil.awvalid && axil_rsp.awready;
  assign w_take = axil.wvalid && axil_rsp.wready;
  assign b_take = axil_rsp.bvalid && axil.bready;
  assign taken = aw_got_r && w_got_r;
  assign admin_rise = admin_valid && !(rst_n_r && admin_valid_r);
  assign request_rise = tbl_rd_valid && !request_r;

  // the fire cycle is the first cycle of a taken write
  assign fire = taken && !fired_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_got_r <= 1'b0;
      w_got_r <= 1'b0;
      wait_r <= '0;
      raised_r <= 1'b0;
      queued_r <= 1'b0;
      answered_r <= 1'b0;
      fire_r <= 1'b0;
      fired_r <= 1'b0;
      table_wait_r <= '0;
      requests_r <= '0;
      loads_r <= '0;
    end else begin
      if (aw_take) begin
        aw_got_r <= 1'b1;
        cmd_r <= {axil.awaddr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_CMD;
        ctrl_r <= {axil.awaddr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_CTRL;
        table_r <= {axil.awaddr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_TBL_INDEX;
        select_r <= {axil.awaddr[AXIL_ADDR_W-1:2], 2'b00} == ADDR_TBL_SELECT;
      end else if (b_take) begin
        aw_got_r <= 1'b0;
      end
      if (w_take) begin
        w_got_r <= 1'b1;
        ctrl_strobe_r <= axil.wstrb[0];
        ctrl_data_r <= axil.wdata[0];
        write_data_r <= axil.wdata;
        write_strobes_r <= axil.wstrb;
      end else if (b_take) begin
        w_got_r <= 1'b0;
      end
      fire_r <= fire;
      fired_r <= taken && !b_take;

      // what the fire cycle decides
      if (fire) begin
        full_r <= replay && !admin_room;
        replay_expected_r <= (ctrl_r && ctrl_strobe_r) ? ctrl_data_r && (replay || idle) : replay;
      end

      wait_r <= (taken && !axil_rsp.bvalid && replay && wait_r != '1) ? wait_r + 1'b1 : '0;
      raised_r <= taken && !b_take && (raised_r || admin_rise || home_wr_valid);
      queued_r <= taken && !b_take && (queued_r || (admin_valid && admin_ready));
      answered_r <= b_take;

      // requests and loads from the cycle after the fire cycle on
      table_wait_r <= (taken && !axil_rsp.bvalid && table_wait_r != '1) ? table_wait_r + 1'b1 : '0;
      if (fire) begin
        requests_r <= '0;
        loads_r <= '0;
      end else begin
        if (request_rise && requests_r != '1) begin
          requests_r <= requests_r + 1'b1;
        end
        if (tbl_rd_done && loads_r != '1) begin
          loads_r <= loads_r + 1'b1;
        end
      end
    end
  end

  // entry named by the TBL_INDEX and TBL_SELECT writes, merged by strobe as the register map
  // gives
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      index_model_r  <= '0;
      select_model_r <= 1'b0;
    end else if (fire && table_r) begin
      for (int b = 0; b < TBL_INDEX_W / 8; b++) begin
        if (write_strobes_r[b]) begin
          index_model_r[8*b+:8] <= write_data_r[8*b+:8];
        end
      end
    end else if (fire && select_r && write_strobes_r[0]) begin
      select_model_r <= write_data_r[0];
    end
  end

  // answer bound during replay
  assign o_bad_answer = rst_n && replay && taken && !axil_rsp.bvalid
      && 32'(wait_r) >= (cmd_r ? CMD_ANSWER_CYCLES : ANSWER_CYCLES) - 1;

  // awready and wready the cycle after the response
  assign o_bad_ready = rst_n && answered_r && !(axil_rsp.awready && axil_rsp.wready);

  // refused and queued commands
  assign o_bad_refused = rst_n && axil_rsp.bvalid && cmd_r && axil_rsp.bresp == RESP_SLVERR
      && (raised_r || admin_rise || home_wr_valid);
  assign o_bad_queued = rst_n && axil_rsp.bvalid && cmd_r && axil_rsp.bresp == RESP_OKAY
      && !queued_r;

  // SLVERR for a CMD write exactly when its fire cycle found CTRL.REPLAY set and no room
  assign o_bad_room = rst_n && axil_rsp.bvalid && cmd_r
      && ((axil_rsp.bresp == RESP_SLVERR) != full_r);

  // CTRL.REPLAY changes only by a CTRL write, which sets it only from IDLE and clears it at
  // any time
  assign o_bad_ctrl = (running && replay != replay_r && !fire_r)
      || (rst_n && axil_rsp.bvalid && replay != replay_expected_r);

  // response held, and only for a taken write
  assign o_bad_hold = running && axil_rsp_r.bvalid && !axil_r.bready
      && !(axil_rsp.bvalid && axil_rsp.bresp == axil_rsp_r.bresp);
  assign o_bad_response = rst_n && axil_rsp.bvalid && !taken;

  // table readout: a TBL_INDEX write has exactly one request and one done, both after its fire
  // cycle, and is answered after them with no request open; any other write has neither
  assign o_bad_table_load = rst_n && axil_rsp.bvalid
      && (table_r ? (requests_r != 2'd1 || loads_r != 2'd1) : (requests_r != '0 || loads_r != '0));
  assign o_bad_table_request = rst_n && ((tbl_rd_valid
      && !(taken && !fire && table_r && !axil_rsp.bvalid)) || (tbl_rd_done && !tbl_rd_valid));

  // the request names the written entry and holds it
  assign o_bad_table_entry = rst_n && tbl_rd_valid
      && (tbl_rd_index != index_model_r || tbl_rd_select != select_model_r);

  // A TBL_DATA read from the response of a TBL_INDEX write up to the next one's fire cycle
  // returns the data of the write's done. The data is free, so only its path is checked.
  logic ar_take;
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic [AXIL_ADDR_W-1:0] read_offset;
  logic [AXIL_DATA_W-1:0] read_word;
  logic read_check_r;
  logic [AXIL_DATA_W-1:0] read_expected_r;

  assign ar_take = axil.arvalid && axil_rsp.arready;
  assign read_addr = {axil.araddr[AXIL_ADDR_W-1:2], 2'b00};
  assign read_offset = read_addr - ADDR_TBL_DATA;

  always_comb begin
    read_word = '0;
    for (int w = 0; w < TBL_WORDS; w++) begin
      if (32'(read_offset) == 32'(4 * w)) begin
        read_word = load_data_r[32*w+:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      loaded_r <= 1'b0;
      read_check_r <= 1'b0;
    end else begin
      if (tbl_rd_done) begin
        load_data_r <= tbl_rd_data;
      end
      if (fire && table_r) begin
        loaded_r <= 1'b0;
      end else if (axil_rsp.bvalid && table_r) begin
        loaded_r <= 1'b1;
      end
      read_check_r <= ar_take && (loaded_r || (axil_rsp.bvalid && table_r))
          && read_addr >= ADDR_TBL_DATA && read_offset < AXIL_ADDR_W'(4 * TBL_WORDS);
      read_expected_r <= read_word;
    end
  end

  assign o_bad_table_data = rst_n && read_check_r
      && !(axil_rsp.rvalid && axil_rsp.rdata == read_expected_r);

  // TBL_INDEX answer bound, live and in replay
  assign o_bad_table_answer = rst_n && table_r && taken && !axil_rsp.bvalid
      && 32'(table_wait_r) >= ANSWER_CYCLES - 1;

  // answers during replay, so the proofs are not vacuous
  assign o_refused_answer = rst_n && replay && axil_rsp.bvalid && cmd_r
      && axil_rsp.bresp == RESP_SLVERR;
  assign o_queued_answer = rst_n && replay && axil_rsp.bvalid && cmd_r
      && axil_rsp.bresp == RESP_OKAY;
  assign o_slowest_answer = rst_n && replay && axil_rsp.bvalid
      && 32'(wait_r) == ANSWER_CYCLES - 1;
  assign o_slowest_command = rst_n && replay && axil_rsp.bvalid && cmd_r
      && 32'(wait_r) == CMD_ANSWER_CYCLES - 1;
  assign o_slowest_table_live = rst_n && !replay && axil_rsp.bvalid && table_r
      && 32'(table_wait_r) == ANSWER_CYCLES - 1;
  assign o_slowest_table_replay = rst_n && replay && axil_rsp.bvalid && table_r
      && 32'(table_wait_r) == ANSWER_CYCLES - 1;
  assign o_table_read_checked = rst_n && read_check_r && answered_r && table_r;

endmodule
