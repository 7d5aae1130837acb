module lme_ram_sp
  import lme_ram_pkg::*;
#(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    parameter  int COPIES = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          i_clk,
    input  logic [COPIES-1:0]             i_en,
    input  logic [COPIES-1:0]             i_we,
    input  logic [COPIES-1:0][ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0]             i_wdata,
    output logic [ WIDTH-1:0]             o_rdata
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
  localparam int TILES = ROWS * COLUMNS;
  localparam int GROUPS = ram_sp_groups(WIDTH, DEPTH);

  logic read;

  assign read = i_en[0] && !i_we[0];

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en[0] && i_we[0]) begin
        mem_r[i_addr[0]] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read) begin
        rdata_r <= mem_r[i_addr[0]];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // only the row is read where the groups take copies of their own
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_ADDR_W-1:0] addr_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROW_W-1:0] row;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] row_rdata[ROWS];
    logic [ROW_W-1:0] read_row_r;
    logic read_r;
    logic [WIDTH-1:0] rdata_hold_r;
    logic [WIDTH-1:0] rdata_mux;
    logic group_en[GROUPS];
    logic group_we[GROUPS];
    logic [PAD_ADDR_W-1:0] group_addr[GROUPS];

    assign addr_pad = PAD_ADDR_W'(i_addr[0]);
    assign row = (ROWS > 1) ? addr_pad[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // port copies, one per group of tiles
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      if (COPIES > 1) begin : g_given
        assign group_en[g] = i_en[g];
        assign group_we[g] = i_we[g];
        assign group_addr[g] = PAD_ADDR_W'(i_addr[g]);
      end else if (GROUPS > 1) begin : g_own
        // equal copies are kept apart, so that each group gets gates of its own back to
        // the user's registers and no gate drives the pins of every tile
        (* dont_touch = "true" *) logic en_copy;
        (* dont_touch = "true" *) logic we_copy;
        (* dont_touch = "true" *) logic [ADDR_W-1:0] addr_copy;

        assign en_copy = i_en[0];
        assign we_copy = i_we[0];
        assign addr_copy = i_addr[0];
        assign group_en[g] = en_copy;
        assign group_we[g] = we_copy;
        assign group_addr[g] = PAD_ADDR_W'(addr_copy);
      end else begin : g_single
        assign group_en[g] = i_en[0];
        assign group_we[g] = i_we[0];
        assign group_addr[g] = addr_pad;
      end
    end

    // tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        localparam int GROUP = ((r * COLUMNS + c) * GROUPS) / TILES;
        logic tile_ce;
        logic tile_we;
        logic [TILE_ADDR_W-1:0] tile_addr;
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_ce = group_en[GROUP]
            && ((ROWS == 1) || (group_addr[GROUP][TILE_ADDR_W+:ROW_W] == ROW_W'(r)));
        assign tile_we = group_we[GROUP];
        assign tile_addr = group_addr[GROUP][TILE_ADDR_W-1:0];
        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (tile_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (tile_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (tile_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (tile_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_ce),
                .we_in  (tile_we),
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
                .we_in  (tile_we),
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
  assert property (@(posedge i_clk) i_en[0] |-> 32'(i_addr[0]) < DEPTH);

  for (genvar k = 1; k < COPIES; k++) begin : g_copy_check
    a_copies_agree :
    assert property (@(posedge i_clk) i_en[0] || i_en[k] |-> i_en[k] == i_en[0]
        && i_we[k] == i_we[0] && i_addr[k] == i_addr[0]);
  end

  if (COPIES != 1 && COPIES != GROUPS) begin : g_bad_copies
    $error("lme_ram_sp: COPIES must be 1 or %0d", GROUPS);
  end

endmodule
