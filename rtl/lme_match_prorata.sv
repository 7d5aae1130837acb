module lme_match_prorata
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_ORDERS   = 32768,
    parameter  int NUM_CONTEXTS = 8,
    localparam int ORDER_W      = $clog2(NUM_ORDERS),
    localparam int CTX_W        = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_core_en,
    // context registers, of which only the walk fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t    [NUM_CONTEXTS-1:0] i_ctx,
    input  writes_t                    i_writes,
    input  ctx_t                       i_ex_ctx_nxt,
    /* verilator lint_on UNUSEDSIGNAL */
    // issue stage
    input  logic                       i_issue,
    input  logic    [       CTX_W-1:0] i_grant_index,
    output logic    [NUM_CONTEXTS-1:0] o_wait,
    output logic                       o_use,
    output logic                       o_needs,
    output alloc_t                     o_entry,
    // execute stage
    input  logic                       i_ex_valid,
    input  logic    [       CTX_W-1:0] i_ex_ctx,
    input  logic                       i_ex_done,
    input  logic                       i_ex_level_end,
    output logic                       o_hold
);

  localparam int REQ_W = $clog2(SLOTS + 1);

  // the unit serves one aggressor at a time, from its first level to the end of its walk
  logic owner_valid_r;
  logic [CTX_W-1:0] owner_r;
  logic [REQ_W-1:0] requested_r;
  logic flush_r;
  logic owner_valid_nxt;
  logic [CTX_W-1:0] owner_nxt;
  logic [REQ_W-1:0] requested_nxt;
  logic flush_nxt;

  // a context whose walk has a loaded level to allocate needs an entry for every fill step
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic needs_entry(ctx_t from);
    return from.busy && from.step == STEP_WALK && !from.dry && !from.clear
        && from.q[0].state == SLOT_LOADED;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // without an entry, a step can still load levels ahead while a slot waits for its record
  // or the scan has more levels to find; such steps let the requests run ahead of the fills
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic can_look_ahead(ctx_t from);
    logic work;
    work = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      work |= from.q[k].state == SLOT_INDEXED;
      work |= from.q[k].state == SLOT_EMPTY && !from.scan.scan_end;
    end
    return work;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_CONTEXTS-1:0] needs;
  logic [NUM_CONTEXTS-1:0] ahead;
  logic [NUM_CONTEXTS-1:0] outstanding;

  // a level of one order is allocated by the core itself, as in the price-time build, when no
  // request of the unit is outstanding: min(Q, q) is also its pro-rata fill
  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      outstanding[i] = owner_valid_r && owner_r == CTX_W'(i) && requested_r != '0;
      needs[i] = needs_entry(i_ctx[i]) && (i_ctx[i].q[0].rec.count != qty_t'(1) || outstanding[i]);
      ahead[i] = can_look_ahead(i_ctx[i]);
    end
  end


  // the request reads a few fields of the owner's context
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t owner_ctx;
  slot_t request_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic release_owner;
  logic level_left;

  // allocation unit
  logic req_valid;
  logic req_ready;
  logic out_valid;
  logic out_ready;
  logic [CTX_W-1:0] out_tag;
  logic out_rest_valid;
  logic [ORDER_W-1:0] out_index;
  qty_t out_fill;
  qty_t out_leaves;
  logic out_rest_cancel;
  logic out_agg_cancel;
  logic out_prev_valid;
  logic [ORDER_W-1:0] out_prev;
  logic out_next_valid;
  logic [ORDER_W-1:0] out_next;
  logic out_level_end;
  // the core keeps the aggressor's quantity itself
  /* verilator lint_off UNUSEDSIGNAL */
  qty_t out_agg_rem;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    owner_ctx = '0;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (owner_r == CTX_W'(i)) begin
        owner_ctx = i_ctx[i];
      end
    end
  end

  // levels are requested in walk order, as they reach the queue
  assign request_slot = owner_ctx.q[requested_r[1:0]];
  assign req_valid = owner_valid_r && !flush_r && requested_r < REQ_W'(SLOTS)
      && owner_ctx.busy && owner_ctx.step == STEP_WALK && !owner_ctx.dry && !owner_ctx.clear
      && request_slot.state == SLOT_LOADED
      && (requested_r != '0 || request_slot.rec.count != qty_t'(1));

  assign release_owner = owner_valid_r && i_ex_valid && i_ex_ctx == owner_r
      && (i_ex_done || i_ex_ctx_nxt.step != STEP_WALK);
  assign level_left = owner_valid_r && i_ex_valid && i_ex_ctx == owner_r && i_ex_level_end;

  always_comb begin
    owner_valid_nxt = owner_valid_r;
    owner_nxt = owner_r;
    requested_nxt = requested_r + REQ_W'(req_valid && req_ready) - REQ_W'(level_left);
    flush_nxt = 1'b0;
    if (release_owner) begin
      owner_valid_nxt = 1'b0;
      requested_nxt = '0;
      flush_nxt = 1'b1;
    end else if (!owner_valid_r && !flush_r) begin
      for (int i = NUM_CONTEXTS - 1; i >= 0; i--) begin
        if (needs[i]) begin
          owner_valid_nxt = 1'b1;
          owner_nxt = CTX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= 1'b0;
      owner_r <= '0;
      requested_r <= '0;
      flush_r <= 1'b0;
    end else if (i_core_en) begin
      owner_valid_r <= owner_valid_nxt;
      owner_r <= owner_nxt;
      requested_r <= requested_nxt;
      flush_r <= flush_nxt;
    end
  end

  // an entry is taken by the issue of the owner's fill step
  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      o_wait[i] = needs[i] && !ahead[i]
          && !(owner_valid_r && owner_r == CTX_W'(i) && out_valid && !flush_r);
    end
  end

  assign o_use = owner_valid_r && i_grant_index == owner_r && needs[i_grant_index] && out_valid
      && !flush_r;
  assign o_needs = needs[i_grant_index];
  assign out_ready = i_issue && o_use;

  always_comb begin
    o_entry = '0;
    o_entry.valid = out_ready;
    o_entry.rest_valid = out_rest_valid;
    o_entry.index = oidx_t'(out_index);
    o_entry.fill = out_fill;
    o_entry.leaves = out_leaves;
    o_entry.rest_cancel = out_rest_cancel;
    o_entry.agg_cancel = out_agg_cancel;
    o_entry.prev_valid = out_prev_valid;
    o_entry.prev = oidx_t'(out_prev);
    o_entry.next_valid = out_next_valid;
    o_entry.next = oidx_t'(out_next);
    o_entry.level_end = out_level_end;
  end

  lme_alloc_prorata #(
      .NUM_ORDERS(NUM_ORDERS),
      .TAG_W     (CTX_W)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_core_en      (i_core_en),
      .i_flush        (flush_r),
      .i_ord_wr       (i_ex_valid && i_writes.ord_wr),
      .i_ord_index    (i_writes.ord_addr[ORDER_W-1:0]),
      .i_ord_leaves   (i_writes.ord_data.leaves),
      .i_ord_group    (i_writes.ord_data.stp_group),
      .i_next_wr      (i_ex_valid && i_writes.next_wr),
      .i_next_index   (i_writes.next_addr[ORDER_W-1:0]),
      .i_next_link    (i_writes.next_data[ORDER_W-1:0]),
      .o_hold         (o_hold),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req_head     (request_slot.rec.head[ORDER_W-1:0]),
      .i_req_count    ((ORDER_W + 1)'(request_slot.rec.count)),
      .i_req_top      (request_slot.rec.top),
      .i_req_chain    (requested_r != '0),
      .i_req_qty      (owner_ctx.rem),
      .i_req_group    (owner_ctx.stp_group),
      .i_req_mode     (owner_ctx.msg.stp_mode),
      .i_req_min_alloc(owner_ctx.msg.min_alloc),
      .i_req_tag      (owner_r),
      .o_valid        (out_valid),
      .i_ready        (out_ready),
      .o_tag          (out_tag),
      .o_rest_valid   (out_rest_valid),
      .o_index        (out_index),
      .o_fill         (out_fill),
      .o_leaves       (out_leaves),
      .o_rest_cancel  (out_rest_cancel),
      .o_agg_cancel   (out_agg_cancel),
      .o_agg_rem      (out_agg_rem),
      .o_prev_valid   (out_prev_valid),
      .o_prev         (out_prev),
      .o_next_valid   (out_next_valid),
      .o_next         (out_next),
      .o_level_end    (out_level_end)
  );

  // assertions
  a_entry_for_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && owner_valid_r && !flush_r |-> out_tag == owner_r);

  a_no_entry_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !owner_valid_r && !flush_r |-> !out_valid);

  a_level_left_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_left |-> requested_r != '0);

endmodule
