module tb_lme_ingress
  import lme_pkg::*;
#(
    parameter int PORT             = 1,
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_PARTICIPANTS = 64,
    parameter int NUM_INSTRUMENTS  = 100
);

  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  logic enable;
  time_ns_t now;
  logic link_up;
  logic rx_valid;
  logic rx_ready;
  logic [63:0] rx_data;
  logic rx_last;
  logic [31:0] rate_window;
  logic [15:0] rate_limit;
  logic home_wr_valid;
  part_t home_wr_part;
  port_t home_wr_port;
  logic hold_valid;
  logic hold_ready;
  msg_t hold_msg;
  logic rej_valid;
  logic rej_ready;
  msg_t rej_msg;
  logic busy;
  logic init_done;

  always #5 clk = !clk;

  lme_ingress #(
      .PORT            (PORT),
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (enable),
      .i_time         (now),
      .i_link_up      (link_up),
      .i_rx_tvalid    (rx_valid),
      .o_rx_tready    (rx_ready),
      .i_rx_tdata     (rx_data),
      .i_rx_tlast     (rx_last),
      .i_rate_window  (rate_window),
      .i_rate_limit   (rate_limit),
      .i_home_wr_valid(home_wr_valid),
      .i_home_wr_part (home_wr_part),
      .i_home_wr_port (home_wr_port),
      .o_hold_valid   (hold_valid),
      .i_hold_ready   (hold_ready),
      .o_hold_msg     (hold_msg),
      .o_rej_valid    (rej_valid),
      .i_rej_ready    (rej_ready),
      .o_rej_msg      (rej_msg),
      .o_busy         (busy),
      .o_init_done    (init_done)
  );

  typedef struct {
    logic [63:0] data;
    bit last;
  } beat_t;

  // stimulus and model state
  beat_t beat_q[$];
  logic [PART_W+PORT_W-1:0] home_q[$];
  msg_t hold_q[$];
  msg_t rej_q[$];
  int reason_seen[int];
  int display_accepted = 0;
  int display_rejected = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  time_ns_t time_base;
  int gap_percent = 0;
  int ready_percent = 100;
  bit model_home[NUM_PARTICIPANTS];
  time_ns_t model_last_ts;
  time_ns_t model_window_start;
  int model_count[NUM_PARTICIPANTS];
  logic [MSG_BEATS-1:0][63:0] model_words;
  int model_index;
  bit model_overflow;
  bit link_prev;
  int latency_max = 0;
  longint unsigned last_beat_cycle;
  int hold_seen = 0;
  int markers_seen = 0;
  msg_t marker_out;
  msg_t reject_out;
  int stamp_from_stage_two = 0;
  int busy_cycles = 0;
  int busy_marker_cycles = 0;

  function automatic time_ns_t time_of(longint unsigned at_cycle);
    return time_base + time_ns_t'((at_cycle * 25) / 8);
  endfunction

  function automatic port_t slot_of(time_ns_t timestamp);
    return port_t'((timestamp / ROTATE_NS) % NUM_GATEWAYS);
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  task automatic model_reset();
    for (int i = 0; i < NUM_PARTICIPANTS; i++) begin
      model_home[i]  = (PORT == 0);
      model_count[i] = 0;
    end
    model_last_ts = '0;
    model_window_start = '0;
    model_index = 0;
    model_overflow = 1'b0;
    hold_q.delete();
    rej_q.delete();
  endtask

  // reference checks, in the order of the reason codes
  function automatic reason_e check(order_wire_t w, time_ns_t arrival);
    bit bad;
    bit uses_instrument;
    bit stop;
    stop = w.ord_type == 2 || w.ord_type == 3;
    bad = !(w.msg_type inside {[8'd1 : 8'd4]}) || w.reserved_mid != 0 || w.reserved_hi != 0;
    case (w.msg_type)
      8'd1: begin
        bad |= w.side > 1 || w.ord_type > 3 || w.tif > 2 || w.handle != 0 || w.scope != 0;
        bad |= w.ord_type == 1 && (w.price != 0 || w.tif == 0);
        bad |= w.display != 0 && (w.ord_type != 0 || w.tif != 0 || w.display >= w.qty);
        bad |= !stop && w.trigger != 0;
        bad |= stop && (w.tif != 0 || w.display != 0);
        bad |= w.ord_type == 2 && w.price != 0;
      end
      8'd2:
      bad |= w.side != 0 || w.ord_type != 0 || w.tif != 0 || w.price != 0 || w.qty != 0
          || w.stp_group != 0 || w.scope != 0 || w.display != 0 || w.trigger != 0;
      8'd3: begin
        bad |= w.side != 0 || !(w.ord_type inside {0, 2, 3}) || w.tif != 0 || w.stp_group != 0
            || w.scope != 0;
        bad |= w.display != 0 && w.display >= w.qty;
        case (w.ord_type)
          0: bad |= w.trigger != 0;
          2: bad |= w.price != 0 || w.display != 0;
          3: bad |= w.display != 0;
          default: ;
        endcase
      end
      8'd4: begin
        bad |= w.side != 0 || w.ord_type != 0 || w.tif != 0 || w.price != 0 || w.qty != 0
            || w.handle != 0 || w.stp_group != 0 || w.scope > 1 || w.display != 0
            || w.trigger != 0;
        bad |= w.scope == 0 && w.instrument != 0;
      end
      default: ;
    endcase
    uses_instrument = w.msg_type != 8'd4 || w.scope == 1;
    if (bad) return RSN_FIELD;
    if (w.participant >= NUM_PARTICIPANTS) return RSN_PARTICIPANT;
    if (uses_instrument && w.instrument >= NUM_INSTRUMENTS) return RSN_INSTRUMENT;
    if ((w.msg_type == 8'd1 || w.msg_type == 8'd3) && w.qty == 0) return RSN_QUANTITY;
    if (!model_home[w.participant]) return RSN_HOME_GATEWAY;
    if (w.timestamp < model_last_ts) return RSN_TS_REGRESSION;
    if (65'(w.timestamp) > 65'(arrival) + 65'(TS_AHEAD_MAX_NS)) return RSN_TS_AHEAD;
    if (rate_window != 0 && rate_limit != 0 && model_count[w.participant] >= rate_limit)
      return RSN_RATE;
    return RSN_NONE;
  endfunction

  function automatic msg_t to_msg(order_wire_t w, time_ns_t arrival);
    msg_t m;
    m = '0;
    m.kind = KIND_GATEWAY;
    m.port = port_t'(PORT);
    m.msg_type = msg_type_e'(w.msg_type);
    m.side = side_e'(w.side[0]);
    m.ord_type = ord_type_e'(w.ord_type[1:0]);
    m.tif = tif_e'(w.tif[1:0]);
    m.participant = w.participant;
    m.instrument = w.instrument;
    m.clord_id = w.clord_id;
    m.price = w.price;
    m.trigger = w.trigger;
    m.qty = w.qty;
    m.display = w.display;
    m.handle = w.handle;
    m.stp_group = w.stp_group;
    m.scope = w.scope;
    m.timestamp = w.timestamp;
    m.arrival = arrival;
    m.slot = slot_of(w.timestamp);
    return m;
  endfunction

  task automatic model_complete(int beats, time_ns_t arrival);
    order_wire_t w;
    msg_t m;
    reason_e reason;
    for (int b = 0; b < MSG_BEATS; b++) begin
      if (b >= beats) model_words[b] = '0;
    end
    w = order_wire_t'(model_words);
    m = to_msg(w, arrival);
    if (beats != MSG_BEATS || model_overflow) begin
      m.kind   = KIND_REJECT;
      m.reason = RSN_LENGTH;
      m.slot   = '0;
      m.display = '0;
      m.trigger = '0;
      rej_q.push_back(m);
      reason_seen[int'(RSN_LENGTH)]++;
      return;
    end
    if (arrival >= model_window_start + time_ns_t'(rate_window)) begin
      model_window_start = arrival;
      for (int i = 0; i < NUM_PARTICIPANTS; i++) model_count[i] = 0;
    end
    reason = check(w, arrival);
    reason_seen[int'(reason)]++;
    if (w.display != 0 && reason == RSN_NONE) display_accepted++;
    if (w.display != 0 && reason == RSN_FIELD) display_rejected++;
    if (reason == RSN_NONE) begin
      model_last_ts = w.timestamp;
      model_count[w.participant]++;
      hold_q.push_back(m);
    end else begin
      m.kind   = KIND_REJECT;
      m.reason = reason;
      m.display = '0;
      m.trigger = '0;
      rej_q.push_back(m);
    end
  endtask

  // sample what crossed at this edge, then drive the next cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_of(cycle + 1);
    if (rst_n) begin
      // busy from a last beat or a link fall until the model has seen the unit leave
      begin
        bit beat_last;
        bit fall;
        bit expected;
        beat_last = rx_valid && rx_ready && rx_last;
        fall = init_done && link_prev && !link_up;
        expected = beat_last || fall || hold_q.size() > 0 || rej_q.size() > 0;
        if (busy !== expected) begin
          fail($sformatf(
               "busy %b, expected %b (last beat %0d, fall %0d, %0d held and %0d rejects to come)",
               busy,
               expected,
               beat_last,
               fall,
               hold_q.size(),
               rej_q.size()
               ));
        end
        if (busy) busy_cycles++;
        if (busy && (fall || u_dut.marker_pending_r)) busy_marker_cycles++;
      end
      if (init_done && link_prev && !link_up) begin
        msg_t marker;
        marker = '0;
        marker.kind = KIND_DISCONNECT;
        marker.port = port_t'(PORT);
        marker.timestamp = (model_last_ts > now) ? model_last_ts : now;
        marker.arrival = now;
        marker.slot = slot_of(marker.timestamp);
        hold_q.push_back(marker);
        model_last_ts = marker.timestamp;
        model_index = 0;
        model_overflow = 1'b0;
      end
      if (rx_valid && rx_ready) begin
        void'(beat_q.pop_front());
        last_beat_cycle = cycle;
        if (!model_overflow) model_words[model_index] = rx_data;
        if (rx_last) begin
          model_complete(model_overflow ? MSG_BEATS : model_index + 1, now);
          model_index = 0;
          model_overflow = 1'b0;
        end else if (model_index == MSG_BEATS - 1) begin
          model_overflow = 1'b1;
        end else if (!model_overflow) begin
          model_index++;
        end
      end
      if (home_wr_valid && home_wr_part < NUM_PARTICIPANTS) begin
        model_home[home_wr_part] = (home_wr_port == PORT);
      end
      if (hold_valid && hold_ready) begin
        if (hold_q.size() == 0 || hold_q[0] != hold_msg) begin
          fail($sformatf(
               "hold message kind %0d clord %0h ts %0d unexpected (expected clord %0h ts %0d)",
               hold_msg.kind,
               hold_msg.clord_id,
               hold_msg.timestamp,
               hold_q.size() ? hold_q[0].clord_id : 0,
               hold_q.size() ? hold_q[0].timestamp : 0
               ));
        end
        if (hold_q.size() != 0) void'(hold_q.pop_front());
        hold_seen++;
        if (hold_msg.kind == KIND_DISCONNECT) begin
          markers_seen++;
          marker_out = hold_msg;
        end
      end
      if (rej_valid && rej_ready) begin
        if (rej_q.size() == 0 || rej_q[0] != rej_msg) begin
          fail($sformatf(
               "reject reason %0d clord %0h unexpected (expected reason %0d clord %0h)",
               rej_msg.reason,
               rej_msg.clord_id,
               rej_q.size() ? rej_q[0].reason : 0,
               rej_q.size() ? rej_q[0].clord_id : 0
               ));
        end
        if (rej_q.size() != 0) void'(rej_q.pop_front());
        reject_out = rej_msg;
      end
      if (rx_ready && (!link_up || !enable || !init_done)) begin
        fail("tready high with the link down, disabled or before init");
      end
    end
    link_prev <= link_up && rst_n;

    // drive
    if (!(rx_valid && !rx_ready && rst_n)) begin
      if (beat_q.size() > 0 && $urandom_range(99) >= gap_percent) begin
        rx_valid <= 1'b1;
        rx_data  <= beat_q[0].data;
        rx_last  <= beat_q[0].last;
      end else begin
        rx_valid <= 1'b0;
      end
    end
    home_wr_valid <= home_q.size() > 0;
    if (home_q.size() > 0) begin
      {home_wr_part, home_wr_port} <= home_q.pop_front();
    end
    hold_ready <= $urandom_range(99) < ready_percent;
    rej_ready  <= $urandom_range(99) < ready_percent;
  end

  // marker stamps taken while the last message is still in stage 2
  always @(posedge clk) begin
    if (rst_n && u_dut.marker_stamp_load && u_dut.s2_accept) stamp_from_stage_two++;
  end

  // latency from the last beat of a message to its hold-back output
  logic hold_valid_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n && hold_valid && !hold_valid_prev && hold_msg.kind == KIND_GATEWAY) begin
      if (int'(cycle - last_beat_cycle) > latency_max) latency_max = int'(cycle - last_beat_cycle);
    end
    hold_valid_prev <= hold_valid;
  end

  function automatic order_wire_t good_order(int participant);
    order_wire_t w;
    w = '0;
    w.msg_type = 8'd1;
    w.side = 8'($urandom_range(1));
    w.tif = 8'd0;
    w.participant = part_t'(participant);
    w.instrument = instr_t'($urandom_range(NUM_INSTRUMENTS - 1));
    w.clord_id = {$urandom(), $urandom()};
    w.price = price_t'($urandom());
    w.qty = qty_t'($urandom_range(1000, 1));
    w.stp_group = stp_group_t'($urandom());
    w.timestamp = time_of(cycle) - time_ns_t'($urandom_range(50));
    if (w.timestamp < model_last_ts) w.timestamp = model_last_ts;
    return w;
  endfunction

  function automatic order_wire_t good_cancel(int participant);
    order_wire_t w;
    w = good_order(participant);
    w.msg_type = 8'd2;
    w.side = 8'd0;
    w.qty = 0;
    w.price = 0;
    w.stp_group = 0;
    return w;
  endfunction

  function automatic order_wire_t good_mass_cancel(int participant);
    order_wire_t w;
    w = good_cancel(participant);
    w.msg_type = 8'd4;
    w.handle = 0;
    w.scope = 8'd0;
    w.instrument = 0;
    return w;
  endfunction

  task automatic send(order_wire_t w, int beats = MSG_BEATS, int last_at = MSG_BEATS);
    logic [MSG_BITS-1:0] image;
    beat_t b;
    image = MSG_BITS'(w);
    for (int i = 0; i < beats; i++) begin
      b.data = (i < MSG_BEATS) ? image[i*64+:64] : 64'($urandom());
      b.last = (i + 1 == last_at);
      beat_q.push_back(b);
    end
  endtask

  task automatic settle();
    int guard;
    guard = 0;
    while ((beat_q.size() > 0 || rx_valid || hold_q.size() > 0 || rej_q.size() > 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic home_write(int participant, int port);
    home_q.push_back({part_t'(participant), port_t'(port)});
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
  endtask

  // one message of every reject reason, with good ones in between
  task automatic every_reason();
    order_wire_t w;
    for (int p = 0; p < NUM_PARTICIPANTS; p++) home_write(p, PORT);
    home_write(5, (PORT + 1) % NUM_GATEWAYS);
    while (home_q.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
    send(good_order(1));
    w = good_order(2);
    w.msg_type = 8'd9;
    send(w);
    w = good_order(2);
    w.reserved_hi[13] = 1'b1;
    send(w);
    w = good_order(2);
    w.ord_type = 8'd1;
    w.tif = 8'd1;
    send(w);
    w.price = 0;
    send(w);
    w.tif = 8'd0;
    send(w);
    w.tif = 8'd2;
    w.price = 1;
    send(w);

    // new order fields out of range, one at a time
    for (int field = 0; field < 5; field++) begin
      w = good_order(2);
      case (field)
        0: w.side = 8'd2;
        1: w.ord_type = 8'd4;
        2: w.tif = 8'd3;
        3: w.handle = 1;
        default: w.scope = 8'd1;
      endcase
      send(w);
    end
    send(good_order(2));

    // display quantity: an iceberg, then each field error it can make
    w = good_order(2);
    w.qty = 100;
    w.display = 10;
    send(w);
    w.display = 99;
    send(w);
    w.display = 100;
    send(w);
    w.display = 101;
    send(w);
    w.display = 10;
    w.tif = 8'd1;
    send(w);
    w.tif = 8'd2;
    send(w);
    w.ord_type = 8'd1;
    w.tif = 8'd1;
    w.price = 0;
    send(w);
    w = good_order(2);
    w.qty = 0;
    w.display = 1;
    send(w);
    w = good_order(2);
    w.msg_type = 8'd3;
    w.side = 8'd0;
    w.stp_group = 0;
    w.handle = 32'h66;
    w.qty = 50;
    w.display = 5;
    send(w);
    w.display = 50;
    send(w);
    w = good_order(2);
    w.reserved_mid = 8'h01;
    send(w);
    w = good_cancel(2);
    w.handle = 32'h56;
    w.display = 1;
    send(w);
    w = good_mass_cancel(2);
    w.display = 1;
    send(w);

    w = good_cancel(2);
    w.handle = 32'h55;
    send(w);
    w.side = 8'd1;
    send(w);
    w = good_mass_cancel(2);
    send(w);
    w.instrument = 3;
    send(w);
    w.scope = 8'd1;
    w.instrument = instr_t'(NUM_INSTRUMENTS);
    send(w);
    w = good_order(NUM_PARTICIPANTS + 3);
    send(w);
    w = good_order(2);
    w.instrument = instr_t'(NUM_INSTRUMENTS + 7);
    send(w);
    w = good_order(2);
    w.qty = 0;
    send(w);
    w = good_order(5);
    send(w);
    w = good_order(2);
    w.timestamp = 0;
    send(w);
    settle();
    w = good_order(2);
    w.timestamp = time_of(cycle) + time_ns_t'(TS_AHEAD_MAX_NS) + 1000;
    send(w);
    w = good_order(2);
    w.timestamp = time_of(cycle) + time_ns_t'(TS_AHEAD_MAX_NS) - 200;
    send(w);
    settle();
  endtask

  // every field rule of the stop types and the trigger, each case with its written-out verdict
  int stop_cases = 0;
  int stop_accepted = 0;

  task automatic send_stop_case(order_wire_t w, bit field);
    reason_e reason;
    reason = check(w, time_of(cycle));
    if ((reason == RSN_FIELD) != field) begin
      fail($sformatf("stop case %0d: model gives reason %0d, the rule %s", stop_cases, reason,
                     field ? "FIELD" : "a pass"));
    end
    if (!field) stop_accepted++;
    stop_cases++;
    send(w);
  endtask

  function automatic order_wire_t stop_order(int participant, int ord_type);
    order_wire_t w;
    w = good_order(participant);
    w.ord_type = 8'(ord_type);
    w.trigger = price_t'({$urandom(), $urandom()});
    if (ord_type == 2) w.price = 0;
    return w;
  endfunction

  function automatic order_wire_t stop_replace(int participant, int ord_type);
    order_wire_t w;
    w = stop_order(participant, ord_type);
    w.msg_type = 8'd3;
    w.side = 8'd0;
    w.stp_group = 0;
    w.handle = 32'h77;
    if (ord_type == 0) w.trigger = 0;
    return w;
  endfunction

  task automatic stop_fields();
    order_wire_t w;
    for (int p = 0; p < NUM_PARTICIPANTS; p++) home_write(p, PORT);
    while (home_q.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);

    // new limit and market orders take no trigger
    w = good_order(2);
    w.trigger = 1;
    send_stop_case(w, 1'b1);
    w.trigger = -1;
    send_stop_case(w, 1'b1);
    w = good_order(2);
    w.ord_type = 8'd1;
    w.tif = 8'd1;
    w.price = 0;
    send_stop_case(w, 1'b0);
    w.trigger = 64'h8000_0000_0000_0000;
    send_stop_case(w, 1'b1);

    // new stop: day, price 0, display 0, any trigger
    w = stop_order(2, 2);
    send_stop_case(w, 1'b0);
    w.trigger = 0;
    send_stop_case(w, 1'b0);
    w.trigger = -price_t'(12345);
    send_stop_case(w, 1'b0);
    w.tif = 8'd1;
    send_stop_case(w, 1'b1);
    w.tif = 8'd2;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 2);
    w.price = 7;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 2);
    w.qty = 100;
    w.display = 1;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 2);
    w.reserved_hi[63] = 1'b1;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 2);
    w.qty = 0;
    send_stop_case(w, 1'b0);

    // new stop limit: day, display 0, price and trigger used
    w = stop_order(2, 3);
    send_stop_case(w, 1'b0);
    w.price = 0;
    w.trigger = 0;
    send_stop_case(w, 1'b0);
    w = stop_order(2, 3);
    w.tif = 8'd1;
    send_stop_case(w, 1'b1);
    w.tif = 8'd2;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 3);
    w.qty = 100;
    w.display = 5;
    send_stop_case(w, 1'b1);
    w = stop_order(2, 3);
    w.side = 8'd1;
    send_stop_case(w, 1'b0);
    w.side = 8'd2;
    send_stop_case(w, 1'b1);

    // ord_type past the stop limit, and the low two bits it keeps in the reject
    for (int t = 4; t < 8; t++) begin
      w = stop_order(2, 3);
      w.ord_type = 8'(t);
      send_stop_case(w, 1'b1);
    end
    w = stop_order(2, 2);
    w.ord_type = 8'h86;
    send_stop_case(w, 1'b1);

    // cancel and mass cancel: ord_type 0 and trigger 0
    w = good_cancel(2);
    w.handle = 32'h58;
    w.trigger = 9;
    send_stop_case(w, 1'b1);
    w.trigger = 0;
    w.ord_type = 8'd2;
    send_stop_case(w, 1'b1);
    w.ord_type = 8'd3;
    send_stop_case(w, 1'b1);
    w = good_mass_cancel(2);
    w.trigger = 9;
    send_stop_case(w, 1'b1);
    w.trigger = 0;
    w.ord_type = 8'd3;
    send_stop_case(w, 1'b1);

    // replace of a limit order: trigger 0
    w = stop_replace(2, 0);
    send_stop_case(w, 1'b0);
    w.trigger = 3;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 0);
    w.ord_type = 8'd1;
    w.price = 0;
    send_stop_case(w, 1'b1);
    w.ord_type = 8'd4;
    send_stop_case(w, 1'b1);

    // replace of a stop: price 0, display 0, trigger used
    w = stop_replace(2, 2);
    send_stop_case(w, 1'b0);
    w.trigger = 0;
    send_stop_case(w, 1'b0);
    w = stop_replace(2, 2);
    w.price = 1;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 2);
    w.qty = 100;
    w.display = 10;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 2);
    w.tif = 8'd1;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 2);
    w.side = 8'd1;
    send_stop_case(w, 1'b1);

    // replace of a stop limit: display 0, price and trigger used
    w = stop_replace(2, 3);
    send_stop_case(w, 1'b0);
    w = stop_replace(2, 3);
    w.qty = 100;
    w.display = 10;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 3);
    w.tif = 8'd2;
    send_stop_case(w, 1'b1);
    w = stop_replace(2, 3);
    w.stp_group = 1;
    send_stop_case(w, 1'b1);
    settle();
  endtask

  // a short run, a long run and a clean message after each
  task automatic length_runs();
    send(good_order(3), 3, 3);
    send(good_order(3));
    send(good_order(3), 11, 11);
    send(good_order(3));
    send(good_order(3), 1, 1);
    send(good_order(3), 9, 9);
    send(good_order(3));
    settle();
  endtask

  task automatic rate_window_run();
    rate_window = 32'd2000;
    rate_limit  = 16'd3;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 6; i++) send(good_order(4));
    for (int i = 0; i < 2; i++) send(good_order(6));
    settle();
    repeat (700) @(posedge clk);
    for (int i = 0; i < 5; i++) send(good_order(4));
    settle();
    rate_window = 32'd0;
    rate_limit  = 16'd0;
    repeat (2) @(posedge clk);
  endtask

  task automatic random_traffic(int count);
    order_wire_t w;
    gap_percent = 30;
    ready_percent = 60;
    rate_window = 32'd3000;
    rate_limit = 16'd4;
    repeat (2) @(posedge clk);
    for (int i = 0; i < count; i++) begin
      w = good_order($urandom_range(NUM_PARTICIPANTS + 1));
      case ($urandom_range(
          9
      ))
        0: w.msg_type = 8'($urandom_range(6));
        1: w.qty = 0;
        2: w.timestamp = w.timestamp - 2000;
        4: w.display = qty_t'($urandom_range(1100));
        3: send(w, $urandom_range(12, 1), $urandom_range(12, 1));
        5: begin
          w.ord_type = 8'($urandom_range(3, 2));
          w.trigger = price_t'({$urandom(), $urandom()});
          if (w.ord_type == 8'd2 && $urandom_range(3) != 0) w.price = 0;
          if ($urandom_range(3) == 0) w.msg_type = 8'($urandom_range(4, 1));
        end
        6: w.trigger = price_t'($urandom_range(1));
        default: ;
      endcase
      send(w);
      while (beat_q.size() > 16) begin
        enable <= $urandom_range(9) != 0;
        @(posedge clk);
      end
    end
    enable <= 1'b1;
    settle();
    gap_percent = 0;
    ready_percent = 100;
    rate_window = 32'd0;
    rate_limit = 16'd0;
    repeat (2) @(posedge clk);
  endtask

  // queued messages stay ahead of the marker, and a partial message is dropped
  task automatic disconnect_run();
    ready_percent = 0;
    for (int i = 0; i < 3; i++) send(good_order(7));
    send(good_order(7), 4, 9);
    while (beat_q.size() > 0) @(posedge clk);
    // past the next rotation boundary, so the marker slot differs from the messages' slot
    repeat (400) @(posedge clk);
    link_up <= 1'b0;
    repeat (6) @(posedge clk);
    ready_percent = 100;
    repeat (20) @(posedge clk);
    link_up <= 1'b1;
    settle();
    if (markers_seen != 1) fail($sformatf("%0d disconnect markers", markers_seen));
  endtask

  // drop the link a number of cycles after the last beat of a message is taken,
  // then bring it back and wait for the marker
  task automatic drop_after(order_wire_t w, int delay);
    int markers_before;
    markers_before = markers_seen;
    send(w);
    do @(posedge clk); while (!(rx_valid && rx_ready && rx_last));
    repeat (delay) @(posedge clk);
    link_up <= 1'b0;
    repeat (4) @(posedge clk);
    link_up <= 1'b1;
    settle();
    if (markers_seen != markers_before + 1) fail("no marker after the drop");
  endtask

  // a marker behind a message stamped ahead of i_time takes that timestamp and its
  // slot, whether the message is still in the pipeline at the drop or has left it.
  // Runs after the reset, which brings the last accepted timestamp back to 0.
  task automatic marker_stamp_run();
    int delays[4] = '{0, 1, 2, 20};
    order_wire_t w;
    time_ns_t period;
    port_t message_slot;
    port_t arrival_slot;
    home_write(8, PORT);
    while (home_q.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
    foreach (delays[i]) begin
      while (time_of(cycle) % ROTATE_NS >= 100) @(posedge clk);
      period = time_of(cycle) - time_of(cycle) % ROTATE_NS;
      w = good_order(8);
      w.timestamp = period + ROTATE_NS + ROTATE_NS / 2;
      drop_after(w, delays[i]);
      message_slot = slot_of(w.timestamp);
      arrival_slot = slot_of(marker_out.arrival);
      if (marker_out.timestamp != w.timestamp || marker_out.slot != message_slot) begin
        fail($sformatf(
             "marker after %0d cycles: ts %0d slot %0d, expected ts %0d slot %0d",
             delays[i],
             marker_out.timestamp,
             marker_out.slot,
             w.timestamp,
             message_slot
             ));
      end
      if (marker_out.arrival >= w.timestamp || arrival_slot == message_slot) begin
        fail($sformatf(
             "marker after %0d cycles: arrival %0d does not test the stamp",
             delays[i],
             marker_out.arrival
             ));
      end
    end
    if (stamp_from_stage_two == 0) fail("no marker stamp taken from stage 2");

    // plain case, the arrival is past the last timestamp
    while (time_of(cycle) <= model_last_ts + ROTATE_NS) @(posedge clk);
    w = good_order(8);
    drop_after(w, 1);
    arrival_slot = slot_of(marker_out.arrival);
    if (marker_out.timestamp != marker_out.arrival || marker_out.timestamp <= w.timestamp
        || marker_out.slot != arrival_slot) begin
      fail($sformatf(
           "plain marker: ts %0d arrival %0d slot %0d after message ts %0d",
           marker_out.timestamp,
           marker_out.arrival,
           marker_out.slot,
           w.timestamp
           ));
    end
  endtask

  // drop the link for a number of cycles and wait for the marker
  task automatic link_drop(int down);
    int markers_before;
    markers_before = markers_seen;
    link_up <= 1'b0;
    repeat (down) @(posedge clk);
    link_up <= 1'b1;
    settle();
    if (markers_seen != markers_before + 1) fail("no marker after the drop");
  endtask

  // send one message of participant 9 with the given timestamp and check the output it makes
  task automatic send_stamped(time_ns_t timestamp, reason_e reason, string what);
    order_wire_t w;
    int held_before;
    w = good_order(9);
    w.timestamp = timestamp;
    held_before = hold_seen;
    send(w);
    settle();
    if (reason == RSN_NONE && hold_seen != held_before + 1) begin
      fail($sformatf("%s: ts %0d not accepted", what, w.timestamp));
    end
    if (reason != RSN_NONE
        && (hold_seen != held_before || reject_out.clord_id != w.clord_id
        || reject_out.reason != reason)) begin
      fail($sformatf(
           "%s: ts %0d gave reason %0d, expected %0d",
           what,
           w.timestamp,
           (hold_seen != held_before) ? RSN_NONE : reject_out.reason,
           reason
           ));
    end
  endtask

  // a marker stamped with its drop time becomes the last accepted timestamp, so a message
  // stamped between the previous message and the marker is a TS_REGRESSION reject, for one
  // drop and for two drops in a row
  task automatic marker_regression_run();
    time_ns_t first_ts;
    time_ns_t marker_ts;
    int markers_before;
    home_write(9, PORT);
    while (home_q.size() > 0) @(posedge clk);
    while (time_of(cycle) <= model_last_ts + 2 * ROTATE_NS) @(posedge clk);

    first_ts = time_of(cycle) - 20;
    send_stamped(first_ts, RSN_NONE, "first message");
    repeat (100) @(posedge clk);
    link_drop(20);
    repeat (10) @(posedge clk);
    marker_ts = marker_out.timestamp;
    if (marker_ts <= first_ts + 1) fail($sformatf("marker ts %0d does not test", marker_ts));
    send_stamped(first_ts + 1, RSN_TS_REGRESSION, "below the marker");
    send_stamped(marker_ts - 1, RSN_TS_REGRESSION, "just below the marker");
    send_stamped(marker_ts, RSN_NONE, "at the marker");

    // back-to-back drops, the second after the first marker has been queued
    first_ts = marker_ts;
    markers_before = markers_seen;
    link_up <= 1'b0;
    repeat (20) @(posedge clk);
    link_up <= 1'b1;
    repeat (2) @(posedge clk);
    link_drop(3);
    if (markers_seen != markers_before + 2 || marker_out.timestamp <= first_ts + 1) begin
      fail($sformatf("second marker ts %0d after %0d", marker_out.timestamp, first_ts));
    end
    marker_ts = marker_out.timestamp;
    send_stamped(first_ts + 1, RSN_TS_REGRESSION, "below both markers");
    send_stamped(marker_ts - 1, RSN_TS_REGRESSION, "between the markers");
    send_stamped(marker_ts + 1, RSN_NONE, "above the second marker");
  endtask

  // reset in mid-message, the first beat waits for init and is taken at once
  task automatic reset_run();
    order_wire_t w;
    send(good_order(1));
    send(good_order(1), 5, 9);
    repeat (12) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    beat_q.delete();
    model_reset();
    send(good_order(1));
    rst_n <= 1'b1;
    link_prev = 1'b0;
    @(posedge clk);
    while (!init_done) begin
      if (rx_ready) fail("tready before init");
      @(posedge clk);
    end
    if (!rx_ready || !rx_valid) fail("first beat not offered in the first cycle after init");
    settle();
    w = good_order(0);
    if (PORT == 0) begin
      send(w);
      settle();
    end
  endtask

  initial begin
    rst_n = 1'b0;
    enable = 1'b1;
    link_up = 1'b1;
    link_prev = 1'b1;
    rx_valid = 1'b0;
    rx_data = '0;
    rx_last = 1'b0;
    rate_window = '0;
    rate_limit = '0;
    home_wr_valid = 1'b0;
    home_wr_part = '0;
    home_wr_port = '0;
    hold_ready = 1'b1;
    rej_ready = 1'b1;
    time_base = {$urandom(), $urandom()} >> 8;
    now = time_of(0);
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    $display("phase reasons %0d", cycle);
    every_reason();
    $display("phase stop fields %0d", cycle);
    stop_fields();
    $display("phase length %0d", cycle);
    length_runs();
    $display("phase rate %0d", cycle);
    rate_window_run();
    $display("phase random %0d", cycle);
    random_traffic(300);
    $display("phase disconnect %0d", cycle);
    disconnect_run();
    $display("phase reset %0d", cycle);
    reset_run();
    $display("phase marker stamp %0d", cycle);
    marker_stamp_run();
    $display("phase marker regression %0d", cycle);
    marker_regression_run();

    if (hold_q.size() != 0 || rej_q.size() != 0) begin
      fail($sformatf("%0d held and %0d rejects never came out", hold_q.size(), rej_q.size()));
    end
    foreach (reason_seen[r]) $display("reason %0d seen %0d times", r, reason_seen[r]);
    for (int r = 1; r <= 9; r++) begin
      if (!reason_seen.exists(r)) fail($sformatf("reason %0d never produced", r));
    end
    $display("ingress: %0d held, %0d markers, %0d marker stamps from stage 2", hold_seen,
             markers_seen, stamp_from_stage_two);
    $display("ingress: last beat to hold valid at most %0d cycles", latency_max);
    $display("ingress: busy in %0d cycles, %0d of them for a pending marker", busy_cycles,
             busy_marker_cycles);
    if (busy_cycles == 0 || busy_marker_cycles == 0) fail("busy output not exercised");
    $display("ingress: display quantity accepted %0d, rejected for FIELD %0d", display_accepted,
             display_rejected);
    if (display_accepted == 0 || display_rejected == 0) fail("display quantity checks not reached");
    $display("ingress: %0d stop field cases, %0d of them passing", stop_cases, stop_accepted);
    if (stop_cases == 0 || stop_accepted == 0) fail("stop field cases not run");
    if (latency_max > 4) fail("last beat to hold valid above 4 cycles");
    if (errors == 0 && hold_seen > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
