module lme_alloc_prorata_scan
  import lme_pkg::*;
#(
    parameter  int NUM_ORDERS = 32768,
    parameter  int TAG_W      = 3,
    parameter  int ID_W       = 3,
    localparam int ORDER_W    = $clog2(NUM_ORDERS),
    localparam int COUNT_W    = ORDER_W + 1,
    localparam int TOTAL_W    = QTY_W + ORDER_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_hold,
    // level request
    input  logic                     i_req_valid,
    output logic                     o_req_ready,
    input  logic       [ORDER_W-1:0] i_req_head,
    input  logic       [COUNT_W-1:0] i_req_count,
    input  logic                     i_req_top,
    input  logic                     i_req_chain,
    input  qty_t                     i_req_qty,
    input  stp_group_t               i_req_group,
    input  stp_mode_e                i_req_mode,
    input  qty_t                     i_req_min_alloc,
    input  logic       [  TAG_W-1:0] i_req_tag,
    // mirror read, data in the next enabled cycle
    output logic                     o_rd_valid,
    output logic       [ORDER_W-1:0] o_rd_addr,
    input  qty_t                     i_rd_leaves,
    input  stp_group_t               i_rd_group,
    input  logic       [ORDER_W-1:0] i_rd_next,
    // level parameters for the emitter
    output logic                     o_level_valid,
    input  logic                     i_level_ready,
    output logic       [   ID_W-1:0] o_level_id,
    output qty_t                     o_level_qty,
    output qty_t                     o_level_rest_qty,
    output logic                     o_level_full,
    output stp_mode_e                o_level_mode,
    output logic       [COUNT_W-1:0] o_level_group_count,
    output qty_t                     o_level_min_alloc,
    output logic                     o_level_agg_cancel,
    output logic       [  TAG_W-1:0] o_level_tag,
    // one order a cycle into the share pipeline
    output logic                     o_entry_valid,
    output logic       [   ID_W-1:0] o_entry_id,
    output logic                     o_entry_emit,
    output logic                     o_entry_bypass,
    output logic       [        1:0] o_entry_kind,
    output logic       [ORDER_W-1:0] o_entry_index,
    output qty_t                     o_entry_leaves,
    output logic       [ORDER_W-1:0] o_entry_next,
    output logic                     o_entry_tail,
    output logic                     o_entry_last,
    output qty_t                     o_entry_rest_qty,
    output logic       [TOTAL_W-1:0] o_entry_total,
    // the emitter has finished a level
    input  logic                     i_abort_valid,
    input  logic       [   ID_W-1:0] i_abort_id
);

  localparam logic [1:0] KIND_OTHER = 2'd0;
  localparam logic [1:0] KIND_TOP = 2'd1;
  localparam logic [1:0] KIND_GROUP = 2'd2;
  localparam logic [1:0] KIND_VOID = 2'd3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COUNT,
    ST_DECIDE,
    ST_SUM,
    ST_EMIT,
    ST_SINGLE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // level request
  logic [ORDER_W-1:0] head_r;
  logic [COUNT_W-1:0] count_r;
  logic top_r;
  logic chain_r;
  qty_t req_qty_r;
  stp_group_t group_r;
  stp_mode_e mode_r;
  qty_t min_alloc_r;
  logic [TAG_W-1:0] tag_r;
  logic [ORDER_W-1:0] head_nxt;
  logic [COUNT_W-1:0] count_nxt;
  logic top_nxt;
  logic chain_nxt;
  qty_t req_qty_nxt;
  stp_group_t group_nxt;
  stp_mode_e mode_nxt;
  qty_t min_alloc_nxt;
  logic [TAG_W-1:0] tag_nxt;

  // count pass results
  logic [TOTAL_W-1:0] total_r;
  qty_t top_qty_r;
  logic [COUNT_W-1:0] group_count_r;
  logic boundary_r;
  logic [COUNT_W-1:0] scope_r;
  logic [TOTAL_W-1:0] total_nxt;
  qty_t top_qty_nxt;
  logic [COUNT_W-1:0] group_count_nxt;
  logic boundary_nxt;
  logic [COUNT_W-1:0] scope_nxt;

  // level decision
  qty_t qty_left_r;
  qty_t rest_qty_r;
  logic full_r;
  logic [ID_W-1:0] id_r;
  qty_t qty_left_nxt;
  qty_t rest_qty_nxt;
  logic full_nxt;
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

  // decision arithmetic
  qty_t level_qty;
  qty_t top_fill;
  qty_t rest_qty;
  logic full;
  logic agg_cancel;
  logic [TOTAL_W-1:0] rest_wide;

  assign level_qty = chain_r ? qty_left_r : req_qty_r;
  assign top_fill = (level_qty < top_qty_r) ? level_qty : top_qty_r;
  assign rest_qty = level_qty - top_fill;
  assign rest_wide = TOTAL_W'(rest_qty);
  assign full = rest_wide >= total_r;
  assign agg_cancel = boundary_r && (rest_wide > total_r);

  // order at the read data
  logic group_match;
  logic [1:0] kind;
  logic at_tail;
  logic at_scope_end;

  assign group_match = (group_r != '0) && (i_rd_group == group_r);
  assign kind = group_match ? KIND_GROUP : (pos_r == '0 && top_r) ? KIND_TOP : KIND_OTHER;
  assign at_tail = pos_r == count_r - COUNT_W'(1);
  assign at_scope_end = pos_r == scope_r - COUNT_W'(1);

  logic aborted;
  assign aborted = i_abort_valid && i_abort_id == id_r - ID_W'(1) && state_r == ST_EMIT;

  always_comb begin
    logic start;
    logic accept;
    logic more;
    logic issue;
    logic [ORDER_W-1:0] issue_addr;

    state_nxt = state_r;
    head_nxt = head_r;
    count_nxt = count_r;
    top_nxt = top_r;
    chain_nxt = chain_r;
    req_qty_nxt = req_qty_r;
    group_nxt = group_r;
    mode_nxt = mode_r;
    min_alloc_nxt = min_alloc_r;
    tag_nxt = tag_r;
    total_nxt = total_r;
    top_qty_nxt = top_qty_r;
    group_count_nxt = group_count_r;
    boundary_nxt = boundary_r;
    scope_nxt = scope_r;
    qty_left_nxt = qty_left_r;
    rest_qty_nxt = rest_qty_r;
    full_nxt = full_r;
    id_nxt = id_r;
    data_nxt = data_r;
    resume_nxt = resume_r;
    resume_addr_nxt = resume_addr_r;
    pos_nxt = pos_r;

    o_req_ready = 1'b0;
    o_level_valid = 1'b0;
    o_entry_valid = 1'b0;
    o_entry_emit = state_r == ST_EMIT || state_r == ST_DECIDE || state_r == ST_SINGLE;
    o_entry_kind = kind;
    start = 1'b0;
    accept = 1'b0;
    more = 1'b0;
    issue = 1'b0;
    issue_addr = head_r;

    case (state_r)
      ST_IDLE: begin
      end

      ST_COUNT: begin
        if (data_r) begin
          data_nxt = 1'b0;
          more = !at_tail;
          if (kind == KIND_GROUP) begin
            if (mode_r == STP_CANCEL_OLDEST) begin
              group_count_nxt = group_count_r + COUNT_W'(1);
            end else begin
              boundary_nxt = 1'b1;
              scope_nxt = pos_r + COUNT_W'(1);
              more = 1'b0;
            end
          end else if (kind == KIND_TOP) begin
            top_qty_nxt = i_rd_leaves;
          end else begin
            total_nxt = total_r + TOTAL_W'(i_rd_leaves);
          end
          if (!more) begin
            state_nxt = ST_DECIDE;
          end
        end
      end

      ST_DECIDE: begin
        o_level_valid = 1'b1;
        if (i_level_ready) begin
          id_nxt = id_r + ID_W'(1);
          rest_qty_nxt = rest_qty;
          full_nxt = full;
          if (agg_cancel) begin
            qty_left_nxt = '0;
          end else begin
            qty_left_nxt = full ? QTY_W'(rest_wide - total_r) : '0;
          end
          if (level_qty == '0) begin
            // a chained level after the aggressor ended gets one void entry
            o_entry_valid = 1'b1;
            o_entry_kind = KIND_VOID;
            state_nxt = ST_IDLE;
          end else begin
            start = 1'b1;
            state_nxt = full ? ST_EMIT : ST_SUM;
          end
        end
      end

      ST_SUM, ST_EMIT: begin
        if (data_r) begin
          data_nxt = 1'b0;
          o_entry_valid = 1'b1;
          more = !at_scope_end && !aborted;
          if (!more && state_r == ST_SUM) begin
            start = 1'b1;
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
            id_nxt = id_r + ID_W'(1);
            o_entry_valid = 1'b1;
            o_entry_kind = (level_qty == '0) ? KIND_VOID : group_match ? KIND_GROUP : KIND_TOP;
            if (group_match) begin
              qty_left_nxt = (mode_r == STP_CANCEL_OLDEST) ? level_qty : '0;
            end else begin
              qty_left_nxt = level_qty - ((level_qty < i_rd_leaves) ? level_qty : i_rd_leaves);
            end
            state_nxt = ST_IDLE;
          end
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // a new level is taken as soon as the scan is free, also in the cycle its last pass ends
    if (state_nxt == ST_IDLE) begin
      o_req_ready = i_en;
      if (i_req_valid) begin
        accept = 1'b1;
        head_nxt = i_req_head;
        count_nxt = i_req_count;
        top_nxt = i_req_top;
        chain_nxt = i_req_chain;
        req_qty_nxt = i_req_qty;
        group_nxt = i_req_group;
        mode_nxt = i_req_mode;
        min_alloc_nxt = i_req_min_alloc;
        tag_nxt = i_req_tag;
        total_nxt = '0;
        top_qty_nxt = '0;
        group_count_nxt = '0;
        boundary_nxt = 1'b0;
        scope_nxt = i_req_count;
        state_nxt = (i_req_count == COUNT_W'(1)) ? ST_SINGLE : ST_COUNT;
        resume_nxt = 1'b1;
        resume_addr_nxt = i_req_head;
        pos_nxt = '0;
      end
    end

    // next read: the head at a pass start, else the link just read; a pass
    // start reads the head in the next cycle, off the decision path
    if (start) begin
      resume_nxt = 1'b1;
      resume_addr_nxt = head_r;
      pos_nxt = '0;
    end else if (more) begin
      resume_nxt = 1'b1;
      resume_addr_nxt = i_rd_next;
      pos_nxt = pos_r + COUNT_W'(1);
    end
    if (resume_nxt && !start && !accept && !i_hold) begin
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
      id_r <= '0;
      qty_left_r <= '0;
      full_r <= 1'b0;
    end else if (i_en) begin
      state_r <= state_nxt;
      data_r <= data_nxt;
      resume_r <= resume_nxt;
      id_r <= id_nxt;
      qty_left_r <= qty_left_nxt;
      full_r <= full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      head_r <= head_nxt;
      count_r <= count_nxt;
      top_r <= top_nxt;
      chain_r <= chain_nxt;
      req_qty_r <= req_qty_nxt;
      group_r <= group_nxt;
      mode_r <= mode_nxt;
      min_alloc_r <= min_alloc_nxt;
      tag_r <= tag_nxt;
      total_r <= total_nxt;
      top_qty_r <= top_qty_nxt;
      group_count_r <= group_count_nxt;
      boundary_r <= boundary_nxt;
      scope_r <= scope_nxt;
      rest_qty_r <= rest_qty_nxt;
      resume_addr_r <= resume_addr_nxt;
      pos_r <= pos_nxt;
    end
  end

  // level parameters
  assign o_level_id = id_r;
  assign o_level_qty = level_qty;
  assign o_level_rest_qty = rest_qty;
  assign o_level_full = full || state_r == ST_SINGLE;
  assign o_level_mode = (group_r == '0) ? STP_CANCEL_OLDEST : mode_r;
  assign o_level_group_count = (state_r == ST_SINGLE)
      ? COUNT_W'(group_match && mode_r == STP_CANCEL_OLDEST) : group_count_r;
  assign o_level_min_alloc = min_alloc_r;
  assign o_level_agg_cancel = agg_cancel || state_r == ST_SINGLE;
  assign o_level_tag = tag_r;

  // pipeline entry; the decision moves id_r on, so the passes after it carry id_r - 1
  assign o_entry_id = (state_r == ST_DECIDE || state_r == ST_SINGLE) ? id_r : id_r - ID_W'(1);
  assign o_entry_index = resume_addr_r;
  assign o_entry_leaves = i_rd_leaves;
  assign o_entry_next = i_rd_next;
  assign o_entry_tail = at_tail;
  assign o_entry_last = at_scope_end || (state_r == ST_DECIDE);

  // entries of a level that Q' covers skip the divider; a void entry keeps to it, behind
  // the entries of the level that used up the aggressor
  assign o_entry_bypass = (state_r == ST_EMIT && full_r)
      || (state_r == ST_SINGLE && level_qty != '0);
  assign o_entry_rest_qty = rest_qty_r;
  assign o_entry_total = total_r;

  // assertions
  a_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> !i_hold && i_en);

  a_scope_in_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SUM || state_r == ST_EMIT |-> scope_r <= count_r && scope_r != '0);

  a_request_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req_count != '0);

endmodule
