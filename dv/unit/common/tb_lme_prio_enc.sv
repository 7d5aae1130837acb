module tb_lme_prio_enc #(
    parameter int WIDTH = 13,
    parameter int VECTORS = 5000
);

  localparam int WATCHDOG = 100000;

  localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [WIDTH-1:0] bits;
  logic [INDEX_W-1:0] index;
  logic found;
  int errors = 0;

  lme_prio_enc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_bits (bits),
      .o_index(index),
      .o_found(found)
  );

  logic clk = 1'b0;

  always #5 clk = !clk;

  `include "tb_common.svh"

  task automatic check(logic [WIDTH-1:0] value);
    int expected;
    expected = -1;
    for (int i = 0; i < WIDTH; i++) begin
      if (value[i] && expected < 0) expected = i;
    end
    bits = value;
    #1;
    if (found !== (expected >= 0) || (expected >= 0 && 32'(index) != expected)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR bits %b: index %0d found %0d, expected %0d", value, index, found, expected);
      end
    end
  endtask

  initial begin
    logic [WIDTH-1:0] value;
    check('0);
    check('1);
    for (int i = 0; i < WIDTH; i++) begin
      check(WIDTH'(1) << i);
      check(~(WIDTH'(1) << i));
    end
    for (int n = 0; n < VECTORS; n++) begin
      for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom());
      // sparse vectors too
      if (n % 2 == 1) value = value & WIDTH'($urandom()) & WIDTH'($urandom());
      check(value);
    end
    finish_test(1'b1);
  end

endmodule
