module lme_pretrade_payload
  import lme_pkg::*;
#(
    parameter  int DEPTH  = 32,
    localparam int RING_W = $clog2(DEPTH)
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_push,
    input  alloc_msg_t i_msg,
    output logic       o_room,
    output logic       o_valid,
    input  logic       i_pop,
    output alloc_msg_t o_msg
);

  // one write at the take and one read a cycle keep pace with the check pipeline, which a
  // single-port queue cannot; the read is issued only with room in the output queue
  localparam int OUT_DEPTH = 2;

  logic [RING_W-1:0] ring_write_r;
  logic [RING_W-1:0] ring_read_r;
  logic [RING_W:0] ring_count_r;
  logic ring_read;
  logic ring_pending_r;
  alloc_msg_t ring_rdata;
  logic out_queue_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_queue_count;

  // outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_queue_empty;
  logic out_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_room = 32'(ring_count_r) < DEPTH;
  assign ring_read = ring_count_r != '0
      && (32'(out_queue_count) - 32'(i_pop) + 32'(ring_pending_r)) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_write_r <= '0;
      ring_read_r <= '0;
      ring_count_r <= '0;
      ring_pending_r <= 1'b0;
    end else begin
      if (i_push) begin
        ring_write_r <= ring_write_r + 1'b1;
      end
      if (ring_read) begin
        ring_read_r <= ring_read_r + 1'b1;
      end
      ring_count_r   <= ring_count_r + (RING_W + 1)'(i_push) - (RING_W + 1)'(ring_read);
      ring_pending_r <= ring_read;
    end
  end

  lme_ram_1r1w #(
      .WIDTH($bits(alloc_msg_t)),
      .DEPTH(DEPTH)
  ) u_payload_ring (
      .i_clk    (i_clk),
      .i_rd_en  (ring_read),
      .i_rd_addr(ring_read_r),
      .o_rd_data(ring_rdata),
      .i_wr_en  (i_push),
      .i_wr_addr(ring_write_r),
      .i_wr_data(i_msg)
  );

  lme_fifo #(
      .WIDTH($bits(alloc_msg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_payload_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(ring_pending_r),
      .o_ready(out_queue_ready),
      .i_data (ring_rdata),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (o_msg),
      .o_count(out_queue_count),
      .o_empty(out_queue_empty),
      .o_full (out_queue_full)
  );

  // assertions
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_payload_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pending_r |-> out_queue_ready);

endmodule
