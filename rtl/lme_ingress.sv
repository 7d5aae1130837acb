module lme_ingress
  import lme_pkg::*;
#(
    parameter int PORT             = 0,
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int NUM_INSTRUMENTS  = 512
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  time_ns_t                     i_time,
    input  logic                         i_link_up,
    input  logic                         i_rx_tvalid,
    output logic                         o_rx_tready,
    input  logic     [             63:0] i_rx_tdata,
    input  logic                         i_rx_tlast,
    input  logic     [RATE_WINDOW_W-1:0] i_rate_window,
    input  logic     [ RATE_LIMIT_W-1:0] i_rate_limit,
    input  logic                         i_home_wr_valid,
    input  part_t                        i_home_wr_part,
    input  port_t                        i_home_wr_port,
    output logic                         o_hold_valid,
    input  logic                         i_hold_ready,
    output msg_t                         o_hold_msg,
    output logic                         o_rej_valid,
    input  logic                         i_rej_ready,
    output msg_t                         o_rej_msg,
    output logic                         o_busy,
    output logic                         o_init_done
);

  localparam int PART_IDX_W = $clog2(NUM_PARTICIPANTS);
  localparam int ROWS = NUM_PARTICIPANTS / 2;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int COUNT_W = 16;
  localparam int EPOCH_W = 8;
  localparam int BEAT_W = $clog2(MSG_BEATS);
  localparam int TIMESTAMP_BEAT = 5;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int STAGES = 3;
  localparam int FLIGHT_W = $clog2(STAGES + 1);
  localparam int MARKER_WAIT = 2;
  localparam int WIDE_W = TIME_W + 1;

  typedef enum logic [1:0] {
    UNIT_MESSAGE,
    UNIT_LENGTH,
    UNIT_MARKER
  } unit_e;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [COUNT_W-1:0] count;
  } rate_entry_t;

  // beat assembly
  logic beat_take;
  logic [BEAT_W-1:0] beat_index_r;
  logic overflow_r;
  logic [MSG_BEATS-1:0][GW_DATA_W-1:0] words_r;
  logic unit_done;
  unit_e unit_kind;
  logic [BEAT_W:0] unit_beats;

  // link and marker
  logic link_r;
  logic link_fall;
  logic marker_pending_r;
  logic [1:0] marker_wait_r;
  time_ns_t marker_time_r;
  logic marker_stamp_load;
  logic marker_above_last;
  logic marker_above_stage_two;
  time_ns_t marker_stamp_nxt;
  time_ns_t marker_stamp_r;
  logic marker_go;
  time_ns_t slot_time_r;
  port_t slot;

  // stage one: field checks and rate read
  logic s1_valid_r;
  unit_e s1_kind_r;
  logic [BEAT_W:0] s1_beats_r;
  time_ns_t s1_arrival_r;
  order_wire_t order;
  msg_t s1_msg;
  reason_e s1_reason;
  logic s1_window_new;
  logic s1_rate_read;

  // stage two: rate check and state update
  logic s2_valid_r;
  unit_e s2_kind_r;
  msg_t s2_msg_r;
  reason_e s2_reason_r;
  logic s2_window_new_r;
  logic s2_bank_r;
  logic [ROW_W-1:0] s2_row_r;
  rate_entry_t s2_entry;
  logic [EPOCH_W-1:0] s2_epoch;
  logic [COUNT_W-1:0] s2_count;
  logic s2_rate_on;
  reason_e s2_reason;
  logic s2_accept;
  msg_t s2_out;

  // stage three: to the queues
  logic s3_valid_r;
  logic s3_hold_r;
  logic s3_slotted_r;
  msg_t s3_msg_r;
  msg_t s3_msg;

  // port state
  time_ns_t last_ts_r;
  time_ns_t window_start_r;
  logic [WIDE_W-1:0] window_end_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [NUM_PARTICIPANTS-1:0] home_r;

  // rate counter ram, two banks so the init sweep clears two entries a cycle
  logic init_done_r;
  logic [ROW_W-1:0] init_row_r;
  logic [ROW_W-1:0] scrub_row_r;
  logic scrub_read;
  logic scrub_check_r;
  logic [ROW_W-1:0] scrub_check_row_r;
  logic [1:0] bank_read;
  logic [1:0][ROW_W-1:0] bank_read_row;
  logic [1:0] bank_write;
  logic [1:0][ROW_W-1:0] bank_write_row;
  rate_entry_t [1:0] bank_write_data;
  rate_entry_t [1:0] bank_ram_data;
  rate_entry_t [1:0] bank_data;
  logic [1:0] forward_r;
  rate_entry_t [1:0] forward_data_r;
  logic [1:0] scrub_write;
  logic [EPOCH_W-2:0] pass_advances_r;

  // output queues
  logic [FLIGHT_W-1:0] in_flight;
  logic [OUT_COUNT_W-1:0] hold_count;
  logic [OUT_COUNT_W-1:0] rej_count;
  logic hold_room;
  logic rej_room;
  logic hold_push;
  logic rej_push;
  logic hold_in_ready;
  logic rej_in_ready;
  // the credit works from the counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic hold_empty;
  logic hold_full;
  logic rej_empty;
  logic rej_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // credit: a beat is taken only if both queues can absorb every unit in flight and one more
  always_comb begin
    in_flight = FLIGHT_W'(s1_valid_r) + FLIGHT_W'(s2_valid_r) + FLIGHT_W'(s3_valid_r);
    hold_room = 32'(hold_count) + 32'(in_flight) + 1 <= OUT_DEPTH;
    rej_room  = 32'(rej_count) + 32'(in_flight) + 1 <= OUT_DEPTH;
  end

  assign o_rx_tready = init_done_r && i_enable && i_link_up && !marker_pending_r && hold_room && rej_room;
  assign beat_take = i_rx_tvalid && o_rx_tready;

  // beat assembly
  always_comb begin
    unit_done  = 1'b0;
    unit_kind  = UNIT_LENGTH;
    unit_beats = (BEAT_W + 1)'(MSG_BEATS);
    if (beat_take && i_rx_tlast) begin
      unit_done = 1'b1;
      if (!overflow_r) begin
        unit_beats = {1'b0, beat_index_r} + 1'b1;
        unit_kind  = (32'(beat_index_r) == MSG_BEATS - 1) ? UNIT_MESSAGE : UNIT_LENGTH;
      end
    end else if (marker_go) begin
      unit_done = 1'b1;
      unit_kind = UNIT_MARKER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
      overflow_r   <= 1'b0;
    end else if (link_fall) begin
      beat_index_r <= '0;
      overflow_r   <= 1'b0;
    end else if (beat_take) begin
      if (i_rx_tlast) begin
        beat_index_r <= '0;
        overflow_r   <= 1'b0;
      end else if (32'(beat_index_r) == MSG_BEATS - 1) begin
        overflow_r <= 1'b1;
      end else if (!overflow_r) begin
        beat_index_r <= beat_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && !overflow_r) begin
      words_r[beat_index_r] <= i_rx_tdata;
    end
  end

  // link watch and disconnect marker
  // a second fall before the first marker is queued adds nothing, because no beat can be
  // taken in between
  assign link_fall = link_r && !i_link_up && init_done_r;
  assign marker_go = marker_pending_r && (marker_wait_r == '0) && hold_room;

  // busy from the last beat or the fall until the unit has left its output queue
  assign o_busy = unit_done || link_fall || marker_pending_r || (in_flight != '0)
      || (hold_count != '0) || (rej_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
      marker_pending_r <= 1'b0;
      marker_wait_r <= '0;
    end else begin
      link_r <= i_link_up;
      if (link_fall && !marker_pending_r) begin
        marker_pending_r <= 1'b1;
        marker_wait_r <= 2'(MARKER_WAIT);
      end else if (marker_go) begin
        marker_pending_r <= 1'b0;
      end else if (marker_wait_r != '0) begin
        marker_wait_r <= marker_wait_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_fall && !marker_pending_r) begin
      marker_time_r <= i_time;
    end
  end

  // marker timestamp, which also becomes the last accepted timestamp, taken one cycle
  // after the fall while the last message that can still be accepted is in stage 2, with
  // both candidates compared ahead of the accept so that the rate check stays off the
  // compare path
  assign marker_stamp_load = marker_pending_r && (marker_wait_r == 2'(MARKER_WAIT));

  always_comb begin
    marker_above_last = marker_time_r >= last_ts_r;
    marker_above_stage_two = marker_time_r >= s2_msg_r.timestamp;
    if (s2_accept) begin
      marker_stamp_nxt = marker_above_stage_two ? marker_time_r : s2_msg_r.timestamp;
    end else begin
      marker_stamp_nxt = marker_above_last ? marker_time_r : last_ts_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (marker_stamp_load) begin
      marker_stamp_r <= marker_stamp_nxt;
    end
  end

  // rotation slot, started from the timestamp beat or the marker timestamp
  always_ff @(posedge i_clk) begin
    if (marker_stamp_load) begin
      slot_time_r <= marker_stamp_nxt;
    end else if (beat_take && !overflow_r && (32'(beat_index_r) == TIMESTAMP_BEAT)) begin
      slot_time_r <= i_rx_tdata;
    end
  end

  lme_ingress_slot #(
      .NUM_GATEWAYS(NUM_GATEWAYS)
  ) u_slot (
      .i_clk      (i_clk),
      .i_timestamp(slot_time_r),
      .o_slot     (slot)
  );

  // stage one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= unit_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unit_done) begin
      s1_kind_r <= unit_kind;
      s1_beats_r <= unit_beats;
      s1_arrival_r <= (unit_kind == UNIT_MARKER) ? marker_time_r : i_time;
    end
  end

  // beats not received read as zero
  always_comb begin
    logic [MSG_BITS-1:0] image;
    for (int b = 0; b < MSG_BEATS; b++) begin
      image[b*GW_DATA_W+:GW_DATA_W] = (32'(b) < 32'(s1_beats_r)) ? words_r[b] : '0;
    end
    order = order_wire_t'(image);
  end

  // field checks, in the order of their reason codes
  always_comb begin
    logic is_new;
    logic is_cancel;
    logic is_replace;
    logic is_mass;
    logic stop_type;
    logic plain;
    logic replace_plain;
    logic field_bad;
    logic uses_instrument;
    is_new = order.msg_type == 8'(MSG_NEW);
    is_cancel = order.msg_type == 8'(MSG_CANCEL);
    is_replace = order.msg_type == 8'(MSG_REPLACE);
    is_mass = order.msg_type == 8'(MSG_MASS_CANCEL);
    stop_type = order.ord_type == 8'(ORD_STOP) || order.ord_type == 8'(ORD_STOP_LIMIT);
    plain = (order.side == '0) && (order.ord_type == '0) && (order.tif == '0) && (order.scope == '0);
    replace_plain = (order.side == '0) && (order.ord_type == '0 || stop_type) && (order.tif == '0)
        && (order.scope == '0);
    field_bad = 1'b0;
    if (!(is_new || is_cancel || is_replace || is_mass)) begin
      field_bad = 1'b1;
    end
    if (order.reserved_mid != '0 || order.reserved_hi != '0) begin
      field_bad = 1'b1;
    end
    if (is_new) begin
      if (order.side > 8'd1 || order.ord_type > 8'(ORD_STOP_LIMIT) || order.tif > 8'(TIF_FOK)
          || order.handle != '0 || order.scope != '0) begin
        field_bad = 1'b1;
      end
      if (order.ord_type == 8'(ORD_MARKET) && (order.price != '0 || order.tif == 8'(TIF_DAY))) begin
        field_bad = 1'b1;
      end
      if (order.display != '0 && (order.ord_type != 8'(ORD_LIMIT) || order.tif != 8'(TIF_DAY))) begin
        field_bad = 1'b1;
      end
    end

    // trigger and the stop types
    if (!stop_type && order.trigger != '0) begin
      field_bad = 1'b1;
    end
    if (stop_type && (order.tif != 8'(TIF_DAY) || order.display != '0)) begin
      field_bad = 1'b1;
    end
    if (order.ord_type == 8'(ORD_STOP) && order.price != '0) begin
      field_bad = 1'b1;
    end

    if ((is_new || is_replace) && order.display != '0 && order.display >= order.qty) begin
      field_bad = 1'b1;
    end
    if ((is_cancel || is_mass) && order.display != '0) begin
      field_bad = 1'b1;
    end
    if (is_cancel && !(plain && order.price == '0 && order.qty == '0 && order.stp_group == '0)) begin
      field_bad = 1'b1;
    end
    if (is_replace && !(replace_plain && order.stp_group == '0)) begin
      field_bad = 1'b1;
    end
    if (is_mass) begin
      if (!((order.side == '0) && (order.ord_type == '0) && (order.tif == '0) && order.price == '0
          && order.qty == '0 && order.handle == '0 && order.stp_group == '0 && order.scope <= 8'(SCOPE_PART_INSTR))) begin
        field_bad = 1'b1;
      end
      if (order.scope == 8'(SCOPE_PARTICIPANT) && order.instrument != '0) begin
        field_bad = 1'b1;
      end
    end
    uses_instrument = is_new || is_cancel || is_replace || (is_mass && order.scope == 8'(SCOPE_PART_INSTR));

    s1_reason = RSN_NONE;
    if (s1_kind_r == UNIT_MARKER) begin
      s1_reason = RSN_NONE;
    end else if (s1_kind_r == UNIT_LENGTH) begin
      s1_reason = RSN_LENGTH;
    end else if (field_bad) begin
      s1_reason = RSN_FIELD;
    end else if (32'(order.participant) >= NUM_PARTICIPANTS) begin
      s1_reason = RSN_PARTICIPANT;
    end else if (uses_instrument && 32'(order.instrument) >= NUM_INSTRUMENTS) begin
      s1_reason = RSN_INSTRUMENT;
    end else if ((is_new || is_replace) && order.qty == '0) begin
      s1_reason = RSN_QUANTITY;
    end else if (!home_r[order.participant[PART_IDX_W-1:0]]) begin
      s1_reason = RSN_HOME_GATEWAY;
    end else if (order.timestamp < last_ts_r) begin
      s1_reason = RSN_TS_REGRESSION;
    end else if ({1'b0, order.timestamp} > {1'b0, s1_arrival_r} + WIDE_W'(TS_AHEAD_MAX_NS)) begin
      s1_reason = RSN_TS_AHEAD;
    end
  end

  // parsed message
  always_comb begin
    s1_msg = '0;
    s1_msg.port = port_t'(PORT);
    s1_msg.admin_op = ADMIN_NONE;
    s1_msg.arrival = s1_arrival_r;
    if (s1_kind_r == UNIT_MARKER) begin
      s1_msg.kind = KIND_DISCONNECT;
      s1_msg.timestamp = marker_stamp_r;
    end else begin
      s1_msg.kind = KIND_GATEWAY;
      s1_msg.msg_type = msg_type_e'(order.msg_type);
      s1_msg.side = side_e'(order.side[0]);
      s1_msg.ord_type = ord_type_e'(order.ord_type[1:0]);
      s1_msg.tif = tif_e'(order.tif[1:0]);
      s1_msg.participant = order.participant;
      s1_msg.instrument = order.instrument;
      s1_msg.clord_id = order.clord_id;
      s1_msg.price = order.price;
      s1_msg.trigger = order.trigger;
      s1_msg.qty = order.qty;
      s1_msg.display = order.display;
      s1_msg.handle = order.handle;
      s1_msg.stp_group = order.stp_group;
      s1_msg.scope = order.scope;
      s1_msg.timestamp = order.timestamp;
    end
  end

  assign s1_window_new = {1'b0, s1_arrival_r} >= window_end_r;
  assign s1_rate_read  = s1_valid_r && (s1_kind_r == UNIT_MESSAGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_kind_r <= s1_kind_r;
      s2_msg_r <= s1_msg;
      s2_reason_r <= s1_reason;
      s2_window_new_r <= s1_window_new;
      s2_bank_r <= order.participant[0];
      s2_row_r <= ROW_W'(order.participant[PART_IDX_W-1:1]);
    end
  end

  // stage two
  always_comb begin
    s2_entry   = bank_data[s2_bank_r];
    s2_epoch   = s2_window_new_r ? epoch_r + 1'b1 : epoch_r;
    s2_count   = (s2_entry.epoch == s2_epoch) ? s2_entry.count : '0;
    s2_rate_on = (i_rate_window != '0) && (i_rate_limit != '0);
    s2_reason  = s2_reason_r;
    if (s2_kind_r == UNIT_MESSAGE && s2_reason_r == RSN_NONE && s2_rate_on && s2_count >= i_rate_limit) begin
      s2_reason = RSN_RATE;
    end
    s2_accept = s2_valid_r && (s2_kind_r == UNIT_MESSAGE) && (s2_reason == RSN_NONE);
    s2_out = s2_msg_r;
    s2_out.reason = s2_reason;
    if (s2_reason != RSN_NONE) begin
      s2_out.kind = KIND_REJECT;
      s2_out.display = '0;
      s2_out.trigger = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ts_r <= '0;
      window_start_r <= '0;
      epoch_r <= '0;
      window_end_r <= '0;
      pass_advances_r <= '0;
    end else begin
      if (marker_stamp_load) begin
        last_ts_r <= marker_stamp_nxt;
      end else if (s2_accept) begin
        last_ts_r <= s2_msg_r.timestamp;
      end
      if (s2_valid_r && s2_kind_r == UNIT_MESSAGE && s2_window_new_r) begin
        window_start_r <= s2_msg_r.arrival;
        epoch_r <= epoch_r + 1'b1;
      end
      window_end_r <= {1'b0, window_start_r} + WIDE_W'(i_rate_window);
      if (scrub_read && scrub_row_r == '0) begin
        pass_advances_r <= '0;
      end else if (s2_valid_r && s2_kind_r == UNIT_MESSAGE && s2_window_new_r) begin
        pass_advances_r <= pass_advances_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_hold_r <= s2_accept || (s2_kind_r == UNIT_MARKER);
      s3_slotted_r <= s2_kind_r != UNIT_LENGTH;
      s3_msg_r <= s2_out;
    end
  end

  // stage three
  always_comb begin
    s3_msg = s3_msg_r;
    s3_msg.slot = s3_slotted_r ? slot : '0;
  end

  assign hold_push = s3_valid_r && s3_hold_r;
  assign rej_push  = s3_valid_r && !s3_hold_r;

  lme_fifo #(
      .WIDTH($bits(msg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(hold_push),
      .o_ready(hold_in_ready),
      .i_data (s3_msg),
      .o_valid(o_hold_valid),
      .i_ready(i_hold_ready),
      .o_data (o_hold_msg),
      .o_count(hold_count),
      .o_empty(hold_empty),
      .o_full (hold_full)
  );

  lme_fifo #(
      .WIDTH($bits(msg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_reject (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(rej_push),
      .o_ready(rej_in_ready),
      .i_data (s3_msg),
      .o_valid(o_rej_valid),
      .i_ready(i_rej_ready),
      .o_data (o_rej_msg),
      .o_count(rej_count),
      .o_empty(rej_empty),
      .o_full (rej_full)
  );

  // home table copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      home_r <= (PORT == 0) ? '1 : '0;
    end else if (i_home_wr_valid && (32'(i_home_wr_part) < NUM_PARTICIPANTS)) begin
      home_r[i_home_wr_part[PART_IDX_W-1:0]] <= (i_home_wr_port == port_t'(PORT));
    end
  end

  // init sweep, then a scrub that keeps every stored epoch within reach of the
  // current one, so a count left from a window 256 windows ago is never taken
  assign scrub_read = init_done_r && !s1_rate_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r <= '0;
      scrub_row_r <= '0;
      scrub_check_r <= 1'b0;
    end else begin
      if (!init_done_r) begin
        init_row_r <= init_row_r + 1'b1;
        if (32'(init_row_r) == ROWS - 1) begin
          init_done_r <= 1'b1;
        end
      end
      if (scrub_read) begin
        scrub_row_r <= (32'(scrub_row_r) == ROWS - 1) ? '0 : scrub_row_r + 1'b1;
      end
      scrub_check_r <= scrub_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_read) begin
      scrub_check_row_r <= scrub_row_r;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_read[b] = (s1_rate_read && (order.participant[0] == 1'(b))) || scrub_read;
    assign bank_read_row[b] = s1_rate_read ? ROW_W'(order.participant[PART_IDX_W-1:1]) : scrub_row_r;
    assign scrub_write[b] = scrub_check_r && (bank_data[b].epoch != epoch_r)
        && !(s2_accept && (s2_bank_r == 1'(b)));

    always_comb begin
      bank_write[b] = 1'b0;
      bank_write_row[b] = scrub_check_row_r;
      bank_write_data[b] = '{epoch: epoch_r, count: '0};
      if (!init_done_r) begin
        bank_write[b] = 1'b1;
        bank_write_row[b] = init_row_r;
        bank_write_data[b] = '0;
      end else if (s2_accept && (s2_bank_r == 1'(b))) begin
        bank_write[b] = 1'b1;
        bank_write_row[b] = s2_row_r;
        bank_write_data[b] = '{
            epoch: s2_epoch,
            count: (s2_count == '1) ? s2_count : s2_count + 1'b1
        };
      end else if (scrub_write[b]) begin
        bank_write[b] = 1'b1;
      end
    end

    lme_ram_1r1w #(
        .WIDTH($bits(rate_entry_t)),
        .DEPTH(ROWS)
    ) u_rate (
        .i_clk    (i_clk),
        .i_rd_en  (bank_read[b]),
        .i_rd_addr(bank_read_row[b]),
        .o_rd_data(bank_ram_data[b]),
        .i_wr_en  (bank_write[b]),
        .i_wr_addr(bank_write_row[b]),
        .i_wr_data(bank_write_data[b])
    );

    // a write in the cycle of the read is not in the read data, so it is forwarded
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        forward_r[b] <= 1'b0;
      end else begin
        forward_r[b] <= bank_read[b] && bank_write[b] && (bank_read_row[b] == bank_write_row[b]);
      end
    end

    always_ff @(posedge i_clk) begin
      forward_data_r[b] <= bank_write_data[b];
    end

    assign bank_data[b] = forward_r[b] ? forward_data_r[b] : bank_ram_data[b];
  end

  assign o_init_done = init_done_r;

  // assertions
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_push |-> hold_in_ready);

  a_reject_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rej_push |-> rej_in_ready);

  a_ready_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tready |-> i_link_up && i_enable && init_done_r);

  a_one_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(marker_go && beat_take));

  a_epoch_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_advances_r != '1);

  a_message_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_rate_read |-> !(s2_valid_r && s2_kind_r == UNIT_MESSAGE));

  a_marker_stamp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_kind_r == UNIT_MARKER |-> !s2_accept && marker_stamp_r == last_ts_r
      && marker_stamp_r >= s1_arrival_r);

  a_last_ts_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> last_ts_r >= $past(last_ts_r));

  a_busy_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_valid || o_rej_valid |-> o_busy);

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_push |-> 32'(s3_msg.slot) < NUM_GATEWAYS);

  a_trigger_on_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_push && s3_msg.kind == KIND_GATEWAY |-> s3_msg.ord_type[1] || s3_msg.trigger == '0);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_valid && !i_hold_ready |=> o_hold_valid && $stable(
      o_hold_msg
  ));

endmodule
