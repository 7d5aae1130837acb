module lme_fifo_sram #(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 1024,
    parameter  int IN_DEPTH  = 4,
    parameter  int OUT_DEPTH = 2,
    localparam int CAPACITY  = DEPTH + IN_DEPTH + OUT_DEPTH,
    localparam int COUNT_W   = $clog2(CAPACITY + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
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

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RAM_COUNT_W = $clog2(DEPTH + 1);
  localparam int IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // input stage
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic [IN_COUNT_W-1:0] in_count;
  logic in_empty;
  logic in_full;

  // output stage
  logic out_push;
  logic out_ready;
  logic [WIDTH-1:0] out_push_data;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  logic out_full;

  // ram ring
  logic [ADDR_W-1:0] write_pointer_r;
  logic [ADDR_W-1:0] read_pointer_r;
  logic [RAM_COUNT_W-1:0] ram_count_r;
  logic [RAM_COUNT_W-1:0] ram_count_nxt;
  logic read_pending_r;
  logic ram_read;
  logic ram_write;
  logic bypass;
  logic [WIDTH-1:0] ram_rdata;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic empty_r;
  logic push;
  logic pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  lme_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(IN_DEPTH)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_data),
      .o_count(in_count),
      .o_empty(in_empty),
      .o_full (in_full)
  );

  // one ram access per cycle, reads first so the output side never starves;
  // a read is issued only when the output stage has room for it at the end
  // of the next cycle, counting the read already in flight
  always_comb begin
    ram_read = (ram_count_r != '0) && ((32'(out_count) - 32'(pop) + 32'(read_pending_r)) < OUT_DEPTH);
    bypass = in_valid && (ram_count_r == '0) && !read_pending_r && out_ready;
    ram_write = in_valid && !ram_read && !bypass && (32'(ram_count_r) < DEPTH);
    ram_count_nxt = ram_count_r + RAM_COUNT_W'(ram_write) - RAM_COUNT_W'(ram_read);
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  assign in_ready = bypass || ram_write;
  assign out_push = read_pending_r || bypass;
  assign out_push_data = read_pending_r ? ram_rdata : in_data;

  function automatic logic [ADDR_W-1:0] next_address(logic [ADDR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      ram_count_r <= '0;
      read_pending_r <= 1'b0;
      count_r <= '0;
      empty_r <= 1'b1;
    end else begin
      if (ram_write) begin
        write_pointer_r <= next_address(write_pointer_r);
      end
      if (ram_read) begin
        read_pointer_r <= next_address(read_pointer_r);
      end
      ram_count_r <= ram_count_nxt;
      read_pending_r <= ram_read;
      count_r <= count_nxt;
      empty_r <= count_nxt == '0;
    end
  end

  lme_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_read || ram_write),
      .i_we   (ram_write),
      .i_addr (ram_read ? read_pointer_r : write_pointer_r),
      .i_wdata(in_data),
      .o_rdata(ram_rdata)
  );

  lme_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_push_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(out_count),
      .o_empty(out_empty),
      .o_full (out_full)
  );

  assign o_count = count_r;
  assign o_empty = empty_r;
  assign o_full  = in_full;

  // assertions
  a_ram_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_read && ram_write));

  a_read_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> out_ready);

  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> (ram_count_r == '0) && !read_pending_r);

  a_count_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(in_count) + 32'(ram_count_r) + 32'(read_pending_r) + 32'(out_count));

  a_stage_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_empty == !in_valid) && (out_empty == !o_valid) && (out_full == !out_ready)
      && (o_empty == (count_r == '0)));

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !push);

endmodule
