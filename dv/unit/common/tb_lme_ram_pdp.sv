module tb_lme_ram_pdp #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 64,
    parameter int WB_DEPTH    = 4,
    parameter int HOLD_MARGIN = 2,
    parameter int COPIES      = 1,
    parameter int CYCLES      = 20000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG = 8 * CYCLES + 8 * DEPTH + 1000;
  // the user may see o_hold this many enabled cycles late
  localparam int HOLD_LAG = HOLD_MARGIN - 1;

  logic clk = 1'b0;
  logic rst_n;
  logic en;
  logic rd_valid;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_valid;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic hold;

  always #5 clk = !clk;

  lme_ram_pdp #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN),
      .ADDR_COPIES(COPIES)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_en      (en),
      .i_rd_valid(rd_valid),
      .i_rd_addr ({COPIES{rd_addr}}),
      .o_rd_data (rd_data),
      .i_wr_valid(wr_valid),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .o_hold    (hold)
  );

  typedef enum int {
    RANDOM,
    EVEN_ONLY,
    SAME_ADDRESS,
    NO_READS
  } pattern_t;

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  bit hold_seen[$];
  int writes_left = 0;
  int errors = 0;
  int checks = 0;
  int writes = 0;
  int forwards = 0;
  int hold_cycles = 0;
  int cycle = 0;
  bit reset_release = 1'b0;

  `include "tb_common.svh"

  function automatic int pick_address(pattern_t pattern, bit even);
    int address;
    address = $urandom_range(DEPTH - 1);
    if (pattern == EVEN_ONLY || (pattern == SAME_ADDRESS && even)) address = address & ~1;
    return address;
  endfunction

  // checks the read data, then drives one cycle; the user stops reads once
  // o_hold is seen and lets the steps in flight write for HOLD_MARGIN cycles
  task automatic step(pattern_t pattern, int enable_percent, int read_percent, int write_percent);
    bit read;
    bit write;
    int read_address;
    int write_address;
    @(negedge clk);
    cycle++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      model.delete();
      expected_known = 1'b0;
      hold_seen.delete();
      for (int i = 0; i < HOLD_LAG; i++) hold_seen.push_back(1'b0);
    end
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR cycle %0d: read %h, expected %h", cycle, rd_data, expected);
        end
      end
    end
    en = $urandom_range(99) < enable_percent;
    if (en) begin
      hold_seen.push_back(hold);
      if (hold) hold_cycles++;
      if (!hold_seen[0]) writes_left = HOLD_MARGIN;
      read  = (pattern != NO_READS) && !hold_seen[0] && ($urandom_range(99) < read_percent);
      write = (writes_left > 0) && ($urandom_range(99) < write_percent);
      if (hold_seen[0]) writes_left--;
      void'(hold_seen.pop_front());
    end else begin
      read  = 1'b0;
      write = 1'b0;
    end
    read_address  = pick_address(pattern, 1'b1);
    write_address = pick_address(pattern, 1'b1);
    if (pattern == SAME_ADDRESS && $urandom_range(1)) write_address = read_address;
    rd_valid = read || ($urandom_range(99) < 10 && !en);
    rd_addr  = ADDR_W'(read_address);
    wr_valid = write || ($urandom_range(99) < 10 && !en);
    wr_addr  = ADDR_W'(write_address);
    wr_data  = WIDTH'({$urandom(), $urandom()});
    if (read) begin
      if (write && write_address == read_address) begin
        forwards++;
        expected_known = 1'b1;
        expected = wr_data;
      end else begin
        expected_known = model.exists(read_address);
        expected = expected_known ? model[read_address] : '0;
      end
    end
    if (write) begin
      writes++;
      model[write_address] = wr_data;
    end
  endtask

  task automatic run(pattern_t pattern, int cycles, int enable_percent, int read_percent,
                     int write_percent);
    for (int i = 0; i < cycles; i++) step(pattern, enable_percent, read_percent, write_percent);
  endtask

  // reads back every written address once the buffer has drained
  task automatic sweep();
    run(NO_READS, 4 * WB_DEPTH + 8, 100, 0, 0);
    hold_seen.delete();
    for (int i = 0; i < HOLD_LAG; i++) hold_seen.push_back(1'b0);
    foreach (model[address]) begin
      @(negedge clk);
      cycle++;
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 10) $display("ERROR sweep: read %h, expected %h", rd_data, expected);
        end
      end
      en = 1'b1;
      rd_valid = 1'b1;
      rd_addr = ADDR_W'(address);
      wr_valid = 1'b0;
      expected_known = 1'b1;
      expected = model[address];
    end
    step(NO_READS, 100, 0, 0);
  endtask

  initial begin
    rst_n = 1'b0;
    en = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int i = 0; i < HOLD_LAG; i++) hold_seen.push_back(1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic with advance-enable gaps
    run(RANDOM, CYCLES / 4, 70, 80, 80);
    run(SAME_ADDRESS, CYCLES / 8, 80, 90, 90);

    // reset in mid-traffic; the buffer's contents are lost, so the model starts afresh
    @(negedge clk);
    rst_n = 1'b0;
    en = $urandom_range(1);
    rd_valid = 1'b1;
    wr_valid = 1'b1;
    reset_release = 1'b1;
    // first cycle after reset: a write and a read of the same address
    step(SAME_ADDRESS, 100, 100, 100);
    run(SAME_ADDRESS, 4, 100, 100, 100);
    run(RANDOM, CYCLES / 8, 100, 100, 100);
    sweep();

    // every read and every write on the even bank, at one of each per cycle
    run(EVEN_ONLY, CYCLES / 2, 100, 100, 100);
    $display("even bank only: o_hold asserted in %0d of %0d cycles so far", hold_cycles, cycle);
    run(EVEN_ONLY, CYCLES / 4, 60, 100, 100);
    sweep();

    run(RANDOM, CYCLES / 4, 85, 90, 90);
    sweep();

    $display("%0d read checks, %0d writes, %0d same-cycle forwards, %0d hold cycles, %0d cycles",
             checks, writes, forwards, hold_cycles, cycle);
    finish_test(checks > 1000 && forwards > 100 && hold_cycles > 100);
  end

endmodule
