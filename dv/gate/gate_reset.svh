  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #1.6 clk = !clk;

  // every control output must be known from the last reset edge on
  task automatic run_reset_check(input string name, ref logic [CONTROLS-1:0] controls);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.8 rst_n = 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) $error("%s: control output unknown %b at cycle %0d after reset", name, controls, cycle);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  endtask
