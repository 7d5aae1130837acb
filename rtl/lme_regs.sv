module lme_regs
  import lme_pkg::*;
#(
    parameter int ALLOC_MODE       = ALLOC_PRICE_TIME,
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int NUM_COUNTERS     = 8,
    parameter int COUNT_ADD_W      = 5
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_init_done,
    // axi4-lite
    // reads and writes are word-aligned, so the low address bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t                                           i_axil,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                                           o_axil,
    // settings
    output logic          [ HOLD_W_BITS-1:0]                    o_hold_w,
    output logic          [NUM_GATEWAYS-1:0][RATE_WINDOW_W-1:0] o_rate_window,
    output logic          [NUM_GATEWAYS-1:0][ RATE_LIMIT_W-1:0] o_rate_limit,
    output logic                                                o_home_wr_valid,
    output part_t                                               o_home_wr_part,
    output port_t                                               o_home_wr_port,
    // admin commands
    output logic                                                o_admin_valid,
    input  logic                                                i_admin_ready,
    input  logic                                                i_admin_room,
    output msg_t                                                o_admin_msg,
    // table readout
    output logic                                                o_tbl_rd_valid,
    output logic                                                o_tbl_rd_select,
    output logic          [ TBL_INDEX_W-1:0]                    o_tbl_rd_index,
    input  logic                                                i_tbl_rd_done,
    input  logic          [  TBL_DATA_W-1:0]                    i_tbl_rd_data,
    // state hash readout
    output logic                                                o_hash_rd_valid,
    output instr_t                                              o_hash_rd_instr,
    input  logic                                                i_hash_rd_done,
    input  state_hash_t                                         i_hash_rd_value,
    input  logic          [HASH_EPOCH_W-1:0]                    i_hash_rd_epoch,
    // control and status
    output logic                                                o_replay,
    input  logic                                                i_idle,
    input  logic                                                i_replay_active,
    input  logic                                                i_replay_error,
    input  replay_error_e                                       i_replay_error_code,
    input  logic                                                i_admin_error,
    input  reason_e                                             i_admin_error_reason,
    // ADMIN_ERROR keeps the low bits of the sequence number
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_t                                                i_admin_error_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_COUNTERS-1:0][  COUNT_ADD_W-1:0] i_count_add,
    output logic                                                o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h4C4D_4531;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [HOLD_W_BITS-1:0] HOLD_W_MAX = HOLD_W_BITS'(HOLD_W_MAX_NS);

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_BUILD = 16'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 16'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 16'h00C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HOLD_W = 16'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ADMIN_ERROR = 16'h01C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_RATE_BASE = 16'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CMD_ARG0 = 16'h100;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CMD = 16'h118;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_INDEX = 16'h140;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_SELECT = 16'h144;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBL_DATA = 16'h148;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HASH_INSTR = 16'h180;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HASH_LO = 16'h184;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HASH_HI = 16'h188;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HASH_EPOCH = 16'h18C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER = 16'h200;
  localparam int NUM_ARGS = 6;
  localparam int NUM_TBL_WORDS = TBL_WORDS;

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_CMD,
    WR_HASH,
    WR_TABLE,
    WR_RESP
  } wr_state_e;

  // write channel
  wr_state_e wr_state_r;
  logic aw_held_r;
  // the low address bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic w_held_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W/8-1:0] w_strb_r;
  logic wr_fire;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic wr_decode_ok;
  logic [1:0] bresp_r;
  logic aw_take;
  logic w_take;
  logic [AXIL_ADDR_W-1:0] take_addr;
  logic cmd_taken;
  logic cmd_refused;
  logic idle;

  // read channel
  logic rvalid_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic [AXIL_DATA_W-1:0] rd_value;
  logic rd_decode_ok;
  logic rd_fire;
  logic [AXIL_ADDR_W-1:0] rd_addr;

  // registers
  logic replay_r;
  logic [HOLD_W_BITS-1:0] hold_w_r;
  logic [1:0] irq_status_r;
  logic [1:0] irq_enable_r;
  logic [REASON_W-1:0] admin_error_reason_r;
  logic [ADMIN_ERROR_SEQ_W-1:0] admin_error_seq_r;
  logic [NUM_GATEWAYS-1:0][RATE_WINDOW_W-1:0] rate_window_r;
  logic [NUM_GATEWAYS-1:0][RATE_LIMIT_W-1:0] rate_limit_r;
  logic [NUM_ARGS-1:0][AXIL_DATA_W-1:0] arg_r;
  logic [TBL_INDEX_W-1:0] tbl_index_r;
  logic tbl_select_r;
  logic [TBL_DATA_W-1:0] tbl_data_r;
  logic replay_error_seen_r;
  instr_t hash_instr_r;
  logic hash_rd_valid_r;
  state_hash_t hash_value_r;
  logic [HASH_EPOCH_W-1:0] hash_epoch_r;

  // admin command
  logic admin_valid_r;
  msg_t admin_msg;
  // the home write takes only the home port of the scope
  /* verilator lint_off UNUSEDSIGNAL */
  part_config_t part_config;
  /* verilator lint_on UNUSEDSIGNAL */
  logic home_wr_valid_r;

  // counters
  logic [NUM_COUNTERS-1:0][63:0] counter_r;
  logic [AXIL_DATA_W-1:0] counter_hi_latch_r;

  function automatic logic [31:0] merge_strobes(logic [31:0] old_value, logic [31:0] new_value,
                                                logic [3:0] strobes);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobes[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic is_rate_addr(logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_RATE_BASE) && (addr < ADDR_RATE_BASE + AXIL_ADDR_W'(8 * NUM_GATEWAYS));
  endfunction

  function automatic logic is_arg_addr(logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_CMD_ARG0) && (addr < ADDR_CMD_ARG0 + AXIL_ADDR_W'(4 * NUM_ARGS));
  endfunction

  function automatic logic is_tbl_data_addr(logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_TBL_DATA) && (addr < ADDR_TBL_DATA + AXIL_ADDR_W'(4 * NUM_TBL_WORDS));
  endfunction

  function automatic logic is_counter_addr(logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_COUNTER) && (addr < ADDR_COUNTER + AXIL_ADDR_W'(8 * NUM_COUNTERS));
  endfunction

  // write address and data are taken separately, one write outstanding
  assign o_axil.awready = i_init_done && (wr_state_r == WR_IDLE) && !aw_held_r;
  assign o_axil.wready  = i_init_done && (wr_state_r == WR_IDLE) && !w_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      if (i_axil.awvalid && o_axil.awready) begin
        aw_held_r <= 1'b1;
      end else if (wr_fire) begin
        aw_held_r <= 1'b0;
      end
      if (i_axil.wvalid && o_axil.wready) begin
        w_held_r <= 1'b1;
      end else if (wr_fire) begin
        w_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil.awvalid && o_axil.awready) begin
      aw_addr_r <= i_axil.awaddr;
    end
    if (i_axil.wvalid && o_axil.wready) begin
      w_data_r <= i_axil.wdata;
      w_strb_r <= i_axil.wstrb;
    end
  end

  assign wr_fire = (wr_state_r == WR_IDLE) && aw_held_r && w_held_r;
  assign wr_addr = {aw_addr_r[AXIL_ADDR_W-1:2], 2'b00};

  // a CMD write clears IDLE in the cycle that completes its address and data handshakes and
  // in its fire cycle; from then on the sequencer's idle flag covers a queued command
  assign aw_take = i_axil.awvalid && o_axil.awready;
  assign w_take = i_axil.wvalid && o_axil.wready;
  assign take_addr = aw_take ? {i_axil.awaddr[AXIL_ADDR_W-1:2], 2'b00} : wr_addr;
  assign cmd_taken = (aw_take || w_take) && (aw_take || aw_held_r) && (w_take || w_held_r)
      && (take_addr == ADDR_CMD);
  assign idle = i_idle && !cmd_taken && !(wr_fire && wr_addr == ADDR_CMD);

  // nothing leaves the immediate queue during replay, so a command that finds it full is
  // refused at once, and the bus stays free for the CTRL write that ends the replay
  assign cmd_refused = replay_r && !i_admin_room;

  assign wr_decode_ok = (wr_addr == ADDR_ID) || (wr_addr == ADDR_BUILD) || (wr_addr == ADDR_CTRL)
      || (wr_addr == ADDR_STATUS) || (wr_addr == ADDR_HOLD_W) || (wr_addr == ADDR_IRQ_STATUS)
      || (wr_addr == ADDR_IRQ_ENABLE) || (wr_addr == ADDR_ADMIN_ERROR) || (wr_addr == ADDR_CMD)
      || (wr_addr == ADDR_TBL_INDEX) || (wr_addr == ADDR_TBL_SELECT) || (wr_addr == ADDR_HASH_INSTR)
      || (wr_addr == ADDR_HASH_LO) || (wr_addr == ADDR_HASH_HI) || (wr_addr == ADDR_HASH_EPOCH)
      || is_rate_addr(
      wr_addr
  ) || is_arg_addr(
      wr_addr
  ) || is_tbl_data_addr(
      wr_addr
  ) || is_counter_addr(
      wr_addr
  );

  // write sequencing: a queued command holds its response until the sequencer takes it, a
  // HASH_INSTR write until the hash registers are loaded and a TBL_INDEX write until TBL_DATA is
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      bresp_r    <= RESP_OKAY;
    end else begin
      case (wr_state_r)
        WR_IDLE: begin
          if (wr_fire) begin
            bresp_r <= (wr_decode_ok && !(wr_addr == ADDR_CMD && cmd_refused)) ? RESP_OKAY
                : RESP_SLVERR;
            wr_state_r <= (wr_addr == ADDR_CMD && !cmd_refused) ? WR_CMD
                : (wr_addr == ADDR_HASH_INSTR) ? WR_HASH
                : (wr_addr == ADDR_TBL_INDEX) ? WR_TABLE : WR_RESP;
          end
        end
        WR_HASH: begin
          if (i_hash_rd_done) begin
            wr_state_r <= WR_RESP;
          end
        end
        WR_TABLE: begin
          if (i_tbl_rd_done) begin
            wr_state_r <= WR_RESP;
          end
        end
        WR_CMD: begin
          if (admin_valid_r && i_admin_ready) begin
            wr_state_r <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (i_axil.bready) begin
            wr_state_r <= WR_IDLE;
          end
        end
        default: wr_state_r <= WR_IDLE;
      endcase
    end
  end

  assign o_axil.bvalid = (wr_state_r == WR_RESP);
  assign o_axil.bresp  = bresp_r;

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r      <= 1'b0;
      hold_w_r      <= '0;
      irq_enable_r  <= '0;
      rate_window_r <= '0;
      rate_limit_r  <= '0;
      arg_r         <= '0;
      tbl_index_r   <= '0;
      tbl_select_r  <= 1'b0;
      hash_instr_r  <= '0;
    end else if (wr_fire) begin
      // only setting REPLAY waits for IDLE; clearing it is how a stopped replay is left
      if (wr_addr == ADDR_CTRL && w_strb_r[0] && (idle || !w_data_r[0])) begin
        replay_r <= w_data_r[0];
      end
      if (wr_addr == ADDR_HOLD_W) begin
        logic [31:0] merged;
        merged = merge_strobes(AXIL_DATA_W'(hold_w_r), w_data_r, w_strb_r);
        hold_w_r <= (merged > AXIL_DATA_W'(HOLD_W_MAX)) ? HOLD_W_MAX : merged[HOLD_W_BITS-1:0];
      end
      if (wr_addr == ADDR_IRQ_ENABLE && w_strb_r[0]) begin
        irq_enable_r <= w_data_r[1:0];
      end
      for (int p = 0; p < NUM_GATEWAYS; p++) begin
        if (wr_addr == ADDR_RATE_BASE + AXIL_ADDR_W'(8 * p)) begin
          rate_window_r[p] <= merge_strobes(rate_window_r[p], w_data_r, w_strb_r);
        end
        if (wr_addr == ADDR_RATE_BASE + AXIL_ADDR_W'(8 * p + 4)) begin
          rate_limit_r[p] <=
              RATE_LIMIT_W'(merge_strobes(AXIL_DATA_W'(rate_limit_r[p]), w_data_r, w_strb_r));
        end
      end
      for (int a = 0; a < NUM_ARGS; a++) begin
        if (wr_addr == ADDR_CMD_ARG0 + AXIL_ADDR_W'(4 * a)) begin
          arg_r[a] <= merge_strobes(arg_r[a], w_data_r, w_strb_r);
        end
      end
      if (wr_addr == ADDR_TBL_INDEX) begin
        tbl_index_r <= TBL_INDEX_W'(merge_strobes(AXIL_DATA_W'(tbl_index_r), w_data_r, w_strb_r));
      end
      if (wr_addr == ADDR_TBL_SELECT && w_strb_r[0]) begin
        tbl_select_r <= w_data_r[0];
      end
      if (wr_addr == ADDR_HASH_INSTR) begin
        hash_instr_r <= INSTR_W'(merge_strobes(AXIL_DATA_W'(hash_instr_r), w_data_r, w_strb_r));
      end
    end
  end

  // admin command out
  always_comb begin
    admin_msg             = '0;
    admin_msg.kind        = KIND_ADMIN;
    admin_msg.reason      = RSN_NONE;
    admin_msg.msg_type    = MSG_NONE;
    admin_msg.admin_op    = admin_op_e'(w_data_r[7:0]);
    admin_msg.instrument  = arg_r[0][15:0];
    admin_msg.participant = arg_r[0][31:16];
    admin_msg.price       = {arg_r[2], arg_r[1]};
    admin_msg.qty         = arg_r[3];
    admin_msg.handle      = arg_r[4];
    admin_msg.scope       = arg_r[5][7:0];
  end

  assign part_config = part_config_t'(admin_msg.scope);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admin_valid_r   <= 1'b0;
      home_wr_valid_r <= 1'b0;
    end else begin
      home_wr_valid_r <= 1'b0;
      if (wr_fire && wr_addr == ADDR_CMD && !cmd_refused) begin
        admin_valid_r <= 1'b1;
        home_wr_valid_r <= (w_data_r[7:0] == 8'(ADMIN_PART_CONFIG))
            && (32'(arg_r[0][31:16]) < 32'(NUM_PARTICIPANTS));
      end else if (admin_valid_r && i_admin_ready) begin
        admin_valid_r <= 1'b0;
      end
    end
  end

  assign o_admin_valid   = admin_valid_r;
  assign o_admin_msg     = admin_msg;
  assign o_home_wr_valid = home_wr_valid_r;
  assign o_home_wr_part  = arg_r[0][31:16];
  assign o_home_wr_port  = part_config.home;

  // table readout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_data_r <= '0;
    end else if (i_tbl_rd_done) begin
      tbl_data_r <= i_tbl_rd_data;
    end
  end

  assign o_tbl_rd_valid  = wr_state_r == WR_TABLE;
  assign o_tbl_rd_select = tbl_select_r;
  assign o_tbl_rd_index  = tbl_index_r;

  // state hash readout, one request a HASH_INSTR write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_rd_valid_r <= 1'b0;
    end else begin
      hash_rd_valid_r <= wr_fire && wr_addr == ADDR_HASH_INSTR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_value_r <= '0;
      hash_epoch_r <= '0;
    end else if (wr_state_r == WR_HASH && i_hash_rd_done) begin
      hash_value_r <= i_hash_rd_value;
      hash_epoch_r <= i_hash_rd_epoch;
    end
  end

  assign o_hash_rd_valid = hash_rd_valid_r;
  assign o_hash_rd_instr = hash_instr_r;

  // status and interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r         <= '0;
      admin_error_reason_r <= '0;
      admin_error_seq_r    <= '0;
      replay_error_seen_r  <= 1'b0;
    end else begin
      replay_error_seen_r <= i_replay_error;
      if (wr_fire && wr_addr == ADDR_IRQ_STATUS && w_strb_r[0]) begin
        irq_status_r <= irq_status_r & ~w_data_r[1:0];
      end
      if (i_replay_error && !replay_error_seen_r) begin
        irq_status_r[0] <= 1'b1;
      end
      if (i_admin_error) begin
        irq_status_r[1]      <= 1'b1;
        admin_error_reason_r <= i_admin_error_reason;
        admin_error_seq_r    <= i_admin_error_seq[ADMIN_ERROR_SEQ_W-1:0];
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        counter_r[c] <= counter_r[c] + 64'(i_count_add[c]);
      end
    end
  end

  // reads
  assign o_axil.arready = i_init_done && !rvalid_r;
  assign rd_fire = i_axil.arvalid && o_axil.arready;
  assign rd_addr = {i_axil.araddr[AXIL_ADDR_W-1:2], 2'b00};

  always_comb begin
    rd_value     = '0;
    rd_decode_ok = 1'b1;
    if (rd_addr == ADDR_ID) begin
      rd_value = ID_VALUE;
    end else if (rd_addr == ADDR_BUILD) begin
      rd_value = {16'(NUM_INSTRUMENTS - 1), 8'b0, 4'(NUM_GATEWAYS - 1), 3'b0, 1'(ALLOC_MODE)};
    end else if (rd_addr == ADDR_CTRL) begin
      rd_value = {31'b0, replay_r};
    end else if (rd_addr == ADDR_STATUS) begin
      rd_value = {
        15'b0,
        admin_valid_r,
        i_replay_error_code,
        4'b0,
        i_replay_error,
        i_replay_active,
        idle,
        i_init_done
      };
    end else if (rd_addr == ADDR_HOLD_W) begin
      rd_value = AXIL_DATA_W'(hold_w_r);
    end else if (rd_addr == ADDR_IRQ_STATUS) begin
      rd_value = {30'b0, irq_status_r};
    end else if (rd_addr == ADDR_IRQ_ENABLE) begin
      rd_value = {30'b0, irq_enable_r};
    end else if (rd_addr == ADDR_ADMIN_ERROR) begin
      rd_value = {admin_error_seq_r, admin_error_reason_r};
    end else if (is_rate_addr(rd_addr)) begin
      rd_value = rd_addr[2] ? AXIL_DATA_W'(rate_limit_r[(rd_addr-ADDR_RATE_BASE)>>3])
                            : rate_window_r[(rd_addr-ADDR_RATE_BASE)>>3];
    end else if (is_arg_addr(rd_addr)) begin
      rd_value = arg_r[(rd_addr-ADDR_CMD_ARG0)>>2];
    end else if (rd_addr == ADDR_CMD) begin
      rd_value = '0;
    end else if (rd_addr == ADDR_TBL_INDEX) begin
      rd_value = AXIL_DATA_W'(tbl_index_r);
    end else if (rd_addr == ADDR_TBL_SELECT) begin
      rd_value = {31'b0, tbl_select_r};
    end else if (rd_addr == ADDR_HASH_INSTR) begin
      rd_value = AXIL_DATA_W'(hash_instr_r);
    end else if (rd_addr == ADDR_HASH_LO) begin
      rd_value = hash_value_r[31:0];
    end else if (rd_addr == ADDR_HASH_HI) begin
      rd_value = hash_value_r[63:32];
    end else if (rd_addr == ADDR_HASH_EPOCH) begin
      rd_value = hash_epoch_r;
    end else if (is_tbl_data_addr(rd_addr)) begin
      rd_value = tbl_data_r[32*((rd_addr-ADDR_TBL_DATA)>>2)+:32];
    end else if (is_counter_addr(rd_addr)) begin
      rd_value = rd_addr[2] ? counter_hi_latch_r : counter_r[(rd_addr-ADDR_COUNTER)>>3][31:0];
    end else begin
      rd_decode_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r           <= 1'b0;
      rdata_r            <= '0;
      rresp_r            <= RESP_OKAY;
      counter_hi_latch_r <= '0;
    end else begin
      if (rd_fire) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rd_value;
        rresp_r  <= rd_decode_ok ? RESP_OKAY : RESP_SLVERR;
        if (is_counter_addr(rd_addr) && !rd_addr[2]) begin
          counter_hi_latch_r <= counter_r[(rd_addr-ADDR_COUNTER)>>3][63:32];
        end
      end else if (rvalid_r && i_axil.rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_axil.rvalid = rvalid_r;
  assign o_axil.rdata  = rdata_r;
  assign o_axil.rresp  = rresp_r;
  assign o_hold_w      = hold_w_r;
  assign o_rate_window = rate_window_r;
  assign o_rate_limit  = rate_limit_r;
  assign o_replay      = replay_r;

  // assertions
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil.bvalid && !i_axil.bready |=> o_axil.bvalid && $stable(
      o_axil.bresp
  ));

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil.rvalid && !i_axil.rready |=> o_axil.rvalid && $stable(
      o_axil.rdata
  ));

  a_admin_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_admin_valid && !i_admin_ready |=> o_admin_valid && $stable(
      o_admin_msg
  ));

  a_hash_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hash_rd_valid |-> wr_state_r == WR_HASH ##2 i_hash_rd_done);

  a_table_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_tbl_rd_valid
  ) |-> ##[1:2] i_tbl_rd_done);

  a_table_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_rd_done |-> o_tbl_rd_valid);

  // one request and one load per TBL_INDEX write, answered after the load
  a_table_request_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_tbl_rd_valid
  ) |-> $past(
      wr_fire && wr_addr == ADDR_TBL_INDEX
  ));

  a_table_load_before_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_TBL_INDEX |=>
      (o_tbl_rd_valid && !o_axil.bvalid) until_with i_tbl_rd_done);

  a_table_answer_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tbl_rd_valid && i_tbl_rd_done |=> o_axil.bvalid && !o_tbl_rd_valid);

  a_table_request_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_TBL_INDEX |=> o_tbl_rd_index == TBL_INDEX_W'(merge_strobes(
      AXIL_DATA_W'($past(tbl_index_r)), $past(w_data_r), $past(w_strb_r)
  )) && o_tbl_rd_select == $past(
      tbl_select_r
  ));

  a_table_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tbl_rd_valid && !i_tbl_rd_done |=> $stable(
      o_tbl_rd_index
  ) && $stable(
      o_tbl_rd_select
  ));

  // TBL_DATA holds the entry of the last load
  a_table_data_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_rd_done |=> tbl_data_r == $past(
      i_tbl_rd_data
  ));

  a_table_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tbl_rd_done |=> $stable(tbl_data_r));

  // TBL_INDEX answer bound, live and in replay, counted from the second handshake
  a_table_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_take || w_take) && (aw_take || aw_held_r) && (w_take || w_held_r)
      && take_addr == ADDR_TBL_INDEX |-> ##[1:5] o_axil.bvalid);

  a_replay_command_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_state_r == WR_CMD && replay_r |-> i_admin_ready);

  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !o_axil.awready && !o_axil.wready && !o_axil.arready);

  // answer bounds during replay, counted from the second handshake
  a_replay_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_r && (aw_take || w_take) && (aw_take || aw_held_r) && (w_take || w_held_r)
      |-> ##[1:5] o_axil.bvalid);

  a_replay_command_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_r && cmd_taken |-> ##[1:3] o_axil.bvalid);

  a_ready_after_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil.bvalid && i_axil.bready |=> o_axil.awready && o_axil.wready);

  // responses only for taken writes
  a_response_after_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_rst_n
  ) || $past(
      o_axil.bvalid && i_axil.bready
  ) |-> !o_axil.bvalid until aw_take);

  a_response_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_rst_n
  ) || $past(
      o_axil.bvalid && i_axil.bready
  ) |-> !o_axil.bvalid until w_take);

  // CMD writes
  a_refused_command_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_addr == ADDR_CMD && (wr_fire || wr_state_r != WR_IDLE) && (o_admin_valid || o_home_wr_valid)
      |-> !o_axil.bvalid until (o_axil.bvalid && o_axil.bresp == RESP_OKAY));

  a_queued_command_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CMD |->
      !(o_axil.bvalid && o_axil.bresp == RESP_OKAY) until ((o_admin_valid && i_admin_ready
      && !o_axil.bvalid) || (o_axil.bvalid && o_axil.bresp == RESP_SLVERR)));

  // a CMD write is refused exactly when its fire cycle finds CTRL.REPLAY set and no room
  a_command_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CMD && replay_r && !i_admin_room |=>
      !o_axil.bvalid until (o_axil.bvalid && o_axil.bresp == RESP_SLVERR));

  a_command_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CMD && !(replay_r && !i_admin_room) |=>
      !o_axil.bvalid until (o_axil.bvalid && o_axil.bresp == RESP_OKAY));

  // CTRL.REPLAY
  a_replay_by_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_fire && wr_addr == ADDR_CTRL && w_strb_r[0]) |=> $stable(
      replay_r
  ));

  a_replay_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CTRL && w_strb_r[0] && w_data_r[0] && (replay_r || i_idle)
      |=> replay_r);

  a_replay_set_from_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CTRL && !replay_r && !i_idle |=> !replay_r);

  a_replay_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire && wr_addr == ADDR_CTRL && w_strb_r[0] && !w_data_r[0] |=> !replay_r);

endmodule
