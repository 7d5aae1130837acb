module lme_pretrade
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int LADDER_TICKS     = 2048
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    output logic                        o_ready,
    input  alloc_msg_t                  i_msg,
    output logic                        o_valid,
    input  logic                        i_ready,
    output core_msg_t                   o_msg,
    input  logic                        i_tbl_rd_valid,
    input  logic                        i_tbl_rd_select,
    input  logic       [          15:0] i_tbl_rd_index,
    output logic                        o_tbl_rd_done,
    output logic       [TBL_DATA_W-1:0] o_tbl_rd_data,
    output logic                        o_reject,
    output logic                        o_admin_error,
    output reason_e                     o_admin_error_reason,
    output seq_t                        o_admin_error_seq,
    output logic                        o_init_done
);

  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int PART_IDX_W = $clog2(NUM_PARTICIPANTS);
  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int SWEEP_N = NUM_INSTRUMENTS > NUM_PARTICIPANTS ? NUM_INSTRUMENTS : NUM_PARTICIPANTS;
  localparam int SWEEP_W = $clog2(SWEEP_N + 1);
  localparam int INSTR_ENTRY_W = $bits(instr_entry_t);
  localparam int PART_ENTRY_W = $bits(part_entry_t);
  localparam int DIFF_W = PRICE_W + 1;

  // dividers: the lot divider sets the depth, the position divider finishes early
  localparam int DIV_STEP = 2;
  localparam int POS_DIVIDEND_W = QTY_W + LADDER_W;
  localparam int POS_LATENCY = (LADDER_W + DIV_STEP - 1) / DIV_STEP + 1;
  localparam int LOT_LATENCY = (QTY_W + DIV_STEP - 1) / DIV_STEP + 1;
  localparam int LAST = LOT_LATENCY - 1;
  localparam int PAYLOAD_DEPTH = 32;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // check pipeline entry
  typedef struct packed {
    reason_e early_reason;
    logic admin_error;
    reason_e admin_reason;
    logic order_check;
    logic limit_check;
    logic store_check;
    diff_t diff;
    logic out_ladder;
    logic tick_bad;
    logic band_bad;
    qty_t tick_size;
    logic [TICKS_W-1:0] band_ticks;
    pos_t ref_pos;
    pos_t base_index;
    phase_e phase;
    pos_t pos;
    pos_t cidx;
    logic [TICKS_W-1:0] protect_ticks;
    qty_t min_alloc;
    stp_mode_e stp_mode;
    port_t home;
    logic [POS_W:0] ref_shift;
  } check_t;

  // default table entries
  instr_entry_t instr_default;
  part_entry_t  part_default;

  always_comb begin
    instr_default = '0;
    instr_default.phase = PHASE_CLOSED;
    instr_default.tick_size = qty_t'(1);
    instr_default.lot_size = qty_t'(1);
    instr_default.ladder_base = -price_t'(LADDER_TICKS) >>> 1;
    instr_default.ref_pos = pos_t'(LADDER_TICKS / 2);
    part_default = '0;
    part_default.stp_mode = STP_CANCEL_NEWEST;
  end

  // init sweep
  logic init_done_r;
  logic [SWEEP_W-1:0] sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_r <= '0;
    end else if (!init_done_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (sweep_r == SWEEP_W'(SWEEP_N - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // pipeline advance, shared by every stage and both dividers
  logic advance;
  logic [LAST:0] check_valid_r;
  check_t check_r[LAST+1];

  assign advance = !check_valid_r[LAST] || i_ready;

  // stage 0: the message whose table entries are on the RAM outputs
  logic s0_valid_r;
  logic s0_admin;
  // the checks read only some fields of the message
  /* verilator lint_off UNUSEDSIGNAL */
  alloc_msg_t s0_msg_r;
  msg_t m;
  msg_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m = s0_msg_r.sm.msg;
  assign s0_admin = s0_valid_r && m.kind == KIND_ADMIN;

  // head message decode
  logic head_ref;
  logic head_instr_in_range;

  assign head = i_msg.sm.msg;
  assign head_ref = head.kind == KIND_ADMIN
      && (head.admin_op == ADMIN_INSTR_REF || head.admin_op == ADMIN_INSTR_TICK);
  assign head_instr_in_range = 32'(head.instrument) < NUM_INSTRUMENTS;

  // port use
  // a RAM read for the register file, for the REF/TICK unit or for a taken message, one per
  // cycle; an admin command in stage 0 writes in the cycle it leaves, so nothing reads then
  logic tbl_rd_busy_r;
  logic tbl_rd_go;
  logic ref_read_go;
  logic ref_read_r;
  logic ref_done;
  logic payload_ready;
  logic take;
  logic ports_free;
  logic ref_busy_r;

  assign ports_free = init_done_r && !(s0_valid_r && (!advance || s0_admin));
  assign tbl_rd_go = ports_free && i_tbl_rd_valid && !tbl_rd_busy_r;
  assign ref_read_go = ports_free && !tbl_rd_go && i_valid && head_ref && head_instr_in_range
      && !s0_valid_r && !ref_read_r && !ref_busy_r && !ref_done;

  always_comb begin
    o_ready = ports_free && !tbl_rd_go && advance && payload_ready;
    if (head_ref && head_instr_in_range && !ref_done) begin
      o_ready = 1'b0;
    end
  end

  assign take = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rd_busy_r <= 1'b0;
      ref_read_r <= 1'b0;
      ref_busy_r <= 1'b0;
    end else begin
      tbl_rd_busy_r <= tbl_rd_go;
      ref_read_r <= ref_read_go;
      if (ref_read_go) begin
        ref_busy_r <= 1'b1;
      end else if (take) begin
        ref_busy_r <= 1'b0;
      end
    end
  end

  // tables
  logic instr_en;
  logic instr_we;
  logic [INSTR_IDX_W-1:0] instr_addr;
  instr_entry_t instr_wdata;
  instr_entry_t instr_rdata;
  logic part_en;
  logic part_we;
  logic [PART_IDX_W-1:0] part_addr;
  part_entry_t part_wdata;
  part_entry_t part_rdata;

  logic [INSTR_IDX_W-1:0] head_instr_addr;
  logic [PART_IDX_W-1:0] head_part_addr;
  logic [INSTR_IDX_W-1:0] s0_instr_addr;
  logic [PART_IDX_W-1:0] s0_part_addr;
  logic [INSTR_IDX_W-1:0] tbl_instr_addr;
  logic [PART_IDX_W-1:0] tbl_part_addr;

  // out-of-range indexes read entry 0, whose data is then ignored
  assign head_instr_addr = head_instr_in_range ? INSTR_IDX_W'(head.instrument) : '0;
  assign head_part_addr = (32'(head.participant) < NUM_PARTICIPANTS)
      ? PART_IDX_W'(head.participant) : '0;
  assign s0_instr_addr = (32'(m.instrument) < NUM_INSTRUMENTS) ? INSTR_IDX_W'(m.instrument) : '0;
  assign s0_part_addr = (32'(m.participant) < NUM_PARTICIPANTS) ? PART_IDX_W'(m.participant) : '0;
  assign tbl_instr_addr = (32'(i_tbl_rd_index) < NUM_INSTRUMENTS)
      ? INSTR_IDX_W'(i_tbl_rd_index) : '0;
  assign tbl_part_addr = (32'(i_tbl_rd_index) < NUM_PARTICIPANTS)
      ? PART_IDX_W'(i_tbl_rd_index) : '0;

  logic write_instr;
  logic write_part;
  instr_entry_t instr_new;
  part_entry_t part_new;

  always_comb begin
    instr_en = 1'b0;
    instr_we = 1'b0;
    instr_addr = head_instr_addr;
    instr_wdata = instr_new;
    part_en = 1'b0;
    part_we = 1'b0;
    part_addr = head_part_addr;
    part_wdata = part_new;
    if (!init_done_r) begin
      instr_en = 32'(sweep_r) < NUM_INSTRUMENTS;
      instr_we = 1'b1;
      instr_addr = INSTR_IDX_W'(sweep_r);
      instr_wdata = instr_default;
      part_en = 32'(sweep_r) < NUM_PARTICIPANTS;
      part_we = 1'b1;
      part_addr = PART_IDX_W'(sweep_r);
      part_wdata = part_default;
    end else if (s0_admin && advance) begin
      instr_en = write_instr;
      instr_we = 1'b1;
      instr_addr = s0_instr_addr;
      part_en = write_part;
      part_we = 1'b1;
      part_addr = s0_part_addr;
    end else if (tbl_rd_go) begin
      instr_en = 1'b1;
      instr_addr = tbl_instr_addr;
      part_en = 1'b1;
      part_addr = tbl_part_addr;
    end else if (ref_read_go || take) begin
      instr_en = 1'b1;
      part_en  = 1'b1;
    end
  end

  lme_ram_sp #(
      .WIDTH(INSTR_ENTRY_W),
      .DEPTH(NUM_INSTRUMENTS)
  ) u_instr_table (
      .i_clk  (i_clk),
      .i_en   (instr_en),
      .i_we   (instr_we),
      .i_addr (instr_addr),
      .i_wdata(instr_wdata),
      .o_rdata(instr_rdata)
  );

  lme_ram_sp #(
      .WIDTH(PART_ENTRY_W),
      .DEPTH(NUM_PARTICIPANTS)
  ) u_part_table (
      .i_clk  (i_clk),
      .i_en   (part_en),
      .i_we   (part_we),
      .i_addr (part_addr),
      .i_wdata(part_wdata),
      .o_rdata(part_rdata)
  );

  // register file readout, one cycle after the read
  logic tbl_select_r;
  logic tbl_in_range_r;

  always_ff @(posedge i_clk) begin
    if (tbl_rd_go) begin
      tbl_select_r <= i_tbl_rd_select;
      tbl_in_range_r <= 32'(i_tbl_rd_index) < (i_tbl_rd_select ? NUM_PARTICIPANTS : NUM_INSTRUMENTS);
    end
  end

  always_comb begin
    o_tbl_rd_data = '0;
    if (tbl_in_range_r) begin
      if (tbl_select_r) begin
        o_tbl_rd_data[31:0] = {
          24'd0, part_rdata.home, 1'b0, part_rdata.stp_mode, part_rdata.enable
        };
      end else begin
        o_tbl_rd_data[31:0] = {28'd0, instr_rdata.phase, instr_rdata.enable};
        o_tbl_rd_data[63:32] = instr_rdata.tick_size;
        o_tbl_rd_data[95:64] = instr_rdata.lot_size;
        o_tbl_rd_data[159:96] = instr_rdata.ref_price;
        o_tbl_rd_data[191:160] = instr_rdata.band_ticks;
        o_tbl_rd_data[223:192] = instr_rdata.max_qty;
        o_tbl_rd_data[255:224] = instr_rdata.protect_ticks;
        o_tbl_rd_data[287:256] = instr_rdata.min_alloc;
      end
    end
  end

  assign o_tbl_rd_done = tbl_rd_busy_r;

  // REF and TICK arguments, worked out before the command is taken
  logic ref_error;
  reason_e ref_error_reason;
  instr_entry_t ref_entry;
  logic [POS_W:0] ref_shift;

  lme_pretrade_ref #(
      .LADDER_TICKS(LADDER_TICKS)
  ) u_ref (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (ref_read_r),
      .i_op          (head.admin_op),
      .i_entry       (instr_rdata),
      .i_price       (head.price),
      .i_arg_a       (head.qty),
      .i_arg_b       (head.handle),
      .i_clear       (take),
      .o_done        (ref_done),
      .o_error       (ref_error),
      .o_error_reason(ref_error_reason),
      .o_entry       (ref_entry),
      .o_shift       (ref_shift)
  );

  // stage 0 register
  logic s0_ref_error_r;
  reason_e s0_ref_reason_r;
  instr_entry_t s0_ref_entry_r;
  logic [POS_W:0] s0_ref_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else if (advance) begin
      s0_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s0_msg_r <= i_msg;
      s0_ref_error_r <= ref_error;
      s0_ref_reason_r <= ref_error_reason;
      s0_ref_entry_r <= ref_entry;
      s0_ref_shift_r <= ref_shift;
    end
  end

  // table stage: checks without division, admin commands
  instr_entry_t instr;
  part_entry_t part;
  logic instr_in_range;
  logic part_in_range;
  logic gateway;
  logic is_new;
  logic is_replace;
  logic is_cancel;
  logic limit_day;
  logic phase_ok;
  logic max_qty_bad;
  logic needs_instr;
  logic needs_part;
  logic transition_ok;
  check_t table_check;

  assign instr = instr_rdata;
  assign part = part_rdata;
  assign instr_in_range = 32'(m.instrument) < NUM_INSTRUMENTS;
  assign part_in_range = 32'(m.participant) < NUM_PARTICIPANTS;
  assign gateway = m.kind == KIND_GATEWAY && m.reason == RSN_NONE;
  assign is_new = gateway && m.msg_type == MSG_NEW;
  assign is_replace = gateway && m.msg_type == MSG_REPLACE;
  assign is_cancel = gateway && m.msg_type == MSG_CANCEL;
  assign limit_day = m.ord_type == ORD_LIMIT && m.tif == TIF_DAY;
  assign max_qty_bad = instr.max_qty != '0 && m.qty > instr.max_qty;

  // phase table
  always_comb begin
    phase_ok = 1'b1;
    if ((is_new && limit_day) || is_replace) begin
      phase_ok = instr.phase == PHASE_PRE_OPEN || instr.phase == PHASE_CONTINUOUS
          || instr.phase == PHASE_CLOSING;
    end else if (is_new) begin
      phase_ok = instr.phase == PHASE_CONTINUOUS;
    end else if (is_cancel) begin
      phase_ok = instr.phase != PHASE_CLOSED;
    end
  end

  // transition table
  always_comb begin
    case (instr.phase)
      PHASE_CLOSED:
      transition_ok = m.scope == 8'(PHASE_PRE_OPEN) || m.scope == 8'(PHASE_CONTINUOUS);
      PHASE_PRE_OPEN:
      transition_ok = m.scope == 8'(PHASE_CONTINUOUS) || m.scope == 8'(PHASE_CLOSED);
      PHASE_CONTINUOUS:
      transition_ok = m.scope == 8'(PHASE_HALTED) || m.scope == 8'(PHASE_CLOSING)
          || m.scope == 8'(PHASE_CLOSED);
      PHASE_HALTED:
      transition_ok = m.scope == 8'(PHASE_CONTINUOUS) || m.scope == 8'(PHASE_PRE_OPEN)
          || m.scope == 8'(PHASE_CLOSED);
      PHASE_CLOSING: transition_ok = m.scope == 8'(PHASE_CLOSED);
      default: transition_ok = 1'b0;
    endcase
  end

  always_comb begin
    case (m.admin_op)
      ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_LIMITS, ADMIN_INSTR_PROTECT,
          ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT:
      needs_instr = 1'b1;
      ADMIN_PART_CANCEL: needs_instr = m.scope == 8'(SCOPE_PART_INSTR);
      default: needs_instr = 1'b0;
    endcase
    needs_part = m.admin_op == ADMIN_PART_CONFIG || m.admin_op == ADMIN_PART_CANCEL;
  end

  always_comb begin
    table_check = '0;
    instr_new = instr;
    part_new = part;
    write_instr = 1'b0;
    write_part = 1'b0;

    table_check.early_reason = m.reason;
    table_check.tick_size = instr.tick_size;
    table_check.band_ticks = instr.band_ticks;
    table_check.ref_pos = instr.ref_pos;
    table_check.base_index = instr.base_index;
    table_check.phase = instr.phase;
    table_check.protect_ticks = instr.protect_ticks;
    table_check.min_alloc = instr.min_alloc;
    table_check.stp_mode = part.stp_mode;
    table_check.home = part.home;
    table_check.diff = diff_t'(m.price) - diff_t'(instr.ladder_base);

    // order checks in the specified order; LOT and the ladder checks follow later
    if (is_new && !instr.enable) begin
      table_check.early_reason = RSN_INSTR_DISABLED;
    end else if (is_new && !part.enable) begin
      table_check.early_reason = RSN_PART_DISABLED;
    end else if (!phase_ok) begin
      table_check.early_reason = RSN_PHASE;
    end else if ((is_new || is_replace) && max_qty_bad) begin
      table_check.early_reason = RSN_MAX_QTY;
    end
    table_check.order_check = is_new || is_replace;
    table_check.limit_check = (is_new || is_replace) && m.ord_type == ORD_LIMIT;
    table_check.store_check = is_new && !s0_msg_r.handle_valid;

    // admin commands
    if (m.kind == KIND_ADMIN) begin
      if (m.admin_op == ADMIN_NONE || m.admin_op > ADMIN_CHECKPOINT) begin
        table_check.admin_error  = 1'b1;
        table_check.admin_reason = RSN_FIELD;
      end else if (needs_instr && !instr_in_range) begin
        table_check.admin_error  = 1'b1;
        table_check.admin_reason = RSN_INSTRUMENT;
      end else if (needs_part && !part_in_range) begin
        table_check.admin_error  = 1'b1;
        table_check.admin_reason = RSN_PARTICIPANT;
      end else begin
        case (m.admin_op)
          ADMIN_INSTR_REF, ADMIN_INSTR_TICK: begin
            table_check.admin_error = s0_ref_error_r;
            table_check.admin_reason = s0_ref_reason_r;
            instr_new = s0_ref_entry_r;
            write_instr = !s0_ref_error_r;
            if (m.admin_op == ADMIN_INSTR_REF && !s0_ref_error_r) begin
              // the core gets the word move and the base index before it
              table_check.ref_shift = s0_ref_shift_r;
              table_check.pos = s0_ref_entry_r.ref_pos;
              table_check.cidx = instr.base_index;
            end
          end
          ADMIN_INSTR_LIMITS: begin
            instr_new.max_qty = m.qty;
            instr_new.band_ticks = m.handle;
            write_instr = 1'b1;
          end
          ADMIN_INSTR_PROTECT: begin
            instr_new.protect_ticks = m.qty;
            instr_new.min_alloc = m.handle;
            write_instr = 1'b1;
          end
          ADMIN_INSTR_PHASE: begin
            if (transition_ok) begin
              instr_new.phase = phase_e'(m.scope[2:0]);
              write_instr = 1'b1;
            end else begin
              table_check.admin_error  = 1'b1;
              table_check.admin_reason = RSN_PHASE;
            end
            // the core needs the phase before the change for the book work
            table_check.pos = pos_t'(instr.phase);
          end
          ADMIN_INSTR_ENABLE: begin
            instr_new.enable = m.scope[0];
            write_instr = 1'b1;
          end
          ADMIN_PART_CONFIG: begin
            part_new.enable = m.scope[0];
            part_new.stp_mode = stp_mode_e'(m.scope[2:1]);
            part_new.home = m.scope[7:4];
            write_part = 1'b1;
          end
          default: ;
        endcase
      end
      table_check.early_reason = table_check.admin_error ? RSN_ADMIN : RSN_NONE;
      table_check.order_check  = 1'b0;
      table_check.limit_check  = 1'b0;
      table_check.store_check  = 1'b0;
      if (write_instr) begin
        table_check.phase = instr_new.phase;
        table_check.protect_ticks = instr_new.protect_ticks;
        table_check.min_alloc = instr_new.min_alloc;
      end
      if (write_part) begin
        table_check.stp_mode = part_new.stp_mode;
        table_check.home = part_new.home;
      end
    end
  end

  // outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  qty_t lot_quotient;
  logic lot_tag;
  logic pos_tag;
  logic payload_empty;
  logic payload_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // lot divider, started from the table stage
  logic lot_valid;
  qty_t lot_remainder;
  logic lot_overflow;

  lme_div #(
      .DIVIDEND_W    (QTY_W),
      .DIVISOR_W     (QTY_W),
      .QUOTIENT_W    (QTY_W),
      .BITS_PER_STAGE(DIV_STEP),
      .TAG_W         (1)
  ) u_lot_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (advance),
      .i_valid    (s0_valid_r),
      .i_dividend (m.qty),
      .i_divisor  (instr.lot_size),
      .i_tag      (1'b0),
      .o_valid    (lot_valid),
      .o_quotient (lot_quotient),
      .o_remainder(lot_remainder),
      .o_overflow (lot_overflow),
      .o_tag      (lot_tag)
  );

  // ladder window, then the position divider
  logic out_ladder;
  logic [POS_DIVIDEND_W-1:0] pos_dividend;
  logic pos_valid;
  logic [LADDER_W-1:0] pos_quotient;
  qty_t pos_remainder;
  logic pos_overflow;

  assign out_ladder = check_r[0].diff[DIFF_W-1]
      || check_r[0].diff >= diff_t'({check_r[0].tick_size, {LADDER_W{1'b0}}});
  assign pos_dividend = out_ladder ? '0 : POS_DIVIDEND_W'(check_r[0].diff);

  lme_div #(
      .DIVIDEND_W    (POS_DIVIDEND_W),
      .DIVISOR_W     (QTY_W),
      .QUOTIENT_W    (LADDER_W),
      .BITS_PER_STAGE(DIV_STEP),
      .TAG_W         (1)
  ) u_pos_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (advance),
      .i_valid    (check_valid_r[0]),
      .i_dividend (pos_dividend),
      .i_divisor  (check_r[0].tick_size),
      .i_tag      (1'b0),
      .o_valid    (pos_valid),
      .o_quotient (pos_quotient),
      .o_remainder(pos_remainder),
      .o_overflow (pos_overflow),
      .o_tag      (pos_tag)
  );

  // position results
  check_t pos_check;
  logic [LADDER_W:0] pos_distance;
  logic [LADDER_W-1:0] pos_cidx;

  assign pos_cidx = LADDER_W'(check_r[POS_LATENCY].base_index) + pos_quotient;

  always_comb begin
    pos_check = check_r[POS_LATENCY];
    pos_distance = (pos_quotient >= LADDER_W'(pos_check.ref_pos))
        ? {1'b0, pos_quotient - LADDER_W'(pos_check.ref_pos)}
        : {1'b0, LADDER_W'(pos_check.ref_pos) - pos_quotient};
    if (pos_check.limit_check) begin
      pos_check.tick_bad = !pos_check.out_ladder && (pos_overflow || pos_remainder != '0);
      pos_check.band_bad = pos_check.band_ticks != '0
          && TICKS_W'(pos_distance) > pos_check.band_ticks;
      pos_check.pos = pos_t'(pos_quotient);
      pos_check.cidx = pos_t'(pos_cidx);
    end
  end

  // check pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else if (advance) begin
      check_valid_r <= {check_valid_r[LAST-1:0], s0_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      check_r[0] <= table_check;
      check_r[1] <= check_r[0];
      check_r[1].out_ladder <= out_ladder;
      for (int stage = 2; stage <= LAST; stage++) begin
        check_r[stage] <= (stage == POS_LATENCY + 1) ? pos_check : check_r[stage-1];
      end
    end
  end

  // message payload, held in a RAM ring while its checks run
  // one write at the take and one read a cycle keep pace with the pipeline, which a
  // single-port queue cannot; the read is issued only with room in the output queue
  localparam int RING_W = $clog2(PAYLOAD_DEPTH);
  localparam int OUT_DEPTH = 2;

  logic [RING_W-1:0] ring_write_r;
  logic [RING_W-1:0] ring_read_r;
  logic [RING_W:0] ring_count_r;
  logic ring_read;
  logic ring_pending_r;
  alloc_msg_t ring_rdata;
  logic out_queue_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_queue_count;
  logic payload_valid;
  logic payload_pop;
  alloc_msg_t payload;

  assign payload_pop = o_valid && i_ready;
  assign payload_ready = 32'(ring_count_r) < PAYLOAD_DEPTH;
  assign ring_read = ring_count_r != '0
      && (32'(out_queue_count) - 32'(payload_pop) + 32'(ring_pending_r)) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_write_r <= '0;
      ring_read_r <= '0;
      ring_count_r <= '0;
      ring_pending_r <= 1'b0;
    end else begin
      if (take) begin
        ring_write_r <= ring_write_r + 1'b1;
      end
      if (ring_read) begin
        ring_read_r <= ring_read_r + 1'b1;
      end
      ring_count_r   <= ring_count_r + (RING_W + 1)'(take) - (RING_W + 1)'(ring_read);
      ring_pending_r <= ring_read;
    end
  end

  lme_ram_1r1w #(
      .WIDTH($bits(alloc_msg_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payload_ring (
      .i_clk    (i_clk),
      .i_rd_en  (ring_read),
      .i_rd_addr(ring_read_r),
      .o_rd_data(ring_rdata),
      .i_wr_en  (take),
      .i_wr_addr(ring_write_r),
      .i_wr_data(i_msg)
  );

  lme_fifo #(
      .WIDTH($bits(alloc_msg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_payload_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ring_pending_r),
      .o_ready(out_queue_ready),
      .i_data (ring_rdata),
      .o_valid(payload_valid),
      .i_ready(payload_pop),
      .o_data (payload),
      .o_count(out_queue_count),
      .o_empty(payload_empty),
      .o_full (payload_full)
  );

  // output
  // the early fields of the last stage are dead by then
  /* verilator lint_off UNUSEDSIGNAL */
  check_t last;
  msg_t p;
  /* verilator lint_on UNUSEDSIGNAL */
  reason_e reason;
  logic lot_bad;

  assign last = check_r[LAST];
  assign lot_bad = last.order_check && (lot_overflow || lot_remainder != '0);

  always_comb begin
    if (last.early_reason != RSN_NONE) begin
      reason = last.early_reason;
    end else if (lot_bad) begin
      reason = RSN_LOT;
    end else if (last.limit_check && last.out_ladder) begin
      reason = RSN_LADDER;
    end else if (last.tick_bad) begin
      reason = RSN_TICK;
    end else if (last.band_bad) begin
      reason = RSN_BAND;
    end else if (last.store_check) begin
      reason = RSN_STORE_FULL;
    end else begin
      reason = RSN_NONE;
    end
  end

  assign p = payload.sm.msg;

  always_comb begin
    o_msg = '0;
    o_msg.kind = p.kind;
    o_msg.reason = reason;
    o_msg.seq = payload.sm.seq;
    o_msg.late = payload.sm.late;
    o_msg.port = p.port;
    o_msg.msg_type = p.msg_type;
    o_msg.side = p.side;
    o_msg.ord_type = p.ord_type;
    o_msg.tif = p.tif;
    o_msg.participant = p.participant;
    o_msg.instrument = p.instrument;
    o_msg.clord_id = p.clord_id;
    o_msg.price = p.price;
    o_msg.qty = p.qty;
    o_msg.handle_valid = payload.handle_valid;
    o_msg.handle = payload.handle_valid ? payload.handle : p.handle;
    o_msg.stp_group = p.stp_group;
    o_msg.scope = p.scope;
    o_msg.admin_op = p.admin_op;
    o_msg.timestamp = p.timestamp;
    o_msg.release_time = payload.sm.release_time;
    o_msg.replay_cycle = payload.replay_cycle;
    o_msg.phase = last.phase;
    o_msg.pos = last.pos;
    o_msg.cidx = last.cidx;
    o_msg.protect_ticks = last.protect_ticks;
    o_msg.min_alloc = last.min_alloc;
    o_msg.stp_mode = last.stp_mode;
    o_msg.home = last.home;
    o_msg.ref_shift = last.ref_shift;
  end

  assign o_valid = check_valid_r[LAST];
  assign o_reject = o_valid && i_ready && o_msg.kind == KIND_GATEWAY && reason != RSN_NONE;
  assign o_admin_error = o_valid && i_ready && last.admin_error;
  assign o_admin_error_reason = last.admin_reason;
  assign o_admin_error_seq = payload.sm.seq;
  assign o_init_done = init_done_r;

  // assertions
  a_payload_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> payload_valid);

  a_lot_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> lot_valid);

  a_pos_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid_r[POS_LATENCY] == pos_valid);

  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tbl_rd_go, ref_read_go, take, s0_admin && advance}
  ));

  a_take_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> init_done_r);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_msg
  ));

  a_in_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_msg
  ));

  a_payload_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pending_r |-> out_queue_ready);

  a_tbl_rd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_rd_done |-> !tbl_rd_go);

endmodule
