module lme_dispatch_instr #(
    parameter  int NUM_INSTRUMENTS = 64,
    parameter  int WIDTH           = 16,
    localparam int INSTR_IDX_W     = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_en,
    input  logic                   i_rd_valid,
    input  logic [INSTR_IDX_W-1:0] i_rd_index,
    input  logic [INSTR_IDX_W-1:0] i_exec_index,
    output logic [      WIDTH-1:0] o_rd_rec,
    input  logic                   i_wr_valid,
    input  logic [INSTR_IDX_W-1:0] i_wr_index,
    input  logic [      WIDTH-1:0] i_wr_rec,
    output logic                   o_init_done
);

  localparam int BANK_DEPTH = (NUM_INSTRUMENTS + 1) / 2;
  localparam int BANK_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  logic init_done_r;
  logic [BANK_W-1:0] sweep_r;
  logic sweep_write;
  logic rd_bank_r;
  logic [WIDTH-1:0] bank_rdata[2];
  logic last_wr_valid_r;
  logic [INSTR_IDX_W-1:0] last_wr_index_r;
  logic [WIDTH-1:0] last_wr_rec_r;

  // init sweep over both banks at once
  assign sweep_write = i_en && !init_done_r;

  lme_sweep #(
      .LENGTH (BANK_DEPTH),
      .INDEX_W(BANK_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  // the record misses only the write of the cycle it was read in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_valid_r <= 1'b0;
    end else if (i_en) begin
      last_wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      last_wr_index_r <= i_wr_index;
      last_wr_rec_r   <= i_wr_rec;
    end
    if (i_en && i_rd_valid) begin
      rd_bank_r <= i_rd_index[0];
    end
  end

  always_comb begin
    o_rd_rec = bank_rdata[rd_bank_r];
    if (last_wr_valid_r && (last_wr_index_r == i_exec_index)) begin
      o_rd_rec = last_wr_rec_r;
    end
  end

  // two banks by the low instrument bit
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_rd;
    logic bank_wr;
    logic [BANK_W-1:0] bank_wr_addr;
    logic [WIDTH-1:0] bank_wr_data;

    assign bank_rd = i_en && i_rd_valid && (i_rd_index[0] == 1'(bank));
    assign bank_wr = sweep_write || (i_wr_valid && (i_wr_index[0] == 1'(bank)));
    assign bank_wr_addr = sweep_write ? sweep_r : BANK_W'({1'b0, i_wr_index} >> 1);
    assign bank_wr_data = sweep_write ? '0 : i_wr_rec;

    lme_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_instr (
        .i_clk    (i_clk),
        .i_rd_en  (bank_rd),
        .i_rd_addr(BANK_W'({1'b0, i_rd_index} >> 1)),
        .o_rd_data(bank_rdata[bank]),
        .i_wr_en  (bank_wr),
        .i_wr_addr(bank_wr_addr),
        .i_wr_data(bank_wr_data)
    );
  end

  assign o_init_done = init_done_r;

  // assertions
  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_en && init_done_r);

  a_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_write |-> !i_wr_valid);

endmodule
