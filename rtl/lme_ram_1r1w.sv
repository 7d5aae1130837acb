module lme_ram_1r1w
  import lme_ram_pkg::*;
#(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  localparam int MAX_TILES = 16;
  localparam bit USE_FLOPS = ram_uses_flops(WIDTH, DEPTH);
  localparam int MACRO = ram_pick_macro(RAM_REGISTER_FILE, WIDTH, DEPTH);
  localparam int TILE_WIDTH = ram_tile_width(RAM_REGISTER_FILE, MACRO);
  localparam int TILE_DEPTH = ram_tile_depth(RAM_REGISTER_FILE, MACRO);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_ADDR_W = (ADDR_W > TILE_ADDR_W + ROW_W) ? ADDR_W : TILE_ADDR_W + ROW_W;
  localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rdata_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rdata_r;

  end else begin : g_macros

    if (COLUMNS * ROWS > MAX_TILES) begin : g_too_large
      $error(
          "lme_ram_1r1w: %0d x %0d needs more than %0d register file tiles", DEPTH, WIDTH, MAX_TILES
      );
    end

    logic [PAD_ADDR_W-1:0] read_addr_pad;
    logic [PAD_ADDR_W-1:0] write_addr_pad;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_r;
    logic read_r;
    logic [WIDTH-1:0] rdata_hold_r;
    logic [WIDTH-1:0] rdata_mux;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] row_rdata[ROWS];

    assign read_addr_pad = PAD_ADDR_W'(i_rd_addr);
    assign write_addr_pad = PAD_ADDR_W'(i_wr_addr);
    assign read_row = (ROWS > 1) ? read_addr_pad[TILE_ADDR_W+:ROW_W] : '0;
    assign write_row = (ROWS > 1) ? write_addr_pad[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_WIDTH'(i_wr_data);

    // tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = i_rd_en && (read_row == ROW_W'(r));
      assign tile_wen = i_wr_en && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (read_addr_pad[TILE_ADDR_W-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (write_addr_pad[TILE_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (read_addr_pad[TILE_ADDR_W-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (write_addr_pad[TILE_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (read_addr_pad[TILE_ADDR_W-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (write_addr_pad[TILE_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // output mux and hold
    // the macro drives unknown read data in a cycle after no read, so its output is
    // copied into a hold register in the cycle after each read and served from there
    always_ff @(posedge i_clk) begin
      read_r <= i_rd_en;
      if (i_rd_en) begin
        read_row_r <= read_row;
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
    assign o_rd_data = read_r ? rdata_mux : rdata_hold_r;

  end

  // assertions
  a_read_range :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH);

  a_write_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

endmodule
