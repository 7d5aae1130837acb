module lme_sweep #(
    parameter int LENGTH  = 64,
    parameter int INDEX_W = (LENGTH > 1) ? $clog2(LENGTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_en,
    output logic [INDEX_W-1:0] o_index,
    output logic               o_done
);

  logic [INDEX_W-1:0] index_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      done_r  <= 1'b0;
    end else if (i_en && !done_r) begin
      index_r <= index_r + 1'b1;
      if (32'(index_r) == LENGTH - 1) begin
        done_r <= 1'b1;
      end
    end
  end

  assign o_index = index_r;
  assign o_done  = done_r;

  // assertions
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_r |-> 32'(index_r) < LENGTH);

  a_done_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> done_r);

  a_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(
      index_r
  ) && $stable(
      done_r
  ));

  if (LENGTH < 1 || INDEX_W < 1 || (LENGTH > 1 && INDEX_W < $clog2(LENGTH))) begin : g_size
    $error("lme_sweep: LENGTH must be at least 1 and fit in INDEX_W");
  end

endmodule
