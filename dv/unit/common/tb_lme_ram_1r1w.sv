module tb_lme_ram_1r1w #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG = CYCLES + 4 * DEPTH + 1000;

  logic clk = 1'b0;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  always #5 clk = !clk;

  lme_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int errors = 0;
  int checks = 0;
  int same_address = 0;
  int cycle = 0;

  `include "tb_common.svh"

  // a read of the address written in the same cycle returns the old data
  task automatic step(bit read, int read_address, bit write, int write_address);
    @(negedge clk);
    cycle++;
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR cycle %0d: read %h, expected %h", cycle, rd_data, expected);
        end
      end
    end
    rd_en   = read;
    rd_addr = ADDR_W'(read_address);
    wr_en   = write;
    wr_addr = ADDR_W'(write_address);
    wr_data = WIDTH'(random_wide());
    if (read) begin
      expected_known = model.exists(read_address);
      expected = expected_known ? model[read_address] : '0;
      if (write && read_address == write_address && expected_known) same_address++;
    end
    if (write) begin
      model[write_address] = wr_data;
    end
  endtask

  initial begin
    int address;
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    repeat (2) @(negedge clk);

    for (int a = 0; a < DEPTH; a++) step(1'b0, 0, 1'b1, a);

    // random traffic, with a share of reads of the address being written
    for (int i = 0; i < CYCLES; i++) begin
      address = $urandom_range(DEPTH - 1);
      step($urandom_range(99) < 70, ($urandom_range(3) == 0) ? address : $urandom_range(DEPTH - 1),
           $urandom_range(99) < 70, address);
    end

    for (int a = 0; a < DEPTH; a++) step(1'b1, a, 1'b0, 0);
    step(1'b0, 0, 1'b1, 0);
    step(1'b0, 0, 1'b0, 0);

    $display("%0d read checks, %0d same-address reads, %0d cycles", checks, same_address, cycle);
    finish_test(checks > 1000 && same_address > 100);
  end

endmodule
