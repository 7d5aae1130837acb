module lme_ram_sp
  import lme_ram_pkg::*;
#(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam bit USE_FLOPS = ram_uses_flops(WIDTH, DEPTH);
  localparam int MACRO = ram_pick_macro(RAM_SINGLE_PORT, WIDTH, DEPTH);
  localparam int TILE_WIDTH = ram_tile_width(RAM_SINGLE_PORT, MACRO);
  localparam int TILE_DEPTH = ram_tile_depth(RAM_SINGLE_PORT, MACRO);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_ADDR_W = (ADDR_W > TILE_ADDR_W + ROW_W) ? ADDR_W : TILE_ADDR_W + ROW_W;
  localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

  logic read;

  assign read = i_en && !i_we;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    logic [PAD_ADDR_W-1:0] addr_pad;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] row_rdata[ROWS];
    logic [ROW_W-1:0] read_row_r;
    logic read_r;
    logic [WIDTH-1:0] rdata_hold_r;
    logic [WIDTH-1:0] rdata_mux;

    assign addr_pad = PAD_ADDR_W'(i_addr);
    assign tile_addr = addr_pad[TILE_ADDR_W-1:0];
    assign row = (ROWS > 1) ? addr_pad[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // output mux and hold
    // the macro output is only trusted in the cycle after a read, so it is
    // copied into a hold register that serves every later cycle
    always_ff @(posedge i_clk) begin
      read_r <= read;
      if (read) begin
        read_row_r <= row;
      end
      if (read_r) begin
        rdata_hold_r <= rdata_mux;
      end
    end

    // row mux, built as a loop so that no read passes the last row
    always_comb begin
      rdata_mux = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (32'(read_row_r) == r) begin
          rdata_mux = row_rdata[r][WIDTH-1:0];
        end
      end
    end
    assign o_rdata = read_r ? rdata_mux : rdata_hold_r;

  end

  // assertions
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);

endmodule
