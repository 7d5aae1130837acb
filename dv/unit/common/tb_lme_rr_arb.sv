module tb_lme_rr_arb #(
    parameter int N = 5,
    parameter int CYCLES = 20000
);

  localparam int WATCHDOG = 2 * CYCLES + 1000;

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic clk = 1'b0;
  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  always #5 clk = !clk;

  lme_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_advance    (advance),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  int pointer = 0;
  int errors = 0;
  int grants[N];
  int cycle = 0;
  bit reset_release = 1'b0;

  `include "tb_common.svh"

  // first requester at or after the pointer, going round
  task automatic step(int request_percent, int advance_percent);
    int winner;
    @(negedge clk);
    cycle++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      pointer = 0;
    end
    for (int i = 0; i < N; i++) req[i] = $urandom_range(99) < request_percent;
    advance = $urandom_range(99) < advance_percent;
    #1;
    winner = -1;
    for (int k = 0; k < N; k++) begin
      if (winner < 0 && req[(pointer+k)%N]) winner = (pointer + k) % N;
    end
    if (winner < 0 ? (grant !== '0) : (grant !== N'(1) << winner || 32'(grant_index) != winner))
    begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR cycle %0d: req %b pointer %0d grant %b index %0d, expected %0d", cycle,
                 req, pointer, grant, grant_index, winner);
      end
    end
    if (winner >= 0 && advance) begin
      grants[winner]++;
      pointer = (winner + 1) % N;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < CYCLES / 2; i++) step(40, 60);
    // reset in mid-traffic, then a grant in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    req = '1;
    advance = 1'b1;
    reset_release = 1'b1;
    for (int i = 0; i < CYCLES / 2; i++) step(($urandom_range(1) == 1) ? 90 : 15, 70);
    // with every input requesting, each one wins in turn
    for (int n = 0; n < N; n++) grants[n] = 0;
    for (int i = 0; i < 10 * N; i++) step(100, 100);
    for (int n = 0; n < N; n++) begin
      if (grants[n] != 10) begin
        errors++;
        $display("ERROR input %0d won %0d of %0d rounds", n, grants[n], 10);
      end
    end
    finish_test(1'b1);
  end

endmodule
