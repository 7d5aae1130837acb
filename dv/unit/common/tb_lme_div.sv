module tb_lme_div #(
    parameter int DIVIDEND_W     = 64,
    parameter int DIVISOR_W      = 32,
    parameter int QUOTIENT_W     = 32,
    parameter int BITS_PER_STAGE = 1,
    parameter bit CARRY_SELECT   = 1'b0,
    parameter int TAG_W          = 16,
    parameter int CYCLES         = 20000
);

  localparam int LATENCY = 1 + (QUOTIENT_W + BITS_PER_STAGE - 1) / BITS_PER_STAGE;
  localparam int WATCHDOG = 2 * CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n;
  logic clear;
  logic en;
  logic in_valid;
  logic [DIVIDEND_W-1:0] dividend;
  logic [DIVISOR_W-1:0] divisor;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic [QUOTIENT_W-1:0] quotient;
  logic [DIVISOR_W-1:0] remainder;
  logic overflow;
  logic [TAG_W-1:0] out_tag;

  always #5 clk = !clk;

  lme_div #(
      .DIVIDEND_W    (DIVIDEND_W),
      .DIVISOR_W     (DIVISOR_W),
      .QUOTIENT_W    (QUOTIENT_W),
      .BITS_PER_STAGE(BITS_PER_STAGE),
      .CARRY_SELECT  (CARRY_SELECT),
      .TAG_W         (TAG_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_en       (en),
      .i_valid    (in_valid),
      .i_dividend (dividend),
      .i_divisor  (divisor),
      .i_tag      (in_tag),
      .o_valid    (out_valid),
      .o_quotient (quotient),
      .o_remainder(remainder),
      .o_overflow (overflow),
      .o_tag      (out_tag)
  );

  typedef struct {
    logic [127:0] dividend;
    logic [127:0] divisor;
    logic [TAG_W-1:0] tag;
    int issued;
  } division_t;

  division_t pending[$];
  int enabled_cycles = 0;
  int errors = 0;
  int results = 0;
  int overflows = 0;
  int clears = 0;
  int cycle = 0;
  bit reset_release = 1'b0;

  `include "tb_common.svh"

  function automatic logic [127:0] random_bits(int width);
    logic [127:0] value;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    // random length so small operands are common
    width = $urandom_range(width, 0);
    return (width == 0) ? '0 : value & ((128'(1) << width) - 1);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // checks the result against the / and % operators
  task automatic check_result();
    division_t item;
    logic [127:0] true_quotient;
    logic [127:0] true_remainder;
    bit true_overflow;
    if (pending.size() == 0) begin
      fail("result with nothing pending");
      return;
    end
    item = pending.pop_front();
    results++;
    if (out_tag !== item.tag) fail($sformatf("tag %h, expected %h", out_tag, item.tag));
    // the result is seen in the enabled cycle LATENCY after its input
    if (enabled_cycles + 1 - item.issued != LATENCY) begin
      fail($sformatf("latency %0d, expected %0d", enabled_cycles + 1 - item.issued, LATENCY));
    end
    if (item.divisor == 0) begin
      true_overflow = 1'b1;
    end else begin
      true_quotient  = item.dividend / item.divisor;
      true_remainder = item.dividend % item.divisor;
      true_overflow  = (true_quotient >> QUOTIENT_W) != 0;
    end
    if (overflow !== true_overflow) begin
      fail($sformatf("%0d / %0d: overflow %0d", item.dividend, item.divisor, overflow));
    end else if (true_overflow) begin
      overflows++;
    end else if (128'(quotient) != true_quotient || 128'(remainder) != true_remainder) begin
      fail($sformatf(
           "%0d / %0d: %0d rem %0d, expected %0d rem %0d",
           item.dividend,
           item.divisor,
           quotient,
           remainder,
           true_quotient,
           true_remainder
           ));
    end
  endtask

  task automatic step(int enable_percent, int valid_percent, int kind, int clear_percent = 0);
    logic [127:0] a;
    logic [127:0] b;
    @(negedge clk);
    cycle++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      pending.delete();
    end
    if ($isunknown(out_valid)) fail("unknown o_valid");
    else if (out_valid && en && !clear) check_result();
    if (clear) begin
      // nothing in flight survives a clear, the division of the clear cycle included
      pending.delete();
      clears++;
    end
    clear = $urandom_range(99) < clear_percent;
    en = $urandom_range(99) < enable_percent;
    in_valid = $urandom_range(99) < valid_percent;
    b = random_bits(DIVISOR_W);
    case (kind)
      0: a = random_bits(DIVIDEND_W);
      // quotient near the top of its range
      1: a = b * (random_bits(QUOTIENT_W) + 128'($urandom_range(1))) + random_bits(DIVISOR_W);
      2: a = b;
      // quotient of exactly 2^QUOTIENT_W - 1 or 2^QUOTIENT_W
      3: a = b * ((128'(1) << QUOTIENT_W) - 128'($urandom_range(1))) + ((b == 0) ? 0 : b - 1);
      default: begin
        a = (128'(1) << DIVIDEND_W) - 1;
        b = $urandom_range(1) ? '0 : 128'(1);
      end
    endcase
    dividend = DIVIDEND_W'(a);
    divisor  = DIVISOR_W'(b);
    in_tag   = TAG_W'($urandom());
    if (en) begin
      enabled_cycles++;
      if (in_valid && !clear) begin
        pending.push_back('{128'(dividend), 128'(divisor), in_tag, enabled_cycles});
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    en = 1'b0;
    in_valid = 1'b0;
    dividend = '0;
    divisor = '0;
    in_tag = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a division every enabled cycle, with enable gaps
    for (int i = 0; i < CYCLES / 2; i++) step(75, 100, $urandom_range(4));

    // reset in mid-traffic, then a division in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    en = 1'b1;
    in_valid = 1'b1;
    reset_release = 1'b1;
    step(100, 100, 0);
    for (int i = 0; i < CYCLES / 2; i++) step(90, 60, $urandom_range(4));

    // clears among the divisions, with and without the enable
    for (int i = 0; i < CYCLES / 4; i++) step(80, 80, $urandom_range(4), 2);
    for (int i = 0; i < 4 * LATENCY; i++) step(100, 0, 0);

    $display("%0d results, %0d overflows, %0d clears, latency %0d", results, overflows, clears,
             LATENCY);
    finish_test(pending.size() == 0 && results > 1000 && overflows > 10 && clears > 10);
  end

endmodule
