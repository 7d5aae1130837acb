module lme_alloc_prorata
  import lme_pkg::*;
  import lme_alloc_prorata_pkg::*;
#(
    parameter  int NUM_ORDERS  = 32768,
    parameter  int OUT_DEPTH   = 8,
    parameter  int LEVEL_DEPTH = 2,
    localparam int ORDER_W     = $clog2(NUM_ORDERS),
    localparam int COUNT_W     = ORDER_W + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_core_en,
    // drops every request and entry, but not the mirror
    input  logic                       i_flush,
    // mirror of the order records and next links, written with the core's writes
    input  logic                       i_ord_wr,
    input  logic         [ORDER_W-1:0] i_ord_index,
    input  qty_t                       i_ord_shown,
    input  logic                       i_ord_hidden,
    input  stp_group_t                 i_ord_group,
    input  logic                       i_next_wr,
    input  logic         [ORDER_W-1:0] i_next_index,
    input  logic         [ORDER_W-1:0] i_next_link,
    output logic                       o_hold,
    // level request
    input  logic                       i_req_valid,
    output logic                       o_req_ready,
    input  alloc_req_t                 i_req,
    // allocation entries in time order
    input  logic                       i_ready,
    output alloc_entry_t               o_entry
);

  // level numbers outlast the divider's latency at two cycles a level
  localparam int ID_W = 6;
  localparam int TOTAL_W = QTY_W + ORDER_W;
  localparam int PRODUCT_W = 2 * QTY_W;
  localparam int HALF_W = QTY_W / 2;
  localparam int PARTIAL_W = QTY_W + HALF_W;
  localparam int STALL_LEVEL = OUT_DEPTH - 2;

  // entry carried beside the multiply and through the divider
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic emit;
    logic bypass;
    logic narrow;
    logic zero;
    alloc_kind_e kind;
    logic [ORDER_W-1:0] index;
    qty_t shown;
    logic hidden;
    logic [ORDER_W-1:0] next;
    logic tail;
    logic last;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // level parameters queued for the emitter
  typedef struct packed {
    logic [ID_W-1:0] id;
    qty_t qty;
    qty_t rest_qty;
    logic full;
    stp_mode_e mode;
    logic [COUNT_W-1:0] group_count;
    qty_t min_alloc;
    logic agg_cancel;
  } level_t;

  localparam int LEVEL_W = $bits(level_t);

  // the output queue keeps its own valid and stores the rest of the entry
  localparam int OUT_W = $bits(alloc_entry_t) - 1;

  // the whole share pipeline stops while the output queue is nearly full
  logic stall_r;
  logic advance;
  logic clear;
  logic scan_req_ready;

  // a flush empties every stage at an enabled edge; the mirror is kept
  assign clear   = i_core_en && i_flush;
  assign advance = i_core_en && !stall_r;

  // mirror, shown quantity, group and hidden flag of each order
  localparam int QTY_MIRROR_W = QTY_W + STP_GROUP_W + 1;

  logic read_valid;
  logic [ORDER_W-1:0] read_addr;
  logic [QTY_MIRROR_W-1:0] qty_rd_data;
  logic [ORDER_W-1:0] link_rd_data;
  logic qty_hold;
  logic link_hold;

  lme_ram_pdp #(
      .WIDTH(QTY_MIRROR_W),
      .DEPTH(NUM_ORDERS)
  ) u_qty_mirror (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_core_en),
      .i_rd_valid(read_valid),
      .i_rd_addr (read_addr),
      .o_rd_data (qty_rd_data),
      .i_wr_valid(i_ord_wr),
      .i_wr_addr (i_ord_index),
      .i_wr_data ({i_ord_hidden, i_ord_group, i_ord_shown}),
      .o_hold    (qty_hold)
  );

  lme_ram_pdp #(
      .WIDTH(ORDER_W),
      .DEPTH(NUM_ORDERS)
  ) u_link_mirror (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_core_en),
      .i_rd_valid(read_valid),
      .i_rd_addr (read_addr),
      .o_rd_data (link_rd_data),
      .i_wr_valid(i_next_wr),
      .i_wr_addr (i_next_index),
      .i_wr_data (i_next_link),
      .o_hold    (link_hold)
  );

  assign o_hold = qty_hold || link_hold;

  // level scan
  logic level_out_valid;
  logic level_valid;
  logic level_ready;
  level_t level_in;
  logic entry_valid;
  entry_t entry_in;
  qty_t entry_rest_qty;
  logic [TOTAL_W-1:0] entry_total;
  logic abort_valid_r;
  logic [ID_W-1:0] abort_id_r;

  lme_alloc_prorata_scan #(
      .NUM_ORDERS(NUM_ORDERS),
      .ID_W      (ID_W)
  ) u_scan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_en               (advance),
      .i_hold             (o_hold),
      .i_req_valid        (i_req_valid && !level_out_valid),
      .o_req_ready        (scan_req_ready),
      .i_req              (i_req),
      .o_rd_valid         (read_valid),
      .o_rd_addr          (read_addr),
      .i_rd_shown         (qty_rd_data[QTY_W-1:0]),
      .i_rd_group         (qty_rd_data[QTY_W+:STP_GROUP_W]),
      .i_rd_hidden        (qty_rd_data[QTY_MIRROR_W-1]),
      .i_rd_next          (link_rd_data),
      .o_level_valid      (level_valid),
      .i_level_ready      (level_ready),
      .o_level_id         (level_in.id),
      .o_level_qty        (level_in.qty),
      .o_level_rest_qty   (level_in.rest_qty),
      .o_level_full       (level_in.full),
      .o_level_mode       (level_in.mode),
      .o_level_group_count(level_in.group_count),
      .o_level_min_alloc  (level_in.min_alloc),
      .o_level_agg_cancel (level_in.agg_cancel),
      .o_entry_valid      (entry_valid),
      .o_entry_id         (entry_in.id),
      .o_entry_emit       (entry_in.emit),
      .o_entry_bypass     (entry_in.bypass),
      .o_entry_zero       (entry_in.zero),
      .o_entry_kind       (entry_in.kind),
      .o_entry_index      (entry_in.index),
      .o_entry_shown      (entry_in.shown),
      .o_entry_hidden     (entry_in.hidden),
      .o_entry_next       (entry_in.next),
      .o_entry_tail       (entry_in.tail),
      .o_entry_last       (entry_in.last),
      .o_entry_rest_qty   (entry_rest_qty),
      .o_entry_total      (entry_total),
      .i_abort_valid      (abort_valid_r),
      .i_abort_id         (abort_id_r)
  );

  // A request waits until the emitter has finished every earlier level. The entries of a
  // level that Q' covers skip the divider, and would otherwise overtake those of a level
  // before it that are still in the divider.
  assign o_req_ready = scan_req_ready && !i_flush && !level_out_valid;

  // level queue
  logic level_out_ready;
  logic [LEVEL_W-1:0] level_out_bits;
  level_t level_out;
  // queue status and the divider's remainder are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(LEVEL_DEPTH+1)-1:0] level_count;
  logic level_empty;
  logic level_full;
  logic [TOTAL_W-1:0] share_remainder;
  logic share_overflow;
  logic [TOTAL_W-1:0] narrow_remainder;
  logic narrow_overflow;
  logic out_empty;
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  lme_fifo #(
      .WIDTH(LEVEL_W),
      .DEPTH(LEVEL_DEPTH)
  ) u_level_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(level_valid),
      .o_ready(level_ready),
      .i_data (level_in),
      .o_valid(level_out_valid),
      .i_ready(level_out_ready && advance),
      .o_data (level_out_bits),
      .o_count(level_count),
      .o_empty(level_empty),
      .o_full (level_full)
  );

  assign level_out = level_t'(level_out_bits);

  // The scan's entry is registered ahead of the multiply, so the mirror's read data reach a
  // register through no more than the scan's selects. Q', T and the narrow flag are taken
  // from the scan's own registers a cycle later, where the multiply uses them, because the
  // head's read of a known level sets Q' and T in the cycle after it.
  logic   entry_valid_r;
  entry_t entry_r;

  // set at the multiply
  assign entry_in.narrow = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else if (clear) begin
      entry_valid_r <= 1'b0;
    end else if (advance) begin
      entry_valid_r <= entry_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      entry_r <= entry_in;
    end
  end

  // multiply stage, by halves of the order's quantity; the divider's input stage adds them
  logic product_valid_r;
  logic [PARTIAL_W-1:0] product_low_r;
  logic [PARTIAL_W-1:0] product_high_r;
  logic [TOTAL_W-1:0] total_r;
  entry_t product_entry_r;
  logic [PRODUCT_W-1:0] product;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else if (clear) begin
      product_valid_r <= 1'b0;
    end else if (advance) begin
      product_valid_r <= entry_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      product_low_r <= PARTIAL_W'(entry_rest_qty) * PARTIAL_W'(entry_r.shown[HALF_W-1:0]);
      product_high_r <= PARTIAL_W'(entry_rest_qty) * PARTIAL_W'(entry_r.shown[QTY_W-1:HALF_W]);
      total_r <= entry_total;
      product_entry_r <= entry_r;
      product_entry_r.narrow <= entry_rest_qty[QTY_W-1:HALF_W] == '0;
    end
  end

  assign product = PRODUCT_W'(product_low_r) + (PRODUCT_W'(product_high_r) << HALF_W);

  // Share dividers, floor(Q' x q / T), two quotient bits a stage. The share is below Q', so a
  // level whose Q' is below 2^16 takes the narrow divider of 16 quotient bits, which answers
  // in 9 cycles rather than 17. The overflow flags are not used, because Q' < T, so the
  // input checks after the sum above are removed by synthesis.
  logic share_valid;
  qty_t share_quotient;
  logic [ENTRY_W-1:0] share_entry_bits;
  entry_t share_entry;

  lme_div #(
      .DIVIDEND_W    (PRODUCT_W),
      .DIVISOR_W     (TOTAL_W),
      .QUOTIENT_W    (QTY_W),
      .BITS_PER_STAGE(2),
      .CARRY_SELECT  (1'b1),
      .TAG_W         (ENTRY_W)
  ) u_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_en       (advance),
      .i_valid    (product_valid_r && !product_entry_r.bypass && !product_entry_r.narrow),
      .i_dividend (product),
      .i_divisor  (total_r),
      .i_tag      (product_entry_r),
      .o_valid    (share_valid),
      .o_quotient (share_quotient),
      .o_remainder(share_remainder),
      .o_overflow (share_overflow),
      .o_tag      (share_entry_bits)
  );

  logic narrow_valid;
  logic [HALF_W-1:0] narrow_quotient;
  logic [ENTRY_W-1:0] narrow_entry_bits;
  entry_t narrow_entry;

  lme_div #(
      .DIVIDEND_W    (PARTIAL_W),
      .DIVISOR_W     (TOTAL_W),
      .QUOTIENT_W    (HALF_W),
      .BITS_PER_STAGE(2),
      .CARRY_SELECT  (1'b1),
      .TAG_W         (ENTRY_W)
  ) u_div_narrow (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_en       (advance),
      .i_valid    (product_valid_r && !product_entry_r.bypass && product_entry_r.narrow),
      .i_dividend (product[PARTIAL_W-1:0]),
      .i_divisor  (total_r),
      .i_tag      (product_entry_r),
      .o_valid    (narrow_valid),
      .o_quotient (narrow_quotient),
      .o_remainder(narrow_remainder),
      .o_overflow (narrow_overflow),
      .o_tag      (narrow_entry_bits)
  );

  // A bypass entry leaves the multiply stage straight for the emitter. A divider entry that
  // meets one is stale and is dropped: it is either of an earlier level that ended early, or
  // of the sum pass of a level that Q' then proved to cover or whose every share proved
  // zero. Likewise an entry of the wide divider that meets a narrow one is of an earlier
  // level and is dropped.
  logic   bypass_valid;
  logic   emit_in_valid;
  qty_t   emit_in_share;
  // the emitter has no use for the bypass and narrow flags
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t emit_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign share_entry = entry_t'(share_entry_bits);
  assign narrow_entry = entry_t'(narrow_entry_bits);
  assign bypass_valid = product_valid_r && product_entry_r.bypass;
  assign emit_in_valid = bypass_valid || narrow_valid || share_valid;
  assign emit_in = bypass_valid ? product_entry_r : narrow_valid ? narrow_entry : share_entry;
  assign emit_in_share = narrow_valid ? QTY_W'(narrow_quotient) : share_quotient;

  // emitter
  alloc_entry_t emit_entry;
  logic abort_valid;
  logic [ID_W-1:0] abort_id;

  lme_alloc_prorata_emit #(
      .NUM_ORDERS(NUM_ORDERS),
      .ID_W      (ID_W)
  ) u_emit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_en               (advance),
      .i_valid            (emit_in_valid),
      .i_id               (emit_in.id),
      .i_emit             (emit_in.emit),
      .i_zero             (emit_in.zero),
      .i_kind             (emit_in.kind),
      .i_index            (emit_in.index),
      .i_shown            (emit_in.shown),
      .i_hidden           (emit_in.hidden),
      .i_next             (emit_in.next),
      .i_tail             (emit_in.tail),
      .i_last             (emit_in.last),
      .i_share            (emit_in_share),
      .i_level_valid      (level_out_valid),
      .o_level_ready      (level_out_ready),
      .i_level_id         (level_out.id),
      .i_level_qty        (level_out.qty),
      .i_level_rest_qty   (level_out.rest_qty),
      .i_level_full       (level_out.full),
      .i_level_mode       (level_out.mode),
      .i_level_group_count(level_out.group_count),
      .i_level_min_alloc  (level_out.min_alloc),
      .i_level_agg_cancel (level_out.agg_cancel),
      .o_entry            (emit_entry),
      .o_abort_valid      (abort_valid),
      .o_abort_id         (abort_id)
  );

  // the scan hears of an early end a cycle later and drops what it pushed meanwhile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_valid_r <= 1'b0;
    end else if (clear) begin
      abort_valid_r <= 1'b0;
    end else if (advance) begin
      abort_valid_r <= abort_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      abort_id_r <= abort_id;
    end
  end

  // output queue, registered towards the core
  logic out_ready;
  logic out_valid;
  logic [OUT_W-1:0] out_bits;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  lme_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(emit_entry.valid && advance),
      .o_ready(out_ready),
      .i_data (emit_entry[OUT_W-1:0]),
      .o_valid(out_valid),
      .i_ready(i_ready && i_core_en),
      .o_data (out_bits),
      .o_count(out_count),
      .o_empty(out_empty),
      .o_full (out_full)
  );

  assign o_entry = alloc_entry_t'({out_valid, out_bits});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else if (clear) begin
      stall_r <= 1'b0;
    end else if (i_core_en) begin
      stall_r <= 32'(out_count) >= STALL_LEVEL;
    end
  end

  // levels the emitter has finished, for the check that the scan stops feeding them
  logic [1:0] finished_r;
  logic [1:0][ID_W-1:0] finished_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finished_r <= '0;
    end else if (clear) begin
      finished_r <= '0;
    end else if (advance) begin
      finished_r <= {finished_r[0], level_out_valid && level_out_ready};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      finished_id_r <= {finished_id_r[0], level_out.id};
    end
  end

  // assertions
  a_finished_level_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid && advance && finished_r[1] |-> entry_in.id != finished_id_r[1]);

  a_bypass_meets_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_valid && share_valid |-> !level_out_valid || share_entry.id != level_out.id
      || (!share_entry.emit && (share_quotient == '0 || level_out.full)));

  a_bypass_meets_stale_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_valid && narrow_valid |-> !level_out_valid || narrow_entry.id != level_out.id
      || (!narrow_entry.emit && (narrow_quotient == '0 || level_out.full)));

  a_wide_meets_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      narrow_valid && share_valid |-> !level_out_valid || share_entry.id != level_out.id);

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_entry.valid && advance |-> out_ready);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry.valid && !(i_ready && i_core_en) && !clear |=> o_entry.valid && $stable(
      out_bits
  ));

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear |=> !o_entry.valid && !level_out_valid && !entry_valid_r && !product_valid_r
      && !stall_r);

  if (NUM_ORDERS > 2 ** ALLOC_ORDER_W) begin : g_bad_size
    $error("lme_alloc_prorata: NUM_ORDERS exceeds the entry's order index");
  end

endmodule
