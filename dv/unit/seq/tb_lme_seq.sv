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
    logic [64:0] due;
    bit late;
    bit delayed;
    int w;
    longint unsigned taken;
  } held_t;

  held_t held_q[G][$];
  msg_t immediate_q[$];
  logic [67:0] top_key[int];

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
    top_key.delete();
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
      if (rel.late) begin
        released_late++;
      end else begin
        if ({1'b0, rel.release_time} < expect_held.due) begin
          fail($sformatf(
               "id %0d released at %0d before %0d", msg.clord_id, rel.release_time, expect_held.due
               ));
        end
        // a larger key released earlier is allowed only from a smaller window
        key = key_of(msg);
        if (!expect_held.delayed) begin
          foreach (top_key[w]) begin
            if (w >= expect_held.w && top_key[w] > key) begin
              fail($sformatf(
                   "id %0d key %h released after key %h (w %0d, own w %0d)",
                   msg.clord_id,
                   key,
                   top_key[w],
                   w,
                   expect_held.w
                   ));
            end
          end
          ordered_checks++;
        end
        if (!top_key.exists(expect_held.w) || top_key[expect_held.w] < key) begin
          top_key[expect_held.w] = key;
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
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_of(cycle + 1);
    if (rst_n) begin
      // inputs
      for (int p = 0; p < G; p++) begin
        if (hold_valid[p] && hold_ready[p]) begin
          held_t entry;
          entry.msg = hold_msg[p];
          entry.due = {1'b0, hold_msg[p].timestamp} + 65'(hold_w);
          entry.late = ({1'b0, hold_msg[p].arrival} + 65'(SEQ_D_NS)) > entry.due;
          entry.delayed = cycle != present_cycle[p];
          entry.w = int'(hold_w);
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

    // drive
    out_ready <= ($urandom_range(99) < ready_percent);
    for (int p = 0; p < G; p++) begin
      if (hold_valid[p] && !hold_ready[p] && rst_n) begin
        // held until taken
      end else begin
        bit start;
        start = 1'b0;
        if (gen_enable && generated < messages) begin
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
        hold_valid[p] <= start;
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
      want = gen_enable && ($urandom_range(999) < reject_percent / 2);
      if (want) begin
        admin_msg <= make_immediate(G);
        id_counter++;
      end
      admin_valid <= want;
    end
  end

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
    if (errors == 0 && released > messages / 2 && (ordered_checks > 0 || name == "latency")) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
