module tb_lme_ram_sp #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG = CYCLES + 4 * DEPTH + 1000;

  logic clk = 1'b0;
  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  always #5 clk = !clk;

  lme_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  `include "tb_common.svh"

  // checks the held read data, then drives one access
  task automatic step(bit enable, bit write, int address);
    @(negedge clk);
    cycle++;
    if (expected_known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 10) $display("ERROR cycle %0d: read %h, expected %h", cycle, rdata, expected);
      end
    end
    en = enable;
    we = write;
    addr = ADDR_W'(address);
    wdata = WIDTH'(random_wide());
    if (enable && write) begin
      model[address] = wdata;
    end else if (enable) begin
      expected_known = model.exists(address);
      expected = expected_known ? model[address] : '0;
    end
  endtask

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (2) @(negedge clk);

    // random accesses, enable gaps and idle cycles in between
    for (int i = 0; i < CYCLES / 2; i++) begin
      step($urandom_range(99) < 70, $urandom_range(1), $urandom_range(DEPTH - 1));
    end

    // write then read the whole array, including the top address
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b1, a);
    for (int a = DEPTH - 1; a >= 0; a--) step(1'b1, 1'b0, a);

    // read data stays put through writes and disabled cycles
    step(1'b1, 1'b0, DEPTH - 1);
    for (int i = 0; i < 50; i++) step($urandom_range(1), 1'b1, $urandom_range(DEPTH - 1));

    for (int i = 0; i < CYCLES / 2; i++) begin
      step($urandom_range(99) < 90, $urandom_range(99) < 30, $urandom_range(DEPTH - 1));
    end
    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);

    $display("%0d read checks over %0d cycles", checks, cycle);
    finish_test(checks > 1000);
  end

endmodule
