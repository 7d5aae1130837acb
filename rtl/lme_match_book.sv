module lme_match_book
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    // read address copies of each RAM, one per group of macros
    parameter  int HDR_COPIES      = 1,
    parameter  int ORD_COPIES      = 1,
    parameter  int LINK_COPIES     = 1,
    parameter  int LVL_COPIES      = 1,
    parameter  int BKT_COPIES      = 1,
    parameter  int BMP_COPIES      = 1,
    localparam int ORDER_W         = $clog2(NUM_ORDERS),
    localparam int LEVEL_W         = $clog2(NUM_LEVELS),
    localparam int BUCKET_W        = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS)),
    localparam int INSTR_IDX_W     = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1,
    localparam int BMP_W           = 1 + INSTR_IDX_W + $clog2(LADDER_TICKS / WORD_TICKS)
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_core_en,
    input  logic                                                      i_rd_valid,
    // the RAMs take only the read enables of the plan
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t                                                     i_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ HDR_COPIES-1:0][INSTR_IDX_W-1:0]               i_hdr_addr,
    input  logic     [ ORD_COPIES-1:0][    ORDER_W-1:0]               i_ord_addr,
    input  logic     [LINK_COPIES-1:0][    ORDER_W-1:0]               i_link_addr,
    input  logic     [ LVL_COPIES-1:0][    LEVEL_W-1:0]               i_lvl_addr,
    input  logic     [BUCKET_RAMS-1:0][ BKT_COPIES-1:0][BUCKET_W-1:0] i_bkt_addr,
    input  logic     [            1:0][ BMP_COPIES-1:0][   BMP_W-1:0] i_bmp_addr,
    output book_rd_t                                                  o_rd,
    input  logic                                                      i_wr_valid,
    input  writes_t                                                   i_writes,
    // the header takes the low bits of the instrument
    /* verilator lint_off UNUSEDSIGNAL */
    input  instr_t                                                    i_wr_instrument,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                      o_hold,
    output logic                                                      o_init_done
);

  localparam int BUCKETS = NUM_LEVELS / (BUCKET_RAMS * WAYS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int HDR_DEPTH = NUM_INSTRUMENTS > 1 ? NUM_INSTRUMENTS : 2;
  // both books' ladders of each side, an instrument's stop words after its book's
  localparam int BMP_DEPTH = 2 * HDR_DEPTH * WORDS;
  localparam int SWEEP_ORDERS = NUM_ORDERS / 2;
  localparam int SWEEP_LEN = (SWEEP_ORDERS > BUCKETS)
      ? ((SWEEP_ORDERS > NUM_INSTRUMENTS) ? SWEEP_ORDERS : NUM_INSTRUMENTS)
      : ((BUCKETS > NUM_INSTRUMENTS) ? BUCKETS : NUM_INSTRUMENTS);
  localparam int SWEEP_W = $clog2(SWEEP_LEN + 1);

  // init sweep
  logic sweeping;
  logic [SWEEP_W-1:0] sweep_r;
  logic init_done_r;

  // read data
  hdr_t hdr_data;
  ord_rec_t ord_data;
  logic [ORDER_W-1:0] next_data;
  logic [ORDER_W-1:0] prev_data;
  lvl_rec_t lvl_data;
  way_t [BUCKET_RAMS-1:0][WAYS-1:0] way_data;
  word_t [1:0] bmp_data;

  // no RAM access while reset is asserted, when the wrappers' buffers are not yet cleared
  logic ram_en;

  // holds of the wrappers
  logic hold_hdr;
  logic hold_ord;
  logic hold_next;
  logic hold_prev;
  logic hold_lvl;
  logic [BUCKET_RAMS*WAYS-1:0] hold_way;
  logic [1:0] hold_bmp;

  assign ram_en = i_core_en && i_rst_n;

  // init sweep: header, bucket valid bits, order live bits
  lme_sweep #(
      .LENGTH (SWEEP_LEN),
      .INDEX_W(SWEEP_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_core_en),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  assign sweeping = !init_done_r;

  // book header
  lme_ram_pdp #(
      .WIDTH      ($bits(hdr_t)),
      .DEPTH      (HDR_DEPTH),
      .ADDR_COPIES(HDR_COPIES)
  ) u_hdr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (ram_en),
      .i_rd_valid(i_rd_valid && i_plan.hdr_rd),
      .i_rd_addr (i_hdr_addr),
      .o_rd_data (hdr_data),
      .i_wr_valid((i_wr_valid && i_writes.hdr_wr) || (sweeping && 32'(sweep_r) < NUM_INSTRUMENTS)),
      .i_wr_addr (sweeping ? INSTR_IDX_W'(sweep_r) : INSTR_IDX_W'(i_wr_instrument)),
      .i_wr_data (sweeping ? hdr_t'('0) : i_writes.hdr_data),
      .o_hold    (hold_hdr)
  );

  // order records
  lme_ostore #(
      .WIDTH      ($bits(ord_rec_t)),
      .DEPTH      (NUM_ORDERS),
      .ADDR_COPIES(ORD_COPIES)
  ) u_ord (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (ram_en),
      .i_rd_valid   (i_rd_valid && i_plan.ord_rd),
      .i_rd_addr    (i_ord_addr),
      .o_rd_data    (ord_data),
      .i_wr_valid   (i_wr_valid && i_writes.ord_wr),
      .i_wr_addr    (i_writes.ord_addr[ORDER_W-1:0]),
      .i_wr_data    (i_writes.ord_data),
      .i_sweep_valid(sweeping && 32'(sweep_r) < SWEEP_ORDERS),
      .i_sweep_addr ((ORDER_W - 1)'(sweep_r)),
      .i_sweep_data ('0),
      .o_hold       (hold_ord)
  );

  // level queue links
  lme_ram_pdp #(
      .WIDTH      (ORDER_W),
      .DEPTH      (NUM_ORDERS),
      .ADDR_COPIES(LINK_COPIES)
  ) u_next (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (ram_en),
      .i_rd_valid(i_rd_valid && i_plan.next_rd),
      .i_rd_addr (i_link_addr),
      .o_rd_data (next_data),
      .i_wr_valid(i_wr_valid && i_writes.next_wr),
      .i_wr_addr (i_writes.next_addr[ORDER_W-1:0]),
      .i_wr_data (i_writes.next_data[ORDER_W-1:0]),
      .o_hold    (hold_next)
  );

  lme_ram_pdp #(
      .WIDTH      (ORDER_W),
      .DEPTH      (NUM_ORDERS),
      .ADDR_COPIES(LINK_COPIES)
  ) u_prev (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (ram_en),
      .i_rd_valid(i_rd_valid && i_plan.prev_rd),
      .i_rd_addr (i_link_addr),
      .o_rd_data (prev_data),
      .i_wr_valid(i_wr_valid && i_writes.prev_wr),
      .i_wr_addr (i_writes.prev_addr[ORDER_W-1:0]),
      .i_wr_data (i_writes.prev_data[ORDER_W-1:0]),
      .o_hold    (hold_prev)
  );

  // level records
  lme_ram_pdp #(
      .WIDTH      ($bits(lvl_rec_t)),
      .DEPTH      (NUM_LEVELS),
      .ADDR_COPIES(LVL_COPIES)
  ) u_lvl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (ram_en),
      .i_rd_valid(i_rd_valid && i_plan.lvl_rd),
      .i_rd_addr (i_lvl_addr),
      .o_rd_data (lvl_data),
      .i_wr_valid(i_wr_valid && i_writes.lvl_wr),
      .i_wr_addr (i_writes.lvl_addr[LEVEL_W-1:0]),
      .i_wr_data (i_writes.lvl_data),
      .o_hold    (hold_lvl)
  );

  // level buckets, one wrapper per way so a way is written without a read
  for (genvar r = 0; r < BUCKET_RAMS; r++) begin : g_bucket
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      lme_ram_pdp #(
          .WIDTH      ($bits(way_t)),
          .DEPTH      (BUCKETS),
          .ADDR_COPIES(BKT_COPIES)
      ) u_way (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_en(ram_en),
          .i_rd_valid(i_rd_valid && i_plan.bkt_rd),
          .i_rd_addr(i_bkt_addr[r]),
          .o_rd_data(way_data[r][w]),
          .i_wr_valid((i_wr_valid && i_writes.way_wr && (i_writes.way_sel == WAY_SEL_W'(r * WAYS + w)))
                      || (sweeping && 32'(sweep_r) < BUCKETS)),
          .i_wr_addr(sweeping ? BUCKET_W'(sweep_r) : i_writes.way_addr[BUCKET_W-1:0]),
          .i_wr_data(sweeping ? way_t'('0) : i_writes.way_data),
          .o_hold(hold_way[r*WAYS+w])
      );
    end
  end

  // bitmap words, one wrapper per side, addressed by instrument and circular word
  for (genvar s = 0; s < 2; s++) begin : g_bmp
    lme_ram_pdp #(
        .WIDTH      (WORD_TICKS),
        .DEPTH      (BMP_DEPTH),
        .ADDR_COPIES(BMP_COPIES)
    ) u_bmp (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_en(ram_en),
        .i_rd_valid(i_rd_valid && i_plan.bmp_rd[s]),
        .i_rd_addr(i_bmp_addr[s]),
        .o_rd_data(bmp_data[s]),
        .i_wr_valid(i_wr_valid && i_writes.bmp_wr && i_writes.bmp_addr[WORD_W] == 1'(s)),
        .i_wr_addr({
          i_writes.bmp_addr[WORD_W+1+:INSTR_IDX_W],
          i_writes.bmp_addr[BMP_BOOK],
          i_writes.bmp_addr[WORD_W-1:0]
        }),
        .i_wr_data(i_writes.bmp_data),
        .o_hold(hold_bmp[s])
    );
  end

  // read data and hold of the step
  always_comb begin
    o_rd = '{
        hdr: hdr_data,
        ord: ord_data,
        next: oidx_t'(next_data),
        prev: oidx_t'(prev_data),
        lvl: lvl_data,
        way: way_data,
        bmp: bmp_data
    };
    o_hold = hold_hdr || hold_ord || hold_next || hold_prev || hold_lvl || (|hold_way) || (|hold_bmp);
  end

  assign o_init_done = init_done_r;

  // assertions
  // every writer of a level keeps its shown sum within its total and the record's count
  a_level_sums_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_writes.lvl_wr |-> i_writes.lvl_data.shown <= i_writes.lvl_data.qty
      && i_writes.lvl_data.count != '0);

endmodule
