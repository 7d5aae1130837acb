module tb_lme_freelist
  import lme_pkg::*;
#(
    parameter int NUM_ORDERS = 1024,
    parameter int CYCLES     = 40000
);

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int WATCHDOG = 4 * CYCLES + 40 * NUM_ORDERS + 10000;

  logic clk = 1'b0;
  logic rst_n;
  logic replay;
  logic in_valid;
  logic in_ready;
  alloc_msg_t in_msg;
  logic out_valid;
  logic out_ready;
  alloc_msg_t out_msg;
  logic free_valid;
  logic [ORDER_W-1:0] free_index;
  logic init_done;

  always #5 clk = !clk;

  lme_freelist #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_replay    (replay),
      .i_valid     (in_valid),
      .o_ready     (in_ready),
      .i_msg       (in_msg),
      .o_valid     (out_valid),
      .i_ready     (out_ready),
      .o_msg       (out_msg),
      .i_free_valid(free_valid),
      .i_free_index(free_index),
      .o_init_done (init_done)
  );

  // model state
  bit         model_free         [NUM_ORDERS];
  int         model_count;
  alloc_msg_t expected_q         [         $];
  int         handed_q           [         $];  // delivered and not yet freed, order of delivery
  bit         out_in_flight      [NUM_ORDERS];
  int         errors = 0;
  int         cycle = 0;
  int         allocs = 0;
  int         refusals = 0;
  int         claims = 0;
  int         frees = 0;
  int         delivered = 0;
  int         stall_cycles = 0;
  seq_t       next_seq = 1;

  // traffic knobs
  int         new_percent = 80;
  int         valid_percent = 90;
  int         ready_percent = 90;
  int         free_percent = 40;
  bit         auto_free = 1'b1;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  `include "tb_common.svh"

  function automatic int lowest_free();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (model_free[i]) return i;
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      model_free[i] = 1'b1;
      out_in_flight[i] = 1'b0;
    end
    model_count = NUM_ORDERS;
    expected_q.delete();
    handed_q.delete();
  endtask

  function automatic alloc_msg_t random_msg(bit force_new);
    alloc_msg_t m;
    m = '0;
    m.sm.msg.kind = KIND_GATEWAY;
    m.sm.msg.msg_type = MSG_NEW;
    m.sm.msg.participant = part_t'($urandom_range(255));
    m.sm.msg.instrument = instr_t'($urandom_range(63));
    m.sm.msg.clord_id = {$urandom(), $urandom()};
    m.sm.msg.price = price_t'({$urandom(), $urandom()});
    m.sm.msg.qty = qty_t'($urandom_range(1000, 1));
    m.sm.msg.timestamp = {$urandom(), $urandom()};
    m.sm.seq = next_seq;
    m.sm.late = $urandom_range(1);
    m.replay_cycle = {$urandom(), $urandom()};
    next_seq++;
    if (!force_new && $urandom_range(99) >= new_percent) begin
      case ($urandom_range(
          4
      ))
        0: m.sm.msg.msg_type = MSG_CANCEL;
        1: m.sm.msg.msg_type = MSG_REPLACE;
        2: begin
          m.sm.msg.kind   = KIND_REJECT;
          m.sm.msg.reason = RSN_FIELD;
        end
        3: begin
          m.sm.msg.kind = KIND_ADMIN;
          m.sm.msg.admin_op = ADMIN_INSTR_PHASE;
        end
        default: m.sm.msg.kind = KIND_DISCONNECT;
      endcase
      m.sm.msg.handle = $urandom();
    end
    return m;
  endfunction

  // stimulus queue, consumed by the driver one message at a time
  alloc_msg_t stim_q[$];
  int free_req_q[$];

  // drive on the falling edge
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      if (!in_valid && stim_q.size() > 0 && $urandom_range(99) < valid_percent) begin
        in_msg   <= stim_q.pop_front();
        in_valid <= 1'b1;
      end
      out_ready  <= $urandom_range(99) < ready_percent;
      free_valid <= 1'b0;
      if (free_req_q.size() > 0) begin
        free_valid <= 1'b1;
        free_index <= ORDER_W'(free_req_q.pop_front());
      end else if (auto_free && handed_q.size() > 0 && $urandom_range(99) < free_percent) begin
        int pick;
        pick = (handed_q.size() > 4 && $urandom_range(3) == 0) ?
            $urandom_range(handed_q.size() - 1) : 0;
        free_valid <= 1'b1;
        free_index <= ORDER_W'(handed_q[pick]);
        handed_q.delete(pick);
      end
    end
  end

  // check on the rising edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // nothing
    end else begin
      if (in_valid && !in_ready) stall_cycles++;
      if (in_valid && in_ready) begin
        alloc_msg_t exp;
        exp = in_msg;
        if (!replay && in_msg.sm.msg.kind == KIND_GATEWAY && in_msg.sm.msg.msg_type == MSG_NEW
            && in_msg.sm.msg.reason == RSN_NONE) begin
          int index;
          // the count kept from the handshakes decides the refusal, the bitmap the index
          index = lowest_free();
          if ((model_count == 0) != (index < 0)) fail("model count and bitmap disagree");
          if (model_count == 0) begin
            exp.handle_valid = 1'b0;
            exp.handle = '0;
            refusals++;
          end else begin
            exp.handle_valid = 1'b1;
            exp.handle = make_handle(ORDER_W, handle_t'(index), in_msg.sm.seq[31:0]);
            model_free[index] = 1'b0;
            model_count--;
            allocs++;
          end
        end else if (replay && in_msg.handle_valid) begin
          int index;
          index = int'(in_msg.handle[ORDER_W-1:0]);
          if (!model_free[index]) fail($sformatf("claim of index %0d taken while in use", index));
          model_free[index] = 1'b0;
          model_count--;
          claims++;
        end
        expected_q.push_back(exp);
        in_valid <= 1'b0;
      end
      if (free_valid) begin
        if (model_free[free_index]) fail($sformatf("testbench freed free index %0d", free_index));
        model_free[free_index] = 1'b1;
        model_count++;
        frees++;
      end
      if (out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          fail("output without input");
        end else begin
          alloc_msg_t exp;
          exp = expected_q.pop_front();
          if (out_msg !== exp) begin
            fail($sformatf(
                 "seq %0d: handle_valid %0b handle %h, expected %0b %h",
                 out_msg.sm.seq,
                 out_msg.handle_valid,
                 out_msg.handle,
                 exp.handle_valid,
                 exp.handle
                 ));
          end else if (exp.handle_valid) begin
            handed_q.push_back(int'(exp.handle[ORDER_W-1:0]));
          end
          delivered++;
        end
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    while (stim_q.size() > 0 || in_valid || expected_q.size() > 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    free_valid = 1'b0;
    stim_q.delete();
    free_req_q.delete();
    repeat (hold) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic push_new(int n);
    repeat (n) stim_q.push_back(random_msg(1'b1));
  endtask

  // full store: a free in the cycle of a refused allocation is not seen by it
  task automatic scenario_full_free();
    int index;
    auto_free = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    push_new(NUM_ORDERS);
    drain();
    if (lowest_free() != -1) fail("store not full after NUM_ORDERS allocations");
    for (int round = 0; round < 20; round++) begin
      index = handed_q[$urandom_range(handed_q.size()-1)];
      foreach (handed_q[i])
      if (handed_q[i] == index) begin
        handed_q.delete(i);
        break;
      end
      // the driver presents the new order and the free on the same falling edge
      @(posedge clk);
      #1;
      stim_q.push_back(random_msg(1'b1));
      free_req_q.push_back(index);
      @(posedge clk);
      #1;
      if (in_valid) fail("new order not taken while the store is full");
      push_new(1);
      drain();
    end
    if (refusals != 20) fail($sformatf("%0d refusals, expected 20", refusals));
  endtask

  // exhaustion and recovery with out-of-order frees
  task automatic scenario_exhaust();
    auto_free = 1'b0;
    for (int round = 0; round < 3; round++) begin
      push_new(NUM_ORDERS + 8);
      drain();
      handed_q.shuffle();
      for (int i = 0; i < NUM_ORDERS / 2 + round * 100; i++) begin
        free_req_q.push_back(handed_q.pop_front());
      end
      while (free_req_q.size() > 0) @(posedge clk);
      wait_cycles(3);
    end
    push_new(NUM_ORDERS);
    drain();
    if (refusals < 3 * 8) fail($sformatf("only %0d refusals", refusals));
  endtask

  task automatic scenario_random();
    auto_free   = 1'b1;
    new_percent = 70;
    for (int i = 0; i < CYCLES; i++) begin
      if (stim_q.size() < 4) stim_q.push_back(random_msg(1'b0));
      // phases that fill the store and phases that drain it
      free_percent  = ((i / 4000) % 2 == 0) ? 8 : 90;
      valid_percent = ((i / 1000) % 3 == 0) ? 100 : 60;
      ready_percent = ((i / 700) % 4 == 0) ? 40 : 95;
      @(posedge clk);
    end
    drain();
  endtask

  // replay: claims of indexes still in use wait for the free
  task automatic scenario_replay();
    int in_use[$];
    auto_free = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    push_new(NUM_ORDERS / 2);
    drain();
    in_use = handed_q;
    @(negedge clk);
    replay = 1'b1;
    for (int round = 0; round < 200; round++) begin
      alloc_msg_t m;
      int index;
      bit busy;
      busy = $urandom_range(2) == 0 && in_use.size() > 0;
      if (busy) begin
        int pick;
        pick  = $urandom_range(in_use.size() - 1);
        index = in_use[pick];
        in_use.delete(pick);
        foreach (handed_q[i])
        if (handed_q[i] == index) begin
          handed_q.delete(i);
          break;
        end
      end else begin
        do index = $urandom_range(NUM_ORDERS - 1); while (!model_free[index]);
      end
      m = random_msg(1'b1);
      m.handle_valid = 1'b1;
      m.handle = make_handle(ORDER_W, handle_t'(index), m.sm.seq[31:0]);
      stim_q.push_back(m);
      if ($urandom_range(3) == 0) stim_q.push_back(random_msg(1'b0));
      if (busy) begin
        int wait_n;
        int hold;
        wait_n = $urandom_range(12, 1);
        hold   = 0;
        for (int c = 0; c < wait_n; c++) begin
          @(posedge clk);
          if (in_valid && in_msg.handle_valid && in_msg.handle == m.handle) hold++;
        end
        if (expected_q.size() > 0 && expected_q[$].handle == m.handle) begin
          fail($sformatf("claim of index %0d passed while in use", index));
        end
        free_req_q.push_back(index);
      end
      drain();
      // the claimed index goes back to the pool for later rounds
      if (!model_free[index]) free_req_q.push_back(index);
      while (free_req_q.size() > 0) @(posedge clk);
      wait_cycles(1);
    end
    @(negedge clk);
    replay = 1'b0;
    if (claims != 200) fail($sformatf("%0d claims, expected 200", claims));
  endtask

  // reset in mid-traffic, then an allocation in the first cycle after init
  task automatic scenario_reset();
    auto_free = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 3000 + round * 517; i++) begin
        if (stim_q.size() < 4) stim_q.push_back(random_msg(1'b0));
        @(posedge clk);
      end
      do_reset(1 + round);
      // the first cycle with init done takes a new order and must get index 0
      @(negedge clk);
      in_msg   = random_msg(1'b1);
      in_valid = 1'b1;
      while (!init_done) @(negedge clk);
      @(posedge clk);
      #1;
      if (in_valid) fail("new order not taken in the first cycle after init");
      drain();
    end
  endtask

  string scenario;

  initial begin
    rst_n = 1'b0;
    replay = 1'b0;
    in_valid = 1'b0;
    in_msg = '0;
    out_ready = 1'b1;
    free_valid = 1'b0;
    free_index = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    case (scenario)
      "full_free": scenario_full_free();
      "exhaust": scenario_exhaust();
      "random": scenario_random();
      "replay": scenario_replay();
      "reset": scenario_reset();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    drain();

    $display(
        "%s: %0d allocations, %0d refusals, %0d claims, %0d frees, %0d delivered, %0d stall cycles, %0d cycles",
        scenario, allocs, refusals, claims, frees, delivered, stall_cycles, cycle);
    finish_test(delivered > 0);
  end

endmodule
