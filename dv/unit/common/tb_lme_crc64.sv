module tb_lme_crc64 #(
    parameter int WIDTH   = 72,
    parameter int VECTORS = 2000
);

  localparam int WATCHDOG = 100000;

  localparam logic [63:0] POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam logic [63:0] CHECK = 64'h995D_C9BB_DF19_39FA;

  logic [WIDTH-1:0] data;
  logic [63:0] crc;
  int errors = 0;

  lme_crc64 #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_data(data),
      .o_crc (crc)
  );

  logic clk = 1'b0;

  always #5 clk = !clk;

  `include "tb_common.svh"

  // bit-serial reference in the unreflected form: each byte is reversed on the
  // way in and the register is reversed on the way out
  function automatic logic [63:0] reference(logic [WIDTH-1:0] value);
    logic [63:0] state;
    logic [63:0] result;
    logic [ 7:0] data_byte;
    state = '1;
    for (int b = 0; b < WIDTH / 8; b++) begin
      data_byte = value[8*b+:8];
      for (int i = 7; i >= 0; i--) begin
        if (state[63] ^ data_byte[7-i]) state = (state << 1) ^ POLY;
        else state = state << 1;
      end
    end
    for (int i = 0; i < 64; i++) result[i] = state[63-i];
    return ~result;
  endfunction

  task automatic check(logic [WIDTH-1:0] value);
    logic [63:0] expected;
    data = value;
    #1;
    expected = reference(value);
    if (crc !== expected) begin
      errors++;
      if (errors <= 10) $display("ERROR data %h: crc %h, expected %h", value, crc, expected);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] value;
    string text;

    // check value, byte 0 of the message in bits [7:0]
    if (WIDTH == 72) begin
      text = "123456789";
      for (int b = 0; b < 9; b++) value[8*b+:8] = text[b];
      data = value;
      #1;
      if (crc !== CHECK || reference(value) !== CHECK) begin
        errors++;
        $display("ERROR check value: crc %h, reference %h, expected %h", crc, reference(value),
                 CHECK);
      end
    end

    check('0);
    check('1);
    for (int i = 0; i < WIDTH; i++) check(WIDTH'(1) << i);
    for (int n = 0; n < VECTORS; n++) begin
      for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom());
      check(value);
    end

    finish_test(1'b1);
  end

endmodule
