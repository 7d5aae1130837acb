// The pro-rata allocation unit with free inputs under the core's protocol. The harness keeps
// its own copy of what was written to the mirror, so that a request names a real level of
// written orders and its exact shown aggregate, and so that it knows the hidden flag of the
// order an entry names.
module lme_alloc_prorata_head_env
  import lme_pkg::*;
  import lme_alloc_prorata_pkg::*;
#(
    parameter  int NUM_ORDERS = 4,
    // shown quantities, minimum allocations and groups below 2 ** SMALL_W
    parameter  int SMALL_W    = 3,
    localparam int ORDER_W    = $clog2(NUM_ORDERS),
    localparam int COUNT_W    = ORDER_W + 1,
    localparam int TOTAL_W    = QTY_W + ORDER_W
) (
    input  logic i_clk,
    output logic o_assume_ok,
    output logic o_bad_head,
    output logic o_bad_emit
);

  // free inputs, left undriven and made arbitrary in every cycle; quantities and groups are
  // kept small by their width
  logic rst_n;
  logic core_en;
  logic flush;
  logic ord_wr;
  logic [ORDER_W-1:0] ord_index;
  logic [SMALL_W-1:0] ord_shown_small;
  logic ord_hidden;
  logic [SMALL_W-1:0] ord_group_small;
  logic next_wr;
  logic [ORDER_W-1:0] next_index;
  logic [ORDER_W-1:0] next_link;
  logic req_valid;
  logic [ORDER_W-1:0] req_head;
  logic [COUNT_W-1:0] req_count;
  logic req_top;
  logic [SMALL_W+ORDER_W-1:0] req_qty;
  logic [SMALL_W-1:0] req_group;
  stp_mode_e req_mode;
  logic [SMALL_W-1:0] req_min_alloc;
  logic ready;

  qty_t ord_shown;
  stp_group_t ord_group;
  alloc_req_t req;
  level_qty_t shown_sum;

  assign ord_shown = QTY_W'(ord_shown_small);
  assign ord_group = STP_GROUP_W'(ord_group_small);

  always_comb begin
    req = '0;
    req.head = ALLOC_ORDER_W'(req_head);
    req.count = ALLOC_COUNT_W'(req_count);
    req.top = req_top;
    req.shown = shown_sum;
    req.qty = QTY_W'(req_qty);
    req.group = STP_GROUP_W'(req_group);
    req.mode = req_mode;
    req.min_alloc = QTY_W'(req_min_alloc);
  end

  logic hold;
  logic req_ready;
  alloc_entry_t entry;

  lme_alloc_prorata #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_core_en   (core_en),
      .i_flush     (flush),
      .i_ord_wr    (ord_wr),
      .i_ord_index (ord_index),
      .i_ord_shown (ord_shown),
      .i_ord_hidden(ord_hidden),
      .i_ord_group (ord_group),
      .i_next_wr   (next_wr),
      .i_next_index(next_index),
      .i_next_link (next_link),
      .o_hold      (hold),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req       (req),
      .i_ready     (ready),
      .o_entry     (entry)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // copy of the mirror
  logic [NUM_ORDERS-1:0][SMALL_W-1:0] shown_r;
  logic [NUM_ORDERS-1:0] hidden_r;
  logic [NUM_ORDERS-1:0][ORDER_W-1:0] next_r;
  logic [NUM_ORDERS-1:0] ord_written_r;
  logic [NUM_ORDERS-1:0] next_written_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ord_written_r  <= '0;
      next_written_r <= '0;
    end else if (core_en) begin
      if (ord_wr) begin
        ord_written_r[ord_index] <= 1'b1;
      end
      if (next_wr) begin
        next_written_r[next_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (core_en && ord_wr) begin
      shown_r[ord_index]  <= ord_shown_small;
      hidden_r[ord_index] <= ord_hidden;
    end
    if (core_en && next_wr) begin
      next_r[next_index] <= next_link;
    end
  end

  // the request's level, followed through the copied links
  logic [NUM_ORDERS-1:0][ORDER_W-1:0] chain;
  logic [NUM_ORDERS-1:0] member;
  logic [ORDER_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic level_ok;

  assign count = req.count[COUNT_W-1:0];

  always_comb begin
    chain[0] = req.head[ORDER_W-1:0];
    for (int k = 1; k < NUM_ORDERS; k++) begin
      chain[k] = next_r[chain[k-1]];
    end
    level_ok = ALLOC_ORDER_W'(chain[0]) == req.head && ALLOC_COUNT_W'(count) == req.count
        && count != '0 && 32'(count) <= NUM_ORDERS;
    member = '0;
    tail = chain[0];
    shown_sum = '0;
    for (int k = 0; k < NUM_ORDERS; k++) begin
      if (32'(k) < 32'(count)) begin
        level_ok = level_ok && !member[chain[k]] && ord_written_r[chain[k]]
            && shown_r[chain[k]] != '0;
        if (32'(k) + 1 < 32'(count)) begin
          level_ok = level_ok && next_written_r[chain[k]];
        end
        member[chain[k]] = 1'b1;
        tail = chain[k];
        shown_sum = shown_sum + level_qty_t'(shown_r[chain[k]]);
      end
    end
    level_ok = level_ok && req.qty != '0 && req.mode != stp_mode_e'(2'd3);
  end

  // the level held by the unit, from the request it takes to the next flush; an order may
  // be written once its entry has been taken, and the tail's link at any time
  logic accept;
  logic taken;
  logic busy_r;
  logic [NUM_ORDERS-1:0] in_level_r;
  logic [NUM_ORDERS-1:0] done_r;
  logic [ORDER_W-1:0] tail_r;

  assign accept = req_valid && req_ready;
  assign taken  = entry.valid && ready && core_en;

  always_ff @(posedge i_clk) begin
    if (!rst_n || (core_en && flush)) begin
      busy_r <= 1'b0;
      in_level_r <= '0;
      done_r <= '0;
    end else if (accept) begin
      busy_r <= 1'b1;
      in_level_r <= member;
      done_r <= '0;
    end else if (taken) begin
      done_r[entry.index[ORDER_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      tail_r <= tail;
    end
  end

  logic [NUM_ORDERS-1:0] locked;
  logic [ORDER_W-1:0] locked_tail;
  logic writes_ok;

  assign locked = accept ? member : busy_r ? (in_level_r & ~done_r) : '0;
  assign locked_tail = accept ? tail : tail_r;
  assign writes_ok = !(ord_wr && locked[ord_index])
      && !(next_wr && locked[next_index] && !(next_index == locked_tail))
      && !((ord_wr || next_wr) && (hold || !rst_n));

  // Reset in the first cycle only, as a later one starts the same again. The enable and the
  // core's ready are held high: with the enable low nothing moves, and the output queue's
  // stall stops the scan, the dividers and the emitter alike while the mirror keeps only
  // writes that no pass of the level reads, so neither adds an order of entries.
  // One request between flushes, of a real level; no write to an order of the level before
  // its entry is taken, and none while the mirror holds.
  assign o_assume_ok = (started_r == rst_n) && core_en && ready && writes_ok
      && (!req_valid || (rst_n && !busy_r && level_ok));

  // an entry that fills out the shown quantity of an order with hidden quantity refreshes it
  logic refresh;

  assign refresh = entry.valid && entry.rest_valid && !entry.rest_cancel && entry.leaves == '0
      && hidden_r[entry.index[ORDER_W-1:0]];

  // the rule at the unit's output, and in the emitter's own terms
  assign o_bad_head = started_r && rst_n && refresh && entry.prev_valid;
  assign o_bad_emit = started_r && rst_n && u_dut.u_emit.o_entry.valid && u_dut.u_emit.refresh
      && u_dut.u_emit.o_entry.prev_valid;

  // Bound of the share for the entry at the dividers' inputs. With Q' < T and q <= T (an
  // order of T) the share floor(Q' x q / T) is below q, and 0 for Q' = 0, and fits both
  // dividers, the narrow one since Q' < 2^16. Q' is registered beside the multiply stage,
  // which holds q and T.
  qty_t divide_rest_r;
  qty_t divide_bound;
  logic divide_exact;

  always_ff @(posedge i_clk) begin
    if (u_dut.advance) begin
      divide_rest_r <= u_dut.entry_rest_qty;
    end
  end

  assign divide_exact = TOTAL_W'(divide_rest_r) < u_dut.total_r
      && TOTAL_W'(u_dut.product_entry_r.shown) <= u_dut.total_r
      && (!u_dut.product_entry_r.narrow || divide_rest_r[QTY_W-1:QTY_W/2] == '0);
  assign divide_bound = !divide_exact ? '0 : (divide_rest_r == '0) ? QTY_W'(1)
      : u_dut.product_entry_r.shown;

endmodule
