// bit-serial crc-64/xz of the low bits of data, byte 0 in bits [7:0], each byte least
// significant bit first

function automatic logic [63:0] crc64_serial(logic [1023:0] data, int bits);
  logic [63:0] state;
  logic feedback;
  state = '1;
  for (int i = 0; i < bits; i++) begin
    feedback = state[0] ^ data[i];
    state = (state >> 1) ^ (feedback ? 64'hC96C_5795_D787_0F42 : 64'h0);
  end
  return ~state;
endfunction
