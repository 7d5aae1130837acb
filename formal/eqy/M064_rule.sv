// an order number equal to the walked request's own is moved one up, so the walker sees
// every other value; the gold and gate scripts put this between i_rd_seq and the walker
module lme_seq_apart
  import lme_pkg::*;
(
    input  seq_t i_seq,
    input  seq_t i_request,
    output seq_t o_seq
);

  assign o_seq = (i_seq == i_request) ? i_seq + seq_t'(1) : i_seq;

endmodule

bind lme_mcancel lme_seq_apart u_rule (
    .i_seq    (i_rd_seq),
    .i_request(act_r.seq),
    .o_seq    ()
);
