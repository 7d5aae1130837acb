module tb_lme_seq
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS = 8,
    parameter int HOLD_DEPTH   = 512
);

  localparam int G = NUM_GATEWAYS;
  localparam int WATCHDOG = 400_000;

  logic clk = 1'b0;

  always #5 clk = !clk;

  `include "lme_seq_dut.svh"

  // expected entries
  typedef struct {
    msg_t msg;
    bit late;
    bit delayed;
    int w;
    longint unsigned taken;
  } held_t;

  held_t held_q[G][$];
  msg_t immediate_q[$];
  bit have_top_key;
  logic [67:0] top_key;

  // Model of the windows of doc/interface.rst (Sequencing). The sequencer registers its inputs
  // before the windows, so they see i_time two cycles late and HOLD_W one cycle late: W_L takes
  // the advance of the time two cycles back, and the horizon is that time less W_R.
  int unsigned model_wl;
  int unsigned model_wr;
  int unsigned model_fall;
  time_ns_t model_h;
  time_ns_t model_h_prev;
  time_ns_t model_time_one;
  time_ns_t model_time_two;
  bit model_started;

  // directed messages, per port: a timestamp, or the lead of the timestamp over the arrival
  typedef struct {
    bit relative;
    longint value;
  } inject_t;

  inject_t inject_q[G][$];
  int admin_inject = 0;
  longint unsigned admin_id;
  longint unsigned released_ids[$];
  longint unsigned release_cycle[longint unsigned];

  // scenario
  string test_name;
  int messages;
  int period;
  int delay_low;
  int delay_high;
  int ready_percent;
  int reject_percent;
  int late_percent_max;

  // counters
  int errors = 0;
  longint unsigned cycle = 0;
  time_ns_t time_base;
  seq_t next_seq;
  int generated = 0;
  int released = 0;
  int released_late = 0;
  int late_pulses = 0;
  int ordered_checks = 0;
  longint unsigned id_counter = 1;
  time_ns_t last_ts[G];
  longint unsigned present_cycle[G];
  int wait_cycles[G];
  bit gen_enable = 1'b0;
  bit rotate_round = 1'b0;
  bit last_transfer = 1'b0;
  bit last_stall = 1'b0;
  bit last_replay = 1'b0;
  seq_msg_t last_msg;
  seq_t last_seen_seq;
  bit seen_any = 1'b0;
  int latency_gap = 0;
  int latency_port = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;

  function automatic time_ns_t time_of(longint unsigned at_cycle);
    return time_base + time_ns_t'((at_cycle * 25) / 8);
  endfunction

  function automatic port_t slot_of(time_ns_t ts);
    return port_t'((ts / ROTATE_NS) % G);
  endfunction

  function automatic logic [67:0] key_of(msg_t msg);
    int rank;
    rank = (int'(msg.port) - int'(msg.slot) + G) % G;
    return {msg.timestamp, 4'(rank)};
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  // a directed message, stamped as asked
  function automatic msg_t make_directed(int port, longint unsigned at_cycle, inject_t stamp);
    msg_t msg;
    msg = '0;
    msg.kind = KIND_GATEWAY;
    msg.port = port_t'(port);
    msg.msg_type = MSG_NEW;
    msg.clord_id = id_counter;
    msg.arrival = time_of(at_cycle - 4);
    msg.timestamp = stamp.relative ? time_ns_t'(longint'(msg.arrival) + stamp.value)
        : time_ns_t'(stamp.value);
    if (msg.timestamp < last_ts[port]) begin
      msg.timestamp = last_ts[port];
    end
    msg.slot = slot_of(msg.timestamp);
    return msg;
  endfunction

  function automatic msg_t make_held(int port, longint unsigned at_cycle);
    msg_t msg;
    time_ns_t arrival;
    time_ns_t ts;
    int delay;
    msg = '0;
    arrival = time_of(at_cycle - 4);
    delay = $urandom_range(delay_high, delay_low);
    ts = (time_ns_t'(delay) > arrival) ? '0 : arrival - time_ns_t'(delay);
    if (ts < last_ts[port]) begin
      ts = last_ts[port];
    end
    msg.kind = ($urandom_range(99) < 2) ? KIND_DISCONNECT : KIND_GATEWAY;
    msg.port = port_t'(port);
    msg.msg_type = MSG_NEW;
    msg.participant = part_t'($urandom());
    msg.clord_id = id_counter;
    msg.timestamp = ts;
    msg.arrival = arrival;
    msg.slot = slot_of(ts);
    // every field the queue stores, the display quantity among them, must come out unchanged
    if (msg.kind == KIND_GATEWAY) begin
      msg.msg_type = msg_type_e'($urandom_range(4, 1));
      msg.side = side_e'($urandom_range(1));
      msg.ord_type = ord_type_e'($urandom_range(3));
      msg.tif = tif_e'($urandom_range(2));
      msg.instrument = instr_t'($urandom());
      msg.price = price_t'({$urandom(), $urandom()});
      msg.trigger = price_t'({$urandom(), $urandom()});
      msg.qty = qty_t'($urandom());
      msg.display = ($urandom_range(1) == 0) ? '0 : qty_t'($urandom());
      msg.handle = handle_t'($urandom());
      msg.stp_group = stp_group_t'($urandom());
      msg.scope = 8'($urandom_range(1));
    end
    return msg;
  endfunction

  function automatic msg_t make_immediate(int source);
    msg_t msg;
    msg = '0;
    msg.kind = (source == G) ? KIND_ADMIN : KIND_REJECT;
    msg.reason = (source == G) ? RSN_NONE : RSN_FIELD;
    msg.admin_op = (source == G) ? ADMIN_CHECKPOINT : ADMIN_NONE;
    msg.port = port_t'(source % G);
    msg.clord_id = id_counter;
    msg.timestamp = time_of(cycle);
    // a reject keeps two bits of its ord_type, and the queue must carry both
    if (source != G) msg.ord_type = ord_type_e'($urandom_range(3));
    return msg;
  endfunction

  task automatic clear_model();
    for (int p = 0; p < G; p++) begin
      held_q[p].delete();
      last_ts[p] = '0;
      wait_cycles[p] = 0;
    end
    immediate_q.delete();
    have_top_key = 1'b0;
    next_seq = 1;
    seen_any = 1'b0;
    last_transfer = 1'b0;
    last_stall = 1'b0;
  endtask

  // output checks
  task automatic check_release(seq_msg_t rel);
    msg_t msg;
    held_t expect_held;
    logic [67:0] key;
    msg = rel.msg;
    if (rel.seq != next_seq) begin
      fail($sformatf("seq %0d, expected %0d", rel.seq, next_seq));
    end
    next_seq = rel.seq + 1;
    released++;
    if (msg.kind == KIND_GATEWAY || msg.kind == KIND_DISCONNECT) begin
      if (held_q[msg.port].size() == 0) begin
        fail($sformatf("held id %0d from port %0d not expected", msg.clord_id, msg.port));
        return;
      end
      expect_held = held_q[msg.port].pop_front();
      if (expect_held.msg != msg) begin
        fail($sformatf(
             "port %0d released id %0d, expected id %0d",
             msg.port,
             msg.clord_id,
             expect_held.msg.clord_id
             ));
        return;
      end
      if (rel.late != expect_held.late) begin
        fail($sformatf(
             "id %0d late %0d, expected %0d (arrival %0d ts %0d w %0d)",
             msg.clord_id,
             rel.late,
             expect_held.late,
             msg.arrival,
             msg.timestamp,
             expect_held.w
             ));
      end
      released_ids.push_back(msg.clord_id);
      if (rel.late) begin
        released_late++;
      end else begin
        // no larger key released earlier, whatever the windows were, unless this message waited
        // at a full queue
        key = key_of(msg);
        if (!expect_held.delayed) begin
          if (have_top_key && top_key > key) begin
            fail($sformatf(
                 "id %0d key %h released after key %h (own w %0d)",
                 msg.clord_id,
                 key,
                 top_key,
                 expect_held.w
                 ));
          end
          ordered_checks++;
        end
        if (!have_top_key || top_key < key) begin
          top_key = key;
          have_top_key = 1'b1;
        end
      end
    end else begin
      if (rel.late) begin
        fail("immediate message flagged late");
      end
      if (immediate_q.size() == 0 || immediate_q[0] != msg) begin
        fail($sformatf("immediate id %0d out of order", msg.clord_id));
        return;
      end
      void'(immediate_q.pop_front());
    end
  endtask

  // one clock: sample what crossed at this edge, then drive the next cycle
  // the windows of the next cycle
  task automatic model_windows();
    int unsigned advance;
    int unsigned wl_next;
    int unsigned reach_w;
    time_ns_t reach;
    model_h_prev = model_h;
    if (!rst_n) begin
      model_wl = 0;
      model_wr = 0;
      model_fall = 0;
      model_h = '0;
      model_started = 1'b0;
    end else begin
      advance = 0;
      if (model_started && model_time_one > model_time_two) begin
        advance = (model_time_one - model_time_two > 16383) ? 16383
            : int'(model_time_one - model_time_two);
      end
      // W_L follows HOLD_W down at once, and up by the advance of the time
      if (int'(hold_w) <= model_wl || model_wl + advance >= int'(hold_w)) begin
        wl_next = hold_w;
      end else begin
        wl_next = model_wl + advance;
      end
      // W_R keeps its value, or W_L's if larger, until W_L has not fallen for 8 cycles
      if (int'(hold_w) < model_wl) begin
        model_fall = SEQ_W_FALL_CYCLES;
      end else if (model_fall > 0) begin
        model_fall--;
      end
      reach_w = model_wr;
      model_wr = (model_fall > 0 && model_wr > wl_next) ? model_wr : wl_next;
      model_wl = wl_next;
      // H: the largest time less W_R, never below 0
      reach = (model_time_two >= time_ns_t'(reach_w)) ? model_time_two - time_ns_t'(reach_w) : '0;
      if (reach > model_h) begin
        model_h = reach;
      end
      model_started = 1'b1;
    end
    model_time_two = model_time_one;
    model_time_one = now;
  endtask

  // idle covers every message inside the sequencer and at its inputs, in the same cycle
  function automatic bit expect_idle();
    if ((|hold_valid) || (|rej_valid) || admin_valid || immediate_q.size() != 0) begin
      return 1'b0;
    end
    for (int p = 0; p < G; p++) begin
      if (held_q[p].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_of(cycle + 1);
    if (rst_n) begin
      if (idle != expect_idle()) begin
        fail($sformatf("idle %0d, expected %0d", idle, expect_idle()));
      end
      if (last_replay && out_valid && !last_stall) begin
        fail("output loaded while replay is set");
      end
      if (rpl_take) begin
        next_seq = rpl_seq + 1;
      end
      // inputs
      for (int p = 0; p < G; p++) begin
        if (hold_valid[p] && hold_ready[p]) begin
          held_t entry;
          entry.msg = hold_msg[p];
          entry.w = int'(model_wl);
          entry.late = ({1'b0, hold_msg[p].arrival} + 65'(SEQ_D_NS))
              > ({1'b0, hold_msg[p].timestamp} + 65'(model_wl));
          entry.delayed = cycle != present_cycle[p];
          entry.taken = cycle;
          held_q[p].push_back(entry);
          last_ts[p] = hold_msg[p].timestamp;
        end
        if (rej_valid[p] && rej_ready[p]) begin
          immediate_q.push_back(rej_msg[p]);
        end
      end
      if (admin_valid && admin_ready) begin
        immediate_q.push_back(admin_msg);
      end

      // output handshake rules
      if (last_stall && (!out_valid || out_msg != last_msg)) begin
        fail("output changed while stalled");
      end
      if (out_valid && (!seen_any || out_msg.seq != last_seen_seq)) begin
        if (out_msg.release_time != time_of(cycle - 1)) begin
          fail($sformatf("release time %0d, expected %0d", out_msg.release_time, time_of(cycle - 1)
               ));
        end
        // a held message that is not late leaves once its timestamp is at most the horizon of
        // the loading cycle
        if ((out_msg.msg.kind == KIND_GATEWAY || out_msg.msg.kind == KIND_DISCONNECT)
            && !out_msg.late && out_msg.msg.timestamp > model_h_prev) begin
          fail($sformatf(
               "id %0d stamped %0d released with the horizon at %0d",
               out_msg.msg.clord_id,
               out_msg.msg.timestamp,
               model_h_prev
               ));
        end
        release_cycle[out_msg.msg.clord_id] = cycle - 1;
        // cycles from the transfer into the queue to the first cycle of o_valid
        if (out_msg.msg.kind == KIND_GATEWAY && held_q[out_msg.msg.port].size() > 0
            && held_q[out_msg.msg.port][0].msg.clord_id == out_msg.msg.clord_id) begin
          int latency;
          latency = int'(cycle - held_q[out_msg.msg.port][0].taken);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency > 8 && test_name == "latency")
            $display(
                "slow id %0d port %0d latency %0d at cycle %0d",
                out_msg.msg.clord_id,
                out_msg.msg.port,
                latency,
                cycle
            );
        end
        seen_any = 1'b1;
        last_seen_seq = out_msg.seq;
      end
      if (out_valid && out_ready) begin
        if (last_transfer) begin
          fail("two releases in consecutive cycles");
        end
        check_release(out_msg);
      end
      if (late) begin
        late_pulses++;
      end
      last_transfer = out_valid && out_ready;
      last_stall = out_valid && !out_ready;
      last_msg = out_msg;
    end
    last_replay = replay;
    model_windows();

    // drive
    out_ready <= ($urandom_range(99) < ready_percent);
    for (int p = 0; p < G; p++) begin
      if (hold_valid[p] && !hold_ready[p] && rst_n) begin
        // held until taken
      end else begin
        bit start;
        bit injected;
        start = 1'b0;
        injected = inject_q[p].size() > 0;
        if (injected) begin
          hold_msg[p] <= make_directed(p, cycle + 1, inject_q[p].pop_front());
          present_cycle[p] <= cycle + 1;
          id_counter++;
        end else if (gen_enable && generated < messages) begin
          if (test_name == "rotate") begin
            start = rotate_round;
          end else if (test_name == "latency") begin
            start = (latency_gap == 0) && (p == latency_port);
          end else if (wait_cycles[p] <= 0) begin
            start = 1'b1;
          end
        end
        if (start) begin
          hold_msg[p] <= make_held(p, cycle + 1);
          present_cycle[p] <= cycle + 1;
          id_counter++;
          generated++;
          wait_cycles[p] = period + ((test_name == "burst") ? 0 : int'($urandom_range(period)));
        end
        hold_valid[p] <= start || injected;
      end
      wait_cycles[p]--;
      if (!(rej_valid[p] && !rej_ready[p] && rst_n)) begin
        bit want;
        want = gen_enable && ($urandom_range(999) < reject_percent);
        if (want) begin
          rej_msg[p] <= make_immediate(p);
          id_counter++;
        end
        rej_valid[p] <= want;
      end
    end
    if (latency_gap == 0) begin
      latency_gap  = 60;
      latency_port = $urandom_range(G - 1);
    end else begin
      latency_gap--;
    end
    if (!(admin_valid && !admin_ready && rst_n)) begin
      bit want;
      want = (admin_inject > 0) || (gen_enable && ($urandom_range(999) < reject_percent / 2));
      if (want) begin
        admin_msg <= make_immediate(G);
        admin_id = id_counter;
        id_counter++;
        if (admin_inject > 0) admin_inject--;
      end
      admin_valid <= want;
    end
  end

  // ---------------------------------------------------------------- directed cases

  // one directed message; returns its id once it is presented
  task automatic send(int port, bit relative, longint value, output longint unsigned id);
    inject_q[port].push_back('{relative: relative, value: value});
    do begin
      @(posedge clk);
      #1;
    end while (inject_q[port].size() != 0);
    id = hold_msg[port].clord_id;
  endtask

  // until the windows have reached HOLD_W
  task automatic settle();
    do begin
      @(posedge clk);
      #1;
    end while (model_wl != hold_w || model_wr != hold_w);
    run_cycles(4);
  endtask

  task automatic wait_time(time_ns_t at);
    while (now < at) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_released(longint unsigned id, int limit);
    int guard;
    guard = 0;
    while (!release_cycle.exists(id) && guard < limit) begin
      @(posedge clk);
      #1;
      guard++;
    end
    if (!release_cycle.exists(id)) begin
      fail($sformatf("id %0d not released within %0d cycles", id, limit));
    end
  endtask

  function automatic int order_of(longint unsigned id);
    foreach (released_ids[i]) begin
      if (released_ids[i] == id) return i;
    end
    return -1;
  endfunction

  // HOLD_W raised while a message waits, then a message with an earlier timestamp from another
  // port: raised before the waiting message is due, the earlier one must leave first; raised
  // after its release, the earlier one is late
  task automatic test_raise();
    longint unsigned id_early;
    longint unsigned id_later;
    time_ns_t start;
    for (int round = 0; round < 2; round++) begin
      hold_w <= 14'd100;
      settle();
      send(1, 1'b1, 300, id_later);
      start = hold_msg[1].arrival;
      if (round == 0) begin
        wait_time(start + 200);
      end else begin
        wait_released(id_later, 400);
        wait_time(start + 420);
      end
      hold_w <= 14'd5000;
      wait_time(start + 537 + 13);
      send(0, 1'b0, longint'(start + 250), id_early);
      $display("raise round %0d: stamps %0d and %0d, arrival %0d, W_L %0d at the raise to 5000", round,
               start + 250, start + 300, hold_msg[0].arrival, model_wl);
      wait_released(id_early, 3000);
      wait_released(id_later, 3000);
      if (round == 0 && order_of(id_early) > order_of(id_later)) begin
        fail($sformatf("round 0: id %0d stamped %0d left after id %0d stamped %0d", id_early,
                       start + 250, id_later, start + 300));
      end
      drain();
    end
  endtask

  // HOLD_W falls while messages wait and others are on their way: W_R holds for
  // SEQ_W_FALL_CYCLES cycles, then every waiting message leaves in key order
  task automatic test_fall();
    longint unsigned id;
    longint unsigned ids[$];
    longint unsigned fall_cycle;
    hold_w <= 14'd5000;
    settle();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < G; p++) begin
        inject_q[p].push_back('{relative: 1'b1, value: -longint'($urandom_range(40))});
      end
      run_cycles(12);
    end
    run_cycles(20);
    // in flight: presented from two cycles before to three after the write, some of them late
    // with the small window
    for (int step = 0; step < 6; step++) begin
      if (step == 2) begin
        hold_w <= 14'd100;
        fall_cycle = cycle;
      end
      inject_q[step % G].push_back('{relative: 1'b1, value: (step % 2 == 0) ? -20 : -50});
      @(posedge clk);
      #1;
    end
    run_cycles(400);
    foreach (held_q[p]) begin
      if (held_q[p].size() != 0) begin
        fail($sformatf("port %0d holds %0d messages 400 cycles after the fall", p, held_q[p].size()));
      end
    end
    foreach (release_cycle[i]) begin
      if (release_cycle[i] >= fall_cycle && release_cycle[i] < fall_cycle + SEQ_W_FALL_CYCLES) begin
        fail($sformatf("id %0d released %0d cycles after the fall", i, release_cycle[i] - fall_cycle));
      end
    end
    ids = released_ids;
    $display("fall: %0d messages released, the first %0d cycles after the write", ids.size(),
             (ids.size() > 0) ? release_cycle[ids[0]] - fall_cycle : 0);
    drain();
  endtask

  // live numbers after a replay: each record that the allocator takes sets the next number, and
  // nothing is loaded while replay is set
  task automatic replay_round(int records, seq_t first, seq_t expected);
    longint unsigned id;
    replay <= 1'b1;
    run_cycles(3);
    admin_inject = 1;
    run_cycles(2);
    id = admin_id;
    for (int r = 0; r < records; r++) begin
      rpl_seq  <= first + seq_t'(r);
      rpl_take <= 1'b1;
      @(posedge clk);
      rpl_take <= 1'b0;
      run_cycles(2);
    end
    run_cycles(20);
    if (out_valid) begin
      fail("output valid while replay is set");
    end
    if (idle) begin
      fail("idle while an admin command waits in replay");
    end
    // the last take may come in the cycle before replay is cleared
    if (records > 0) begin
      rpl_seq  <= first + seq_t'(records - 1);
      rpl_take <= 1'b1;
    end
    @(posedge clk);
    rpl_take <= 1'b0;
    replay <= 1'b0;
    while (!(out_valid && out_ready)) begin
      @(posedge clk);
      #1;
    end
    if (out_msg.msg.clord_id != id || out_msg.seq != expected) begin
      fail($sformatf("after replay: id %0d seq %0d, expected id %0d seq %0d", out_msg.msg.clord_id,
                     out_msg.seq, id, expected));
    end
    run_cycles(4);
  endtask

  task automatic test_seqload();
    longint unsigned id;
    send(0, 1'b1, 0, id);
    drain();
    // from reset, 27 records replayed
    do_reset(3);
    run_cycles(3);
    replay_round(27, seq_t'(1), seq_t'(28));
    send(1, 1'b1, 0, id);
    drain();
    // a replay that stops at an error after three records
    replay_round(3, seq_t'(30), seq_t'(33));
    // a replay that takes nothing
    replay_round(0, seq_t'(0), seq_t'(34));
    send(2, 1'b1, 0, id);
    drain();
    if (next_seq != seq_t'(36)) begin
      fail($sformatf("next number %0d after the replays, expected 36", next_seq));
    end
  endtask

  task automatic set_profile(string name);
    test_name = name;
    period = 8;
    delay_low = 0;
    delay_high = 200;
    ready_percent = 100;
    reject_percent = 0;
    hold_w = 14'd1000;
    case (name)
      "burst": begin
        messages = 1200;
        hold_w = 14'd10000;
        delay_high = 100;
      end
      "rotate": begin
        messages = 40 * G;
        period = 90;
        hold_w = 14'd2000;
        delay_low = 20;
        delay_high = 20;
      end
      "raise", "fall", "seqload": begin
        messages = 0;
        hold_w = 14'd100;
      end
      "latency": begin
        messages = 100;
        period = 40 * G;
        hold_w = 14'd0;
        delay_high = 0;
      end
      "edge": begin
        messages = 1500;
        period = 4 * G;
        hold_w = 14'($urandom_range(9000, 100));
        delay_low = int'(hold_w) - 64 - 3;
        delay_high = int'(hold_w) - 64 + 3;
      end
      "wchange": begin
        messages = 1500;
        period = 5 * G;
        hold_w = 14'd10000;
        delay_high = 50;
        reject_percent = 20;
      end
      "backpressure": begin
        messages = 1500;
        period = 3 * G;
        ready_percent = 30;
        delay_high = 1200;
        reject_percent = 50;
      end
      default: begin
        messages = 2500;
        period = 2 * G;
        ready_percent = 40 + $urandom_range(60);
        hold_w = 14'($urandom_range(10000));
        delay_high = $urandom_range(12000);
        reject_percent = $urandom_range(150);
      end
    endcase
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int guard;
    gen_enable = 1'b0;
    guard = 0;
    while (guard < 200_000) begin
      @(posedge clk);
      guard++;
      if (idle && !(|hold_valid) && !(|rej_valid) && !admin_valid && guard > 16) begin
        break;
      end
    end
    run_cycles(4);
  endtask

  task automatic do_reset(int count);
    rst_n <= 1'b0;
    gen_enable = 1'b0;
    run_cycles(count);
    clear_model();
    rst_n <= 1'b1;
  endtask

  int lost;

  initial begin
    string name;
    longint unsigned reset_at;
    if (!$value$plusargs("test=%s", name)) begin
      name = "random";
    end
    time_base = {$urandom(), $urandom()} >> $urandom_range(40, 2);
    rst_n = 1'b0;
    replay = 1'b0;
    rpl_take = 1'b0;
    rpl_seq = '0;
    hold_valid = '0;
    rej_valid = '0;
    admin_valid = 1'b0;
    out_ready = 1'b0;
    hold_w = '0;
    hold_msg = '0;
    rej_msg = '0;
    admin_msg = '0;
    now = time_of(0);
    clear_model();
    set_profile(name);
    run_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!init_done) begin
      run_cycles(2);
    end
    if (!init_done) begin
      fail("init_done low after reset");
    end

    // reset in mid-traffic, then restart the scenario
    if (name == "random" || name == "backpressure") begin
      gen_enable = 1'b1;
      run_cycles($urandom_range(3000, 200));
      do_reset($urandom_range(4, 2));
      generated = 0;
    end

    // the windows start at 0 after reset and reach HOLD_W as time passes
    settle();
    if (name == "raise") test_raise();
    if (name == "fall") test_fall();
    if (name == "seqload") test_seqload();

    gen_enable = 1'b1;
    reset_at   = cycle;
    while (generated < messages) begin
      if (name == "rotate") begin
        rotate_round = ((cycle - reset_at) % longint'(period)) == 0;
      end
      if (name == "wchange" && ($urandom_range(999) < 3)) begin
        hold_w <= 14'($urandom_range(10000));
      end
      if (name == "random" && ($urandom_range(9999) < 5)) begin
        hold_w <= 14'($urandom_range(10000));
      end
      @(posedge clk);
    end
    rotate_round = 1'b0;
    drain();

    lost = immediate_q.size();
    for (int p = 0; p < G; p++) begin
      lost += held_q[p].size();
    end
    if (lost != 0) begin
      fail($sformatf("%0d messages never released", lost));
    end
    if (late_pulses != released_late) begin
      fail($sformatf("%0d late pulses for %0d late releases", late_pulses, released_late));
    end
    if (name == "burst" && released_late != 0) begin
      fail($sformatf("%0d burst messages flagged late", released_late));
    end
    if (name == "rotate" && released_late != 0) begin
      fail($sformatf("%0d rotation messages flagged late", released_late));
    end
    $display(
        "test %s: gateways %0d, %0d released, %0d late, %0d ordering checks, queue to valid %0d to %0d cycles",
        name, G, released, released_late, ordered_checks, latency_min, latency_max);
    if (name == "latency" && (latency_min > 8 || latency_max > 8)) begin
      fail("queue to release above 8 cycles on an idle engine");
    end
    if (errors == 0 && released > messages / 2 && released > 0
        && (ordered_checks > 0 || name == "latency")) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
