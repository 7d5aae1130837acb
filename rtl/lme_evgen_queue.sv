module lme_evgen_queue
  import lme_pkg::*;
#(
    parameter  int DEPTH   = 8,
    parameter  int PUSHES  = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_en,
    input  logic    [ PUSHES-1:0] i_push,
    input  report_t [ PUSHES-1:0] i_data,
    output logic                  o_valid,
    input  logic                  i_pop,
    output report_t               o_data,
    output logic    [COUNT_W-1:0] o_count
);

  localparam int POINTER_W = $clog2(DEPTH);
  localparam int PUSH_COUNT_W = $clog2(PUSHES + 1);

  report_t slot_r[DEPTH];
  logic [POINTER_W-1:0] write_pointer_r;
  logic [POINTER_W-1:0] read_pointer_r;
  logic [COUNT_W-1:0] count_r;
  logic [PUSHES-1:0][POINTER_W-1:0] push_offset;
  logic [PUSH_COUNT_W-1:0] push_count;

  // pushes are packed in order behind the write pointer
  always_comb begin
    push_count = '0;
    for (int k = 0; k < PUSHES; k++) begin
      push_offset[k] = POINTER_W'(push_count);
      push_count = push_count + PUSH_COUNT_W'(i_push[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      count_r <= '0;
    end else begin
      if (i_en) begin
        write_pointer_r <= write_pointer_r + POINTER_W'(push_count);
      end
      // pushes come from the core domain, pops are free running
      read_pointer_r <= read_pointer_r + POINTER_W'(i_pop);
      count_r <= count_r + COUNT_W'(i_en ? push_count : '0) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int k = 0; k < PUSHES; k++) begin
        if (i_push[k]) begin
          slot_r[write_pointer_r+push_offset[k]] <= i_data[k];
        end
      end
    end
  end

  assign o_valid = count_r != '0;
  assign o_data  = slot_r[read_pointer_r];
  assign o_count = count_r;

  // assertions
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("lme_evgen_queue: DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en |-> 32'(count_r) + 32'(push_count) <= DEPTH + 32'(i_pop));

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

endmodule
