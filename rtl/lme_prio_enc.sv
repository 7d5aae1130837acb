module lme_prio_enc #(
    parameter  int WIDTH   = 8,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] i_bits,
    output logic [INDEX_W-1:0] o_index,
    output logic               o_found
);

  always_comb begin
    o_index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (i_bits[i]) begin
        o_index = INDEX_W'(i);
      end
    end
  end

  assign o_found = |i_bits;

  // assertions
  a_index_set :
  assert final ($isunknown(i_bits) || !o_found || i_bits[o_index]);

endmodule
