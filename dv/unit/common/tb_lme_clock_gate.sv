module tb_lme_clock_gate #(
    parameter int CYCLES = 5000
);

  localparam int WATCHDOG = CYCLES + 100;

  logic clk = 1'b0;
  logic en;
  logic test_en;
  logic gclk;

  always #5 clk = !clk;

  lme_clock_gate u_dut (
      .i_clk    (clk),
      .i_en     (en),
      .i_test_en(test_en),
      .o_gclk   (gclk)
  );

  int errors = 0;
  int gated_edges = 0;
  int expected_edges = 0;
  bit enabled_at_edge;

  `include "tb_common.svh"

  always @(posedge gclk) gated_edges++;

  // the gated clock is low whenever the clock is low
  always @(gclk) begin
    if (gclk && !clk) begin
      errors++;
      $display("ERROR gated clock high while the clock is low at %0t", $time);
    end
  end

  initial begin
    en = 1'b0;
    test_en = 1'b0;
    @(negedge clk);
    for (int i = 0; i < CYCLES; i++) begin
      // enables change in the low phase; the change in the high phase must not reach the output
      #1;
      en = $urandom_range(1);
      test_en = $urandom_range(99) < 10;
      enabled_at_edge = en || test_en;
      @(posedge clk);
      if (enabled_at_edge) expected_edges++;
      #1;
      if (gclk !== enabled_at_edge) begin
        errors++;
        $display("ERROR cycle %0d: gated clock %b, enable %b", i, gclk, enabled_at_edge);
      end
      en = $urandom_range(1);
      test_en = $urandom_range(1);
      #2;
      if (gclk !== enabled_at_edge) begin
        errors++;
        $display("ERROR cycle %0d: enable change in the high phase reached the gated clock", i);
      end
      @(negedge clk);
    end
    finish_test(gated_edges == expected_edges);
  end

endmodule
