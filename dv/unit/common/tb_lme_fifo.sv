module tb_lme_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter bit SRAM = 1'b0,
    parameter int IN_DEPTH = 4,
    parameter int OUT_DEPTH = 2,
    parameter int CYCLES = 20000
);

  localparam int CAPACITY = SRAM ? DEPTH + IN_DEPTH + OUT_DEPTH : DEPTH;
  localparam int COUNT_W = $clog2(CAPACITY + 1);
  localparam int WATCHDOG = 4 * CYCLES + 10000;

  logic clk = 1'b0;
  logic rst_n;
  logic clear;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic empty;
  logic full;

  always #5 clk = !clk;

  if (SRAM) begin : g_sram
    lme_fifo_sram #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .IN_DEPTH (IN_DEPTH),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count),
        .o_empty(empty),
        .o_full (full)
    );
  end else begin : g_flops
    lme_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_clear(clear),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count),
        .o_empty(empty),
        .o_full (full)
    );
  end

  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int clears = 0;
  int cycle = 0;
  bit reset_release = 1'b0;

  `include "tb_common.svh"

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // checks the outputs against the model, then drives the next cycle
  task automatic step(bit push_want, bit pop_want, bit clear_want = 1'b0);
    @(negedge clk);
    cycle++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      model.delete();
    end
    if (32'(count) != model.size()) begin
      fail($sformatf("count %0d, model %0d", count, model.size()));
    end
    if (empty != (model.size() == 0) || (out_valid && empty) || (!SRAM && !out_valid && !empty)) begin
      fail($sformatf("empty %0d valid %0d with %0d entries", empty, out_valid, model.size()));
    end
    if (!SRAM && full != (model.size() == DEPTH)) begin
      fail($sformatf("full %0d with %0d entries", full, model.size()));
    end
    if (full == in_ready) begin
      fail("full and ready disagree");
    end
    if (out_valid && out_data !== model[0]) begin
      fail($sformatf("data %h, expected %h", out_data, model[0]));
    end
    in_valid  = push_want;
    in_data   = WIDTH'($urandom());
    out_ready = pop_want;
    clear     = !SRAM && clear_want;
    // model update for the edge ahead, from the values the design sees now
    #1;
    if (clear) begin
      clears++;
      model.delete();
    end else if (in_valid && in_ready) begin
      pushes++;
      model.push_back(in_data);
    end
    if (!clear && out_valid && out_ready) begin
      pops++;
      void'(model.pop_front());
    end
  endtask

  task automatic reset_cycles(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b1;
    out_ready = 1'($urandom_range(1));
    repeat (cycles - 1) @(negedge clk);
    reset_release = 1'b1;
  endtask

  // sustained rate check: a push and a pop every PERIOD cycles must never stall
  task automatic rate_check(int period, int phase, int items);
    int push_stalls = 0;
    int pop_stalls = 0;
    for (int i = 0; i < items * period; i++) begin
      bit push_want;
      bit pop_want;
      push_want = (i % period) == 0;
      pop_want  = ((i + phase) % period) == 0;
      step(push_want, pop_want);
      if (push_want && !in_ready) push_stalls++;
      if (pop_want && !out_valid && i >= 4 * period) pop_stalls++;
    end
    $display("rate 1/%0d phase %0d: %0d push stalls, %0d pop stalls over %0d items", period, phase,
             push_stalls, pop_stalls, items);
    if (push_stalls != 0 || pop_stalls != 0) begin
      fail("stall at the specified rate");
    end
  endtask

  initial begin
    int level;
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic with random backpressure
    for (int i = 0; i < CYCLES / 2; i++) begin
      step($urandom_range(99) < 60, $urandom_range(99) < 50);
    end

    // reset in mid-traffic, then a push in the first cycle after it
    reset_cycles(2);
    step(1'b1, 1'b1);
    if (!in_ready) fail("not ready after reset");
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    if (!out_valid) fail("first push after reset did not come out");

    // fill to full and drain to empty
    for (int i = 0; i < CAPACITY + 8; i++) step(1'b1, 1'b0);
    if (!full) fail("not full after filling");
    for (int i = 0; i < CAPACITY + 8; i++) step(1'b0, 1'b1);
    if (!empty) fail("not empty after draining");

    // full throughput through the flop fifo at one push and one pop a cycle
    if (!SRAM) begin
      step(1'b1, 1'b0);
      rate_check(1, 0, 2000);
    end else begin
      // a burst of one push a cycle into the input stage
      for (int i = 0; i < IN_DEPTH; i++) begin
        step(1'b1, 1'b0);
        if (!in_ready && i < IN_DEPTH - 1) fail("burst stalled");
      end
      for (int i = 0; i < CAPACITY + 8; i++) step(1'b0, 1'b1);
      // one push and one pop every two cycles, from a level that keeps the ram busy
      level = (DEPTH < 16) ? DEPTH / 2 : 16;
      for (int phase = 0; phase < 2; phase++) begin
        for (int i = 0; i < level; i++) step(1'b1, 1'b0);
        repeat (8) step(1'b0, 1'b0);
        rate_check(2, phase, 2000);
        for (int i = 0; i < CAPACITY + 8; i++) step(1'b0, 1'b1);
      end
      // empty fifo at the same rate uses the bypass
      rate_check(2, 1, 500);
      for (int i = 0; i < 8; i++) step(1'b0, 1'b1);
    end

    // random traffic again, biased to full and to empty
    for (int i = 0; i < CYCLES / 4; i++) step($urandom_range(99) < 80, $urandom_range(99) < 30);
    for (int i = 0; i < CYCLES / 4; i++) step($urandom_range(99) < 30, $urandom_range(99) < 80);
    for (int i = 0; i < CAPACITY + 8; i++) step(1'b0, 1'b1);

    // clears with pushes and pops in the same cycle (flop fifo only)
    if (!SRAM) begin
      for (int i = 0; i < CYCLES / 4; i++) begin
        step($urandom_range(99) < 70, $urandom_range(99) < 40, $urandom_range(99) < 3);
      end
      for (int i = 0; i < CAPACITY + 8; i++) step(1'b0, 1'b1);
    end

    $display("%0d pushes, %0d pops, %0d clears, %0d cycles", pushes, pops, clears, cycle);
    finish_test(pushes > 1000 && (SRAM || clears > 10));
  end

endmodule
