module lme_dispatch_ring #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_en,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // unlike lme_fifo: storage in lme_ram_1r1w, stepped by the core enable, and no
  // full flag, because the dispatcher never holds more than DEPTH entries or instruments
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RAM_COUNT_W = $clog2(DEPTH + 1);

  logic head_valid_r;
  logic head_valid_nxt;
  logic head_from_ram_r;
  logic head_from_ram_nxt;
  logic [WIDTH-1:0] head_r;
  logic [ADDR_W-1:0] write_pointer_r;
  logic [ADDR_W-1:0] read_pointer_r;
  logic [RAM_COUNT_W-1:0] ram_count_r;
  logic [RAM_COUNT_W-1:0] ram_count_nxt;
  logic [WIDTH-1:0] ram_rdata;
  logic pop;
  logic push;
  logic head_open;
  logic ram_read;
  logic bypass;
  logic ram_write;

  function automatic logic [ADDR_W-1:0] advance(logic [ADDR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // the head is either the bypass register or the ram output, which holds until the next read
  assign pop       = i_en && i_pop && head_valid_r;
  assign push      = i_en && i_push;
  assign head_open = !head_valid_r || pop;
  assign ram_read  = i_en && head_open && (ram_count_r != '0);
  assign bypass    = push && head_open && (ram_count_r == '0);
  assign ram_write = push && !bypass;

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_from_ram_nxt = head_from_ram_r;
    if (ram_read) begin
      head_valid_nxt = 1'b1;
      head_from_ram_nxt = 1'b1;
    end else if (bypass) begin
      head_valid_nxt = 1'b1;
      head_from_ram_nxt = 1'b0;
    end else if (pop) begin
      head_valid_nxt = 1'b0;
    end
    ram_count_nxt = ram_count_r + RAM_COUNT_W'(ram_write) - RAM_COUNT_W'(ram_read);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_from_ram_r <= 1'b0;
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      ram_count_r <= '0;
    end else if (i_en) begin
      head_valid_r <= head_valid_nxt;
      head_from_ram_r <= head_from_ram_nxt;
      ram_count_r <= ram_count_nxt;
      if (ram_write) begin
        write_pointer_r <= advance(write_pointer_r);
      end
      if (ram_read) begin
        read_pointer_r <= advance(read_pointer_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bypass) begin
      head_r <= i_push_data;
    end
  end

  lme_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (ram_read),
      .i_rd_addr(read_pointer_r),
      .o_rd_data(ram_rdata),
      .i_wr_en  (ram_write),
      .i_wr_addr(write_pointer_r),
      .i_wr_data(i_push_data)
  );

  assign o_valid = head_valid_r;
  assign o_data  = head_from_ram_r ? ram_rdata : head_r;
  assign o_count = COUNT_W'(ram_count_r) + COUNT_W'(head_valid_r);

  // assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |-> 32'(ram_count_r) < DEPTH);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_pop |-> head_valid_r);

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_count_r != '0) |-> head_valid_r);

`ifndef SYNTHESIS
  // data order against a shadow queue
  logic [WIDTH-1:0] shadow_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_q.delete();
    end else begin
      if (pop) begin
        a_data_order : assert (shadow_q.size() > 0 && o_data == shadow_q[0]);
        void'(shadow_q.pop_front());
      end
      if (push) begin
        shadow_q.push_back(i_push_data);
      end
    end
  end
`endif

endmodule
