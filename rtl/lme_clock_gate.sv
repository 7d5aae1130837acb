module lme_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic enable_latch;

  // transparent while the clock is low, so the enable settles before the rising edge
  always_latch begin
    if (!i_clk) begin
      enable_latch = i_en || i_test_en;
    end
  end

  assign o_gclk = i_clk && enable_latch;

  // assertions
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(enable_latch));

endmodule
