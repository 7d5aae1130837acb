module lme_rr_arb #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_advance,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index
);

  logic [INDEX_W-1:0] pointer_r;
  logic [INDEX_W-1:0] pointer_nxt;
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [INDEX_W-1:0] masked_index;
  logic masked_found;
  logic [INDEX_W-1:0] plain_index;
  logic plain_found;

  // requests at or above the pointer go first
  always_comb begin
    for (int i = 0; i < N; i++) begin
      priority_mask[i] = INDEX_W'(i) >= pointer_r;
    end
  end

  assign masked_req = i_req & priority_mask;

  lme_prio_enc #(
      .WIDTH(N)
  ) u_masked (
      .i_bits (masked_req),
      .o_index(masked_index),
      .o_found(masked_found)
  );

  lme_prio_enc #(
      .WIDTH(N)
  ) u_plain (
      .i_bits (i_req),
      .o_index(plain_index),
      .o_found(plain_found)
  );

  assign o_grant_index = masked_found ? masked_index : plain_index;
  assign o_grant = plain_found ? (N'(1) << o_grant_index) : '0;

  // pointer
  always_comb begin
    pointer_nxt = pointer_r;
    if (i_advance && plain_found) begin
      pointer_nxt = (32'(o_grant_index) == N - 1) ? '0 : o_grant_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else begin
      pointer_r <= pointer_nxt;
    end
  end

  // assertions
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_grant));

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pointer_r) < N);

endmodule
