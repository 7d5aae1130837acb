// bucket addresses of a level key, one per bucket RAM: the upper BUCKET_W bits of the key's product
// by that RAM's hash constant, modulo 2^32.
// A unit of its own, so that synthesis keeps the products apart from the selects around them and
// the equivalence proof meets each product alone, between the unit's ports.
module lme_match_bucket_hash
  import lme_match_pkg::*;
#(
    parameter int BUCKET_W = BIDX_W
) (
    input  key_t                    i_key,
    output bidx_t [BUCKET_RAMS-1:0] o_bucket
);

  localparam logic [31:0] MULTIPLIERS[2] = '{HASH_MUL_0, HASH_MUL_1};

  always_comb begin
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      o_bucket[r] = bidx_t'(level_hash(i_key, MULTIPLIERS[r]) >> (32 - BUCKET_W));
    end
  end

  if (BUCKET_RAMS != 2) begin : g_bad_rams
    $error("lme_match_bucket_hash: one hash constant is defined for each of two bucket RAMs");
  end

endmodule
