// shared testbench body: cycle watchdog, closing report and wide random data;
// the including module declares clk, errors and WATCHDOG

initial begin
  repeat (WATCHDOG) @(posedge clk);
  $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
  $fatal(1);
end

task automatic finish_test(bit enough_traffic);
  if (errors == 0 && enough_traffic) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end
  $finish;
endtask

function automatic logic [1023:0] random_wide();
  logic [1023:0] value;
  for (int i = 0; i < 32; i++) value[32*i+:32] = $urandom();
  return value;
endfunction
