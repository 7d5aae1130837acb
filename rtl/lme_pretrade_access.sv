module lme_pretrade_access
  import lme_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS  = 512,
    parameter  int NUM_PARTICIPANTS = 256,
    parameter  int LADDER_TICKS     = 2048,
    localparam int INSTR_IDX_W      = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1,
    localparam int PART_IDX_W       = $clog2(NUM_PARTICIPANTS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    output logic                           o_init_done,
    input  logic                           i_head_read,
    input  logic         [INSTR_IDX_W-1:0] i_head_instr_addr,
    input  logic         [ PART_IDX_W-1:0] i_head_part_addr,
    input  logic                           i_admin_write,
    input  instr_t                         i_stage_instrument,
    input  part_t                          i_stage_participant,
    input  logic                           i_write_instr,
    input  instr_entry_t                   i_instr_new,
    input  logic                           i_write_part,
    input  part_entry_t                    i_part_new,
    input  logic                           i_tbl_rd_go,
    input  logic                           i_reread,
    input  logic                           i_tbl_rd_select,
    input  logic         [TBL_INDEX_W-1:0] i_tbl_rd_index,
    output logic         [ TBL_DATA_W-1:0] o_tbl_rd_data,
    output instr_entry_t                   o_instr,
    output part_entry_t                    o_part
);

  localparam int SWEEP_N = NUM_INSTRUMENTS > NUM_PARTICIPANTS ? NUM_INSTRUMENTS : NUM_PARTICIPANTS;
  localparam int SWEEP_W = $clog2(SWEEP_N + 1);
  localparam int INSTR_ENTRY_W = $bits(instr_entry_t);
  localparam int PART_ENTRY_W = $bits(part_entry_t);
  localparam int TBL_INSTR_W = $bits(tbl_instr_data_t);
  localparam int TBL_PART_W = $bits(tbl_part_data_t);

  // default table entries
  instr_entry_t instr_default;
  part_entry_t  part_default;

  always_comb begin
    instr_default = '0;
    instr_default.phase = PHASE_CLOSED;
    instr_default.tick_size = qty_t'(1);
    instr_default.lot_size = qty_t'(1);
    instr_default.ladder_base = -price_t'(LADDER_TICKS) >>> 1;
    instr_default.ref_pos = pos_t'(LADDER_TICKS / 2);
    part_default = '0;
    part_default.stp_mode = STP_CANCEL_NEWEST;
  end

  // init sweep
  logic init_done_r;
  logic [SWEEP_W-1:0] sweep_r;

  lme_sweep #(
      .LENGTH (SWEEP_N),
      .INDEX_W(SWEEP_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  assign o_init_done = init_done_r;

  // port mux
  logic instr_en;
  logic instr_we;
  logic [INSTR_IDX_W-1:0] instr_addr;
  instr_entry_t instr_wdata;
  logic part_en;
  logic part_we;
  logic [PART_IDX_W-1:0] part_addr;
  part_entry_t part_wdata;

  logic [INSTR_IDX_W-1:0] stage_instr_addr;
  logic [PART_IDX_W-1:0] stage_part_addr;
  logic [INSTR_IDX_W-1:0] tbl_instr_addr;
  logic [PART_IDX_W-1:0] tbl_part_addr;

  // an index out of range takes entry 0
  assign stage_instr_addr = (32'(i_stage_instrument) < NUM_INSTRUMENTS) ? INSTR_IDX_W'(i_stage_instrument) : '0;
  assign stage_part_addr = (32'(i_stage_participant) < NUM_PARTICIPANTS) ? PART_IDX_W'(i_stage_participant) : '0;
  assign tbl_instr_addr = (32'(i_tbl_rd_index) < NUM_INSTRUMENTS)
      ? INSTR_IDX_W'(i_tbl_rd_index) : '0;
  assign tbl_part_addr = (32'(i_tbl_rd_index) < NUM_PARTICIPANTS)
      ? PART_IDX_W'(i_tbl_rd_index) : '0;

  always_comb begin
    instr_en = 1'b0;
    instr_we = 1'b0;
    instr_addr = i_head_instr_addr;
    instr_wdata = i_instr_new;
    part_en = 1'b0;
    part_we = 1'b0;
    part_addr = i_head_part_addr;
    part_wdata = i_part_new;
    if (!init_done_r) begin
      instr_en = 32'(sweep_r) < NUM_INSTRUMENTS;
      instr_we = 1'b1;
      instr_addr = INSTR_IDX_W'(sweep_r);
      instr_wdata = instr_default;
      part_en = 32'(sweep_r) < NUM_PARTICIPANTS;
      part_we = 1'b1;
      part_addr = PART_IDX_W'(sweep_r);
      part_wdata = part_default;
    end else if (i_admin_write) begin
      instr_en = i_write_instr;
      instr_we = 1'b1;
      instr_addr = stage_instr_addr;
      part_en = i_write_part;
      part_we = 1'b1;
      part_addr = stage_part_addr;
    end else if (i_tbl_rd_go) begin
      instr_en = 1'b1;
      instr_addr = tbl_instr_addr;
      part_en = 1'b1;
      part_addr = tbl_part_addr;
    end else if (i_reread) begin
      instr_en = 1'b1;
      instr_addr = stage_instr_addr;
      part_en = 1'b1;
      part_addr = stage_part_addr;
    end else if (i_head_read) begin
      instr_en = 1'b1;
      part_en  = 1'b1;
    end
  end

  // tables
  lme_ram_sp #(
      .WIDTH(INSTR_ENTRY_W),
      .DEPTH(NUM_INSTRUMENTS)
  ) u_instr_table (
      .i_clk  (i_clk),
      .i_en   (instr_en),
      .i_we   (instr_we),
      .i_addr (instr_addr),
      .i_wdata(instr_wdata),
      .o_rdata(o_instr)
  );

  lme_ram_sp #(
      .WIDTH(PART_ENTRY_W),
      .DEPTH(NUM_PARTICIPANTS)
  ) u_part_table (
      .i_clk  (i_clk),
      .i_en   (part_en),
      .i_we   (part_we),
      .i_addr (part_addr),
      .i_wdata(part_wdata),
      .o_rdata(o_part)
  );

  // register file readout, one cycle after the read
  logic tbl_select_r;
  tbl_instr_data_t tbl_instr_data;
  tbl_part_data_t tbl_part_data;

  always_ff @(posedge i_clk) begin
    if (i_tbl_rd_go) begin
      tbl_select_r <= i_tbl_rd_select;
    end
  end

  always_comb begin
    tbl_instr_data = '0;
    tbl_instr_data.enable = o_instr.enable;
    tbl_instr_data.phase = o_instr.phase;
    tbl_instr_data.tick_size = o_instr.tick_size;
    tbl_instr_data.lot_size = o_instr.lot_size;
    tbl_instr_data.ref_price = o_instr.ref_price;
    tbl_instr_data.band_ticks = o_instr.band_ticks;
    tbl_instr_data.max_qty = o_instr.max_qty;
    tbl_instr_data.protect_ticks = o_instr.protect_ticks;
    tbl_instr_data.min_alloc = o_instr.min_alloc;
    tbl_part_data = '0;
    tbl_part_data.enable = o_part.enable;
    tbl_part_data.stp_mode = o_part.stp_mode;
    tbl_part_data.home = o_part.home;
  end

  assign o_tbl_rd_data = tbl_select_r ? TBL_DATA_W'(tbl_part_data) : TBL_DATA_W'(tbl_instr_data);

  // assertions
  if (TBL_INSTR_W != TBL_DATA_W || TBL_PART_W != TBL_DATA_W) begin : g_bad_tbl
    $error("lme_pretrade_access: a TBL_DATA layout is not %0d bits", TBL_DATA_W);
  end

endmodule
