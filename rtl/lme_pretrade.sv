module lme_pretrade
  import lme_pkg::*;
  import lme_crc64_pkg::*;
#(
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int LADDER_TICKS     = 2048
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    output logic                         o_ready,
    input  alloc_msg_t                   i_msg,
    output logic                         o_valid,
    input  logic                         i_ready,
    output core_msg_t                    o_msg,
    input  logic                         i_tbl_rd_valid,
    input  logic                         i_tbl_rd_select,
    input  logic       [TBL_INDEX_W-1:0] i_tbl_rd_index,
    output logic                         o_tbl_rd_done,
    output logic       [ TBL_DATA_W-1:0] o_tbl_rd_data,
    output logic                         o_reject,
    output logic                         o_admin_error,
    output reason_e                      o_admin_error_reason,
    output seq_t                         o_admin_error_seq,
    output logic                         o_init_done
);

  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int PART_IDX_W = $clog2(NUM_PARTICIPANTS);
  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int DIFF_W = PRICE_W + 1;

  // dividers: the lot and display dividers set the depth, the position divider finishes early
  localparam int DIV_STEP = 2;
  localparam int POS_DIVIDEND_W = QTY_W + LADDER_W;
  localparam int POS_LATENCY = (LADDER_W + DIV_STEP - 1) / DIV_STEP + 1;
  localparam int LOT_LATENCY = (QTY_W + DIV_STEP - 1) / DIV_STEP + 1;
  localparam int LAST = LOT_LATENCY - 1;
  localparam int PAYLOAD_DEPTH = 32;
  // crc of the all-zero image, whose last price pre-trade always leaves zero
  localparam state_hash_t ZERO_CRC = crc64_of_zero(INSTR_IMAGE_W);

  typedef logic signed [DIFF_W-1:0] diff_t;

  // check pipeline entry
  typedef struct packed {
    reason_e early_reason;
    logic admin_error;
    reason_e admin_reason;
    logic order_check;
    logic limit_check;
    logic trigger_check;
    logic store_check;
    diff_t diff;
    logic out_ladder;
    logic trigger_out_ladder;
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
    state_hash_t hash_delta;
    logic call_market;
    price_t call_price;
  } check_t;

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
  msg_t s0_message;
  msg_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s0_message = s0_msg_r.sm.msg;
  assign s0_admin   = s0_valid_r && s0_message.kind == KIND_ADMIN;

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
  // A register file read goes ahead of a stage 0 that cannot advance, which then reads its own
  // entries again in the next cycle and holds until they are back on the RAM outputs. The
  // readout therefore never waits for the pipeline to move.
  logic tbl_rd_busy_r;
  logic s0_reread_r;
  logic s0_pass;
  logic tbl_rd_go;
  logic ref_read_go;
  logic ref_read_r;
  logic ref_done;
  logic payload_ready;
  logic take;
  logic ports_free;
  logic ref_busy_r;
  logic init_done;
  logic head_read;
  logic admin_write;

  assign ports_free = init_done && !s0_reread_r && !(s0_valid_r && (!advance || s0_admin));
  assign tbl_rd_go = init_done && i_tbl_rd_valid && !tbl_rd_busy_r && !admin_write;
  assign ref_read_go = ports_free && !tbl_rd_go && i_valid && head_ref && head_instr_in_range
      && !s0_valid_r && !ref_read_r && !ref_busy_r && !ref_done;

  always_comb begin
    o_ready = ports_free && !tbl_rd_go && advance && payload_ready;
    if (head_ref && head_instr_in_range && !ref_done) begin
      o_ready = 1'b0;
    end
  end

  assign take = i_valid && o_ready;
  assign head_read = ref_read_go || take;
  assign admin_write = s0_admin && advance && !s0_reread_r;
  assign s0_pass = s0_valid_r && !s0_reread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rd_busy_r <= 1'b0;
      s0_reread_r <= 1'b0;
      ref_read_r <= 1'b0;
      ref_busy_r <= 1'b0;
    end else begin
      tbl_rd_busy_r <= tbl_rd_go;
      s0_reread_r <= tbl_rd_go && s0_valid_r && !advance;
      ref_read_r <= ref_read_go;
      if (ref_read_go) begin
        ref_busy_r <= 1'b1;
      end else if (take) begin
        ref_busy_r <= 1'b0;
      end
    end
  end

  // tables
  instr_entry_t instr_rdata;
  part_entry_t part_rdata;
  logic [INSTR_IDX_W-1:0] head_instr_addr;
  logic [PART_IDX_W-1:0] head_part_addr;
  logic write_instr;
  logic write_part;
  instr_entry_t instr_new;
  part_entry_t part_new;

  // out-of-range indexes read entry 0, whose data is then ignored
  assign head_instr_addr = head_instr_in_range ? INSTR_IDX_W'(head.instrument) : '0;
  assign head_part_addr = (32'(head.participant) < NUM_PARTICIPANTS)
      ? PART_IDX_W'(head.participant) : '0;

  lme_pretrade_access #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .LADDER_TICKS    (LADDER_TICKS)
  ) u_access (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (init_done),
      .i_head_read        (head_read),
      .i_head_instr_addr  (head_instr_addr),
      .i_head_part_addr   (head_part_addr),
      .i_admin_write      (admin_write),
      .i_stage_instrument (s0_message.instrument),
      .i_stage_participant(s0_message.participant),
      .i_write_instr      (write_instr),
      .i_instr_new        (instr_new),
      .i_write_part       (write_part),
      .i_part_new         (part_new),
      .i_tbl_rd_go        (tbl_rd_go),
      .i_reread           (s0_reread_r),
      .i_tbl_rd_select    (i_tbl_rd_select),
      .i_tbl_rd_index     (i_tbl_rd_index),
      .o_tbl_rd_data      (o_tbl_rd_data),
      .o_instr            (instr_rdata),
      .o_part             (part_rdata)
  );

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
      s0_valid_r <= take || s0_reread_r;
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
  check_t table_check;
  image_t image_before;
  image_t image_after;
  image_t image_diff;
  reason_e table_early_reason;
  logic table_admin_error;
  reason_e table_admin_reason;
  logic table_order_check;
  logic table_limit_check;
  logic table_trigger_check;
  logic table_store_check;
  logic [POS_W:0] table_ref_shift;
  pos_t table_pos;
  pos_t table_cidx;
  logic table_call_market;
  logic [LADDER_W+QTY_W-1:0] call_product;

  assign instr = instr_rdata;
  assign part  = part_rdata;

  lme_pretrade_table #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .LADDER_TICKS    (LADDER_TICKS)
  ) u_table (
      .i_msg          (s0_message),
      .i_handle_valid (s0_msg_r.handle_valid),
      .i_instr        (instr),
      .i_part         (part),
      .i_ref_error    (s0_ref_error_r),
      .i_ref_reason   (s0_ref_reason_r),
      .i_ref_entry    (s0_ref_entry_r),
      .i_ref_shift    (s0_ref_shift_r),
      .o_early_reason (table_early_reason),
      .o_admin_error  (table_admin_error),
      .o_admin_reason (table_admin_reason),
      .o_order_check  (table_order_check),
      .o_limit_check  (table_limit_check),
      .o_trigger_check(table_trigger_check),
      .o_store_check  (table_store_check),
      .o_ref_shift    (table_ref_shift),
      .o_pos          (table_pos),
      .o_cidx         (table_cidx),
      .o_call_market  (table_call_market),
      .o_write_instr  (write_instr),
      .o_instr        (instr_new),
      .o_write_part   (write_part),
      .o_part         (part_new)
  );

  // price less the ladder base, with both upper halves worked out beside the lower half and
  // picked by its borrow; a single 65-bit subtract in this stage was seen to miss the clock
  localparam int DIFF_LOW_W = PRICE_W / 2;
  localparam int DIFF_HIGH_W = DIFF_W - DIFF_LOW_W;

  logic [DIFF_LOW_W:0] diff_low;
  logic [DIFF_HIGH_W-1:0] price_high;
  logic [DIFF_HIGH_W-1:0] base_high;
  logic [DIFF_HIGH_W-1:0] diff_high;

  assign diff_low   = {1'b0, s0_message.price[DIFF_LOW_W-1:0]} - {1'b0, instr.ladder_base[DIFF_LOW_W-1:0]};
  assign price_high = {s0_message.price[PRICE_W-1], s0_message.price[PRICE_W-1:DIFF_LOW_W]};
  assign base_high = {instr.ladder_base[PRICE_W-1], instr.ladder_base[PRICE_W-1:DIFF_LOW_W]};
  assign diff_high = diff_low[DIFF_LOW_W] ? price_high + ~base_high : price_high - base_high;

  // a table written by an admin command passes its new fields down the pipeline
  always_comb begin
    table_check = '0;
    table_check.early_reason = table_early_reason;
    table_check.admin_error = table_admin_error;
    table_check.admin_reason = table_admin_reason;
    table_check.order_check = table_order_check;
    table_check.limit_check = table_limit_check;
    table_check.trigger_check = table_trigger_check;
    table_check.store_check = table_store_check;
    table_check.ref_shift = table_ref_shift;
    table_check.pos = table_pos;
    table_check.cidx = table_cidx;
    table_check.call_market = table_call_market;
    table_check.tick_size = instr.tick_size;
    table_check.band_ticks = instr.band_ticks;
    table_check.ref_pos = instr.ref_pos;
    table_check.base_index = instr.base_index;
    table_check.diff = {diff_high, diff_low[DIFF_LOW_W-1:0]};
    table_check.phase = write_instr ? instr_new.phase : instr.phase;
    table_check.protect_ticks = write_instr ? instr_new.protect_ticks : instr.protect_ticks;
    table_check.min_alloc = write_instr ? instr_new.min_alloc : instr.min_alloc;
    table_check.call_price = write_instr ? instr_new.ref_price : instr.ref_price;
    table_check.stp_mode = write_part ? part_new.stp_mode : part.stp_mode;
    table_check.home = write_part ? part_new.home : part.home;
  end

  // change of the instrument's state hash image, whose crc is taken in the next stage
  assign image_before = instr_image(instr, s0_message.instrument);
  assign image_after  = instr_image(instr_new, s0_message.instrument);
  assign image_diff   = write_instr ? image_before ^ image_after : '0;

  // lot and display dividers, the display divider taking a stop's trigger
  logic divide_valid;
  logic divide_lot_bad;
  logic display_nonzero;
  logic trigger_out_ladder;
  logic trigger_inexact;
  pos_t trigger_pos;
  pos_t trigger_cidx;

  lme_pretrade_divide #(
      .LADDER_TICKS(LADDER_TICKS)
  ) u_divide (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_advance           (advance),
      .i_valid             (s0_pass),
      .i_qty               (s0_message.qty),
      .i_display           (s0_message.display),
      .i_trigger_check     (table_trigger_check),
      .i_trigger           (s0_message.trigger),
      .i_lot_size          (instr.lot_size),
      .i_tick_size         (instr.tick_size),
      .i_ladder_base       (instr.ladder_base),
      .i_stage_tick_size   (check_r[0].tick_size),
      .o_trigger_out_ladder(trigger_out_ladder),
      .i_last_base_index   (check_r[LAST].base_index[LADDER_W-1:0]),
      .i_last_out_ladder   (check_r[LAST].trigger_out_ladder),
      .o_valid             (divide_valid),
      .o_lot_bad           (divide_lot_bad),
      .o_display_nonzero   (display_nonzero),
      .o_trigger_inexact   (trigger_inexact),
      .o_trigger_pos       (trigger_pos),
      .o_trigger_cidx      (trigger_cidx)
  );

  // ladder window, then the position divider
  // the position divider carries no tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic pos_tag;
  /* verilator lint_on UNUSEDSIGNAL */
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
      .i_clear    (1'b0),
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

  // state hash delta of the instrument image, crc(old) ^ crc(new), over the 40-byte image
  image_t image_diff_r;
  state_hash_t image_crc;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      image_diff_r <= image_diff;
    end
  end

  lme_crc64 #(
      .WIDTH(INSTR_IMAGE_W)
  ) u_image_crc (
      .i_data(INSTR_IMAGE_W'(image_diff_r)),
      .o_crc (image_crc)
  );

  assign call_product = (LADDER_W + QTY_W)'(check_r[0].pos[LADDER_W-1:0])
      * (LADDER_W + QTY_W)'(check_r[0].tick_size);

  // check pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else if (advance) begin
      check_valid_r <= {check_valid_r[LAST-1:0], s0_pass};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      check_r[0] <= table_check;
      check_r[1] <= check_r[0];
      check_r[1].out_ladder <= out_ladder;
      check_r[1].trigger_out_ladder <= trigger_out_ladder;
      check_r[1].hash_delta <= image_crc ^ ZERO_CRC;
      for (int stage = 2; stage <= LAST; stage++) begin
        check_r[stage] <= (stage == POS_LATENCY + 1) ? pos_check : check_r[stage-1];
      end
      // the limit price of a call-phase market order, its position times the tick, then less
      // the difference, which is minus the ladder base for a market order's zero price
      if (check_r[0].call_market) begin
        check_r[1].call_price <= price_t'(call_product);
      end
      if (check_r[1].call_market) begin
        check_r[2].call_price <= check_r[1].call_price - price_t'(check_r[1].diff);
      end
    end
  end

  // message payload, held in a RAM ring while its checks run
  logic payload_valid;
  logic payload_pop;
  alloc_msg_t payload;

  assign payload_pop = o_valid && i_ready;

  lme_pretrade_payload #(
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payload (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (take),
      .i_msg  (i_msg),
      .o_room (payload_ready),
      .o_valid(payload_valid),
      .i_pop  (payload_pop),
      .o_msg  (payload)
  );

  // output
  // the early fields of the last stage are dead by then
  /* verilator lint_off UNUSEDSIGNAL */
  check_t last;
  msg_t payload_message;
  /* verilator lint_on UNUSEDSIGNAL */
  reason_e reason;
  logic lot_bad;
  logic trigger_tick_bad;

  assign last = check_r[LAST];
  assign lot_bad = last.order_check && divide_lot_bad;
  assign trigger_tick_bad = last.trigger_check && trigger_inexact;

  always_comb begin
    if (last.early_reason != RSN_NONE) begin
      reason = last.early_reason;
    end else if (lot_bad) begin
      reason = RSN_LOT;
    end else if ((last.limit_check && last.out_ladder)
        || (last.trigger_check && last.trigger_out_ladder)) begin
      reason = RSN_LADDER;
    end else if (last.tick_bad || trigger_tick_bad) begin
      reason = RSN_TICK;
    end else if (last.band_bad) begin
      reason = RSN_BAND;
    end else if (last.store_check) begin
      reason = RSN_STORE_FULL;
    end else begin
      reason = RSN_NONE;
    end
  end

  assign payload_message = payload.sm.msg;

  always_comb begin
    o_msg = '0;
    o_msg.kind = payload_message.kind;
    o_msg.reason = reason;
    o_msg.seq = payload.sm.seq;
    o_msg.late = payload.sm.late;
    o_msg.port = payload_message.port;
    o_msg.msg_type = payload_message.msg_type;
    o_msg.side = payload_message.side;
    o_msg.ord_type = payload_message.ord_type;
    o_msg.tif = payload_message.tif;
    o_msg.participant = payload_message.participant;
    o_msg.instrument = payload_message.instrument;
    o_msg.clord_id = payload_message.clord_id;
    o_msg.price = payload_message.price;
    o_msg.trigger = payload_message.trigger;
    o_msg.qty = payload_message.qty;
    o_msg.display = payload_message.display;
    o_msg.handle_valid = payload.handle_valid;
    o_msg.handle = payload.handle_valid ? payload.handle : payload_message.handle;
    o_msg.stp_group = payload_message.stp_group;
    o_msg.scope = payload_message.scope;
    o_msg.admin_op = payload_message.admin_op;
    o_msg.timestamp = payload_message.timestamp;
    o_msg.release_time = payload.sm.release_time;
    o_msg.replay_cycle = payload.replay_cycle;
    o_msg.phase = last.phase;
    o_msg.pos = last.pos;
    o_msg.cidx = last.cidx;
    o_msg.trigger_pos = trigger_pos;
    o_msg.trigger_cidx = trigger_cidx;
    o_msg.protect_ticks = last.protect_ticks;
    o_msg.min_alloc = last.min_alloc;
    o_msg.stp_mode = last.stp_mode;
    o_msg.home = last.home;
    o_msg.ref_shift = last.ref_shift;
    o_msg.hash_delta = last.hash_delta;
    o_msg.call_price = last.call_price;
  end

  assign o_valid = check_valid_r[LAST];
  assign o_reject = o_valid && i_ready && o_msg.kind == KIND_GATEWAY && reason != RSN_NONE;
  assign o_admin_error = o_valid && i_ready && last.admin_error;
  assign o_admin_error_reason = last.admin_reason;
  assign o_admin_error_seq = payload.sm.seq;
  assign o_init_done = init_done;

  // assertions
  a_payload_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> payload_valid);

  a_lot_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> divide_valid);

  a_display_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> display_nonzero == (payload_message.display != '0));

  a_pos_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid_r[POS_LATENCY] == pos_valid);

  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tbl_rd_go, ref_read_go, take, admin_write, s0_reread_r}
  ));

  a_take_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> init_done);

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

  // an INSTR_PHASE carries the phase before the change in pos, which no later stage may overwrite
  a_phase_in_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_msg.kind == KIND_ADMIN) && (o_msg.admin_op == ADMIN_INSTR_PHASE)
      |-> o_msg.pos == pos_t'(phase_e'(o_msg.pos)));

  a_tbl_rd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_rd_done |-> !tbl_rd_go);

  // an admin write delays a readout by one cycle at most
  a_tbl_rd_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done && i_tbl_rd_valid && !tbl_rd_busy_r && !tbl_rd_go |=> tbl_rd_go);

  a_reread_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tbl_rd_go && s0_valid_r && !advance |=> s0_valid_r && s0_reread_r && $stable(
      s0_msg_r
  ));

endmodule
