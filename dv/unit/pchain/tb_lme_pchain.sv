module tb_lme_pchain
  import lme_pkg::*;
#(
    parameter int NUM_ORDERS = 1024,
    parameter int NUM_PARTICIPANTS = 16
);

  localparam int ORDER_W = $clog2(NUM_ORDERS);

  // operation codes of the design's pipeline
  localparam logic [1:0] OP_LINK = 2'd0;
  localparam logic [1:0] OP_DROP = 2'd1;

  typedef enum int {
    ORD_POOL,
    ORD_LINK_SENT,
    ORD_LINKED,
    ORD_UNLINK_SENT,
    ORD_DROP_SENT,
    ORD_ENDED
  } ord_state_e;

  // stimulus settings, from plusargs
  int cycles = 40000;
  int resets = 1;
  int link_pct = 45;
  int drop_pct = 10;
  int unlink_pct = 40;
  int quick_pct = 50;
  int gap_pct = 20;
  int watchdog = 0;
  // even order indexes only, and alternating runs of links and unlinks
  int one_bank = 0;
  int link_run = 0;
  int unlink_run = 0;
  int expect_hold = 0;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  cycle_t core_cycle;
  logic gap_room;
  logic link_valid;
  part_t link_part;
  logic [ORDER_W-1:0] link_index;
  seq_t link_seq;
  logic drop_valid;
  logic [ORDER_W-1:0] drop_index;
  logic [1:0] unlink_valid;
  logic [1:0][ORDER_W-1:0] unlink_index;
  logic free_valid;
  logic [ORDER_W-1:0] free_index;
  logic room;
  logic init_done;

  always #5 clk = !clk;

  lme_core_ctl #(
      .N_ROOM(2)
  ) u_ctl (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_room       ({gap_room, room}),
      .i_replay_hold(1'b0),
      .o_core_en    (core_en),
      .o_core_cycle (core_cycle)
  );

  lme_pchain #(
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_core_en       (core_en),
      .i_link_valid    (link_valid),
      .i_link_part     (link_part),
      .i_link_index    (link_index),
      .i_link_seq      (link_seq),
      .i_link_instr    ('0),
      .i_drop_valid    (drop_valid),
      .i_drop_index    (drop_index),
      .i_unlink_valid  (unlink_valid),
      .i_unlink_index  (unlink_index),
      .o_free_valid    (free_valid),
      .o_free_index    (free_index),
      .o_room          (room),
      .i_walk_valid    (1'b0),
      .o_walk_ready    (),
      .i_walk_msg      ('0),
      .o_cancel_valid  (),
      .i_cancel_ready  (1'b1),
      .o_cancel_msg    (),
      .o_walk_end_valid(),
      .i_walk_end_ready(1'b1),
      .o_walk_end_rpt  (),
      .o_init_done     (init_done)
  );

  // model
  ord_state_e state[NUM_ORDERS];
  int owner[NUM_ORDERS];
  longint link_time[NUM_ORDERS];
  int pool[$];
  int chain[NUM_PARTICIPANTS][$];
  // links and drops in the order they were sent, then unlinks in the order they were sent
  int link_expect[$];
  int unlink_expect[$];
  longint enabled_cycles = 0;
  longint seq_counter = 0;
  int errors = 0;
  int links = 0;
  int drops = 0;
  int unlinks = 0;
  int frees = 0;
  int reuse_other = 0;
  int room_low = 0;
  int hold_cycles = 0;
  int last_owner[NUM_ORDERS];

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", enabled_cycles, message);
    end
  endtask

  function automatic void model_reset();
    pool.delete();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      state[i] = ORD_POOL;
      if (!one_bank || i % 2 == 0) pool.push_back(i);
      last_owner[i] = -1;
    end
    pool.shuffle();
    for (int p = 0; p < NUM_PARTICIPANTS; p++) begin
      chain[p].delete();
    end
    link_expect.delete();
    unlink_expect.delete();
  endfunction

  function automatic int position(int part, int index);
    for (int i = 0; i < chain[part].size(); i++) begin
      if (chain[part][i] == index) return i;
    end
    return -1;
  endfunction

  // the record the design reads for a participant must match the model's chain
  task automatic check_record(int part);
    int size = chain[part].size();
    if (32'(u_dut.update_rec.count) != size) begin
      fail($sformatf("participant %0d count %0d, model %0d", part, u_dut.update_rec.count, size));
    end else if (size > 0) begin
      if (32'(u_dut.update_rec.head) != chain[part][0] || 32'(u_dut.update_rec.tail) != chain[part][size-1]) begin
        fail($sformatf(
             "participant %0d head %0d tail %0d, model %0d %0d",
             part,
             u_dut.update_rec.head,
             u_dut.update_rec.tail,
             chain[part][0],
             chain[part][size-1]
             ));
      end
    end
  endtask

  // one operation leaves stage b in a cycle; the model follows it and checks what it read
  task automatic model_operation();
    int index = int'(u_dut.update_index_r);
    int part;
    int at;
    case (u_dut.update_op_r)
      OP_LINK, OP_DROP: begin
        if (link_expect.size() == 0 || link_expect[0] != index) begin
          fail($sformatf("link or drop of %0d out of order", index));
          return;
        end
        void'(link_expect.pop_front());
        if (u_dut.update_op_r == OP_DROP) begin
          if (state[index] != ORD_DROP_SENT) fail($sformatf("drop of %0d not sent", index));
          state[index] = ORD_ENDED;
          drops++;
        end else begin
          part = owner[index];
          if (state[index] != ORD_LINK_SENT && state[index] != ORD_UNLINK_SENT) begin
            fail($sformatf("link of %0d not sent", index));
          end
          if (32'(u_dut.update_part_r) != part)
            fail($sformatf("link of %0d to wrong participant", index));
          check_record(part);
          chain[part].push_back(index);
          if (state[index] == ORD_LINK_SENT) state[index] = ORD_LINKED;
          links++;
        end
      end
      default: begin
        if (unlink_expect.size() == 0 || unlink_expect[0] != index) begin
          fail($sformatf("unlink of %0d out of order", index));
          return;
        end
        void'(unlink_expect.pop_front());
        if (state[index] != ORD_UNLINK_SENT) fail($sformatf("unlink of %0d not sent", index));
        part = owner[index];
        at   = position(part, index);
        if (at < 0) begin
          fail($sformatf("unlink of %0d before its link", index));
          return;
        end
        if (32'(u_dut.update_part_r) != part) begin
          fail($sformatf(
               "unlink of %0d read participant %0d, model %0d", index, u_dut.update_part_r, part));
        end
        check_record(part);
        if (at > 0 && 32'(u_dut.update_prev_r) != chain[part][at-1]) begin
          fail($sformatf("order %0d prev %0d, model %0d", index, u_dut.update_prev_r, chain[part][at-1]
               ));
        end
        if (at < chain[part].size() - 1 && 32'(u_dut.update_next_r) != chain[part][at+1]) begin
          fail($sformatf("order %0d next %0d, model %0d", index, u_dut.update_next_r, chain[part][at+1]
               ));
        end
        chain[part].delete(at);
        state[index] = ORD_ENDED;
        unlinks++;
      end
    endcase
  endtask

  // monitor; the unit may also advance in a stopped cycle to drain its own queues
  always @(posedge clk) begin
    if (rst_n && core_en) begin
      enabled_cycles++;
      if (!room) room_low++;
      if (link_valid) begin
        link_expect.push_back(int'(link_index));
      end
      if (drop_valid) begin
        link_expect.push_back(int'(drop_index));
      end
      for (int k = 0; k < 2; k++) begin
        if (unlink_valid[k]) unlink_expect.push_back(int'(unlink_index[k]));
      end
    end
    if (rst_n && u_dut.advance && (|u_dut.order_hold)) begin
      hold_cycles++;
    end
    if (rst_n && !core_en && room) begin
      if (free_valid || (u_dut.advance && u_dut.update_valid_r))
        fail("unit advanced while stopped with room");
    end
    if (rst_n && u_dut.advance) begin
      if (u_dut.update_valid_r) begin
        model_operation();
        if (free_valid != (u_dut.update_op_r != OP_LINK)) fail("free does not follow the operation");
      end else if (free_valid) begin
        fail("free without an operation");
      end
    end
    if (rst_n && free_valid) begin
      if (state[free_index] != ORD_ENDED) begin
        fail($sformatf("free of %0d, which has not ended", free_index));
      end
      state[free_index] = ORD_POOL;
      pool.push_back(int'(free_index));
      frees++;
    end
  end

  // stimulus, for the edge ahead; the enable is a register, so it is known here
  function automatic int pick_linked(int min_age);
    int candidates[$];
    for (int tries = 0; tries < 8; tries++) begin
      int index = $urandom_range(NUM_ORDERS - 1);
      if ((state[index] == ORD_LINK_SENT || state[index] == ORD_LINKED)
          && enabled_cycles - link_time[index] >= min_age) begin
        return index;
      end
    end
    for (int p = 0; p < NUM_PARTICIPANTS; p++) begin
      for (int i = 0; i < chain[p].size(); i++) begin
        if (state[chain[p][i]] == ORD_LINKED) candidates.push_back(chain[p][i]);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic drive(bit allow_new);
    int index;
    int quick [$];
    link_valid = 1'b0;
    drop_valid = 1'b0;
    unlink_valid = '0;
    link_part = part_t'($urandom());
    link_index = '0;
    drop_index = '0;
    link_seq = '0;
    unlink_index = '0;
    gap_room = $urandom_range(99) >= gap_pct;
    if (!(rst_n && core_en && init_done)) return;
    // a new order, or a handle dropped before it ever rested
    if (allow_new && pool.size() > 0 && $urandom_range(99) < link_pct + drop_pct) begin
      index = pool.pop_front();
      if ($urandom_range(link_pct + drop_pct - 1) < drop_pct) begin
        drop_valid   = 1'b1;
        drop_index   = ORDER_W'(index);
        state[index] = ORD_DROP_SENT;
      end else begin
        link_valid = 1'b1;
        link_index = ORDER_W'(index);
        link_part  = part_t'($urandom_range(NUM_PARTICIPANTS - 1));
        seq_counter++;
        link_seq = seq_t'(seq_counter);
        if (last_owner[index] >= 0 && last_owner[index] != int'(link_part)) reuse_other++;
        last_owner[index] = int'(link_part);
        owner[index] = int'(link_part);
        link_time[index] = enabled_cycles;
        state[index] = ORD_LINK_SENT;
      end
    end
    // up to two orders end: some just after their take, the rest at random
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(99) < unlink_pct) begin
        index = pick_linked(($urandom_range(99) < quick_pct) ? 3 : 40);
        if (index >= 0) begin
          unlink_valid[k] = 1'b1;
          unlink_index[k] = ORDER_W'(index);
          state[index] = ORD_UNLINK_SENT;
        end
      end
    end
  endtask

  function automatic int outstanding();
    int count = 0;
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (state[i] != ORD_POOL) count++;
    end
    return count;
  endfunction

  initial begin
    wait (watchdog > 0);
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog);
    $fatal(1);
  end

  initial begin
    int reset_at[$];
    int base_link_pct;
    int base_drop_pct;
    int base_unlink_pct;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("link_pct=%d", link_pct));
    void'($value$plusargs("drop_pct=%d", drop_pct));
    void'($value$plusargs("unlink_pct=%d", unlink_pct));
    void'($value$plusargs("quick_pct=%d", quick_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("one_bank=%d", one_bank));
    void'($value$plusargs("link_run=%d", link_run));
    void'($value$plusargs("unlink_run=%d", unlink_run));
    void'($value$plusargs("expect_hold=%d", expect_hold));
    base_link_pct = link_pct;
    base_drop_pct = drop_pct;
    base_unlink_pct = unlink_pct;
    watchdog = 4 * cycles + 20 * NUM_ORDERS + 20000;
    for (int r = 0; r < resets; r++) begin
      reset_at.push_back($urandom_range(cycles / 4, 3 * cycles / 4));
    end

    rst_n = 1'b0;
    gap_room = 1'b1;
    drive(1'b0);
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      if (t inside {reset_at}) begin
        // reset in mid-traffic: everything in flight is lost
        rst_n = 1'b0;
        drive(1'b0);
        repeat ($urandom_range(1, 3)) @(negedge clk);
        model_reset();
        rst_n = 1'b1;
        $display("reset at step %0d", t);
        continue;
      end
      if (link_run > 0 && unlink_run > 0) begin
        // links only, then unlinks only, so the unlinks read the order rams every cycle
        if (t % (link_run + unlink_run) < link_run) begin
          link_pct = base_link_pct;
          drop_pct = base_drop_pct;
          unlink_pct = 0;
        end else begin
          link_pct = 0;
          drop_pct = 0;
          unlink_pct = base_unlink_pct;
        end
      end
      drive(1'b1);
    end

    link_pct = base_link_pct;
    drop_pct = base_drop_pct;
    unlink_pct = base_unlink_pct;

    // drain: end every remaining order
    for (int t = 0; t < 20 * NUM_ORDERS && outstanding() > 0; t++) begin
      @(negedge clk);
      drive(1'b0);
    end
    @(negedge clk);
    drive(1'b0);
    repeat (20) @(negedge clk);

    if (outstanding() != 0) fail($sformatf("%0d orders never freed", outstanding()));
    if (link_expect.size() != 0 || unlink_expect.size() != 0) fail("operations never done");
    for (int p = 0; p < NUM_PARTICIPANTS; p++) begin
      if (chain[p].size() != 0) fail($sformatf("participant %0d chain not empty", p));
    end
    if (links == 0 || unlinks == 0 || drops == 0) fail("no traffic");
    if (reuse_other == 0) fail("no handle reused by another participant");
    $display("links %0d drops %0d unlinks %0d frees %0d, reused by another participant %0d,",
             links, drops, unlinks, frees, reuse_other);
    $display("room low in %0d of %0d enabled cycles, order ram hold in %0d cycles", room_low,
             enabled_cycles, hold_cycles);
    if (expect_hold && hold_cycles == 0) fail("order rams never held");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
