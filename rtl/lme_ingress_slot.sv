module lme_ingress_slot
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS = 8
) (
    input  logic     i_clk,
    input  time_ns_t i_timestamp,
    output port_t    o_slot
);

  // slot = floor(ts / 1000) mod NUM_GATEWAYS, from the residue of the timestamp
  // modulo 1000 * NUM_GATEWAYS and a compare ladder, four stages
  localparam int MODULUS = int'(ROTATE_NS) * NUM_GATEWAYS;
  localparam int DIGIT_W = 4;
  localparam int DIGITS = TIME_W / DIGIT_W;
  localparam int DIGIT_VALUES = 1 << DIGIT_W;
  localparam int GROUP_DIGITS = 4;
  localparam int GROUPS = DIGITS / GROUP_DIGITS;
  localparam int RESIDUE_W = $clog2(MODULUS);
  localparam int PARTIAL_W = $clog2(GROUP_DIGITS * MODULUS);
  localparam int TOTAL_W = $clog2(DIGITS * MODULUS);

  localparam int ENTRIES = DIGITS * DIGIT_VALUES;

  typedef logic [ENTRIES-1:0][RESIDUE_W-1:0] residue_table_t;

  // residue of every digit value at every digit position, built at elaboration
  function automatic residue_table_t build_residue_table();
    residue_table_t table_value;
    int weight;
    weight = 1;
    for (int k = 0; k < DIGITS; k++) begin
      for (int c = 0; c < DIGIT_VALUES; c++) begin
        table_value[k*DIGIT_VALUES+c] = RESIDUE_W'((c * weight) % MODULUS);
      end
      weight = (weight * DIGIT_VALUES) % MODULUS;
    end
    return table_value;
  endfunction

  localparam residue_table_t RESIDUE_TABLE = build_residue_table();

  logic [GROUPS-1:0][PARTIAL_W-1:0] partial_nxt;
  logic [GROUPS-1:0][PARTIAL_W-1:0] partial_r;
  logic [TOTAL_W-1:0] total_nxt;
  logic [TOTAL_W-1:0] total_r;
  logic [TOTAL_W-1:0] subtract;
  logic [RESIDUE_W-1:0] residue_r;
  port_t slot_nxt;
  port_t slot_r;

  // digit residues, summed in groups
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      partial_nxt[g] = '0;
      for (int d = 0; d < GROUP_DIGITS; d++) begin
        partial_nxt[g] = partial_nxt[g]
            + PARTIAL_W'(RESIDUE_TABLE[(g*GROUP_DIGITS+d)*DIGIT_VALUES
            +int'(i_timestamp[(g*GROUP_DIGITS+d)*DIGIT_W+:DIGIT_W])]);
      end
    end
  end

  // group sum
  always_comb begin
    total_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_nxt = total_nxt + TOTAL_W'(partial_r[g]);
    end
  end

  // reduction below the modulus
  always_comb begin
    subtract = '0;
    for (int k = 1; k < DIGITS; k++) begin
      if (total_r >= TOTAL_W'(k * MODULUS)) begin
        subtract = TOTAL_W'(k * MODULUS);
      end
    end
  end

  // slot ladder
  always_comb begin
    slot_nxt = '0;
    for (int j = 1; j < NUM_GATEWAYS; j++) begin
      if (residue_r >= RESIDUE_W'(j * int'(ROTATE_NS))) begin
        slot_nxt = port_t'(j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial_nxt;
    total_r <= total_nxt;
    residue_r <= RESIDUE_W'(total_r - subtract);
    slot_r <= slot_nxt;
  end

  assign o_slot = slot_r;

  // assertions
  if (MODULUS < 2 * int'(ROTATE_NS) || RESIDUE_TABLE[DIGIT_VALUES+1] != RESIDUE_W'(DIGIT_VALUES % MODULUS))
  begin : g_table_check
    $error("lme_ingress_slot: residue table does not match modulus %0d", MODULUS);
  end

endmodule
