module lme_crc64
  import lme_crc64_pkg::*;
#(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] i_data,
    output logic [     63:0] o_crc
);

  // contribution of data bit i to the crc, with zero start state
  function automatic logic [63:0] bit_mask(int i);
    logic [63:0] state;
    state = crc64_step(64'h0, 1'b1);
    for (int k = i + 1; k < WIDTH; k++) begin
      state = crc64_step(state, 1'b0);
    end
    return state;
  endfunction

  localparam logic [63:0] ZERO_CRC = crc64_of_zero(WIDTH);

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
