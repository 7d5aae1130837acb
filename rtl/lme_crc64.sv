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

  // contribution of each data bit to each crc bit, with zero start state
  function automatic logic [64*WIDTH-1:0] data_masks();
    logic [64*WIDTH-1:0] masks;
    logic [63:0] state;
    for (int i = 0; i < WIDTH; i++) begin
      state = step(64'h0, 1'b1);
      for (int k = i + 1; k < WIDTH; k++) begin
        state = step(state, 1'b0);
      end
      for (int j = 0; j < 64; j++) begin
        masks[j*WIDTH+i] = state[j];
      end
    end
    return masks;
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

  localparam logic [64*WIDTH-1:0] MASKS = data_masks();
  localparam logic [63:0] ZERO_CRC = zero_crc();

  for (genvar j = 0; j < 64; j++) begin : g_bit
    assign o_crc[j] = ^(i_data & MASKS[j*WIDTH+:WIDTH]) ^ ZERO_CRC[j];
  end

  // assertions
  if (WIDTH % 8 != 0) begin : g_bad_width
    $error("lme_crc64: WIDTH must be a multiple of 8");
  end

endmodule
