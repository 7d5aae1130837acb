package lme_crc64_pkg;

  localparam logic [63:0] CRC64_POLY_REFLECTED = 64'hC96C_5795_D787_0F42;
  localparam logic [63:0] CRC64_INIT = '1;
  localparam logic [63:0] CRC64_FINAL_XOR = '1;

  // reflected shift register stepped over one data bit
  function automatic logic [63:0] crc64_step(logic [63:0] state, logic data_bit);
    logic feedback;
    feedback = state[0] ^ data_bit;
    return (state >> 1) ^ (feedback ? CRC64_POLY_REFLECTED : 64'h0);
  endfunction

  // crc of width zero bits, start and final xor included
  function automatic logic [63:0] crc64_of_zero(int width);
    logic [63:0] state;
    state = CRC64_INIT;
    for (int k = 0; k < width; k++) begin
      state = crc64_step(state, 1'b0);
    end
    return state ^ CRC64_FINAL_XOR;
  endfunction

endpackage
