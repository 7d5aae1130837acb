module lme_alloc_prorata_scan
  import lme_pkg::*;
  import lme_alloc_prorata_pkg::*;
#(
    parameter  int NUM_ORDERS = 32768,
    parameter  int ID_W       = 3,
    localparam int ORDER_W    = $clog2(NUM_ORDERS),
    localparam int COUNT_W    = ORDER_W + 1,
    localparam int TOTAL_W    = QTY_W + ORDER_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_en,
    input  logic                      i_hold,
    // level request
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  alloc_req_t                i_req,
    // mirror read, data in the next enabled cycle
    output logic                      o_rd_valid,
    output logic        [ORDER_W-1:0] o_rd_addr,
    input  qty_t                      i_rd_shown,
    input  stp_group_t                i_rd_group,
    input  logic                      i_rd_hidden,
    input  logic        [ORDER_W-1:0] i_rd_next,
    // level parameters for the emitter
    output logic                      o_level_valid,
    input  logic                      i_level_ready,
    output logic        [   ID_W-1:0] o_level_id,
    output qty_t                      o_level_qty,
    output qty_t                      o_level_rest_qty,
    output logic                      o_level_full,
    output stp_mode_e                 o_level_mode,
    output logic        [COUNT_W-1:0] o_level_group_count,
    output qty_t                      o_level_min_alloc,
    output logic                      o_level_agg_cancel,
    // one order a cycle into the share pipeline
    output logic                      o_entry_valid,
    output logic        [   ID_W-1:0] o_entry_id,
    output logic                      o_entry_emit,
    output logic                      o_entry_bypass,
    output logic                      o_entry_zero,
    output alloc_kind_e               o_entry_kind,
    output logic        [ORDER_W-1:0] o_entry_index,
    output qty_t                      o_entry_shown,
    output logic                      o_entry_hidden,
    output logic        [ORDER_W-1:0] o_entry_next,
    output logic                      o_entry_tail,
    output logic                      o_entry_last,
    output qty_t                      o_entry_rest_qty,
    output logic        [TOTAL_W-1:0] o_entry_total,
    // the emitter has finished a level
    input  logic                      i_abort_valid,
    input  logic        [   ID_W-1:0] i_abort_id
);

  localparam int PRODUCT_W = 2 * QTY_W;
  localparam int HALF_W = QTY_W / 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COUNT,
    ST_DECIDE,
    ST_PEAK,
    ST_CHECK,
    ST_SUM,
    ST_EMIT,
    ST_SINGLE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // level request, sized for the largest build
  /* verilator lint_off UNUSEDSIGNAL */
  alloc_req_t req_r;
  alloc_req_t req_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ORDER_W-1:0] head;
  logic [COUNT_W-1:0] count;

  // count pass results
  logic [TOTAL_W-1:0] total_r;
  qty_t top_qty_r;
  qty_t peak_r;
  logic [COUNT_W-1:0] group_count_r;
  logic boundary_r;
  logic [COUNT_W-1:0] scope_r;
  logic [TOTAL_W-1:0] total_nxt;
  qty_t top_qty_nxt;
  qty_t peak_nxt;
  logic [COUNT_W-1:0] group_count_nxt;
  logic boundary_nxt;
  logic [COUNT_W-1:0] scope_nxt;

  // The count pass adds each quantity a cycle after its read, so that the mirror's read data
  // reach a register through no more than a select.
  logic add_valid_r;
  qty_t add_shown_r;
  logic add_valid;

  // Without a self-trade group every order but the top one is eligible, so T is the level's
  // shown aggregate less the head's shown quantity when the head is the top order. Such a
  // known level skips the count pass: its sum pass starts at once, and the decision runs
  // beside it from the head's read, with the largest quantity bounded from T.
  typedef enum logic [2:0] {
    PHASE_HEAD,
    PHASE_REST,
    PHASE_BOUND,
    PHASE_PRODUCT,
    PHASE_DONE
  } phase_e;

  logic known_r;
  phase_e phase_r;
  logic known_nxt;
  phase_e phase_nxt;

  // level decision
  qty_t rest_qty_r;
  logic full_r;
  logic zero_r;
  logic agg_cancel_r;
  logic [PRODUCT_W-HALF_W-1:0] peak_low_r;
  logic [PRODUCT_W-HALF_W-1:0] peak_high_r;
  logic [ID_W-1:0] id_r;
  qty_t rest_qty_nxt;
  logic full_nxt;
  logic zero_nxt;
  logic agg_cancel_nxt;
  logic [ID_W-1:0] id_nxt;

  // read chain
  logic data_r;
  logic resume_r;
  logic [ORDER_W-1:0] resume_addr_r;
  logic [COUNT_W-1:0] pos_r;
  logic data_nxt;
  logic resume_nxt;
  logic [ORDER_W-1:0] resume_addr_nxt;
  logic [COUNT_W-1:0] pos_nxt;

  assign head  = req_r.head[ORDER_W-1:0];
  assign count = req_r.count[COUNT_W-1:0];

  // the request's fields as this build sizes them
  logic [ORDER_W-1:0] head_in;
  logic [COUNT_W-1:0] count_in;

  assign head_in  = i_req.head[ORDER_W-1:0];
  assign count_in = i_req.count[COUNT_W-1:0];

  // decision arithmetic
  qty_t top_fill;
  qty_t rest_qty;
  logic full;
  logic agg_cancel;
  logic [TOTAL_W-1:0] rest_wide;

  assign top_fill = (req_r.qty < top_qty_r) ? req_r.qty : top_qty_r;
  assign rest_qty = req_r.qty - top_fill;
  assign rest_wide = TOTAL_W'(rest_qty);
  assign full = rest_wide >= total_r;
  assign agg_cancel = boundary_r && (rest_wide > total_r);

  // every share is zero when Q' x q < T for the largest q, so the sum pass is skipped. The
  // product is made from two half products, one cycle ahead, to keep the multiply short, and
  // the compare is the sign of one three-term sum, so it takes a single carry chain.
  logic [PRODUCT_W:0] peak_margin;
  logic zero;

  assign peak_margin = (PRODUCT_W + 1)'(peak_low_r) + ((PRODUCT_W + 1)'(peak_high_r) << HALF_W)
      - (PRODUCT_W + 1)'(total_r);
  assign zero = peak_margin[PRODUCT_W];

  // order at the read data
  logic group_match;
  alloc_kind_e kind;
  logic at_tail;
  logic at_scope_end;

  assign group_match = (req_r.group != '0) && (i_rd_group == req_r.group);
  assign kind = group_match ? KIND_GROUP : (pos_r == '0 && req_r.top) ? KIND_TOP : KIND_OTHER;
  assign at_tail = pos_r == count - COUNT_W'(1);
  assign at_scope_end = pos_r == scope_r - COUNT_W'(1);

  // The head's read of a known level gives the top order's quantity, which is registered
  // before Q', T and the bound are formed from it, to keep the arithmetic off the read data.
  logic [TOTAL_W-1:0] peak_bound;
  logic [COUNT_W-1:0] others;

  // each order but the largest holds at least one lot, which bounds the largest from T
  assign others = count - COUNT_W'(1) - COUNT_W'(req_r.top);
  assign peak_bound = total_r - TOTAL_W'(top_qty_r) - TOTAL_W'(others);

  logic aborted;
  assign aborted = i_abort_valid && i_abort_id == id_r && state_r == ST_EMIT;

  // the decision of a known level, once the bound's products are registered
  logic deciding;
  assign deciding = known_r && phase_r == PHASE_PRODUCT && i_level_ready;

  always_comb begin
    logic start;
    logic restart;
    logic accept;
    logic more;
    logic issue;
    logic [ORDER_W-1:0] issue_addr;

    state_nxt = state_r;
    req_nxt = req_r;
    total_nxt = total_r;
    top_qty_nxt = top_qty_r;
    peak_nxt = peak_r;
    group_count_nxt = group_count_r;
    boundary_nxt = boundary_r;
    scope_nxt = scope_r;
    known_nxt = known_r;
    phase_nxt = phase_r;
    rest_qty_nxt = rest_qty_r;
    full_nxt = full_r;
    zero_nxt = zero_r;
    agg_cancel_nxt = agg_cancel_r;
    id_nxt = id_r;
    data_nxt = data_r;
    resume_nxt = resume_r;
    resume_addr_nxt = resume_addr_r;
    pos_nxt = pos_r;

    add_valid = 1'b0;
    if (add_valid_r) begin
      total_nxt = total_r + TOTAL_W'(add_shown_r);
      if (add_shown_r > peak_r) begin
        peak_nxt = add_shown_r;
      end
    end

    o_req_ready = 1'b0;
    o_level_valid = 1'b0;
    o_entry_valid = 1'b0;
    o_entry_emit = state_r == ST_EMIT || state_r == ST_SINGLE;
    o_entry_kind = kind;
    start = 1'b0;
    restart = 1'b0;
    accept = 1'b0;
    more = 1'b0;
    issue = 1'b0;
    issue_addr = head;

    case (state_r)
      ST_IDLE: begin
      end

      ST_COUNT: begin
        if (data_r) begin
          data_nxt = 1'b0;
          more = !at_tail;
          if (kind == KIND_GROUP) begin
            if (req_r.mode == STP_CANCEL_OLDEST) begin
              group_count_nxt = group_count_r + COUNT_W'(1);
            end else begin
              boundary_nxt = 1'b1;
              scope_nxt = pos_r + COUNT_W'(1);
              more = 1'b0;
            end
          end else if (kind == KIND_TOP) begin
            top_qty_nxt = i_rd_shown;
          end else begin
            add_valid = 1'b1;
          end
          if (!more) begin
            state_nxt = ST_DECIDE;
          end
        end
      end

      // Q' against T, once the last quantity is added; a level Q' covers goes straight to the
      // emit pass
      ST_DECIDE: begin
        if (!add_valid_r) begin
          rest_qty_nxt = rest_qty;
          full_nxt = full;
          zero_nxt = 1'b0;
          agg_cancel_nxt = agg_cancel;
          state_nxt = full ? ST_CHECK : ST_PEAK;
        end
      end

      ST_PEAK: begin
        state_nxt = ST_CHECK;
      end

      // a known level whose sum pass ends before its decision waits here
      ST_CHECK: begin
        if (!known_r) begin
          o_level_valid = 1'b1;
          if (i_level_ready) begin
            zero_nxt = !full_r && zero;
            start = 1'b1;
            state_nxt = (full_r || zero) ? ST_EMIT : ST_SUM;
          end
        end
      end

      // the top order takes no share, so a sum pass does not send it on
      ST_SUM, ST_EMIT: begin
        if (data_r) begin
          data_nxt = 1'b0;
          o_entry_valid = state_r == ST_EMIT || kind != KIND_TOP;
          more = !at_scope_end && !aborted;
          if (known_r && state_r == ST_SUM && phase_r == PHASE_HEAD) begin
            top_qty_nxt = req_r.top ? i_rd_shown : '0;
            phase_nxt   = PHASE_REST;
          end
          if (!more && state_r == ST_SUM && known_r && phase_r != PHASE_DONE && !deciding) begin
            state_nxt = ST_CHECK;
          end else if (!more && state_r == ST_SUM) begin
            restart   = 1'b1;
            state_nxt = ST_EMIT;
          end else if (!more) begin
            state_nxt = ST_IDLE;
          end
        end else if (aborted) begin
          resume_nxt = 1'b0;
          state_nxt  = ST_IDLE;
        end
      end

      // a level of one order needs no count: it takes min(Q, q), or its group's action
      ST_SINGLE: begin
        if (data_r) begin
          o_level_valid = 1'b1;
          if (i_level_ready) begin
            data_nxt = 1'b0;
            o_entry_valid = 1'b1;
            o_entry_kind = group_match ? KIND_GROUP : KIND_TOP;
            state_nxt = ST_IDLE;
          end
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // A known level is pushed once its bound is checked. A level that Q' covers, or whose
    // shares the bound shows zero, drops the sum pass for an emit pass from the head.
    if (known_r && phase_r == PHASE_REST) begin
      rest_qty_nxt = rest_qty;
      total_nxt = total_r - TOTAL_W'(top_qty_r);
      peak_nxt = (peak_bound[TOTAL_W-1:QTY_W] != '0) ? '1 : peak_bound[QTY_W-1:0];
      phase_nxt = PHASE_BOUND;
    end
    if (known_r && phase_r == PHASE_BOUND) begin
      full_nxt  = TOTAL_W'(rest_qty_r) >= total_r;
      phase_nxt = PHASE_PRODUCT;
    end
    if (known_r && phase_r == PHASE_PRODUCT) begin
      o_level_valid = 1'b1;
    end
    if (deciding) begin
      zero_nxt  = !full_r && zero;
      phase_nxt = PHASE_DONE;
      if (full_r || zero || state_r == ST_CHECK) begin
        start = 1'b1;
        restart = 1'b0;
        state_nxt = ST_EMIT;
      end
    end

    // a new level is taken as soon as the scan is free, also in the cycle its last pass ends
    if (state_nxt == ST_IDLE) begin
      o_req_ready = i_en;
      if (i_req_valid) begin
        accept = 1'b1;
        req_nxt = i_req;
        id_nxt = id_r + ID_W'(1);
        known_nxt = i_req.group == '0;
        phase_nxt = PHASE_HEAD;
        rest_qty_nxt = i_req.qty;
        full_nxt = 1'b0;
        zero_nxt = 1'b0;
        agg_cancel_nxt = 1'b0;
        total_nxt = (i_req.group == '0) ? TOTAL_W'(i_req.shown) : '0;
        top_qty_nxt = '0;
        peak_nxt = '0;
        group_count_nxt = '0;
        boundary_nxt = 1'b0;
        scope_nxt = count_in;
        state_nxt = (count_in == COUNT_W'(1)) ? ST_SINGLE : (i_req.group == '0) ? ST_SUM : ST_COUNT;
        resume_nxt = 1'b1;
        resume_addr_nxt = head_in;
        pos_nxt = '0;
      end
    end

    // Next read: the head at a pass start, else the link just read. A pass start after a
    // decision reads the head in the next cycle, off the decision path, and one at the end of
    // a sum pass reads it at once. A request taken while the scan is idle reads its head in
    // the same cycle, to save a cycle of the level's latency.
    if (start || restart) begin
      resume_nxt = 1'b1;
      resume_addr_nxt = head;
      pos_nxt = '0;
    end else if (more) begin
      resume_nxt = 1'b1;
      resume_addr_nxt = i_rd_next;
      pos_nxt = pos_r + COUNT_W'(1);
    end
    if (resume_nxt && !start && (!accept || state_r == ST_IDLE) && !i_hold) begin
      issue = 1'b1;
      issue_addr = resume_addr_nxt;
      resume_nxt = 1'b0;
      data_nxt = 1'b1;
    end
    if (!i_en) begin
      issue = 1'b0;
      o_level_valid = 1'b0;
      o_entry_valid = 1'b0;
    end
    o_rd_valid = issue;
    o_rd_addr  = issue_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      data_r <= 1'b0;
      resume_r <= 1'b0;
      add_valid_r <= 1'b0;
      id_r <= '0;
      full_r <= 1'b0;
      zero_r <= 1'b0;
      known_r <= 1'b0;
      phase_r <= PHASE_DONE;
      group_count_r <= '0;
      boundary_r <= 1'b0;
      scope_r <= '0;
      pos_r <= '0;
    end else if (i_clear) begin
      state_r <= ST_IDLE;
      data_r <= 1'b0;
      resume_r <= 1'b0;
      add_valid_r <= 1'b0;
      id_r <= '0;
      phase_r <= PHASE_DONE;
    end else if (i_en) begin
      state_r <= state_nxt;
      data_r <= data_nxt;
      resume_r <= resume_nxt;
      add_valid_r <= add_valid;
      id_r <= id_nxt;
      full_r <= full_nxt;
      zero_r <= zero_nxt;
      known_r <= known_nxt;
      phase_r <= phase_nxt;
      group_count_r <= group_count_nxt;
      boundary_r <= boundary_nxt;
      scope_r <= scope_nxt;
      pos_r <= pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      req_r <= req_nxt;
      total_r <= total_nxt;
      top_qty_r <= top_qty_nxt;
      peak_r <= peak_nxt;
      rest_qty_r <= rest_qty_nxt;
      agg_cancel_r <= agg_cancel_nxt;
      add_shown_r <= i_rd_shown;
      peak_low_r <= (PRODUCT_W - HALF_W)'(rest_qty_r) * (PRODUCT_W - HALF_W)'(peak_r[HALF_W-1:0]);
      peak_high_r <= (PRODUCT_W - HALF_W)'(rest_qty_r) * (PRODUCT_W - HALF_W)'(peak_r[QTY_W-1:HALF_W]);
      resume_addr_r <= resume_addr_nxt;
    end
  end

  // level parameters
  assign o_level_id = id_r;
  assign o_level_qty = req_r.qty;
  assign o_level_rest_qty = rest_qty_r;
  assign o_level_full = full_r || state_r == ST_SINGLE;
  assign o_level_mode = (req_r.group == '0) ? STP_CANCEL_OLDEST : req_r.mode;
  assign o_level_group_count = (state_r == ST_SINGLE)
      ? COUNT_W'(group_match && req_r.mode == STP_CANCEL_OLDEST) : group_count_r;
  assign o_level_min_alloc = req_r.min_alloc;
  assign o_level_agg_cancel = agg_cancel_r || state_r == ST_SINGLE;

  // pipeline entry; a request moves id_r on, so every pass carries it
  assign o_entry_id = id_r;
  assign o_entry_index = resume_addr_r;
  assign o_entry_shown = i_rd_shown;
  assign o_entry_hidden = i_rd_hidden;
  assign o_entry_next = i_rd_next;
  assign o_entry_tail = at_tail;
  assign o_entry_last = at_scope_end;

  // entries of a level that Q' covers or where every share is zero skip the divider
  assign o_entry_bypass = (state_r == ST_EMIT && (full_r || zero_r)) || state_r == ST_SINGLE;
  assign o_entry_zero = state_r == ST_EMIT && zero_r;
  assign o_entry_rest_qty = rest_qty_r;
  assign o_entry_total = total_r;

  // assertions
  a_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> !i_hold && i_en);

  a_scope_in_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SUM || state_r == ST_EMIT |-> scope_r <= count && scope_r != '0);

  a_request_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req.count != '0 && i_req.qty != '0);

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> state_r == ST_IDLE && !data_r && !resume_r && !add_valid_r);

  // a known level's aggregate fits T's width, as NUM_ORDERS orders of 32 bits do
  a_shown_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> level_qty_t'(TOTAL_W'(i_req.shown)) == i_req.shown);

  // the level queue is empty when a request is taken, so a known level is pushed at once
  a_known_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r && phase_r == PHASE_PRODUCT && i_en |-> i_level_ready);

  a_known_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r && phase_r == PHASE_BOUND |-> total_r > TOTAL_W'(others));

  a_request_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> ALLOC_ORDER_W'(head_in) == i_req.head
      && ALLOC_COUNT_W'(count_in) == i_req.count);

endmodule
