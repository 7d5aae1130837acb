module lme_crc64 #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] i_data,
    output logic [     63:0] o_crc
);

  localparam logic [63:0] POLY_REFLECTED = 64'hC96C_5795_D787_0F42;
  localparam logic [63:0] INIT = '1;
  localparam logic [63:0] FINAL_XOR = '1;

  // reflected shift register stepped over one data bit
  function automatic logic [63:0] step(logic [63:0] state, logic data_bit);
    logic feedback;
    feedback = state[0] ^ data_bit;
    return (state >> 1) ^ (feedback ? POLY_REFLECTED : 64'h0);
  endfunction

  // contribution of data bit i to the crc, with zero start state
  function automatic logic [63:0] bit_mask(int i);
    logic [63:0] state;
    state = step(64'h0, 1'b1);
    for (int k = i + 1; k < WIDTH; k++) begin
      state = step(state, 1'b0);
    end
    return state;
  endfunction

  // crc of all-zero data, start and final xor included
  function automatic logic [63:0] zero_crc();
    logic [63:0] state;
    state = INIT;
    for (int k = 0; k < WIDTH; k++) begin
      state = step(state, 1'b0);
    end
    return state ^ FINAL_XOR;
  endfunction

  localparam logic [63:0] ZERO_CRC = zero_crc();

  logic [WIDTH-1:0][63:0] contribution;

  for (genvar i = 0; i < WIDTH; i++) begin : g_data_bit
    localparam logic [63:0] MASK = bit_mask(i);
    assign contribution[i] = i_data[i] ? MASK : 64'h0;
  end

  always_comb begin
    o_crc = ZERO_CRC;
    for (int i = 0; i < WIDTH; i++) begin
      o_crc = o_crc ^ contribution[i];
    end
  end

  // assertions
  if (WIDTH % 8 != 0) begin : g_bad_width
    $error("lme_crc64: WIDTH must be a multiple of 8");
  end

endmodule
