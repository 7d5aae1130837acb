module lme_crc64_zeros
  import lme_crc64_pkg::*;
#(
    parameter int ZEROS = 256
) (
    input  logic [63:0] i_crc,
    output logic [63:0] o_crc
);

  // The register steps over zero data bits as a linear map, so a crc followed by ZEROS zero
  // bits is one constant matrix on it. Start and final xor are all ones and cancel through the
  // matrix, which is why the crc of a longer message is this output xor the crc of its tail.
  function automatic logic [63:0] column(int j);
    logic [63:0] state;
    state = 64'h1 << j;
    for (int k = 0; k < ZEROS; k++) begin
      state = crc64_step(state, 1'b0);
    end
    return state;
  endfunction

  logic [63:0][63:0] contribution;

  for (genvar j = 0; j < 64; j++) begin : g_state_bit
    localparam logic [63:0] COLUMN = column(j);
    assign contribution[j] = i_crc[j] ? COLUMN : 64'h0;
  end

  always_comb begin
    o_crc = '0;
    for (int j = 0; j < 64; j++) begin
      o_crc = o_crc ^ contribution[j];
    end
  end

  // assertions
  if (ZEROS % 8 != 0) begin : g_bad_zeros
    $error("lme_crc64_zeros: ZEROS must be a multiple of 8");
  end

endmodule
