module lme_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_empty,
    output logic               o_full
);

  // the head sits in the output register and the rest in a ring
  localparam int RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int POINTER_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam int RING_COUNT_W = $clog2(RING_DEPTH + 1);

  logic out_valid_r;
  logic out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic [WIDTH-1:0] ring_r[RING_DEPTH];
  logic [POINTER_W-1:0] write_pointer_r;
  logic [POINTER_W-1:0] write_pointer_nxt;
  logic [POINTER_W-1:0] read_pointer_r;
  logic [POINTER_W-1:0] read_pointer_nxt;
  logic [RING_COUNT_W-1:0] ring_count_r;
  logic [RING_COUNT_W-1:0] ring_count_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic full_r;
  logic push;
  logic pop;
  logic head_open;
  logic ring_empty;
  logic push_to_ring;
  logic ring_to_head;
  logic [WIDTH-1:0] ring_head;

  assign push = i_valid && !full_r;
  assign pop = out_valid_r && i_ready;
  assign head_open = pop || !out_valid_r;
  assign ring_empty = ring_count_r == '0;
  assign push_to_ring = push && !(head_open && ring_empty);
  assign ring_to_head = head_open && !ring_empty;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer);
    return (32'(pointer) == RING_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // ring head mux, built as a loop so no read can pass the end of the ring
  always_comb begin
    ring_head = '0;
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (32'(read_pointer_r) == i) begin
        ring_head = ring_r[i];
      end
    end
  end

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_data_nxt = out_data_r;
    write_pointer_nxt = write_pointer_r;
    read_pointer_nxt = read_pointer_r;
    ring_count_nxt = ring_count_r;

    // head register
    if (ring_to_head) begin
      out_valid_nxt = 1'b1;
      out_data_nxt = ring_head;
      read_pointer_nxt = advance(read_pointer_r);
    end else if (head_open) begin
      out_valid_nxt = push;
      out_data_nxt  = i_data;
    end

    // ring
    if (push_to_ring) begin
      write_pointer_nxt = advance(write_pointer_r);
    end
    ring_count_nxt = ring_count_r + RING_COUNT_W'(push_to_ring) - RING_COUNT_W'(ring_to_head);
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);

    // clear, ahead of any push or pop of the cycle
    if (i_clear) begin
      out_valid_nxt = 1'b0;
      write_pointer_nxt = '0;
      read_pointer_nxt = '0;
      ring_count_nxt = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      ring_count_r <= '0;
      count_r <= '0;
      full_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      write_pointer_r <= write_pointer_nxt;
      read_pointer_r <= read_pointer_nxt;
      ring_count_r <= ring_count_nxt;
      count_r <= count_nxt;
      full_r <= count_nxt == COUNT_W'(DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= out_data_nxt;
    if (push_to_ring) begin
      ring_r[write_pointer_r] <= i_data;
    end
  end

  assign o_ready = !full_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_count = count_r;
  assign o_empty = !out_valid_r;
  assign o_full  = full_r;

  // assertions
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !push);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !pop);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_count_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ring_count_r) + 32'(out_valid_r));

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid_r |-> ring_empty);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_clear |=> o_valid && $stable(
      o_data
  ));

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> o_empty && !o_full && o_count == '0 && ring_empty);

`ifndef SYNTHESIS
  // data order against a shadow queue
  logic [WIDTH-1:0] shadow_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_q.delete();
    end else begin
      if (pop) begin
        a_data_order : assert (shadow_q.size() > 0 && o_data == shadow_q[0]);
        void'(shadow_q.pop_front());
      end
      if (push) begin
        shadow_q.push_back(i_data);
      end
    end
  end
`endif

endmodule
