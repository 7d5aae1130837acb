module lme_ostore #(
    parameter  int WIDTH       = 64,
    parameter  int DEPTH       = 1024,
    parameter  int ADDR_COPIES = 1,
    localparam int ADDR_W      = $clog2(DEPTH)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_en,
    input  logic                               i_rd_valid,
    input  logic [ADDR_COPIES-1:0][ADDR_W-1:0] i_rd_addr,
    output logic [      WIDTH-1:0]             o_rd_data,
    input  logic                               i_wr_valid,
    input  logic [     ADDR_W-1:0]             i_wr_addr,
    input  logic [      WIDTH-1:0]             i_wr_data,
    input  logic                               i_sweep_valid,
    input  logic [     ADDR_W-2:0]             i_sweep_addr,
    input  logic [      WIDTH-1:0]             i_sweep_data,
    output logic                               o_hold
);

  // two halves by the top address bit, so the init sweep writes two records a cycle
  localparam int HALF = DEPTH / 2;

  logic [1:0] half_rd;
  logic [ADDR_COPIES-1:0][ADDR_W-2:0] half_rd_addr;
  logic [1:0] half_wr;
  logic [1:0] half_hold;
  logic [ADDR_W-2:0] half_wr_addr;
  logic [WIDTH-1:0] half_wr_data;
  logic [WIDTH-1:0] half_rd_data[2];
  logic rd_half_r;

  assign half_wr_addr = i_sweep_valid ? i_sweep_addr : i_wr_addr[ADDR_W-2:0];
  assign half_wr_data = i_sweep_valid ? i_sweep_data : i_wr_data;

  // each copy of the read address serves its group of tiles in both halves
  for (genvar k = 0; k < ADDR_COPIES; k++) begin : g_copy
    assign half_rd_addr[k] = i_rd_addr[k][ADDR_W-2:0];
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign half_rd[h] = i_rd_valid && (i_rd_addr[0][ADDR_W-1] == 1'(h));
    assign half_wr[h] = i_sweep_valid || (i_wr_valid && (i_wr_addr[ADDR_W-1] == 1'(h)));

    lme_ram_pdp #(
        .WIDTH      (WIDTH),
        .DEPTH      (HALF),
        .ADDR_COPIES(ADDR_COPIES)
    ) u_half (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (i_en),
        .i_rd_valid(half_rd[h]),
        .i_rd_addr (half_rd_addr),
        .o_rd_data (half_rd_data[h]),
        .i_wr_valid(half_wr[h]),
        .i_wr_addr (half_wr_addr),
        .i_wr_data (half_wr_data),
        .o_hold    (half_hold[h])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_half_r <= 1'b0;
    end else if (i_en && i_rd_valid) begin
      rd_half_r <= i_rd_addr[0][ADDR_W-1];
    end
  end

  assign o_rd_data = half_rd_data[rd_half_r];
  assign o_hold = |half_hold;

  // assertions
  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_sweep_valid |-> !i_rd_valid && !i_wr_valid);

endmodule
