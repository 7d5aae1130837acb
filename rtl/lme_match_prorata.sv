module lme_match_prorata
  import lme_pkg::*;
  import lme_match_pkg::*;
  import lme_alloc_prorata_pkg::*;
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

  // two allocation units, each owned by one aggressor for one level
  localparam int LANES = 2;
  localparam int LANE_W = LANES > 1 ? $clog2(LANES) : 1;

  // the tests below read a few fields of a context or record each
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic walking(ctx_t from);
    return from.busy && from.step == STEP_WALK && !from.dry && !from.clear;
  endfunction

  // The shown pass of a level is taken whole when Q covers the level's shown aggregate, and the
  // aggressor passes the level, both passes, when Q covers its total. Both sums are exact.
  function automatic logic whole(lvl_rec_t level, qty_t qty);
    return level_qty_t'(qty) >= level.shown;
  endfunction

  function automatic logic passed(lvl_rec_t level, qty_t qty);
    return level_qty_t'(qty) >= level.qty;
  endfunction

  // a divided shown pass needs shares unless the level holds one order, which the core fills
  function automatic logic in_part(lvl_rec_t level, qty_t qty);
    return level.count != qty_t'(1) && !whole(level, qty);
  endfunction

  // without an entry, a step can still load levels ahead while a slot waits for its record
  // or the scan has more levels to find; such steps let the requests run ahead of the fills
  function automatic logic can_look_ahead(ctx_t from);
    logic work;
    work = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      work |= from.walk_queue[k].state == SLOT_INDEXED;
      work |= from.walk_queue[k].state == SLOT_EMPTY && !from.scan.scan_end;
    end
    return work;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lanes
  logic [LANES-1:0] owned_r;
  logic [LANES-1:0][CTX_W-1:0] owner_r;
  lidx_t [LANES-1:0] level_r;
  logic [LANES-1:0] flush_r;
  logic [LANES-1:0] owned_nxt;
  logic [LANES-1:0][CTX_W-1:0] owner_nxt;
  lidx_t [LANES-1:0] level_nxt;
  logic [LANES-1:0] flush_nxt;

  logic [LANES-1:0] req_valid;
  logic [LANES-1:0] req_ready;
  logic [LANES-1:0] out_ready;
  logic [LANES-1:0] lane_hold;
  alloc_entry_t [LANES-1:0] lane_entry;

  // Whether a context's current level is taken in part, decided by the step that makes it the
  // current level and registered, so the quantity compare stays off the issue path. It is
  // kept through the level's fills, because refreshes raise the shown aggregate again, and
  // cleared by the last entry, after which the core takes a hidden pass itself.
  logic [NUM_CONTEXTS-1:0] part_r;
  logic arrival;
  logic ex_loaded;

  assign ex_loaded = i_ctx[i_ex_ctx].walk_queue[0].state == SLOT_LOADED;
  assign arrival = i_ex_ctx_nxt.walk_queue[0].state == SLOT_LOADED
      && (!ex_loaded || i_ex_ctx_nxt.walk_queue[0].idx != i_ctx[i_ex_ctx].walk_queue[0].idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= '0;
    end else if (i_core_en && i_ex_valid) begin
      if (arrival) begin
        part_r[i_ex_ctx] <= in_part(i_ex_ctx_nxt.walk_queue[0].rec, i_ex_ctx_nxt.remaining);
      end else if (i_ex_level_end) begin
        part_r[i_ex_ctx] <= 1'b0;
      end
    end
  end

  // lane of each context, and whether its current level is that lane's
  logic [NUM_CONTEXTS-1:0] owns;
  logic [NUM_CONTEXTS-1:0][LANE_W-1:0] lane_of;
  logic [NUM_CONTEXTS-1:0] at_level;
  logic [NUM_CONTEXTS-1:0] needs;
  logic [NUM_CONTEXTS-1:0] ahead;

  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      owns[i] = 1'b0;
      lane_of[i] = '0;
      at_level[i] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (owned_r[l] && owner_r[l] == CTX_W'(i)) begin
          owns[i] = 1'b1;
          lane_of[i] = LANE_W'(l);
          at_level[i] = i_ctx[i].walk_queue[0].idx == level_r[l];
        end
      end
      needs[i] = walking(i_ctx[i]) && i_ctx[i].walk_queue[0].state == SLOT_LOADED &&
          (at_level[i] || part_r[i]);
      ahead[i] = can_look_ahead(i_ctx[i]);
    end
  end

  // The level taken in part is requested as soon as it is loaded, so its scan runs beside
  // the fills of the levels ahead of it. Without a self-trade group the aggressor passes the
  // levels ahead whole, both passes, and their fills leave rem less their totals for it. With
  // a group, cancels make that unknown, so such an aggressor asks only when the level is its
  // current one.
  logic [NUM_CONTEXTS-1:0] cand;
  lidx_t [NUM_CONTEXTS-1:0] cand_level;
  alloc_req_t [NUM_CONTEXTS-1:0] cand_req;

  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      qty_t qty;
      logic reach;
      cand[i] = 1'b0;
      cand_level[i] = '0;
      cand_req[i] = '0;
      qty = i_ctx[i].remaining;
      reach = walking(i_ctx[i]) && !owns[i];
      for (int k = 0; k < SLOTS; k++) begin
        logic divided;
        divided = (k == 0) ? part_r[i] : in_part(i_ctx[i].walk_queue[k].rec, qty);
        if (reach && i_ctx[i].walk_queue[k].state == SLOT_LOADED && qty != '0) begin
          if (divided && !cand[i]) begin
            cand[i] = 1'b1;
            cand_level[i] = i_ctx[i].walk_queue[k].idx;
            cand_req[i].head = ALLOC_ORDER_W'(i_ctx[i].walk_queue[k].rec.head);
            cand_req[i].count = ALLOC_COUNT_W'(i_ctx[i].walk_queue[k].rec.count);
            cand_req[i].top = i_ctx[i].walk_queue[k].rec.top;
            cand_req[i].shown = i_ctx[i].walk_queue[k].rec.shown;
            cand_req[i].qty = qty;
          end
          // the level is passed only when qty covers its total, so the difference fits
          reach = passed(i_ctx[i].walk_queue[k].rec, qty) && i_ctx[i].stp_group == '0;
          qty   = qty - qty_t'(i_ctx[i].walk_queue[k].rec.qty);
        end else begin
          reach = 1'b0;
        end
      end
      cand_req[i].group = i_ctx[i].stp_group;
      cand_req[i].mode = i_ctx[i].msg.stp_mode;
      cand_req[i].min_alloc = i_ctx[i].msg.min_alloc;
    end
  end

  // one candidate a cycle, by round robin, registered
  // the index is used and the one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CONTEXTS-1:0] cand_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTX_W-1:0] cand_index;
  logic pick_valid_r;
  logic [CTX_W-1:0] pick_ctx_r;
  lidx_t pick_level_r;
  alloc_req_t pick_req_r;
  logic pick_live;
  logic pick_taken;

  lme_rr_arb #(
      .N(NUM_CONTEXTS)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (cand),
      .i_advance    (i_core_en && (|cand)),
      .o_grant      (cand_grant),
      .o_grant_index(cand_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (i_core_en) begin
      pick_valid_r <= |cand;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en) begin
      pick_ctx_r   <= cand_index;
      pick_level_r <= cand_level[cand_index];
      pick_req_r   <= cand_req[cand_index];
    end
  end

  // the pick is a cycle old: its context must still be walking with the level queued, and
  // must not have been given a lane meanwhile
  always_comb begin
    logic queued;
    pick_live = 1'b0;
    queued = 1'b0;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (pick_ctx_r == CTX_W'(i)) begin
        pick_live = walking(i_ctx[i]) && !owns[i];
        queued = 1'b0;
        for (int k = 0; k < SLOTS; k++) begin
          queued |= i_ctx[i].walk_queue[k].state == SLOT_LOADED && i_ctx[i].walk_queue[k].idx == pick_level_r;
        end
        pick_live &= queued;
      end
    end
    pick_live &= pick_valid_r;
  end

  // the first free lane takes the pick
  always_comb begin
    logic offered;
    offered = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      req_valid[l] = pick_live && !owned_r[l] && !flush_r[l] && !offered;
      offered |= !owned_r[l] && !flush_r[l];
    end
  end

  assign pick_taken = |(req_valid & req_ready);

  // A lane is released when its level ends or its owner's walk does, and is then flushed. A
  // lane that takes the pick in the cycle in which its context leaves the walk is flushed at
  // once, since no later step of that walk would release it.
  logic leaving;

  assign leaving = i_ex_valid && (i_ex_done || i_ex_ctx_nxt.step != STEP_WALK);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic release_lane;
      owned_nxt[l] = owned_r[l];
      owner_nxt[l] = owner_r[l];
      level_nxt[l] = level_r[l];
      flush_nxt[l] = 1'b0;
      release_lane = owned_r[l] && i_ex_valid && i_ex_ctx == owner_r[l]
          && (leaving || i_ex_level_end);
      if (release_lane) begin
        owned_nxt[l] = 1'b0;
        flush_nxt[l] = 1'b1;
      end else if (req_valid[l] && req_ready[l]) begin
        owned_nxt[l] = !(leaving && i_ex_ctx == pick_ctx_r);
        flush_nxt[l] = leaving && i_ex_ctx == pick_ctx_r;
        owner_nxt[l] = pick_ctx_r;
        level_nxt[l] = pick_level_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      owner_r <= '0;
      level_r <= '0;
      flush_r <= '0;
    end else if (i_core_en) begin
      owned_r <= owned_nxt;
      owner_r <= owner_nxt;
      level_r <= level_nxt;
      flush_r <= flush_nxt;
    end
  end

  // an entry is taken by the issue of the owner's fill step
  logic [LANES-1:0] entry_ready;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      entry_ready[l] = lane_entry[l].valid && owned_r[l] && !flush_r[l];
    end
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      o_wait[i] = needs[i] && !ahead[i] && !(at_level[i] && entry_ready[lane_of[i]]);
    end
  end

  assign o_use = needs[i_grant_index] && at_level[i_grant_index]
      && entry_ready[lane_of[i_grant_index]];
  assign o_needs = needs[i_grant_index];

  always_comb begin
    logic [LANE_W-1:0] lane;
    lane = lane_of[i_grant_index];
    for (int l = 0; l < LANES; l++) begin
      out_ready[l] = i_issue && o_use && lane == LANE_W'(l);
    end
    o_entry = lane_entry[lane];
    o_entry.valid = i_issue && o_use;
  end

  // each unit keeps its own mirror, written with every write of the core
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    lme_alloc_prorata #(
        .NUM_ORDERS(NUM_ORDERS)
    ) u_alloc (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_core_en   (i_core_en),
        .i_flush     (flush_r[l]),
        .i_ord_wr    (i_ex_valid && i_writes.ord_wr),
        .i_ord_index (i_writes.ord_addr[ORDER_W-1:0]),
        .i_ord_shown (i_writes.ord_data.shown),
        .i_ord_hidden(i_writes.ord_data.leaves != i_writes.ord_data.shown),
        .i_ord_group (i_writes.ord_data.stp_group),
        .i_next_wr   (i_ex_valid && i_writes.next_wr),
        .i_next_index(i_writes.next_addr[ORDER_W-1:0]),
        .i_next_link (i_writes.next_data[ORDER_W-1:0]),
        .o_hold      (lane_hold[l]),
        .i_req_valid (req_valid[l]),
        .o_req_ready (req_ready[l]),
        .i_req       (pick_req_r),
        .i_ready     (out_ready[l]),
        .o_entry     (lane_entry[l])
    );
  end

  assign o_hold = |lane_hold;

  // assertions
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    for (genvar m = l + 1; m < LANES; m++) begin : g_pair
      a_one_lane_a_context :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(owned_r[l] && owned_r[m] && owner_r[l] == owner_r[m]));
    end

    a_no_entry_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_entry[l].valid |-> owned_r[l] || flush_r[l]);

    a_owner_walking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r[l] |-> walking(
        i_ctx[owner_r[l]]
    ));
  end

  // A unit is given a level ahead from the quantity that the levels before it leave, and
  // the level is divided again from the remaining quantity when it becomes the current one.
  // The two decisions agree, so a level taken whole never meets a unit.
  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : g_part_check
    a_unit_level_divided :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) walking(
        i_ctx[i]
    ) && i_ctx[i].walk_queue[0].state == SLOT_LOADED && at_level[i] |-> part_r[i]);
  end

  a_pick_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_taken |-> $onehot(
      req_valid & req_ready
  ));

  if (ALLOC_ORDER_W != OIDX_W || LANES < 1) begin : g_bad_size
    $error("lme_match_prorata: the entry's order index differs from the core's");
  end

endmodule
