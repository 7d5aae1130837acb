module lme_match_hash
  import lme_pkg::*;
  import lme_match_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_core_en,
    input  logic      i_valid,
    // a step touches only a few fields of its context
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t      i_ctx,
    input  ord_rec_t  i_ord_rdata,
    input  ord_rec_t  i_ord_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_ord_rd,
    input  oidx_t     i_ord_rd_addr,
    input  logic      i_ord_wr,
    input  oidx_t     i_ord_wr_addr,
    input  price_t    i_last_change,
    output logic      o_upd_valid,
    output hash_upd_t o_upd
);

  localparam int IMAGE_PART_W = 15;
  localparam int STOP_PAD_W = 2 * QTY_W - 8;

  // order image of the state hash, from bit 383 down. The hash unit takes a plain order's
  // image only to bit 255 and an iceberg's to bit 319.
  typedef struct packed {
    price_t trigger;
    qty_t shown;
    qty_t display;
    qty_t leaves;
    qty_t qty;
    clord_t clord_id;
    price_t price;
    stp_group_t stp_group;
    side_e side;
    logic [IMAGE_PART_W-1:0] participant;
    handle_t handle;
  } order_image_t;

  logic order_upd;
  logic instr_upd;
  logic last_upd;
  logic old_from_read;
  logic old_from_ctx;
  hash_upd_t upd;
  logic upd_valid_r;
  hash_upd_t upd_r;

  // the place, level and instrument of an order are not in its image
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ord_image_t order_image(ord_rec_t record);
    order_image_t image;
    image.trigger = '0;
    image.shown = record.shown;
    image.display = record.display;
    image.leaves = record.leaves;
    image.qty = record.qty;
    image.clord_id = record.clord_id;
    image.price = record.price;
    image.stp_group = record.stp_group;
    image.side = record.side;
    image.participant = record.participant[IMAGE_PART_W-1:0];
    image.handle = record.handle;
    // a stop's image holds its type and trigger above the plain order's fields
    if (is_stop(record.ord_type)) begin
      image.trigger = record.trigger;
      {image.shown, image.display} = {STOP_PAD_W'(0), 8'(record.ord_type)};
    end
    return ord_image_t'(image);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // every order record write changes a resting order's image, and the live bit tells resting
  assign order_upd = i_valid && i_ord_wr;
  // an INSTR_PHASE that uncrosses runs its head step again after the auction walk, and only
  // the first counts
  assign instr_upd = i_valid && i_ctx.step == STEP_HEAD && !i_ctx.auctioned
      && i_ctx.msg.kind == KIND_ADMIN && i_ctx.msg.reason == RSN_NONE
      && (i_ctx.msg.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_PHASE,
                                     ADMIN_INSTR_ENABLE});

  assign last_upd = i_valid && i_last_change != '0;

  // the record before the write: read in this step, or held from the head step
  assign old_from_read = i_ord_rd;
  assign old_from_ctx = i_ctx.step == STEP_REMOVE || i_ctx.step == STEP_INPLACE;

  always_comb begin
    upd = '0;
    upd.instrument = i_ctx.msg.instrument;
    upd.new_valid = order_upd && i_ord_wdata.live;
    upd.new_stop = upd.new_valid && is_stop(i_ord_wdata.ord_type);
    upd.new_image = order_image(i_ord_wdata);
    if (order_upd && old_from_read) begin
      upd.old_valid = i_ord_rdata.live;
      upd.old_stop = i_ord_rdata.live && is_stop(i_ord_rdata.ord_type);
      upd.old_image = order_image(i_ord_rdata);
    end else if (order_upd && old_from_ctx) begin
      upd.old_valid = i_ctx.named_record.live;
      upd.old_stop = i_ctx.named_record.live && is_stop(i_ctx.named_record.ord_type);
      upd.old_image = order_image(i_ctx.named_record);
    end
    if (instr_upd) begin
      upd.old_valid = 1'b0;
      upd.old_stop = 1'b0;
      upd.new_valid = 1'b0;
      upd.new_stop = 1'b0;
      upd.direct = 1'b1;
      upd.delta = i_ctx.msg.hash_delta;
    end
    upd.last_change = i_last_change;
  end

  // registered ahead of the hash unit, off the execute stage's path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else if (i_core_en) begin
      upd_valid_r <= order_upd || instr_upd || last_upd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en && (order_upd || instr_upd || last_upd)) begin
      upd_r <= upd;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd = upd_r;

  // assertions
  if ($bits(order_image_t) != ORD_IMAGE_W) begin : g_image_size
    $error("lme_match_hash: the order image is not %0d bits", ORD_IMAGE_W);
  end

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(order_upd && instr_upd));

  a_read_is_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_upd && i_ord_rd |-> i_ord_rd_addr == i_ord_wr_addr);

  a_ctx_record_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_upd && !i_ord_rd && old_from_ctx |-> i_ctx.named_record.live);

endmodule
