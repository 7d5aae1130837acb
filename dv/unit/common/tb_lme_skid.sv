module tb_lme_skid #(
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20000
);

  localparam int WATCHDOG = 2 * CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  always #5 clk = !clk;

  lme_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int transfers = 0;
  int cycle = 0;
  bit reset_release = 1'b0;

  `include "tb_common.svh"

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // o_ready must not follow i_ready in the same cycle
  task automatic step(bit push_want, bit pop_want);
    logic ready_before;
    @(negedge clk);
    cycle++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      model.delete();
    end
    if (out_valid != (model.size() > 0)) fail("valid disagrees with the model");
    if (in_ready != (model.size() < 2)) fail("ready disagrees with the model");
    if (out_valid && out_data !== model[0])
      fail($sformatf("data %h, expected %h", out_data, model[0]));
    ready_before = in_ready;
    in_valid = push_want;
    in_data = WIDTH'($urandom());
    out_ready = pop_want;
    #1;
    if (in_ready !== ready_before) fail("o_ready changed with the inputs");
    if (in_valid && in_ready) model.push_back(in_data);
    if (out_valid && out_ready) begin
      transfers++;
      void'(model.pop_front());
    end
  endtask

  initial begin
    int start_count;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < CYCLES / 2; i++) step($urandom_range(99) < 60, $urandom_range(99) < 60);
    // reset in mid-traffic, then a push in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b1;
    reset_release = 1'b1;
    step(1'b1, 1'b1);
    // full throughput with no backpressure
    start_count = transfers;
    for (int i = 0; i < 1000; i++) step(1'b1, 1'b1);
    if (transfers - start_count < 999) begin
      fail($sformatf("%0d transfers in 1000 cycles", transfers - start_count));
    end
    for (int i = 0; i < CYCLES / 2; i++) step($urandom_range(99) < 80, $urandom_range(99) < 40);
    finish_test(transfers > 1000);
  end

endmodule
