module tb_lme_match #(
    parameter int ALLOC_MODE       = 0,
    parameter int NUM_INSTRUMENTS  = 4,
    parameter int NUM_ORDERS       = 1024,
    parameter int NUM_LEVELS       = 1024,
    parameter int LADDER_TICKS     = 512,
    parameter int NUM_PARTICIPANTS = 16,
    parameter int NUM_CONTEXTS     = 4
);

  import lme_pkg::*;

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int CTX_W = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1;
  localparam int BUCKETS = NUM_LEVELS / 8;
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int WATCHDOG = 3_000_000;
  localparam int MID = LADDER_TICKS / 2;

  typedef struct {
    side_e side;
    stp_group_t stp;
    handle_t handle;
    clord_t clord;
    price_t price;
    int pos;
    qty_t qty;
    qty_t rem;
    qty_t disp;
    bit market;
    tif_e tif;
    bit acked;
    bit triggered;
    int cidx;
    int idx;
  } agg_t;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  core_msg_t start_msg;
  logic done_valid;
  logic [CTX_W-1:0] done_ctx;
  logic done_gone;
  logic [1:0] unlink_valid;
  logic [1:0][ORDER_W-1:0] unlink_index;
  logic [1:0] rpt_valid;
  report_t [1:0] rpt;
  logic md_valid;
  md_event_t md;
  logic fill;
  logic hash_valid;
  hash_upd_t hash_upd;
  logic init_done;

  always #5 clk = !clk;

  lme_match #(
      .ALLOC_MODE      (ALLOC_MODE),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_LEVELS      (NUM_LEVELS),
      .LADDER_TICKS    (LADDER_TICKS),
      .NUM_CONTEXTS    (NUM_CONTEXTS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_core_en     (core_en),
      .i_start_valid (start_valid),
      .i_start_ctx   (start_ctx),
      .i_start_msg   (start_msg),
      .o_done_valid  (done_valid),
      .o_done_ctx    (done_ctx),
      .o_done_gone   (done_gone),
      .o_unlink_valid(unlink_valid),
      .o_unlink_index(unlink_index),
      .o_rpt_valid   (rpt_valid),
      .o_rpt         (rpt),
      .o_md_valid    (md_valid),
      .o_md          (md),
      .o_fill        (fill),
      .o_hash_valid  (hash_valid),
      .o_hash_upd    (hash_upd),
      .o_init_done   (init_done)
  );

  // book model
  bit o_live[NUM_ORDERS];
  handle_t o_handle[NUM_ORDERS];
  part_t o_part[NUM_ORDERS];
  instr_t o_instr[NUM_ORDERS];
  side_e o_side[NUM_ORDERS];
  stp_group_t o_stp[NUM_ORDERS];
  clord_t o_clord[NUM_ORDERS];
  price_t o_price[NUM_ORDERS];
  qty_t o_qty[NUM_ORDERS];
  qty_t o_leaves[NUM_ORDERS];
  qty_t o_disp[NUM_ORDERS];
  qty_t o_shown[NUM_ORDERS];
  int o_pos[NUM_ORDERS];
  int book[NUM_INSTRUMENTS][2][LADDER_TICKS][$];
  bit top_level[NUM_INSTRUMENTS][2][LADDER_TICKS];
  bit way_valid[2][BUCKETS][4];
  logic [30:0] way_key[2][BUCKETS][4];

  // stop book: a stop keeps its limit's circular index in o_pos and sits at o_trigger_cidx
  ord_type_e o_type[NUM_ORDERS];
  bit o_stop[NUM_ORDERS];
  price_t o_trigger[NUM_ORDERS];
  int o_trigger_cidx[NUM_ORDERS];
  logic [TICKS_W-1:0] o_protect[NUM_ORDERS];
  stp_mode_e o_mode[NUM_ORDERS];
  int stop_book[NUM_INSTRUMENTS][2][LADDER_TICKS][$];
  price_t last_price[NUM_INSTRUMENTS];
  int last_cidx[NUM_INSTRUMENTS];
  bit op_filled;
  bit trace;
  int stop_pct;
  int triggered_count;
  int cascade_max;
  int stops_entered;
  phase_e phase[NUM_INSTRUMENTS];
  int base_index[NUM_INSTRUMENTS];
  longint ladder_base[NUM_INSTRUMENTS];

  // expected outputs, per instrument in order
  report_t exp_rpt[NUM_INSTRUMENTS][$];
  md_event_t exp_md[NUM_INSTRUMENTS][$];
  int exp_unlink[NUM_ORDERS];
  evidx_t event_count;

  // dispatcher state
  bit ctx_busy[NUM_CONTEXTS];
  bit ctx_gone[NUM_CONTEXTS];

  // steps per message, by kind of operation
  localparam int KINDS = 14;
  localparam string KIND_NAME[KINDS] = '{
      "new order, new level",
      "new order, existing level",
      "new order that crosses",
      "new order, no rest",
      "cancel",
      "walker cancel",
      "replace",
      "admin",
      "reject of a cancel or replace",
      "new stop, new level or reject",
      "new stop, existing level",
      "operation that triggers stops",
      "cancel or walker cancel of a stop",
      "replace of a stop"
  };
  int model_kind;
  int ctx_kind[NUM_CONTEXTS];
  int ctx_steps[NUM_CONTEXTS];
  int kind_steps[KINDS];
  int kind_count[KINDS];
  int kind_max[KINDS];
  bit model_gone;
  int walker_cancels;

  // state hash: what the core's updates sum to, and the instrument deltas sent to it
  state_hash_t dut_hash[NUM_INSTRUMENTS];
  state_hash_t instr_hash[NUM_INSTRUMENTS];
  int hash_updates;
  int hash_checks;
  int walker_gone;
  int snapshot_levels;
  // records whose level quantity or volume passed 32 bits, by md type
  int wide_md[16];
  int ctx_instr[NUM_CONTEXTS];
  seq_t ctx_seq[NUM_CONTEXTS];
  int steps_of_seq[seq_t];
  bit instr_busy[NUM_INSTRUMENTS];
  bit index_used[NUM_ORDERS];
  bit even_only;
  seq_t next_seq;
  bit start_req;
  bit driver_go = 1'b0;
  bit reset_req = 1'b0;
  core_msg_t start_req_msg;
  core_msg_t started_msg;
  int random_left;

  // share of the steps between an instrument mass cancel's walk and the other contexts
  bit clear_watch = 1'b0;
  int clear_run = 0;
  int clear_steps = 0;
  int clear_other_steps = 0;
  int clear_yields = 0;
  int clear_cycles = 0;
  int en_percent;
  int cycle;
  int errors;
  int reports_checked;
  int md_checked;
  int unlinks_checked;
  int fills_dut;
  int fills_model;
  int auctions_empty;
  int auctions_crossed;
  bit auction_traffic;
  bit auction_measure;
  int call_markets;
  // uncross time: start of the command to its auction record
  int auction_start_cycle[NUM_INSTRUMENTS];
  int auction_levels[NUM_INSTRUMENTS];
  int auction_worst_excess;
  int auction_worst_levels;
  int auction_worst_cycles;
  int auction_deepest_levels;
  int auction_deepest_cycles;
  int last_fill_cycle;
  int first_fill_cycle;
  int last_start_cycle;
  int fill_span;
  int max_fill_gap;
  int fill_gaps;
  bit measure_fills;
  int live_count;
  int reason_seen[256];
  int hold_cycles;
  int iceberg_pct;
  int refreshes;
  int refresh_moves;
  int hidden_fills;
  int last_agg_fill[NUM_INSTRUMENTS];
  int first_agg_fill[NUM_INSTRUMENTS];
  int shared_levels;
  int divided_refreshes;
  int divided_hidden;
  int max_agg_gap;

  // iceberg cases of the test plan, sampled by the model, which matches the core exactly
  typedef enum int {
    ICE_REFRESH_MOVE,
    ICE_REFRESH_IN_PLACE,
    ICE_HIDDEN_FILL,
    ICE_FOK_SHOWN_AHEAD,
    ICE_KEEP_NO_MD,
    ICE_SHOWN_FILL,
    ICE_DIVIDED_SHOWN
  } ice_event_e;

  covergroup iceberg_cover with function sample (ice_event_e kind);
    iceberg_event: coverpoint kind {
      bins refresh_move = {ICE_REFRESH_MOVE};
      bins refresh_in_place = {ICE_REFRESH_IN_PLACE};
      bins hidden_fill = {ICE_HIDDEN_FILL};
      bins fok_shown_ahead = {ICE_FOK_SHOWN_AHEAD};
      bins keep_no_md = {ICE_KEEP_NO_MD};
      bins shown_fill = {ICE_SHOWN_FILL};
      bins divided_shown = {ICE_DIVIDED_SHOWN};
    }
  endgroup

  iceberg_cover icebergs_seen = new();

  // stop cases, sampled by the model where it queues the outputs they lead to
  typedef enum int {
    STOP_BUY_TRIGGER,
    STOP_SELL_TRIGGER,
    STOP_PLAIN_RUN,
    STOP_LIMIT_RUN,
    STOP_CASCADE,
    STOP_BOTH_SIDES,
    STOP_NO_LIQUIDITY,
    STOP_OFF_LADDER,
    STOP_PRICE_ENTRY,
    STOP_PRICE_REPLACE,
    STOP_TYPE_MISMATCH,
    STOP_KEEP,
    STOP_LOSE,
    STOP_EVENTS
  } stop_event_e;

  covergroup stop_cover with function sample (stop_event_e kind);
    stop_event: coverpoint kind {
      bins buy_trigger = {STOP_BUY_TRIGGER};
      bins sell_trigger = {STOP_SELL_TRIGGER};
      bins stop = {STOP_PLAIN_RUN};
      bins stop_limit = {STOP_LIMIT_RUN};
      bins cascade = {STOP_CASCADE};
      bins both_sides = {STOP_BOTH_SIDES};
      bins no_liquidity = {STOP_NO_LIQUIDITY};
      bins limit_off_ladder = {STOP_OFF_LADDER};
      bins stop_price_entry = {STOP_PRICE_ENTRY};
      bins stop_price_replace = {STOP_PRICE_REPLACE};
      bins type_mismatch = {STOP_TYPE_MISMATCH};
      bins keep_priority = {STOP_KEEP};
      bins lose_priority = {STOP_LOSE};
    }
  endgroup

  stop_cover stops_seen = new();
  int stop_hits[STOP_EVENTS];

  // the testbench keeps its own count, because the coverage query is not available everywhere
  function automatic void stop_event(stop_event_e kind);
    stop_hits[kind]++;
    stops_seen.sample(kind);
  endfunction

  // level hash, the stop book's keys with bit 30 set
  function automatic logic [30:0] key_of(int instrument, int side, int cidx, bit stop_level = 0);
    return {1'(stop_level), 16'(instrument), 1'(side), 13'(cidx)};
  endfunction

  function automatic int bucket_of(int instrument, int side, int cidx, logic [31:0] mul,
                                   bit stop_level = 0);
    logic [31:0] product;
    product = 32'(key_of(instrument, side, cidx, stop_level)) * mul;
    return int'(product >> (32 - BUCKET_W));
  endfunction

  function automatic bit level_create(int instrument, int side, int cidx, bit stop_level = 0);
    int b[2];
    int used[2];
    int r;
    b[0] = bucket_of(instrument, side, cidx, 32'h9E3779B1, stop_level);
    b[1] = bucket_of(instrument, side, cidx, 32'h85EBCA6B, stop_level);
    for (int i = 0; i < 2; i++) begin
      used[i] = 0;
      for (int w = 0; w < 4; w++) used[i] += way_valid[i][b[i]][w];
    end
    if (used[0] == 4 && used[1] == 4) return 1'b0;
    r = (used[1] < used[0]) ? 1 : 0;
    for (int w = 0; w < 4; w++) begin
      if (!way_valid[r][b[r]][w]) begin
        way_valid[r][b[r]][w] = 1'b1;
        way_key[r][b[r]][w]   = key_of(instrument, side, cidx, stop_level);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void level_delete(int instrument, int side, int cidx, bit stop_level = 0);
    int b[2];
    int hits;
    b[0] = bucket_of(instrument, side, cidx, 32'h9E3779B1, stop_level);
    b[1] = bucket_of(instrument, side, cidx, 32'h85EBCA6B, stop_level);
    hits = 0;
    for (int i = 0; i < 2; i++) begin
      for (int w = 0; w < 4; w++) begin
        if (way_valid[i][b[i]][w]
            && way_key[i][b[i]][w] == key_of(instrument, side, cidx, stop_level)) begin
          way_valid[i][b[i]][w] = 1'b0;
          hits++;
        end
      end
    end
    if (hits != 1) begin
      $display("ERROR model level %0d/%0d/%0d/%0d found %0d times", stop_level, instrument, side,
               cidx, hits);
      errors++;
    end
  endfunction

  function automatic bit buckets_full(int instrument, int side, int cidx, bit stop_level = 0);
    int b[2];
    int used;
    b[0] = bucket_of(instrument, side, cidx, 32'h9E3779B1, stop_level);
    b[1] = bucket_of(instrument, side, cidx, 32'h85EBCA6B, stop_level);
    used = 0;
    for (int i = 0; i < 2; i++) for (int w = 0; w < 4; w++) used += way_valid[i][b[i]][w];
    return used == 8;
  endfunction

  // positions are offsets from the base index, the book is kept by circular index
  function automatic int cidx_of(int instrument, int pos);
    return (pos + base_index[instrument]) % LADDER_TICKS;
  endfunction

  function automatic int rel_of(int instrument, int cidx);
    return (cidx - base_index[instrument] + LADDER_TICKS) % LADDER_TICKS;
  endfunction

  // what market data publishes
  function automatic level_qty_t level_shown(int instrument, int side, int pos);
    level_qty_t total = 0;
    for (int k = 0; k < book[instrument][side][pos].size(); k++) begin
      total += level_qty_t'(o_shown[book[instrument][side][pos][k]]);
    end
    return total;
  endfunction

  function automatic qty_t shown_at_rest(qty_t display, qty_t remaining);
    return (display != 0 && display < remaining) ? display : remaining;
  endfunction

  function automatic int best_pos(int instrument, int side);
    for (int k = 0; k < LADDER_TICKS; k++) begin
      int p = (side == SIDE_SELL) ? k : LADDER_TICKS - 1 - k;
      if (book[instrument][side][cidx_of(instrument, p)].size() != 0) return p;
    end
    return -1;
  endfunction

  function automatic void push_rpt(core_msg_t m, rpt_type_e t, reason_e reason, side_e side,
                                   bit aggressor, bit kept, bit done, part_t part, clord_t clord,
                                   handle_t handle, price_t price, qty_t qty, qty_t leaves);
    report_t r;
    r = '0;
    r.port = m.port;
    r.rpt_type = t;
    r.reason = reason;
    r.side = side;
    r.late = m.late;
    r.aggressor = aggressor;
    r.priority_kept = kept;
    r.done = done;
    r.participant = part;
    r.instrument = m.instrument;
    r.seq = m.seq;
    r.clord_id = clord;
    r.handle = handle;
    r.event_index = event_count;
    r.price = price;
    r.qty = qty;
    r.leaves = leaves;
    event_count++;
    exp_rpt[m.instrument].push_back(r);
  endfunction

  function automatic void push_md(core_msg_t m, md_type_e t, side_e side, price_t price, qty_t a,
                                  qty_t b, qty_t c, qty_t d);
    md_event_t e;
    e.md_type = t;
    e.side = side;
    e.instrument = m.instrument;
    e.seq = m.seq;
    e.price = price;
    e.qty_a = a;
    e.qty_b = b;
    e.qty_c = c;
    e.qty_d = d;
    e.qty_e = '0;
    e.qty_f = '0;
    exp_md[m.instrument].push_back(e);
  endfunction

  // a level quantity in words a and c, bits [63:32] in the third beat
  function automatic void push_level_md(core_msg_t m, md_type_e t, side_e side, price_t price,
                                        level_qty_t qty, qty_t count);
    md_type_e form = t;
    if (qty >> 32 != 0 && t == MD_LEVEL_CHANGE) form = MD_LEVEL_CHANGE_WIDE;
    if (qty >> 32 != 0 && t == MD_SNAPSHOT_LEVEL) form = MD_SNAPSHOT_LEVEL_WIDE;
    push_md(m, form, side, price, qty[31:0], count, qty_t'(qty >> 32), 0);
  endfunction

  function automatic void push_trade_md(core_msg_t m, side_e side, price_t price, qty_t traded,
                                        qty_t orders, level_qty_t after, qty_t count_after);
    push_md(m, MD_TRADE, side, price, traded, orders, after[31:0], count_after);
    exp_md[m.instrument][$].qty_e = qty_t'(after >> 32);
  endfunction

  function automatic void end_order(int idx);
    exp_unlink[idx]++;
  endfunction

  function automatic void remove_from_level(int idx);
    int i = o_instr[idx];
    int s = o_side[idx];
    int p = o_pos[idx];
    for (int k = 0; k < book[i][s][p].size(); k++) begin
      if (book[i][s][p][k] == idx) begin
        if (k == 0) top_level[i][s][p] = 1'b0;
        book[i][s][p].delete(k);
        break;
      end
    end
    o_live[idx] = 1'b0;
    live_count--;
  endfunction

  // quantity a fill-or-kill order can fill
  function automatic longint fok_available(core_msg_t m, agg_t a, int limit);
    int opp = 1 - a.side;
    int i = m.instrument;
    longint total = 0;
    for (int k = 0; k < LADDER_TICKS; k++) begin
      int p = (a.side == SIDE_BUY) ? k : LADDER_TICKS - 1 - k;
      longint level_total = 0;
      longint shown_ahead = 0;
      if ((a.side == SIDE_BUY && p > limit) || (a.side == SIDE_SELL && p < limit)) break;
      for (int j = 0; j < book[i][opp][cidx_of(i, p)].size(); j++) begin
        int r = book[i][opp][cidx_of(i, p)][j];
        if (a.stp != 0 && o_stp[r] == a.stp) begin
          // only the shown quantity ahead of the own-group order trades before it
          if (m.stp_mode != STP_CANCEL_OLDEST) begin
            if (level_total != shown_ahead) icebergs_seen.sample(ICE_FOK_SHOWN_AHEAD);
            total += shown_ahead;
            return total;
          end
        end else begin
          level_total += o_leaves[r];
          shown_ahead += o_shown[r];
        end
      end
      total += level_total;
    end
    return total;
  endfunction

  function automatic void model_rest(core_msg_t m, agg_t a);
    int i = m.instrument;
    int s = a.side;
    int p = a.cidx;
    if (model_kind == 3) model_kind = (book[i][s][p].size() == 0) ? 0 : 1;
    if (book[i][s][p].size() == 0) begin
      // a level created beyond the best of its side, or on an empty side, has a top order
      int best = best_pos(i, s);
      top_level[i][s][p] = ALLOC_MODE == ALLOC_PRO_RATA
          && (best < 0 || (s == SIDE_BUY ? a.pos > best : a.pos < best));
      if (!level_create(i, s, a.cidx)) begin
        push_rpt(m, a.acked ? RPT_UNSOLICITED : RPT_REJECT, RSN_LEVELS_FULL, a.side, 0, 0, 1,
                 m.participant, a.clord, a.handle, a.price, a.acked ? a.rem : a.qty, 0);
        end_order(a.idx);
        return;
      end
      push_level_md(m, MD_LEVEL_ADD, a.side, a.price, shown_at_rest(a.disp, a.rem), 1);
    end else begin
      push_level_md(m, MD_LEVEL_CHANGE, a.side, a.price, level_shown(i, s, p) + level_qty_t'(
                    shown_at_rest(a.disp, a.rem)), book[i][s][p].size() + 1);
    end
    if (!a.acked) begin
      push_rpt(m, RPT_ACK, RSN_NONE, a.side, 0, 0, 0, m.participant, a.clord, a.handle, a.price,
               a.qty, a.rem);
    end
    o_live[a.idx] = 1'b1;
    o_handle[a.idx] = a.handle;
    o_part[a.idx] = m.participant;
    o_instr[a.idx] = m.instrument;
    o_side[a.idx] = a.side;
    o_stp[a.idx] = a.stp;
    o_clord[a.idx] = a.clord;
    o_price[a.idx] = a.price;
    o_qty[a.idx] = a.qty;
    o_leaves[a.idx] = a.rem;
    o_disp[a.idx] = a.disp;
    o_shown[a.idx] = shown_at_rest(a.disp, a.rem);
    o_pos[a.idx] = a.cidx;
    o_type[a.idx] = ORD_LIMIT;
    o_stop[a.idx] = 1'b0;
    o_trigger[a.idx] = '0;
    book[i][s][p].push_back(a.idx);
    live_count++;
  endfunction

  // pro-rata allocation of the shown pass of one level: top order, shares, the rest in time
  // order, all on shown quantities. An iceberg whose shown quantity is used up refreshes behind
  // the tail. With Q at or above the shown aggregate every eligible order gets its shown
  // quantity, which is the shown pass taken whole.
  function automatic void prorata_level(core_msg_t m, inout agg_t a, input int c,
                                        input price_t level_price, inout qty_t traded,
                                        inout int orders, inout bit changed, inout bit stop);
    int i = m.instrument;
    int opp = 1 - a.side;
    int ids[$];
    bit in_group[$];
    bit eligible[$];
    longint unsigned share[$];
    int boundary;
    bit top;
    longint unsigned qty;
    longint unsigned top_fill;
    longint unsigned rest_qty;
    longint unsigned total;
    longint unsigned share_sum;
    longint unsigned rest;
    longint unsigned shown_sum;
    bit divided;
    ids = book[i][opp][c];
    shown_sum = 0;
    foreach (ids[k]) shown_sum += o_shown[ids[k]];
    divided  = a.rem < shown_sum;
    boundary = ids.size();
    foreach (ids[k]) in_group.push_back(a.stp != 0 && o_stp[ids[k]] == a.stp);
    if (a.stp != 0 && m.stp_mode != STP_CANCEL_OLDEST) begin
      for (int k = ids.size() - 1; k >= 0; k--) if (in_group[k]) boundary = k;
    end
    foreach (ids[k]) eligible.push_back(k < boundary && !in_group[k]);
    top = top_level[i][opp][c] && eligible[0];
    qty = a.rem;
    top_fill = 0;
    if (top) top_fill = (qty < o_shown[ids[0]]) ? qty : o_shown[ids[0]];
    rest_qty = qty - top_fill;
    total = 0;
    foreach (ids[k]) if (eligible[k] && !(k == 0 && top)) total += o_shown[ids[k]];
    share_sum = 0;
    foreach (ids[k]) begin
      longint unsigned portion = 0;
      if (eligible[k] && !(k == 0 && top) && rest_qty < total) begin
        portion = (rest_qty * longint'(o_shown[ids[k]])) / total;
        if (portion < m.min_alloc) portion = 0;
      end
      share.push_back(portion);
      share_sum += portion;
    end
    rest = rest_qty - share_sum;
    if (rest_qty < total && ids.size() > 1) shared_levels++;
    if (divided) begin
      bit iceberg_met = 1'b0;
      foreach (ids[k]) iceberg_met |= eligible[k] && o_disp[ids[k]] != 0;
      if (iceberg_met) icebergs_seen.sample(ICE_DIVIDED_SHOWN);
    end
    foreach (ids[k]) begin
      int r = ids[k];
      longint unsigned fill_qty = 0;
      if (in_group[k] && m.stp_mode == STP_CANCEL_OLDEST) begin
        push_rpt(m, RPT_UNSOLICITED, RSN_SELF_TRADE, o_side[r], 0, 0, 1, o_part[r], o_clord[r],
                 o_handle[r], o_price[r], o_leaves[r], 0);
        o_leaves[r] = 0;
        remove_from_level(r);
        end_order(r);
        changed = 1;
      end else if (eligible[k]) begin
        if (k == 0 && top) begin
          fill_qty = top_fill;
        end else if (rest_qty >= total) begin
          fill_qty = o_shown[r];
        end else begin
          longint unsigned extra = o_shown[r] - share[k];
          if (extra > rest) extra = rest;
          rest -= extra;
          fill_qty = share[k] + extra;
        end
        if (fill_qty != 0) begin
          if (o_disp[r] != 0) icebergs_seen.sample(ICE_SHOWN_FILL);
          a.rem -= qty_t'(fill_qty);
          o_leaves[r] -= qty_t'(fill_qty);
          o_shown[r] -= qty_t'(fill_qty);
          traded += qty_t'(fill_qty);
          orders++;
          fills_model++;
          push_rpt(m, RPT_FILL, RSN_NONE, a.side, 1, 0, a.rem == 0, m.participant, a.clord,
                   a.handle, level_price, qty_t'(fill_qty), a.rem);
          push_rpt(m, RPT_FILL, RSN_NONE, o_side[r], 0, 0, o_leaves[r] == 0, o_part[r], o_clord[r],
                   o_handle[r], level_price, qty_t'(fill_qty), o_leaves[r]);
          if (o_leaves[r] == 0) begin
            remove_from_level(r);
            end_order(r);
          end else if (o_shown[r] == 0) begin
            o_shown[r] = shown_at_rest(o_disp[r], o_leaves[r]);
            top_level[i][opp][c] = 1'b0;
            refreshes++;
            if (divided) divided_refreshes++;
            if (book[i][opp][c][$] != r) begin
              for (int j = 0; j < book[i][opp][c].size(); j++) begin
                if (book[i][opp][c][j] == r) begin
                  book[i][opp][c].delete(j);
                  break;
                end
              end
              book[i][opp][c].push_back(r);
              refresh_moves++;
            end
          end
        end
      end
    end
    // the aggressor meets its own group with quantity left
    if (boundary < ids.size() && a.rem != 0) begin
      int r = ids[boundary];
      if (m.stp_mode == STP_CANCEL_BOTH) begin
        push_rpt(m, RPT_UNSOLICITED, RSN_SELF_TRADE, o_side[r], 0, 0, 1, o_part[r], o_clord[r],
                 o_handle[r], o_price[r], o_leaves[r], 0);
        o_leaves[r] = 0;
        remove_from_level(r);
        end_order(r);
        changed = 1;
      end
      push_rpt(m, RPT_UNSOLICITED, RSN_SELF_TRADE, a.side, 0, 0, 1, m.participant, a.clord,
               a.handle, a.price, a.rem, 0);
      stop = 1;
      end_order(a.idx);
    end else if (a.rem == 0) begin
      end_order(a.idx);
    end else if (divided && book[i][opp][c].size() != 0) begin
      divided_hidden++;
    end
  endfunction

  function automatic void model_enter(core_msg_t m, agg_t a);
    int i = m.instrument;
    int opp = 1 - a.side;
    int best;
    int limit;
    bit stop;
    model_kind = 3;
    if (m.phase == PHASE_CONTINUOUS) begin
      best = best_pos(i, opp);
      if (a.market && best < 0) begin
        push_rpt(m, a.acked ? RPT_UNSOLICITED : RPT_REJECT, RSN_NO_LIQUIDITY, a.side, 0, 0, 1,
                 m.participant, a.clord, a.handle, a.price, a.acked ? a.rem : a.qty, 0);
        if (a.triggered) stop_event(STOP_NO_LIQUIDITY);
        end_order(a.idx);
        return;
      end
      if (a.market) begin
        if (a.side == SIDE_BUY) begin
          limit = (longint'(best) + m.protect_ticks > LADDER_TICKS - 1) ? LADDER_TICKS - 1
              : best + int'(m.protect_ticks);
        end else begin
          limit = (longint'(best) < m.protect_ticks) ? 0 : best - int'(m.protect_ticks);
        end
      end else begin
        limit = a.pos;
      end
      if (a.tif == TIF_FOK) begin
        if (fok_available(m, a, limit) < a.qty) begin
          push_rpt(m, RPT_REJECT, RSN_FOK_UNFILLABLE, a.side, 0, 0, 1, m.participant, a.clord,
                   a.handle, a.price, a.qty, 0);
          end_order(a.idx);
          return;
        end
        push_rpt(m, RPT_ACK, RSN_NONE, a.side, 0, 0, 0, m.participant, a.clord, a.handle, a.price,
                 a.qty, a.rem);
        a.acked = 1;
      end
      stop = 0;
      while (a.rem > 0 && !stop) begin
        int p;
        int c;
        price_t level_price;
        qty_t traded;
        int orders;
        bit changed;
        int last;
        bit hidden;
        p = best_pos(i, opp);
        if (p < 0) break;
        if ((a.side == SIDE_BUY && p > limit) || (a.side == SIDE_SELL && p < limit)) break;
        c = cidx_of(i, p);
        model_kind = 2;
        level_price = o_price[book[i][opp][c][0]];
        if (!a.acked) begin
          push_rpt(m, RPT_ACK, RSN_NONE, a.side, 0, 0, 0, m.participant, a.clord, a.handle, a.price,
                   a.qty, a.rem);
          a.acked = 1;
        end
        traded  = 0;
        orders  = 0;
        changed = 0;
        if (ALLOC_MODE == ALLOC_PRO_RATA) begin
          prorata_level(m, a, c, level_price, traded, orders, changed, stop);
        end
        // the shown pass up to the tail on arrival, then the hidden pass over the refreshed;
        // in the pro-rata build the shown pass is the allocation above
        last   = book[i][opp][c][$];
        hidden = ALLOC_MODE == ALLOC_PRO_RATA;
        while (book[i][opp][c].size() != 0 && a.rem > 0 && !stop) begin
          int r = book[i][opp][c][0];
          bit at_last = !hidden && r == last;
          if (a.stp != 0 && o_stp[r] == a.stp) begin
            if (hidden) begin
              $display("ERROR model: the hidden pass met a same-group order");
              errors++;
            end
            // under cancel both the resting order's cancel is reported first
            if (m.stp_mode != STP_CANCEL_NEWEST) begin
              push_rpt(m, RPT_UNSOLICITED, RSN_SELF_TRADE, o_side[r], 0, 0, 1, o_part[r],
                       o_clord[r], o_handle[r], o_price[r], o_leaves[r], 0);
              o_leaves[r] = 0;
              remove_from_level(r);
              end_order(r);
              changed = 1;
            end
            if (m.stp_mode != STP_CANCEL_OLDEST) begin
              push_rpt(m, RPT_UNSOLICITED, RSN_SELF_TRADE, a.side, 0, 0, 1, m.participant, a.clord,
                       a.handle, a.price, a.rem, 0);
              stop = 1;
            end
            if (stop) end_order(a.idx);
          end else begin
            qty_t avail = hidden ? o_leaves[r] : o_shown[r];
            qty_t q = (a.rem < avail) ? a.rem : avail;
            a.rem -= q;
            o_leaves[r] -= q;
            if (hidden) begin
              o_shown[r] = (o_shown[r] < o_leaves[r]) ? o_shown[r] : o_leaves[r];
              hidden_fills++;
              icebergs_seen.sample(ICE_HIDDEN_FILL);
            end else begin
              if (o_disp[r] != 0) icebergs_seen.sample(ICE_SHOWN_FILL);
              o_shown[r] -= q;
              orders++;
            end
            traded += q;
            fills_model++;
            push_rpt(m, RPT_FILL, RSN_NONE, a.side, 1, 0, a.rem == 0, m.participant, a.clord,
                     a.handle, level_price, q, a.rem);
            push_rpt(m, RPT_FILL, RSN_NONE, o_side[r], 0, 0, o_leaves[r] == 0, o_part[r],
                     o_clord[r], o_handle[r], level_price, q, o_leaves[r]);
            if (o_leaves[r] == 0) begin
              remove_from_level(r);
              end_order(r);
            end else if (o_shown[r] == 0) begin
              // refresh, behind the tail unless it is the tail
              o_shown[r] = shown_at_rest(o_disp[r], o_leaves[r]);
              top_level[i][opp][c] = 1'b0;
              refreshes++;
              if (book[i][opp][c][$] != r) begin
                void'(book[i][opp][c].pop_front());
                book[i][opp][c].push_back(r);
                refresh_moves++;
                icebergs_seen.sample(ICE_REFRESH_MOVE);
              end else begin
                icebergs_seen.sample(ICE_REFRESH_IN_PLACE);
              end
            end
            if (a.rem == 0) end_order(a.idx);
          end
          if (at_last) hidden = 1;
        end
        if (traded != 0) begin
          last_price[i] = level_price;
          last_cidx[i] = c;
          op_filled = 1'b1;
        end
        if (book[i][opp][c].size() == 0) begin
          level_delete(i, opp, c);
          if (traded != 0) push_trade_md(m, a.side, level_price, traded, orders, 0, 0);
          else if (changed) push_level_md(m, MD_LEVEL_DELETE, side_e'(opp), level_price, 0, 0);
        end else if (traded != 0) begin
          push_trade_md(m, a.side, level_price, traded, orders, level_shown(i, opp, c),
                        book[i][opp][c].size());
        end else if (changed) begin
          push_level_md(m, MD_LEVEL_CHANGE, side_e'(opp), level_price, level_shown(i, opp, c),
                        book[i][opp][c].size());
        end
      end
      if (stop || a.rem == 0) return;
      if (a.market || a.tif != TIF_DAY) begin
        if (!a.acked) begin
          push_rpt(m, RPT_ACK, RSN_NONE, a.side, 0, 0, 0, m.participant, a.clord, a.handle, a.price,
                   a.qty, a.rem);
        end
        push_rpt(m, RPT_UNSOLICITED, a.market ? RSN_MARKET_REMAINDER : RSN_IOC_REMAINDER, a.side, 0,
                 0, 1, m.participant, a.clord, a.handle, a.price, a.rem, 0);
        end_order(a.idx);
        return;
      end
    end
    model_rest(m, a);
  endfunction

  function automatic bit order_known(core_msg_t m, int idx);
    return o_live[idx] && o_handle[idx] == m.handle && o_part[idx] == m.participant
        && o_instr[idx] == m.instrument;
  endfunction

  function automatic void model_remove(core_msg_t m, int idx);
    int i = o_instr[idx];
    int s = o_side[idx];
    int p = o_pos[idx];
    remove_from_level(idx);
    if (book[i][s][p].size() == 0) begin
      level_delete(i, s, p);
      push_level_md(m, MD_LEVEL_DELETE, side_e'(s), o_price[idx], 0, 0);
    end else begin
      push_level_md(m, MD_LEVEL_CHANGE, side_e'(s), o_price[idx], level_shown(i, s, p),
                    book[i][s][p].size());
    end
  endfunction

  // removal of the orders whose positions are in [low, high], the sell side first
  function automatic int model_clear(core_msg_t m, reason_e reason, int low, int high, bit sell_up,
                                     bit buy_up);
    int i = m.instrument;
    int count = 0;
    for (int side_step = 0; side_step < 2; side_step++) begin
      int s = (side_step == 0) ? SIDE_SELL : SIDE_BUY;
      bit up = (side_step == 0) ? sell_up : buy_up;
      for (int k = 0; k < LADDER_TICKS; k++) begin
        int p = up ? k : LADDER_TICKS - 1 - k;
        int c = cidx_of(i, p);
        price_t level_price;
        if (p < low || p > high || book[i][s][c].size() == 0) continue;
        level_price = o_price[book[i][s][c][0]];
        while (book[i][s][c].size() != 0) begin
          int r = book[i][s][c][0];
          push_rpt(m, RPT_UNSOLICITED, reason, o_side[r], 0, 0, 1, o_part[r], o_clord[r],
                   o_handle[r], o_price[r], o_leaves[r], 0);
          remove_from_level(r);
          end_order(r);
          count++;
          if (book[i][s][c].size() != 0) begin
            push_level_md(m, MD_LEVEL_CHANGE, side_e'(s), level_price, level_shown(i, s, c),
                          book[i][s][c].size());
          end
        end
        level_delete(i, s, c);
        push_level_md(m, MD_LEVEL_DELETE, side_e'(s), level_price, 0, 0);
      end
    end
    return count;
  endfunction

  // uncross at the auction price: the four rules over every occupied position, then the fills
  // of the two cursors in price-time order
  function automatic void model_uncross(core_msg_t m);
    int i = m.instrument;
    longint unsigned buys[LADDER_TICKS];
    longint unsigned sells[LADDER_TICKS];
    longint unsigned above;
    longint unsigned below;
    longint unsigned b;
    longint unsigned s;
    longint unsigned v;
    longint unsigned imbalance;
    longint unsigned best_volume;
    longint unsigned best_imbalance;
    int best_distance;
    int chosen;
    int ref_index;
    int distance;
    int levels[2][$];
    int cut[2];
    int at_level[2];
    bit passes[2];
    bit hidden[2];
    int arrival_tail[2];
    int order[2];
    qty_t chunk[2];
    price_t price;
    md_event_t e;

    ref_index = int'(m.cidx);
    auction_start_cycle[i] = cycle;
    auction_levels[i] = 0;
    for (int c = 0; c < LADDER_TICKS; c++) begin
      auction_levels[i] += (book[i][SIDE_BUY][c].size() != 0) + (book[i][SIDE_SELL][c].size() != 0);
    end
    for (int p = 0; p < LADDER_TICKS; p++) begin
      buys[p]  = 0;
      sells[p] = 0;
      for (int k = 0; k < book[i][SIDE_BUY][cidx_of(i, p)].size(); k++)
        buys[p] += o_leaves[book[i][SIDE_BUY][cidx_of(i, p)][k]];
      for (int k = 0; k < book[i][SIDE_SELL][cidx_of(i, p)].size(); k++)
        sells[p] += o_leaves[book[i][SIDE_SELL][cidx_of(i, p)][k]];
    end

    best_volume = 0;
    best_imbalance = 0;
    best_distance = 0;
    chosen = -1;
    for (int p = 0; p < LADDER_TICKS; p++) begin
      if (buys[p] == 0 && sells[p] == 0) continue;
      b = 0;
      s = 0;
      for (int q = p; q < LADDER_TICKS; q++) b += buys[q];
      for (int q = 0; q <= p; q++) s += sells[q];
      v = (b < s) ? b : s;
      imbalance = (b > s) ? b - s : s - b;
      distance = (p > ref_index) ? p - ref_index : ref_index - p;
      if (v == 0) continue;
      if (chosen < 0 || v > best_volume || (v == best_volume && imbalance < best_imbalance)
          || (v == best_volume && imbalance == best_imbalance && distance < best_distance)) begin
        chosen = p;
        best_volume = v;
        best_imbalance = imbalance;
        best_distance = distance;
      end
    end

    e = '0;
    e.md_type = MD_AUCTION;
    e.side = SIDE_BUY;
    e.instrument = m.instrument;
    e.seq = m.seq;
    if (chosen < 0) begin
      e.price = m.call_price;
      exp_md[i].push_back(e);
      auctions_empty++;
      return;
    end
    price = o_price[(buys[chosen] != 0) ? book[i][SIDE_BUY][cidx_of(i, chosen)][0]
                                        : book[i][SIDE_SELL][cidx_of(i, chosen)][0]];
    b = 0;
    s = 0;
    for (int q = chosen; q < LADDER_TICKS; q++) b += buys[q];
    for (int q = 0; q <= chosen; q++) s += sells[q];
    e.price = price;
    e.qty_a = best_volume[31:0];
    e.qty_b = best_imbalance[31:0];
    e.qty_c = (s > b) ? 1 : 0;
    e.qty_e = best_volume[63:32];
    e.qty_f = best_imbalance[63:32];
    exp_md[i].push_back(e);
    auctions_crossed++;
    last_price[i] = price;
    last_cidx[i]  = cidx_of(i, chosen);

    // the side whose executable quantity is above the volume is cut at its last executable
    // level, which takes the shown and hidden passes; every other executable order fills whole
    cut = '{-1, -1};
    if (b > best_volume) begin
      for (int p = chosen; p < LADDER_TICKS && cut[SIDE_BUY] < 0; p++) begin
        if (buys[p] != 0) cut[SIDE_BUY] = p;
      end
    end
    if (s > best_volume) begin
      for (int p = chosen; p >= 0 && cut[SIDE_SELL] < 0; p--) begin
        if (sells[p] != 0) cut[SIDE_SELL] = p;
      end
    end
    for (int p = LADDER_TICKS - 1; p >= chosen; p--) begin
      if (buys[p] != 0) levels[SIDE_BUY].push_back(p);
    end
    for (int p = 0; p <= chosen; p++) begin
      if (sells[p] != 0) levels[SIDE_SELL].push_back(p);
    end

    at_level = '{-1, -1};
    order = '{-1, -1};
    v = best_volume;
    while (v > 0) begin
      qty_t q;
      bit [1:0] chunk_end;
      // each cursor's order and its available quantity
      for (int sd = 0; sd < 2; sd++) begin
        int c;
        if (order[sd] >= 0) continue;
        if (at_level[sd] < 0) begin
          at_level[sd] = levels[sd].pop_front();
          c = cidx_of(i, at_level[sd]);
          passes[sd] = at_level[sd] == cut[sd];
          hidden[sd] = 1'b0;
          arrival_tail[sd] = book[i][sd][c][book[i][sd][c].size()-1];
        end
        c = cidx_of(i, at_level[sd]);
        order[sd] = book[i][sd][c][0];
        chunk[sd] = (passes[sd] && !hidden[sd]) ? o_shown[order[sd]] : o_leaves[order[sd]];
        if (passes[sd] && hidden[sd]) hidden_fills++;
      end

      q = (chunk[SIDE_BUY] < chunk[SIDE_SELL]) ? chunk[SIDE_BUY] : chunk[SIDE_SELL];
      v -= q;
      fills_model++;
      for (int sd = 0; sd < 2; sd++) begin
        int r = order[sd];
        chunk[sd] -= q;
        chunk_end[sd] = chunk[sd] == 0;
        o_leaves[r] -= q;
        if (passes[sd] && !hidden[sd]) o_shown[r] -= q;
        else if (o_shown[r] > o_leaves[r]) o_shown[r] = o_leaves[r];
        push_rpt(m, RPT_FILL, RSN_NONE, side_e'(sd), 0, 0, o_leaves[r] == 0, o_part[r],
                 o_clord[r], o_handle[r], price, q, o_leaves[r]);
      end

      // an order whose available quantity is used ends or refreshes; a level left empty is
      // deleted, the buy side's first, and after the last fill each side sends the record of
      // the level it stops in
      for (int sd = 0; sd < 2; sd++) begin
        int r = order[sd];
        int p = o_pos[r];
        price_t level_price = o_price[r];
        if (chunk_end[sd]) begin
          if (o_leaves[r] == 0) begin
            remove_from_level(r);
            end_order(r);
          end else begin
            refreshes++;
            o_shown[r] = shown_at_rest(o_disp[r], o_leaves[r]);
            top_level[i][sd][p] = 1'b0;
            if (book[i][sd][p].size() > 1) begin
              refresh_moves++;
              void'(book[i][sd][p].pop_front());
              book[i][sd][p].push_back(r);
            end
          end
          if (passes[sd] && !hidden[sd] && r == arrival_tail[sd]) hidden[sd] = 1'b1;
          order[sd] = -1;
        end
        if (book[i][sd][p].size() == 0) begin
          level_delete(i, sd, p);
          push_level_md(m, MD_LEVEL_DELETE, side_e'(sd), level_price, 0, 0);
          at_level[sd] = -1;
        end else if (v == 0) begin
          push_level_md(m, MD_LEVEL_CHANGE, side_e'(sd), level_price, level_shown(i, sd, p),
                        book[i][sd][p].size());
        end
      end
    end
  endfunction

  // stop book
  function automatic bit stop_reached(int instrument, side_e side, int trigger_cidx);
    int trigger_rel = rel_of(instrument, trigger_cidx);
    int last_rel = rel_of(instrument, last_cidx[instrument]);
    return (side == SIDE_BUY) ? trigger_rel <= last_rel : trigger_rel >= last_rel;
  endfunction

  function automatic void stop_remove(int idx);
    int i = o_instr[idx];
    int s = o_side[idx];
    int c = o_trigger_cidx[idx];
    for (int k = 0; k < stop_book[i][s][c].size(); k++) begin
      if (stop_book[i][s][c][k] == idx) begin
        stop_book[i][s][c].delete(k);
        break;
      end
    end
    if (stop_book[i][s][c].size() == 0) level_delete(i, s, c, 1'b1);
    o_live[idx] = 1'b0;
    o_stop[idx] = 1'b0;
    live_count--;
  endfunction

  // a stop joins the tail of its trigger's level, if it can get a level record
  function automatic bit stop_join(int instrument, int side, int trigger_cidx, int idx);
    if (stop_book[instrument][side][trigger_cidx].size() == 0) begin
      if (!level_create(instrument, side, trigger_cidx, 1'b1)) return 1'b0;
    end
    stop_book[instrument][side][trigger_cidx].push_back(idx);
    o_live[idx] = 1'b1;
    o_stop[idx] = 1'b1;
    live_count++;
    return 1'b1;
  endfunction

  function automatic void model_stop_new(core_msg_t m, int idx);
    int i = m.instrument;
    model_kind = 9;
    if (stop_reached(i, m.side, m.trigger_cidx)) begin
      push_rpt(m, RPT_REJECT, RSN_STOP_PRICE, m.side, 0, 0, 1, m.participant, m.clord_id, m.handle,
               m.price, m.qty, 0);
      stop_event(STOP_PRICE_ENTRY);
      end_order(idx);
      return;
    end
    if (stop_book[i][m.side][m.trigger_cidx].size() != 0) model_kind = 10;
    if (!stop_join(i, m.side, m.trigger_cidx, idx)) begin
      push_rpt(m, RPT_REJECT, RSN_LEVELS_FULL, m.side, 0, 0, 1, m.participant, m.clord_id,
               m.handle, m.price, m.qty, 0);
      end_order(idx);
      return;
    end
    push_rpt(m, RPT_ACK, RSN_NONE, m.side, 0, 0, 0, m.participant, m.clord_id, m.handle, m.price,
             m.qty, m.qty);
    o_handle[idx] = m.handle;
    o_part[idx] = m.participant;
    o_instr[idx] = m.instrument;
    o_side[idx] = m.side;
    o_stp[idx] = m.stp_group;
    o_clord[idx] = m.clord_id;
    o_price[idx] = m.price;
    o_qty[idx] = m.qty;
    o_leaves[idx] = m.qty;
    o_disp[idx] = '0;
    o_shown[idx] = '0;
    o_pos[idx] = m.cidx;
    o_type[idx] = m.ord_type;
    o_trigger[idx] = m.trigger;
    o_trigger_cidx[idx] = m.trigger_cidx;
    o_protect[idx] = m.protect_ticks;
    o_mode[idx] = m.stp_mode;
    stops_entered++;
  endfunction

  // checks in the order of the handle check: type, trigger reached, then keep or move
  function automatic void model_stop_replace(core_msg_t m, int idx);
    int i = m.instrument;
    bit keep;
    model_kind = 13;
    if (stop_reached(i, o_side[idx], m.trigger_cidx)) begin
      push_rpt(m, RPT_REJECT, RSN_STOP_PRICE, m.side, 0, 0, 0, m.participant, m.clord_id, m.handle,
               m.price, m.qty, 0);
      stop_event(STOP_PRICE_REPLACE);
      return;
    end
    keep = m.trigger == o_trigger[idx] && m.price == o_price[idx] && m.qty < o_qty[idx];
    o_clord[idx] = m.clord_id;
    o_protect[idx] = m.protect_ticks;
    o_mode[idx] = m.stp_mode;
    o_qty[idx] = m.qty;
    o_leaves[idx] = m.qty;
    if (keep) begin
      push_rpt(m, RPT_REPLACED, RSN_NONE, o_side[idx], 0, 1, 0, o_part[idx], m.clord_id,
               o_handle[idx], o_price[idx], m.qty, m.qty);
      stop_event(STOP_KEEP);
      return;
    end
    stop_remove(idx);
    push_rpt(m, RPT_REPLACED, RSN_NONE, o_side[idx], 0, 0, 0, o_part[idx], m.clord_id,
             o_handle[idx], m.price, m.qty, m.qty);
    stop_event(STOP_LOSE);
    o_price[idx] = m.price;
    o_pos[idx] = m.cidx;
    o_trigger[idx] = m.trigger;
    o_trigger_cidx[idx] = m.trigger_cidx;
    if (!stop_join(i, o_side[idx], m.trigger_cidx, idx)) begin
      push_rpt(m, RPT_UNSOLICITED, RSN_LEVELS_FULL, o_side[idx], 0, 0, 1, o_part[idx], m.clord_id,
               o_handle[idx], m.price, m.qty, 0);
      end_order(idx);
    end
  endfunction

  // a triggered stop leaves the stop book, is reported and runs as a new order of its own
  function automatic void model_trigger(core_msg_t m, int idx);
    int i = m.instrument;
    core_msg_t t = m;
    agg_t a;
    longint limit_rel;
    stop_remove(idx);
    push_rpt(m, RPT_TRIGGERED, RSN_NONE, o_side[idx], 0, 0, 0, o_part[idx], o_clord[idx],
             o_handle[idx], o_trigger[idx], o_qty[idx], o_leaves[idx]);
    triggered_count++;
    stop_event(o_side[idx] == SIDE_BUY ? STOP_BUY_TRIGGER : STOP_SELL_TRIGGER);
    stop_event(o_type[idx] == ORD_STOP ? STOP_PLAIN_RUN : STOP_LIMIT_RUN);
    t.participant = o_part[idx];
    t.side = o_side[idx];
    t.stp_group = o_stp[idx];
    t.stp_mode = o_mode[idx];
    t.protect_ticks = o_protect[idx];
    t.phase = PHASE_CONTINUOUS;
    a.side = o_side[idx];
    a.stp = o_stp[idx];
    a.handle = o_handle[idx];
    a.clord = o_clord[idx];
    a.price = o_price[idx];
    a.qty = o_qty[idx];
    a.rem = o_leaves[idx];
    a.disp = '0;
    a.market = o_type[idx] == ORD_STOP;
    a.tif = a.market ? TIF_IOC : TIF_DAY;
    a.acked = 1'b1;
    a.triggered = 1'b1;
    a.idx = idx;
    a.pos = 0;
    a.cidx = 0;
    if (!a.market) begin
      // the limit's place follows from the trigger's, which is still on the ladder
      limit_rel = longint'(o_price[idx]) - ladder_base[i];
      if (limit_rel < 0 || limit_rel >= LADDER_TICKS) begin
        push_rpt(m, RPT_UNSOLICITED, RSN_PURGE, a.side, 0, 0, 1, t.participant, a.clord, a.handle,
                 a.price, a.rem, 0);
        stop_event(STOP_OFF_LADDER);
        end_order(idx);
        return;
      end
      a.cidx = o_pos[idx];
      a.pos = rel_of(i, o_pos[idx]);
    end
    model_enter(t, a);
  endfunction

  // release of triggered stops, one at a time: buy side first, best trigger, then time
  function automatic void model_triggers(core_msg_t m);
    int i = m.instrument;
    int depth = 0;
    bit side_run[2] = '{1'b0, 1'b0};
    forever begin
      int idx = -1;
      int last_rel = rel_of(i, last_cidx[i]);
      for (int p = 0; p <= last_rel && idx < 0; p++) begin
        int c = cidx_of(i, p);
        if (stop_book[i][SIDE_BUY][c].size() != 0) idx = stop_book[i][SIDE_BUY][c][0];
      end
      for (int p = LADDER_TICKS - 1; p >= last_rel && idx < 0; p--) begin
        int c = cidx_of(i, p);
        if (stop_book[i][SIDE_SELL][c].size() != 0) idx = stop_book[i][SIDE_SELL][c][0];
      end
      if (idx < 0) break;
      depth++;
      side_run[o_side[idx]] = 1'b1;
      model_trigger(m, idx);
    end
    if (depth > 0) begin
      model_kind = 11;
      if (depth >= 2) stop_event(STOP_CASCADE);
      if (side_run[0] && side_run[1]) stop_event(STOP_BOTH_SIDES);
      if (depth > cascade_max) cascade_max = depth;
    end
  endfunction

  // unsolicited cancels of the stops whose triggers are in [low, high], the sell side first
  function automatic void model_clear_stops(core_msg_t m, reason_e reason, int low, int high,
                                            bit sell_up, bit buy_up);
    int i = m.instrument;
    for (int side_step = 0; side_step < 2; side_step++) begin
      int s = (side_step == 0) ? SIDE_SELL : SIDE_BUY;
      bit up = (side_step == 0) ? sell_up : buy_up;
      for (int k = 0; k < LADDER_TICKS; k++) begin
        int p = up ? k : LADDER_TICKS - 1 - k;
        int c = cidx_of(i, p);
        if (p < low || p > high) continue;
        while (stop_book[i][s][c].size() != 0) begin
          int r = stop_book[i][s][c][0];
          push_rpt(m, RPT_UNSOLICITED, reason, o_side[r], 0, 0, 1, o_part[r], o_clord[r],
                   o_handle[r], o_price[r], o_leaves[r], 0);
          stop_remove(r);
          end_order(r);
        end
      end
    end
  endfunction

  function automatic void model_admin(core_msg_t m);
    int i = m.instrument;
    int count;
    int shift;
    if (m.admin_op == ADMIN_INSTR_CANCEL) begin
      count = model_clear(m, RSN_INSTR_CANCEL, 0, LADDER_TICKS - 1, 1, 0);
      model_clear_stops(m, RSN_INSTR_CANCEL, 0, LADDER_TICKS - 1, 1, 0);
    end else if (m.admin_op == ADMIN_INSTR_PHASE) begin
      if ((m.pos[2:0] == PHASE_PRE_OPEN && m.phase == PHASE_CONTINUOUS)
          || (m.pos[2:0] == PHASE_CLOSING && m.phase == PHASE_CLOSED)) begin
        model_uncross(m);
      end
      push_md(m, MD_PHASE, SIDE_BUY, 0, qty_t'(m.phase), 0, 0, 0);
      if (m.phase == PHASE_CLOSED) begin
        count = model_clear(m, RSN_EXPIRY, 0, LADDER_TICKS - 1, 1, 0);
        model_clear_stops(m, RSN_EXPIRY, 0, LADDER_TICKS - 1, 1, 0);
      end
    end else if (m.admin_op == ADMIN_SNAPSHOT) begin
      push_md(m, MD_SNAPSHOT_BEGIN, SIDE_BUY, 0, 0, 0, 0, 0);
      for (int s = 0; s < 2; s++) begin
        int sd = (s == 0) ? SIDE_BUY : SIDE_SELL;
        for (int p = 0; p < LADDER_TICKS; p++) begin
          int c = cidx_of(i, p);
          if (book[i][sd][c].size() != 0) begin
            push_level_md(m, MD_SNAPSHOT_LEVEL, side_e'(sd), o_price[book[i][sd][c][0]],
                          level_shown(i, sd, c), book[i][sd][c].size());
          end
        end
      end
      push_md(m, MD_SNAPSHOT_END, SIDE_BUY, 0, 0, 0, 0, 0);
    end else if (m.admin_op == ADMIN_INSTR_REF) begin
      if (m.ref_shift == {1'b1, {POS_W{1'b0}}}) begin
        count = model_clear(m, RSN_PURGE, 0, LADDER_TICKS - 1, 1, 0);
        model_clear_stops(m, RSN_PURGE, 0, LADDER_TICKS - 1, 1, 0);
        ladder_base[i] += 1000;
      end else if (m.ref_shift != 0) begin
        shift = int'($signed(m.ref_shift)) * WORD_TICKS;
        if (shift > 0) begin
          count = model_clear(m, RSN_PURGE, 0, shift - 1, 1, 1);
          model_clear_stops(m, RSN_PURGE, 0, shift - 1, 1, 1);
        end else begin
          count = model_clear(m, RSN_PURGE, LADDER_TICKS + shift, LADDER_TICKS - 1, 0, 0);
          model_clear_stops(m, RSN_PURGE, LADDER_TICKS + shift, LADDER_TICKS - 1, 0, 0);
        end
        base_index[i] = (base_index[i] + shift + LADDER_TICKS) % LADDER_TICKS;
        ladder_base[i] += shift;
      end
      last_price[i] = m.call_price;
      last_cidx[i]  = cidx_of(i, int'(m.pos));
    end else if (m.admin_op == ADMIN_INSTR_ENABLE) begin
      last_price[i] = m.call_price;
      last_cidx[i]  = (int'(m.cidx) + int'(m.pos)) % LADDER_TICKS;
    end else if (m.admin_op == ADMIN_INSTR_TICK) begin
      last_price[i] = m.call_price;
      last_cidx[i]  = cidx_of(i, int'(m.pos));
    end
  endfunction

  function automatic void model_operation(core_msg_t m);
    int   idx = int'(m.handle[ORDER_W-1:0]);
    agg_t a;
    if (m.kind == KIND_ADMIN) begin
      model_kind = 7;
      model_admin(m);
    end else if (m.msg_type == MSG_CANCEL && m.scope == 8'hFF) begin
      // walker cancel: no report, and an order already gone changes nothing
      walker_cancels++;
      model_kind = 5;
      if (!order_known(m, idx)) begin
        model_gone = 1'b1;
        walker_gone++;
        return;
      end
      if (o_stop[idx]) begin
        model_kind = 12;
        stop_remove(idx);
      end else begin
        model_remove(m, idx);
      end
      end_order(idx);
    end else if (m.msg_type == MSG_NEW && m.ord_type inside {ORD_STOP, ORD_STOP_LIMIT}) begin
      model_stop_new(m, idx);
    end else if (m.msg_type == MSG_NEW) begin
      a.triggered = 1'b0;
      a.side = m.side;
      a.stp = m.stp_group;
      a.handle = m.handle;
      a.clord = m.clord_id;
      a.price = m.price;
      a.pos = m.pos;
      a.cidx = m.cidx;
      a.qty = m.qty;
      a.rem = m.qty;
      a.disp = m.display;
      a.market = m.ord_type == ORD_MARKET;
      a.tif = m.tif;
      a.acked = 0;
      a.idx = idx;
      // a market order of a call phase rests at the limit pre-trade gave it
      if (a.market && (m.phase == PHASE_PRE_OPEN || m.phase == PHASE_CLOSING)) begin
        a.price = m.call_price;
        a.market = 0;
        a.tif = TIF_DAY;
        call_markets++;
      end
      model_enter(m, a);
    end else if (m.msg_type == MSG_CANCEL) begin
      if (!order_known(m, idx)) begin
        push_rpt(m, RPT_REJECT, RSN_UNKNOWN_HANDLE, m.side, 0, 0, 0, m.participant, m.clord_id,
                 m.handle, m.price, m.qty, 0);
        return;
      end
      model_kind = 4;
      if (o_stop[idx]) begin
        model_kind = 12;
        stop_remove(idx);
      end else begin
        model_remove(m, idx);
      end
      push_rpt(m, RPT_CANCELED, RSN_NONE, o_side[idx], 0, 0, 1, o_part[idx], o_clord[idx],
               o_handle[idx], o_price[idx], o_leaves[idx], 0);
      end_order(idx);
    end else if (m.msg_type == MSG_REPLACE) begin
      qty_t filled;
      if (!order_known(m, idx)) begin
        push_rpt(m, RPT_REJECT, RSN_UNKNOWN_HANDLE, m.side, 0, 0, 0, m.participant, m.clord_id,
                 m.handle, m.price, m.qty, 0);
        return;
      end
      if (m.ord_type != o_type[idx]) begin
        push_rpt(m, RPT_REJECT, RSN_FIELD, m.side, 0, 0, 0, m.participant, m.clord_id, m.handle,
                 m.price, m.qty, 0);
        stop_event(STOP_TYPE_MISMATCH);
        return;
      end
      if (o_stop[idx]) begin
        model_stop_replace(m, idx);
        return;
      end
      filled = o_qty[idx] - o_leaves[idx];
      if (m.qty <= filled) begin
        push_rpt(m, RPT_REJECT, RSN_REPLACE_FILLED, o_side[idx], 0, 0, 0, m.participant, m.clord_id,
                 m.handle, m.price, m.qty, o_leaves[idx]);
        return;
      end
      if (m.price == o_price[idx] && m.qty < o_qty[idx] && m.display == o_disp[idx]) begin
        qty_t shown_before = o_shown[idx];
        model_kind = 6;
        o_leaves[idx] = m.qty - filled;
        if (o_shown[idx] > o_leaves[idx]) o_shown[idx] = o_leaves[idx];
        o_qty[idx] = m.qty;
        o_clord[idx] = m.clord_id;
        push_rpt(m, RPT_REPLACED, RSN_NONE, o_side[idx], 0, 1, 0, o_part[idx], m.clord_id,
                 o_handle[idx], o_price[idx], m.qty, o_leaves[idx]);
        // a cut of hidden quantity alone publishes nothing
        if (o_shown[idx] != shown_before) begin
          push_level_md(m, MD_LEVEL_CHANGE, o_side[idx], o_price[idx], level_shown(
                        o_instr[idx], o_side[idx], o_pos[idx]),
                        book[o_instr[idx]][o_side[idx]][o_pos[idx]].size());
        end else begin
          icebergs_seen.sample(ICE_KEEP_NO_MD);
        end
        return;
      end
      model_remove(m, idx);
      push_rpt(m, RPT_REPLACED, RSN_NONE, o_side[idx], 0, 0, 0, o_part[idx], m.clord_id,
               o_handle[idx], m.price, m.qty, m.qty - filled);
      a.triggered = 1'b0;
      a.side = o_side[idx];
      a.stp = o_stp[idx];
      a.handle = o_handle[idx];
      a.clord = m.clord_id;
      a.price = m.price;
      a.pos = m.pos;
      a.cidx = m.cidx;
      a.qty = m.qty;
      a.rem = m.qty - filled;
      a.disp = m.display;
      a.market = 0;
      a.tif = TIF_DAY;
      a.acked = 1;
      a.idx = idx;
      model_enter(m, a);
      model_kind = 6;
    end
  endfunction

  // the operation, then the trigger check where it changed the last price or opened the book
  function automatic void model_process(core_msg_t m);
    bit check;
    event_count = 0;
    model_gone = 1'b0;
    model_kind = 8;
    op_filled = 1'b0;
    model_operation(m);
    check = (m.kind == KIND_GATEWAY && op_filled) || (m.kind == KIND_ADMIN
        && m.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_ENABLE, ADMIN_INSTR_PHASE});
    if (check && m.phase == PHASE_CONTINUOUS) model_triggers(m);
  endfunction

  // messages
  function automatic core_msg_t make_new(int instrument, int part, side_e side, int pos, int qty,
                                         tif_e tif = TIF_DAY, ord_type_e ord_type = ORD_LIMIT,
                                         int stp = 0, stp_mode_e mode = STP_CANCEL_NEWEST,
                                         int protect = 0);
    core_msg_t m = '0;
    m.kind = KIND_GATEWAY;
    m.msg_type = MSG_NEW;
    m.side = side;
    m.ord_type = ord_type;
    m.tif = tif;
    m.participant = part_t'(part);
    m.instrument = instr_t'(instrument);
    m.clord_id = {$urandom, $urandom};
    m.price = (ord_type == ORD_MARKET) ? 0 : price_t'(ladder_base[instrument] + pos);
    m.qty = qty_t'(qty);
    m.handle_valid = 1'b1;
    m.stp_group = stp_group_t'(stp);
    m.pos = (ord_type == ORD_MARKET) ? 0 : pos_t'(pos);
    m.cidx = (ord_type == ORD_MARKET) ? 0 : pos_t'(cidx_of(instrument, pos));
    m.protect_ticks = 32'(protect);
    m.stp_mode = mode;
    m.late = $urandom_range(0, 7) == 0;
    m.port = port_t'($urandom_range(0, 15));
    return m;
  endfunction

  // a stop, or a stop limit when a limit position is given
  function automatic core_msg_t make_stop(int instrument, int part, side_e side, int trigger_pos,
                                          int qty, int limit_pos = -1, int stp = 0,
                                          stp_mode_e mode = STP_CANCEL_NEWEST, int protect = 0);
    core_msg_t m = make_new(instrument, part, side, 0, qty, TIF_DAY, ORD_MARKET, stp, mode,
                            protect);
    m.ord_type = (limit_pos < 0) ? ORD_STOP : ORD_STOP_LIMIT;
    if (limit_pos >= 0) begin
      m.price = price_t'(ladder_base[instrument] + limit_pos);
      m.pos = pos_t'(limit_pos);
      m.cidx = pos_t'(cidx_of(instrument, limit_pos));
    end
    m.trigger = price_t'(ladder_base[instrument] + trigger_pos);
    m.trigger_pos = pos_t'(trigger_pos);
    m.trigger_cidx = pos_t'(cidx_of(instrument, trigger_pos));
    return m;
  endfunction

  function automatic core_msg_t make_iceberg(int instrument, int part, side_e side, int pos,
                                             int qty, int display, int stp = 0);
    core_msg_t m = make_new(instrument, part, side, pos, qty, TIF_DAY, ORD_LIMIT, stp);
    m.display = qty_t'(display);
    return m;
  endfunction

  function automatic core_msg_t make_cancel(int instrument, int part, handle_t handle);
    core_msg_t m = '0;
    m.kind = KIND_GATEWAY;
    m.msg_type = MSG_CANCEL;
    m.participant = part_t'(part);
    m.instrument = instr_t'(instrument);
    m.clord_id = {$urandom, $urandom};
    m.handle = handle;
    return m;
  endfunction

  function automatic core_msg_t make_walker_cancel(int instrument, int part, handle_t handle);
    core_msg_t m = make_cancel(instrument, part, handle);
    m.scope = 8'hFF;
    m.clord_id = '0;
    m.late = $urandom_range(0, 3) == 0;
    m.port = port_t'($urandom_range(0, 15));
    return m;
  endfunction

  function automatic core_msg_t make_replace(int instrument, int part, handle_t handle, int pos,
                                             int qty);
    core_msg_t m = '0;
    m.kind = KIND_GATEWAY;
    m.msg_type = MSG_REPLACE;
    m.participant = part_t'(part);
    m.instrument = instr_t'(instrument);
    m.clord_id = {$urandom, $urandom};
    m.handle = handle;
    m.price = price_t'(ladder_base[instrument] + pos);
    m.qty = qty_t'(qty);
    m.pos = pos_t'(pos);
    m.cidx = pos_t'(cidx_of(instrument, pos));
    return m;
  endfunction

  function automatic core_msg_t make_replace_stop(int instrument, int part, handle_t handle,
                                                  ord_type_e ord_type, int trigger_pos, int qty,
                                                  int limit_pos = -1, int protect = 0,
                                                  stp_mode_e mode = STP_CANCEL_NEWEST);
    core_msg_t m = make_replace(instrument, part, handle, 0, qty);
    m.ord_type = ord_type;
    m.price = '0;
    m.pos = '0;
    m.cidx = '0;
    if (limit_pos >= 0) begin
      m.price = price_t'(ladder_base[instrument] + limit_pos);
      m.pos = pos_t'(limit_pos);
      m.cidx = pos_t'(cidx_of(instrument, limit_pos));
    end
    if (ord_type != ORD_LIMIT) begin
      m.trigger = price_t'(ladder_base[instrument] + trigger_pos);
      m.trigger_pos = pos_t'(trigger_pos);
      m.trigger_cidx = pos_t'(cidx_of(instrument, trigger_pos));
    end
    m.protect_ticks = 32'(protect);
    m.stp_mode = mode;
    return m;
  endfunction

  function automatic core_msg_t make_replace_display(int instrument, int part, handle_t handle,
                                                     int pos, int qty, int display);
    core_msg_t m = make_replace(instrument, part, handle, pos, qty);
    m.display = qty_t'(display);
    return m;
  endfunction

  `include "tb_crc64.svh"

  // an iceberg's image has its display and shown quantities after the 32 bytes of a plain
  // order's, and the CRC runs over all 40 bytes; a stop's has its type and trigger, 48 bytes
  function automatic state_hash_t crc64(ord_image_t data, bit stop = 1'b0);
    if (stop) return crc64_serial(data, ORD_IMAGE_W);
    return crc64_serial(data, (data[IMAGE_W+:QTY_W] != '0) ? ICEBERG_IMAGE_W : IMAGE_W);
  endfunction

  function automatic ord_image_t model_order_image(int idx);
    logic [IMAGE_W-1:0] plain;
    plain = {o_leaves[idx], o_qty[idx], o_clord[idx], o_price[idx], o_stp[idx], o_side[idx],
             o_part[idx][14:0], o_handle[idx]};
    if (o_stop[idx]) return {o_trigger[idx], 56'b0, 8'(o_type[idx]), plain};
    return {o_shown[idx], o_disp[idx], plain};
  endfunction

  // the last price's share of the instrument image: CRC-64/XZ is affine, so a change of the
  // last-price bytes alone moves the CRC of the 40-byte image by this term
  function automatic state_hash_t last_price_term(price_t change);
    if (change == '0) return '0;
    return crc64_serial({change, {IMAGE_W{1'b0}}}, INSTR_IMAGE_W)
        ^ crc64_serial('0, INSTR_IMAGE_W);
  endfunction

  // the hash of every instrument from the model's resting orders
  function automatic void check_hash();
    state_hash_t expected[NUM_INSTRUMENTS];
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      expected[i] = instr_hash[i] ^ last_price_term(last_price[i]);
    end
    for (int k = 0; k < NUM_ORDERS; k++) begin
      if (o_live[k]) expected[o_instr[k]] ^= crc64(model_order_image(k), o_stop[k]);
    end
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      hash_checks++;
      if (dut_hash[i] !== expected[i]) begin
        $display("ERROR cycle %0d state hash of instrument %0d: updates give %h, book %h", cycle,
                 i, dut_hash[i], expected[i]);
        errors++;
      end
    end
  endfunction

  function automatic core_msg_t make_admin(int instrument, admin_op_e op, phase_e new_phase);
    core_msg_t m = '0;
    m.kind = KIND_ADMIN;
    m.admin_op = op;
    m.participant = part_t'($urandom_range(0, NUM_PARTICIPANTS - 1));
    m.instrument = instr_t'(instrument);
    m.clord_id = {$urandom, $urandom};
    m.phase = new_phase;
    // taken from the client order ID, so that the random stream of the other tests stays
    m.hash_delta = {m.clord_id[31:0], m.clord_id[63:32]};
    // reference position; the driver adds the prices and the base index at the start
    if (op inside {ADMIN_INSTR_REF, ADMIN_INSTR_ENABLE, ADMIN_INSTR_TICK}) m.pos = pos_t'(MID);
    return m;
  endfunction

  function automatic core_msg_t make_enable(int instrument, int pos);
    core_msg_t m = make_admin(instrument, ADMIN_INSTR_ENABLE, PHASE_CONTINUOUS);
    m.pos = pos_t'(pos);
    return m;
  endfunction

  // a shift of -1000 stands for a full purge
  function automatic core_msg_t make_ref(int instrument, int words, int pos = MID);
    core_msg_t m = make_admin(instrument, ADMIN_INSTR_REF, PHASE_CONTINUOUS);
    m.ref_shift = (words == -1000) ? {1'b1, {POS_W{1'b0}}} : (POS_W + 1)'(words);
    m.pos = pos_t'(pos);
    return m;
  endfunction

  function automatic int allocate_index();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (!index_used[i] && (!even_only || i % 2 == 0)) begin
        index_used[i] = 1'b1;
        return i;
      end
    end
    return -1;
  endfunction

  // random message for one instrument, from the model's book
  function automatic core_msg_t random_msg(int instrument);
    int pick = $urandom_range(0, 99);
    int part = $urandom_range(0, 7);
    int live[$];
    core_msg_t m;
    if (phase[instrument] == PHASE_CLOSED) begin
      return make_admin(
          instrument,
          ADMIN_INSTR_PHASE,
          instrument == NUM_INSTRUMENTS - 1 ? PHASE_PRE_OPEN : PHASE_CONTINUOUS
      );
    end
    if ($urandom_range(0, 199) == 0)
      return make_admin(instrument, ADMIN_INSTR_CANCEL, PHASE_CLOSED);
    if (stop_pct > 0) begin
      if (phase[instrument] == PHASE_HALTED) return random_halted_msg(instrument);
      if ($urandom_range(0, 99) == 0) return make_enable(instrument, MID + $urandom_range(0, 20) - 10);
      if (phase[instrument] == PHASE_CONTINUOUS && $urandom_range(0, 199) == 0)
        return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_HALTED);
    end
    if ((auction_traffic && $urandom_range(0, 79) == 0)
        || (stop_pct > 0 && $urandom_range(0, 249) == 0)) begin
      case (phase[instrument])
        PHASE_PRE_OPEN: return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS);
        PHASE_CONTINUOUS: return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CLOSING);
        PHASE_CLOSING: return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CLOSED);
        default: ;
      endcase
    end
    if ($urandom_range(0, 299) == 0) return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CLOSED);
    if ($urandom_range(0, 149) == 0) return make_admin(instrument, ADMIN_SNAPSHOT, PHASE_CLOSED);
    if ($urandom_range(0, 249) == 0) begin
      m = make_admin(instrument, ADMIN_INSTR_REF, PHASE_CLOSED);
      m.ref_shift = ($urandom_range(0, 4) == 0) ?
          {1'b1, {POS_W{1'b0}}} : (POS_W + 1)'($urandom_range(0, 4) - 2);
      return m;
    end
    if (live_count > NUM_ORDERS / 2) pick = 60 + $urandom_range(0, 39);
    if (phase[instrument] != PHASE_CONTINUOUS && pick < 60 && pick >= 45) pick = 0;
    if (pick >= 60 && pick < 97) begin
      for (int i = 0; i < NUM_ORDERS; i++) begin
        if (o_live[i] && o_instr[i] == instrument) live.push_back(i);
      end
      if (live.size() == 0) pick = 0;
    end
    if (pick < 45) begin
      side_e side = side_e'($urandom_range(0, 1));
      int pos = (side == SIDE_BUY) ? MID - $urandom_range(
          0, 14
      ) + 3 : MID + $urandom_range(
          0, 14
      ) - 3;
      if ($urandom_range(0, 19) == 0)
        pos = (side == SIDE_BUY) ? MID - 64 - $urandom_range(
            0, 70
        ) : MID + 64 + $urandom_range(
            0, 70
        );
      m = make_new(
          instrument,
          part,
          side,
          pos,
          $urandom_range(
              1, 20
          ),
          TIF_DAY,
          ORD_LIMIT,
          $urandom_range(
              0, 3
          ) == 0 ? $urandom_range(
              1, 2
          ) : 0,
          stp_mode_e'($urandom_range(
              0, 2))
      );
    end else if (pick < 60) begin
      side_e side = side_e'($urandom_range(0, 1));
      int pos = (side == SIDE_BUY) ? MID + $urandom_range(
          0, 8
      ) - 3 : MID - $urandom_range(
          0, 8
      ) + 3;
      int kind = $urandom_range(0, 3);
      m = make_new(
          instrument,
          part,
          side,
          pos,
          $urandom_range(
              1, 40
          ),
          kind == 1 ? TIF_FOK : TIF_IOC,
          kind >= 2 ? ORD_MARKET : ORD_LIMIT,
          $urandom_range(
              0, 2
          ) == 0 ? $urandom_range(
              1, 2
          ) : 0,
          stp_mode_e'($urandom_range(
              0, 2
          )),
          $urandom_range(
              0, 6)
      );
      if (kind == 3) m.tif = TIF_FOK;
    end else if (pick < 97) begin
      int idx = live[$urandom_range(0, live.size()-1)];
      if (pick < 66) begin
        m = make_walker_cancel(instrument, o_part[idx], o_handle[idx]);
      end else if (pick < 80) begin
        m = make_cancel(instrument, o_part[idx], o_handle[idx]);
      end else begin
        int pos = rel_of(instrument, o_pos[idx]);
        int qty = o_qty[idx] - $urandom_range(0, 3);
        if (o_stop[idx]) return random_stop_replace(idx);
        if ($urandom_range(0, 1) == 0) begin
          pos = (o_side[idx] == SIDE_BUY) ? pos + $urandom_range(0, 6) - 2 :
              pos - $urandom_range(0, 6) + 2;
          qty = $urandom_range(1, 25);
        end
        if (qty < 1) qty = 1;
        // pre-trade refuses a price off the ladder, which a reference move can bring near
        if (pos < 0) pos = 0;
        if (pos > LADDER_TICKS - 1) pos = LADDER_TICKS - 1;
        m = make_replace(instrument, o_part[idx], o_handle[idx], pos, qty);
        // keep, change or clear the display quantity, always below the new quantity
        if (iceberg_pct > 0 && !auction_traffic) begin
          case ($urandom_range(0, 2))
            0: m.display = (o_disp[idx] < m.qty) ? o_disp[idx] : 0;
            1: m.display = (m.qty > 1) ? qty_t'($urandom_range(1, m.qty - 1)) : 0;
            default: m.display = 0;
          endcase
        end
      end
    end else begin
      case ($urandom_range(0, 2))
        0: m = make_cancel(instrument, part, handle_t'($urandom));
        1: m = make_replace(instrument, part, handle_t'($urandom_range(0, NUM_ORDERS - 1)), MID, 5);
        default: m = make_walker_cancel(instrument, part, handle_t'($urandom));
      endcase
    end
    // icebergs draw only when asked for, so that the other runs keep their streams
    if (iceberg_pct > 0 && !auction_traffic
        && m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW && m.tif == TIF_DAY
        && m.ord_type == ORD_LIMIT && m.qty > 1 && $urandom_range(0, 99) < iceberg_pct) begin
      m.display = qty_t'($urandom_range(1, (m.qty - 1 < 6) ? m.qty - 1 : 6));
    end
    // stops draw only when asked for too
    if (stop_pct > 0 && m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW
        && $urandom_range(0, 99) < stop_pct) begin
      m = random_stop(instrument, m);
    end else if (stop_pct > 0 && m.kind == KIND_GATEWAY && m.msg_type == MSG_REPLACE
        && $urandom_range(0, 29) == 0) begin
      m.ord_type = ord_type_e'($urandom_range(2, 3));
    end
    if (ALLOC_MODE == ALLOC_PRO_RATA && $urandom_range(0, 2) == 0) begin
      m.min_alloc = qty_t'($urandom_range(1, 4));
    end
    return m;
  endfunction

  // a stop near the last price, now and then one already reached
  function automatic core_msg_t random_stop(int instrument, core_msg_t base);
    side_e side = side_e'($urandom_range(0, 1));
    int last_rel = rel_of(instrument, last_cidx[instrument]);
    int distance = ($urandom_range(0, 9) == 0) ? -$urandom_range(0, 3) : $urandom_range(1, 8);
    int trigger_pos = (side == SIDE_BUY) ? last_rel + distance : last_rel - distance;
    int limit_pos = -1;
    core_msg_t m;
    if (trigger_pos < 0) trigger_pos = 0;
    if (trigger_pos > LADDER_TICKS - 1) trigger_pos = LADDER_TICKS - 1;
    if ($urandom_range(0, 1) == 0) begin
      limit_pos = (side == SIDE_BUY) ? trigger_pos + $urandom_range(0, 6) - 2
          : trigger_pos - $urandom_range(0, 6) + 2;
      // now and then a limit far behind the trigger, which a reference move can leave
      if ($urandom_range(0, 19) == 0) begin
        limit_pos = (side == SIDE_BUY) ? trigger_pos - $urandom_range(150, 220)
            : trigger_pos + $urandom_range(150, 220);
      end
      if (limit_pos < 0) limit_pos = 0;
      if (limit_pos > LADDER_TICKS - 1) limit_pos = LADDER_TICKS - 1;
    end
    m = make_stop(instrument, base.participant, side, trigger_pos, $urandom_range(1, 20),
                  limit_pos, base.stp_group, base.stp_mode, $urandom_range(0, 6));
    return m;
  endfunction

  // keep the trigger and limit with a lower quantity, or move one of them, or change the quantity
  function automatic core_msg_t random_stop_replace(int idx);
    int instrument = o_instr[idx];
    int trigger_pos = rel_of(instrument, o_trigger_cidx[idx]);
    int limit_pos = (o_type[idx] == ORD_STOP_LIMIT) ? rel_of(instrument, o_pos[idx]) : -1;
    int qty = o_qty[idx] - $urandom_range(1, 3);
    ord_type_e ord_type = o_type[idx];
    case ($urandom_range(0, 3))
      0: trigger_pos += $urandom_range(0, 6) - 3;
      1: if (limit_pos >= 0) limit_pos += $urandom_range(0, 4) - 2;
      2: qty = $urandom_range(1, 25);
      default: ;
    endcase
    if (qty < 1) qty = 1;
    if (trigger_pos < 0) trigger_pos = 0;
    if (trigger_pos > LADDER_TICKS - 1) trigger_pos = LADDER_TICKS - 1;
    if (o_type[idx] == ORD_STOP_LIMIT && limit_pos < 0) limit_pos = 0;
    if (limit_pos > LADDER_TICKS - 1) limit_pos = LADDER_TICKS - 1;
    if ($urandom_range(0, 19) == 0) begin
      ord_type = (ord_type == ORD_STOP) ? ORD_STOP_LIMIT : ORD_LIMIT;
      if (ord_type == ORD_STOP_LIMIT && limit_pos < 0) limit_pos = trigger_pos;
    end
    return make_replace_stop(instrument, o_part[idx], o_handle[idx], ord_type, trigger_pos, qty,
                             (ord_type == ORD_STOP_LIMIT) ? limit_pos : -1, $urandom_range(0, 6),
                             stp_mode_e'($urandom_range(0, 2)));
  endfunction

  // a halted instrument takes cancels and admin commands only
  function automatic core_msg_t random_halted_msg(int instrument);
    int live[$];
    int idx;
    if ($urandom_range(0, 5) == 0) return make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS);
    if ($urandom_range(0, 7) == 0) return make_enable(instrument, MID + $urandom_range(0, 20) - 10);
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (o_live[i] && o_instr[i] == instrument) live.push_back(i);
    end
    if (live.size() == 0) return make_cancel(instrument, 1, handle_t'($urandom));
    idx = live[$urandom_range(0, live.size() - 1)];
    if ($urandom_range(0, 1) == 0) return make_walker_cancel(instrument, o_part[idx], o_handle[idx]);
    return make_cancel(instrument, o_part[idx], o_handle[idx]);
  endfunction

  // start a message on an idle context
  function automatic bit try_start(core_msg_t m_in, output core_msg_t m);
    int ctx = -1;
    int idx;
    m = m_in;
    if (instr_busy[m.instrument]) return 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (!ctx_busy[c]) begin
        ctx = c;
        break;
      end
    end
    if (ctx < 0) return 1'b0;
    m.seq = next_seq;
    if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_INSTR_PHASE) begin
      // pre-trade hands the core the phase before the change and the reference
      m.pos = pos_t'(phase[m.instrument]);
      if (m.cidx == '0) m.cidx = pos_t'(MID - 8 + $urandom_range(0, 16));
      m.call_price = price_t'(ladder_base[m.instrument] + longint'(m.cidx));
      phase[m.instrument] = m.phase;
    end else begin
      m.phase = phase[m.instrument];
    end
    // reference price and base index of the admin commands that set the last price
    if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_INSTR_ENABLE) begin
      m.cidx  = pos_t'(base_index[m.instrument]);
      m.call_price = price_t'(ladder_base[m.instrument] + longint'(m.pos));
    end else if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_INSTR_TICK) begin
      m.pos   = pos_t'(MID);
      m.call_price = price_t'(ladder_base[m.instrument] + MID);
    end else if (m.kind == KIND_ADMIN && m.admin_op == ADMIN_INSTR_REF) begin
      longint moved = (m.ref_shift == {1'b1, {POS_W{1'b0}}}) ? 1000
          : longint'($signed(m.ref_shift)) * WORD_TICKS;
      m.cidx  = pos_t'(base_index[m.instrument]);
      m.price = price_t'(ladder_base[m.instrument] + moved + longint'(m.pos));
      m.call_price = m.price;
    end
    if (m.msg_type == MSG_NEW) begin
      idx = allocate_index();
      if (idx < 0) return 1'b0;
      m.handle = make_handle(ORDER_W, handle_t'(idx), m.seq[31:0]);
    end
    next_seq++;
    if (m.kind == KIND_ADMIN && m.reason == RSN_NONE && (m.admin_op inside {ADMIN_INSTR_REF,
        ADMIN_INSTR_TICK, ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE})) begin
      instr_hash[m.instrument] ^= m.hash_delta;
    end
    if (trace) begin
      $display("trace cycle %0d seq %0d instr %0d kind %0d type %0d admin %0d ord %0d side %0d part %0d h %h pos %0d trigger %0d qty %0d phase %0d",
               cycle, m.seq, m.instrument, m.kind, m.msg_type, m.admin_op, m.ord_type, m.side,
               m.participant, m.handle, m.pos, m.trigger_pos, m.qty, m.phase);
    end
    model_process(m);
    ctx_busy[ctx] = 1'b1;
    ctx_gone[ctx] = model_gone;
    ctx_kind[ctx] = model_kind;
    ctx_steps[ctx] = 0;
    ctx_instr[ctx] = m.instrument;
    ctx_seq[ctx] = m.seq;
    instr_busy[m.instrument] = 1'b1;
    start_valid = 1'b1;
    start_ctx = CTX_W'(ctx);
    start_msg = m;
    last_start_cycle = cycle;
    return 1'b1;
  endfunction

  function automatic bit report_equal(report_t a, report_t b);
    return a == b;
  endfunction

  // consume the outputs of one enabled cycle
  function automatic void check_outputs();
    for (int k = 0; k < 2; k++) begin
      if (rpt_valid[k]) begin
        report_t r = rpt[k];
        reports_checked++;
        reason_seen[r.reason]++;
        if (measure_fills && r.rpt_type == RPT_FILL && r.aggressor) begin
          if (last_agg_fill[r.instrument] >= 0 && cycle - last_agg_fill[r.instrument] > max_agg_gap) begin
            max_agg_gap = cycle - last_agg_fill[r.instrument];
          end
          if (last_agg_fill[r.instrument] < 0) first_agg_fill[r.instrument] = cycle;
          last_agg_fill[r.instrument] = cycle;
        end
        if (exp_rpt[r.instrument].size() == 0) begin
          $display("ERROR cycle %0d unexpected report type %0d reason %0d instr %0d seq %0d",
                   cycle, r.rpt_type, r.reason, r.instrument, r.seq);
          errors++;
        end else begin
          report_t e = exp_rpt[r.instrument].pop_front();
          if (!report_equal(r, e)) begin
            $display("ERROR cycle %0d report mismatch instr %0d seq %0d", cycle, r.instrument,
                     r.seq);
            $display(
                "  got  type %0d rsn %0d side %0d ag %0d kept %0d done %0d part %0d h %h ev %0d px %0d q %0d lv %0d clord %h late %0d port %0d",
                r.rpt_type, r.reason, r.side, r.aggressor, r.priority_kept, r.done, r.participant,
                r.handle, r.event_index, r.price, r.qty, r.leaves, r.clord_id, r.late, r.port);
            $display(
                "  want type %0d rsn %0d side %0d ag %0d kept %0d done %0d part %0d h %h ev %0d px %0d q %0d lv %0d clord %h late %0d port %0d",
                e.rpt_type, e.reason, e.side, e.aggressor, e.priority_kept, e.done, e.participant,
                e.handle, e.event_index, e.price, e.qty, e.leaves, e.clord_id, e.late, e.port);
            errors++;
          end
        end
      end
    end
    if (md_valid) begin
      md_checked++;
      if (md.md_type inside {MD_SNAPSHOT_LEVEL, MD_SNAPSHOT_LEVEL_WIDE}) snapshot_levels++;
      if ((md.md_type == MD_TRADE || md.md_type == MD_AUCTION) ? md.qty_e != 0
          : md.md_type inside {MD_LEVEL_CHANGE_WIDE, MD_SNAPSHOT_LEVEL_WIDE}) begin
        wide_md[md.md_type]++;
      end
      // one uncross at a time, in the directed part: others wait for the auction walk
      if (md.md_type == MD_AUCTION && auction_measure) begin
        int spent = cycle - auction_start_cycle[md.instrument];
        if (auction_levels[md.instrument] > auction_deepest_levels) begin
          auction_deepest_levels = auction_levels[md.instrument];
          auction_deepest_cycles = spent;
        end
        if (spent - 2 * auction_levels[md.instrument] > auction_worst_excess) begin
          auction_worst_excess = spent - 2 * auction_levels[md.instrument];
          auction_worst_levels = auction_levels[md.instrument];
          auction_worst_cycles = spent;
        end
      end
      if (exp_md[md.instrument].size() == 0) begin
        $display("ERROR cycle %0d unexpected md type %0d instr %0d seq %0d side %0d px %0d a %0d b %0d",
                 cycle, md.md_type, md.instrument, md.seq, md.side, md.price, md.qty_a, md.qty_b);
        errors++;
      end else begin
        md_event_t e = exp_md[md.instrument].pop_front();
        if (md != e) begin
          $display("ERROR cycle %0d md mismatch instr %0d seq %0d", cycle, md.instrument, md.seq);
          $display("  got  type %0d side %0d px %0d a %0d b %0d c %0d d %0d e %0d f %0d", md.md_type,
                   md.side, md.price, md.qty_a, md.qty_b, md.qty_c, md.qty_d, md.qty_e, md.qty_f);
          $display("  want type %0d side %0d px %0d a %0d b %0d c %0d d %0d e %0d f %0d", e.md_type,
                   e.side, e.price, e.qty_a, e.qty_b, e.qty_c, e.qty_d, e.qty_e, e.qty_f);
          errors++;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (unlink_valid[k]) begin
        int idx = int'(unlink_index[k]);
        unlinks_checked++;
        if (exp_unlink[idx] <= 0) begin
          $display("ERROR cycle %0d unexpected unlink of %0d", cycle, idx);
          errors++;
        end else begin
          exp_unlink[idx]--;
          index_used[idx] = 1'b0;
        end
      end
    end
    if (hash_valid) begin
      hash_upd_t u = hash_upd;
      hash_updates++;
      if (u.direct) begin
        dut_hash[u.instrument] ^= u.delta;
      end else begin
        if (u.old_valid) dut_hash[u.instrument] ^= crc64(u.old_image, u.old_stop);
        if (u.new_valid) dut_hash[u.instrument] ^= crc64(u.new_image, u.new_stop);
      end
      dut_hash[u.instrument] ^= last_price_term(u.last_change);
    end
    if (fill) begin
      fills_dut++;
      if (measure_fills) begin
        if (last_fill_cycle < 0) first_fill_cycle = cycle;
        fill_span = cycle - first_fill_cycle;
        if (last_fill_cycle >= 0) begin
          fill_gaps++;
          if (cycle - last_fill_cycle > max_fill_gap) max_fill_gap = cycle - last_fill_cycle;
        end
        last_fill_cycle = cycle;
      end
    end
    if (done_valid) begin
      if (!ctx_busy[done_ctx]) begin
        $display("ERROR cycle %0d done from idle context %0d", cycle, done_ctx);
        errors++;
      end
      if (done_gone != ctx_gone[done_ctx]) begin
        $display("ERROR cycle %0d context %0d done gone %0d, expected %0d", cycle, done_ctx,
                 done_gone, ctx_gone[done_ctx]);
        errors++;
      end
      kind_steps[ctx_kind[done_ctx]] += ctx_steps[done_ctx];
      kind_count[ctx_kind[done_ctx]]++;
      if (ctx_steps[done_ctx] > kind_max[ctx_kind[done_ctx]]) begin
        kind_max[ctx_kind[done_ctx]] = ctx_steps[done_ctx];
      end
      steps_of_seq[ctx_seq[done_ctx]] = ctx_steps[done_ctx];
      ctx_busy[done_ctx] = 1'b0;
      instr_busy[ctx_instr[done_ctx]] = 1'b0;
    end else if (done_gone) begin
      $display("ERROR cycle %0d done gone without done", cycle);
      errors++;
    end
  endfunction

  // one clock: outputs, enable, starts
  // a reset loses the book, and the model starts again with it
  function automatic void model_reset();
    for (int i = 0; i < NUM_ORDERS; i++) begin
      o_live[i] = 1'b0;
      o_stop[i] = 1'b0;
      index_used[i] = 1'b0;
    end
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      for (int sd = 0; sd < 2; sd++) begin
        for (int c = 0; c < LADDER_TICKS; c++) begin
          book[i][sd][c].delete();
          stop_book[i][sd][c].delete();
        end
      end
      last_price[i] = '0;
      last_cidx[i] = 0;
      base_index[i]  = 0;
      ladder_base[i] = 0;
      instr_busy[i]  = 1'b0;
      dut_hash[i]    = '0;
      instr_hash[i]  = '0;
    end
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < BUCKETS; b++) begin
        for (int w = 0; w < 4; w++) way_valid[r][b][w] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CONTEXTS; c++) ctx_busy[c] = 1'b0;
    live_count = 0;
  endfunction

  task automatic tick();
    core_msg_t m;
    @(negedge clk);
    start_valid = 1'b0;
    if (reset_req) begin
      rst_n   = 1'b0;
      core_en = 1'b1;
      model_reset();
      clear_run = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      while (!init_done) @(negedge clk);
      reset_req = 1'b0;
    end
    core_en = ($urandom_range(0, 99) < en_percent);
    if (core_en) begin
      check_outputs();
      if (start_req) begin
        if (try_start(start_req_msg, m)) begin
          started_msg = m;
          start_req   = 1'b0;
        end
      end else if (random_left > 0 && $urandom_range(0, 3) != 0) begin
        int instrument = $urandom_range(0, NUM_INSTRUMENTS - 1);
        if (!instr_busy[instrument]) begin
          if (try_start(random_msg(instrument), m)) random_left--;
        end
      end
    end
    if (u_dut.issue) ctx_steps[u_dut.grant_index]++;
    check_clear_share();
    @(posedge clk);
    cycle++;
    if (u_dut.hold) hold_cycles++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // a clearing walk goes ahead of the round robin until it has two steps in a row, and then
  // yields one step to another ready context
  function automatic void check_clear_share();
    bit walk[NUM_CONTEXTS];
    bit clear_ready;
    bit other_ready;
    bit granted;
    if (!(u_dut.issue && !u_dut.auction_req)) return;
    clear_ready = 1'b0;
    other_ready = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      walk[c] = ctx_busy[c] && (u_dut.contexts[c].step == lme_match_pkg::STEP_WALK) && (u_dut.contexts[c].msg.kind == KIND_ADMIN)
          && (u_dut.contexts[c].msg.admin_op == ADMIN_INSTR_CANCEL);
      if (u_dut.ready[c] && walk[c]) clear_ready = 1'b1;
      if (u_dut.ready[c] && !walk[c]) other_ready = 1'b1;
    end
    granted = walk[u_dut.grant_index];
    if (clear_run == 2 && other_ready && clear_ready && granted) begin
      $display("ERROR cycle %0d: a clearing walk took a third step while another context was ready", cycle);
      errors++;
    end
    if (clear_run < 2 && clear_ready && !granted) begin
      $display("ERROR cycle %0d: another context went ahead of a clearing walk after %0d steps", cycle,
               clear_run);
      errors++;
    end
    if (clear_run == 2 && other_ready && clear_ready) begin
      clear_run = 0;
      clear_yields++;
    end else if (granted && clear_run < 2) begin
      clear_run++;
    end
    if (clear_watch && granted) clear_steps++;
    if (clear_watch && !granted && clear_ready) clear_other_steps++;
  endfunction

  always @(posedge clk) if (clear_watch) clear_cycles++;

  // the driver is the only caller of tick, so the simulator builds one copy of it
  initial begin
    wait (driver_go);
    forever tick();
  end

  task automatic send(core_msg_t m, output core_msg_t started);
    start_req = 1'b1;
    start_req_msg = m;
    while (start_req) @(posedge clk);
    started = started_msg;
  endtask

  task automatic send_only(core_msg_t m);
    core_msg_t unused;
    send(m, unused);
  endtask

  task automatic wait_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = start_req || random_left > 0;
      for (int c = 0; c < NUM_CONTEXTS; c++) busy |= ctx_busy[c];
    end while (busy);
    repeat (4) @(posedge clk);
    check_hash();
  endtask

  // directed cases
  task automatic case_basic();
    core_msg_t a, b, c, d;
    send(make_new(0, 1, SIDE_BUY, 250, 10), a);
    send(make_new(0, 2, SIDE_BUY, 250, 7), b);
    send(make_new(0, 3, SIDE_BUY, 249, 5), c);
    send(make_new(0, 4, SIDE_SELL, 260, 8), d);
    send_only(make_cancel(0, 2, b.handle));
    send_only(make_cancel(0, 2, b.handle));
    send_only(make_replace(0, 1, a.handle, 250, 6));
    send_only(make_replace(0, 3, c.handle, 251, 9));
    send_only(make_replace(0, 4, d.handle, 262, 3));
    send_only(make_new(0, 5, SIDE_SELL, 249, 30));
    send_only(make_cancel(0, 4, d.handle));
    wait_idle();
  endtask

  // walker cancels: a live order, the same order again, a wrong participant, a stale handle
  task automatic case_walker();
    core_msg_t a, b, c;
    send(make_new(3, 1, SIDE_BUY, 240, 10), a);
    send(make_new(3, 2, SIDE_BUY, 240, 6), b);
    send(make_new(3, 2, SIDE_SELL, 280, 4), c);
    send_only(make_walker_cancel(3, 1, a.handle));
    send_only(make_walker_cancel(3, 1, a.handle));
    send_only(make_walker_cancel(3, 1, b.handle));
    send_only(make_walker_cancel(2, 2, b.handle));
    send_only(make_walker_cancel(3, 2, b.handle ^ (1 << ORDER_W)));
    send_only(make_walker_cancel(3, 2, b.handle));
    send_only(make_walker_cancel(3, 2, c.handle));
    send_only(make_cancel(3, 2, c.handle));
    wait_idle();
  endtask

  task automatic case_fok_exact();
    send_only(make_new(1, 1, SIDE_SELL, 260, 10));
    send_only(make_new(1, 2, SIDE_SELL, 261, 5));
    send_only(make_new(1, 3, SIDE_SELL, 261, 2));
    send_only(make_new(1, 1, SIDE_SELL, 263, 5));
    send_only(make_new(1, 4, SIDE_BUY, 263, 23, TIF_FOK));
    send_only(make_new(1, 4, SIDE_BUY, 263, 22, TIF_FOK));
    send_only(make_new(1, 1, SIDE_SELL, 264, 4));
    send_only(make_new(1, 2, SIDE_SELL, 265, 4, TIF_DAY, ORD_LIMIT, 3));
    send_only(make_new(1, 1, SIDE_SELL, 266, 4));
    send_only(make_new(1, 5, SIDE_BUY, 266, 5, TIF_FOK, ORD_LIMIT, 3, STP_CANCEL_NEWEST));
    send_only(make_new(1, 5, SIDE_BUY, 266, 8, TIF_FOK, ORD_LIMIT, 3, STP_CANCEL_OLDEST));
    wait_idle();
  endtask

  task automatic case_replace_cross();
    core_msg_t a;
    send(make_new(2, 1, SIDE_BUY, 250, 100), a);
    send_only(make_new(2, 2, SIDE_SELL, 255, 10));
    send_only(make_new(2, 3, SIDE_SELL, 256, 10));
    send_only(make_replace(2, 1, a.handle, 256, 100));
    send_only(make_replace(2, 1, a.handle, 257, 15));
    send_only(make_replace(2, 1, a.handle, 257, 20));
    send_only(make_cancel(2, 1, a.handle));
    wait_idle();
  endtask

  task automatic case_cancel_after_fill();
    core_msg_t a, b;
    send(make_new(3, 1, SIDE_SELL, 270, 10), a);
    send(make_new(3, 1, SIDE_SELL, 270, 10), b);
    send_only(make_new(3, 2, SIDE_BUY, 270, 14));
    send_only(make_cancel(3, 1, a.handle));
    send_only(make_cancel(3, 1, b.handle));
    wait_idle();
  endtask

  task automatic case_no_rest();
    core_msg_t a;
    send_only(make_new(0, 1, SIDE_BUY, 200, 5, TIF_IOC));
    send_only(make_new(0, 1, SIDE_BUY, 200, 5, TIF_FOK));
    send_only(make_new(0, 1, SIDE_BUY, 0, 5, TIF_IOC, ORD_MARKET));
    send_only(make_new(0, 1, SIDE_SELL, 0, 5, TIF_FOK, ORD_MARKET));
    send(make_new(0, 2, SIDE_SELL, 300, 5, TIF_DAY, ORD_LIMIT, 7), a);
    send_only(make_new(0, 3, SIDE_BUY, 300, 5));
    send_only(make_new(0, 2, SIDE_SELL, 301, 5, TIF_DAY, ORD_LIMIT, 7));
    send_only(make_new(0, 3, SIDE_BUY, 0, 9, TIF_IOC, ORD_MARKET, 7, STP_CANCEL_NEWEST, 3));
    send_only(make_new(0, 3, SIDE_BUY, 305, 9, TIF_IOC, ORD_LIMIT, 7, STP_CANCEL_BOTH));
    send_only(make_new(0, 2, SIDE_SELL, 302, 5));
    send_only(make_new(0, 3, SIDE_BUY, 0, 9, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST, 0));
    send_only(make_new(0, 2, SIDE_SELL, 303, 5));
    send_only(make_new(0, 3, SIDE_BUY, 303, 2, TIF_IOC));
    send_only(make_new(0, 3, SIDE_BUY, 303, 9, TIF_IOC));
    wait_idle();
  endtask

  // market orders whose protection limit is clipped at either end of the ladder, or spans it
  task automatic case_market_edges();
    send_only(make_new(3, 1, SIDE_BUY, 1, 4));
    send_only(make_new(3, 1, SIDE_BUY, 2, 5));
    send_only(make_new(3, 2, SIDE_SELL, 0, 3, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST, 10));
    send_only(make_new(3, 2, SIDE_SELL, 0, 5, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST, 0));
    send_only(make_new(3, 3, SIDE_SELL, LADDER_TICKS - 3, 5));
    send_only(make_new(3, 3, SIDE_SELL, LADDER_TICKS - 1, 5));
    send_only(make_new(3, 4, SIDE_BUY, 0, 3, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST, 10));
    send_only(make_new(3, 4, SIDE_BUY, 0, 6, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST,
                       LADDER_TICKS + 5));
    send_only(make_new(3, 2, SIDE_SELL, 0, 9, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST,
                       LADDER_TICKS + 5));
    wait_idle();
  endtask

  // levels are placed until some candidate pair of instrument 1 is full, with buys of
  // instrument 1 kept below the target range and every book uncrossed
  task automatic case_buckets_full();
    int target;
    int placed;
    int full_seen;
    int instrument;
    int side;
    int pos;
    target = -1;
    placed = 0;
    for (int k = 0; k < 8 * LADDER_TICKS && target < 0; k++) begin
      instrument = $urandom_range(0, NUM_INSTRUMENTS - 1);
      side = $urandom_range(0, 1);
      pos = (side == SIDE_BUY) ? $urandom_range(1, MID - 1) :
          $urandom_range(MID + 1, LADDER_TICKS - 2);
      if (instrument == 1 && side == SIDE_BUY && pos >= 150) continue;
      if (book[instrument][side][pos].size() != 0 || buckets_full(instrument, side, pos)) continue;
      send_only(make_new(instrument, 1, side_e'(side), pos, 3));
      placed++;
      for (int p = 160; p < 240 && target < 0; p++) begin
        if (buckets_full(1, SIDE_BUY, p) && best_pos(1, SIDE_SELL) > p) target = p;
      end
    end
    $display("buckets_full: %0d levels placed, target buy position %0d", placed, target);
    if (target < 0) begin
      $display("ERROR buckets_full: no candidate pair filled");
      errors++;
      return;
    end
    full_seen = 0;
    send_only(make_new(1, 2, SIDE_BUY, target, 4));
    wait_idle();
    // a remainder after a fill that finds no level record
    if (!buckets_full(1, SIDE_SELL, target)) begin
      send_only(make_new(1, 3, SIDE_SELL, target, 2));
      send_only(make_new(1, 2, SIDE_BUY, target, 6));
    end
    wait_idle();
    $display("buckets_full: target still full %0d", buckets_full(1, SIDE_BUY, target));
  endtask

  // icebergs: both passes, a refresh that ends the aggressor, a partial hidden pass
  task automatic case_iceberg_passes();
    send_only(make_iceberg(0, 1, SIDE_SELL, 300, 10, 3));
    send_only(make_new(0, 2, SIDE_SELL, 300, 4));
    send_only(make_iceberg(0, 3, SIDE_SELL, 300, 9, 2));
    send_only(make_new(0, 4, SIDE_SELL, 301, 5));
    send_only(make_new(0, 5, SIDE_BUY, 301, 30, TIF_IOC));
    send_only(make_iceberg(0, 1, SIDE_SELL, 310, 12, 4));
    send_only(make_new(0, 2, SIDE_SELL, 310, 3));
    send_only(make_new(0, 5, SIDE_BUY, 310, 4, TIF_IOC));
    send_only(make_new(0, 5, SIDE_BUY, 310, 3, TIF_IOC));
    send_only(make_new(0, 5, SIDE_BUY, 310, 6, TIF_IOC));
    send_only(make_new(0, 6, SIDE_BUY, 312, 3));
    // a lone iceberg of 1,000,000 with D = 1 against a buy of 1,000,000: two fills
    send_only(make_iceberg(1, 1, SIDE_SELL, 320, 1000000, 1));
    send_only(make_new(1, 2, SIDE_BUY, 320, 1000000));
    // an iceberg that crosses trades its whole quantity and rests with min(D, remaining)
    send_only(make_new(1, 3, SIDE_SELL, 330, 5));
    send_only(make_iceberg(1, 4, SIDE_BUY, 330, 20, 3));
    send_only(make_new(1, 5, SIDE_SELL, 329, 4));
    wait_idle();
  endtask

  // FOK exactly shown plus hidden, and the own-group rule of design review row L2
  task automatic case_iceberg_fok();
    core_msg_t own;
    send_only(make_iceberg(2, 1, SIDE_SELL, 330, 20, 5));
    send_only(make_new(2, 2, SIDE_SELL, 331, 3));
    send_only(make_iceberg(2, 3, SIDE_SELL, 331, 12, 4));
    send_only(make_new(2, 4, SIDE_BUY, 331, 36, TIF_FOK));
    send_only(make_new(2, 4, SIDE_BUY, 331, 35, TIF_FOK));
    send_only(make_iceberg(2, 1, SIDE_SELL, 340, 10, 2));
    send(make_new(2, 6, SIDE_SELL, 340, 5, TIF_DAY, ORD_LIMIT, 9), own);
    send_only(make_new(2, 7, SIDE_BUY, 340, 6, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    send_only(make_new(2, 7, SIDE_BUY, 340, 6, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_BOTH));
    send_only(make_new(2, 7, SIDE_BUY, 340, 3, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_BOTH));
    send_only(make_new(2, 7, SIDE_BUY, 340, 2, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    send_only(make_new(2, 7, SIDE_BUY, 340, 9, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_OLDEST));
    send_only(make_new(2, 7, SIDE_BUY, 340, 8, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_OLDEST));
    // hidden quantity at a level before the own-group order counts whole
    send_only(make_iceberg(2, 1, SIDE_SELL, 350, 10, 2));
    send(make_new(2, 6, SIDE_SELL, 351, 5, TIF_DAY, ORD_LIMIT, 9), own);
    send_only(make_new(2, 7, SIDE_BUY, 351, 11, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    send_only(make_new(2, 7, SIDE_BUY, 351, 10, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    send_only(make_cancel(2, 6, own.handle));
    // counts past 32 bits, held at all ones, with and without a group
    send_only(make_iceberg(2, 1, SIDE_SELL, 360, 32'd3_000_000_000, 32'd1_000_000_000));
    send_only(make_new(2, 2, SIDE_SELL, 360, 32'd3_000_000_000));
    send_only(make_new(2, 7, SIDE_BUY, 360, 32'd4_000_000_000, TIF_FOK, ORD_LIMIT, 9,
                       STP_CANCEL_NEWEST));
    send_only(make_iceberg(2, 1, SIDE_SELL, 361, 32'd3_000_000_000, 32'd1_000_000_000));
    send_only(make_new(2, 2, SIDE_SELL, 361, 32'd3_000_000_000));
    send_only(make_new(2, 7, SIDE_BUY, 361, 32'd4_000_000_000, TIF_FOK));
    send_only(make_new(2, 7, SIDE_BUY, 361, 32'd4_000_000_000, TIF_IOC));
    // a group's count over a level of two other orders, one short of the totals, then exact
    send_only(make_iceberg(2, 1, SIDE_BUY, 250, 10, 2));
    send_only(make_new(2, 2, SIDE_BUY, 250, 3));
    send_only(make_new(2, 7, SIDE_SELL, 250, 14, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    send_only(make_new(2, 7, SIDE_SELL, 250, 13, TIF_FOK, ORD_LIMIT, 9, STP_CANCEL_NEWEST));
    wait_idle();
  endtask

  // replaces that keep and lose priority, and a replace that crosses
  task automatic case_iceberg_replace();
    core_msg_t x;
    send(make_iceberg(3, 1, SIDE_BUY, 200, 20, 8), x);
    send_only(make_new(3, 2, SIDE_BUY, 200, 5));
    send_only(make_new(3, 3, SIDE_SELL, 200, 8, TIF_IOC));
    send_only(make_new(3, 3, SIDE_SELL, 200, 7, TIF_IOC));
    send_only(make_replace_display(3, 1, x.handle, 200, 18, 8));
    send_only(make_replace_display(3, 1, x.handle, 200, 14, 8));
    send_only(make_new(3, 4, SIDE_BUY, 200, 3));
    send_only(make_replace_display(3, 1, x.handle, 200, 13, 2));
    send_only(make_new(3, 3, SIDE_SELL, 200, 4, TIF_IOC));
    send_only(make_replace_display(3, 1, x.handle, 200, 12, 0));
    send_only(make_replace_display(3, 1, x.handle, 200, 30, 4));
    send_only(make_replace_display(3, 1, x.handle, 200, 10, 4));
    send_only(make_new(3, 5, SIDE_SELL, 205, 6));
    send_only(make_replace_display(3, 1, x.handle, 205, 40, 4));
    send_only(make_new(3, 3, SIDE_SELL, 205, 6, TIF_IOC));
    wait_idle();
  endtask

  // cancels of every kind take the whole remaining quantity, and market data the shown sums
  task automatic case_iceberg_cancels();
    core_msg_t a, b;
    send(make_iceberg(1, 1, SIDE_BUY, 150, 30, 5), a);
    send(make_iceberg(1, 2, SIDE_BUY, 150, 20, 3), b);
    send_only(make_iceberg(1, 3, SIDE_SELL, 400, 25, 5));
    send_only(make_new(1, 4, SIDE_SELL, 400, 7));
    send_only(make_admin(1, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_cancel(1, 1, a.handle));
    send_only(make_walker_cancel(1, 2, b.handle));
    send_only(make_admin(1, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    for (int k = 0; k < 4; k++) begin
      send_only(make_iceberg(1, 1 + k, SIDE_BUY, 140 + k % 2, 15 + k, 2 + k));
      send_only(make_iceberg(1, 1 + k, SIDE_SELL, 420 - k % 2, 12 + k, 3));
    end
    send_only(make_ref(1, -1000));
    for (int k = 0; k < 4; k++) begin
      send_only(make_iceberg(1, 1 + k, SIDE_BUY, MID - 70 + k, 15 + k, 2 + k));
      send_only(make_iceberg(1, 1 + k, SIDE_SELL, MID + 70 - k, 12 + k, 3));
    end
    send_only(make_ref(1, 1));
    send_only(make_admin(1, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(1, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    // self-trade: the resting iceberg cancelled whole, or left whole
    send_only(make_iceberg(1, 1, SIDE_SELL, 300, 20, 4, 5));
    send_only(make_new(1, 2, SIDE_SELL, 300, 3));
    send_only(make_new(1, 3, SIDE_BUY, 300, 2, TIF_IOC, ORD_LIMIT, 5, STP_CANCEL_NEWEST));
    send_only(make_new(1, 3, SIDE_BUY, 300, 6, TIF_IOC, ORD_LIMIT, 5, STP_CANCEL_OLDEST));
    wait_idle();
  endtask

  // a level whose total has passed 32 bits while its shown aggregate has not: a shown pass
  // covered by the aggressor, one divided, and the hidden pass after each
  task automatic case_iceberg_wide();
    send_only(make_iceberg(0, 1, SIDE_SELL, 200, 32'd3_000_000_000, 5));
    send_only(make_iceberg(0, 2, SIDE_SELL, 200, 32'd3_000_000_000, 5));
    send_only(make_new(0, 3, SIDE_BUY, 200, 30, TIF_IOC));
    send_only(make_new(0, 3, SIDE_BUY, 200, 7, TIF_IOC));
    send_only(make_new(0, 3, SIDE_BUY, 200, 12, TIF_IOC));
    send_only(make_iceberg(0, 4, SIDE_SELL, 201, 20, 4));
    send_only(make_new(0, 3, SIDE_BUY, 201, 32'd3_000_000_000, TIF_IOC));
    wait_idle();
  endtask

  // levels whose total and shown aggregate pass 32 bits: joins, a snapshot, partial fills, a
  // cancel, a replace in place, FOK orders counted across them, with and without a self-trade
  // group, then an instrument mass cancel through them
  task automatic case_level_wide();
    core_msg_t first;
    core_msg_t second;
    core_msg_t third;
    send(make_new(0, 1, SIDE_SELL, 200, 32'd4_000_000_000), first);
    send(make_new(0, 2, SIDE_SELL, 200, 32'd4_000_000_000), second);
    send(make_new(0, 3, SIDE_SELL, 200, 32'd3_000_000_000), third);
    send_only(make_new(0, 4, SIDE_SELL, 201, 32'd2_000_000_000));
    send_only(make_iceberg(0, 5, SIDE_SELL, 200, 32'd4_000_000_000, 7));
    send_only(make_new(1, 1, SIDE_BUY, 100, 32'd3_000_000_000));
    send_only(make_new(1, 2, SIDE_BUY, 100, 32'd3_000_000_000));
    send_only(make_new(1, 3, SIDE_BUY, 99, 32'd4_294_967_295));
    send_only(make_admin(0, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_admin(1, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_new(0, 6, SIDE_BUY, 200, 1000, TIF_IOC));
    send_only(make_cancel(0, 3, third.handle));
    send_only(make_replace(0, 2, second.handle, 200, 32'd3_500_000_000));
    send_only(make_new(0, 7, SIDE_SELL, 200, 32'd3_000_000_000));
    send_only(make_new(0, 6, SIDE_BUY, 201, 32'hFFFF_FFFF, TIF_FOK));
    send_only(make_new(0, 6, SIDE_BUY, 201, 32'hFFFF_FFFF, TIF_FOK));
    send_only(make_new(1, 4, SIDE_SELL, 99, 32'hFFFF_FFFF, TIF_FOK));
    send_only(make_new(1, 4, SIDE_SELL, 100, 20, TIF_IOC));
    // a same-group order ahead of most of a wide level
    send_only(make_new(2, 1, SIDE_SELL, 300, 32'd3_000_000_000));
    send_only(make_new(2, 2, SIDE_SELL, 300, 32'd2_000_000_000, TIF_DAY, ORD_LIMIT, 9));
    send_only(make_new(2, 3, SIDE_SELL, 300, 32'd4_000_000_000));
    send_only(make_new(2, 4, SIDE_BUY, 300, 32'd4_000_000_000, TIF_FOK, ORD_LIMIT, 9,
                       STP_CANCEL_NEWEST));
    send_only(make_new(2, 4, SIDE_BUY, 300, 32'hFFFF_FFFF, TIF_FOK, ORD_LIMIT, 9,
                       STP_CANCEL_OLDEST));
    send_only(make_admin(0, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_admin(0, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    send_only(make_admin(1, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    wait_idle();
    $display("records past 32 bits: %0d level changes, %0d snapshot levels, %0d trades",
             wide_md[MD_LEVEL_CHANGE_WIDE], wide_md[MD_SNAPSHOT_LEVEL_WIDE], wide_md[MD_TRADE]);
    foreach (wide_md[k]) begin
      if (k inside {MD_LEVEL_CHANGE_WIDE, MD_SNAPSHOT_LEVEL_WIDE, MD_TRADE} && wide_md[k] == 0) begin
        $display("ERROR no md record of type %0d with a level past 32 bits", k);
        errors++;
      end
    end
  endtask

  // an uncross of call books whose levels and volume pass 32 bits
  task automatic case_level_wide_auction();
    send_only(make_admin(3, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(3, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    for (int k = 0; k < 3; k++) begin
      send_only(make_new(3, 1 + k, SIDE_BUY, MID + 4, 32'd4_000_000_000));
      send_only(make_new(3, 4 + k, SIDE_SELL, MID - 2 + k, 32'd3_500_000_000));
    end
    send_only(make_new(3, 7, SIDE_SELL, MID + 4, 32'd4_100_000_000));
    send_only(make_new(3, 8, SIDE_BUY, MID - 3, 32'd4_200_000_000));
    send_only(make_admin(3, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    send_only(make_admin(3, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    wait_idle();
    if (wide_md[MD_AUCTION] == 0) begin
      $display("ERROR no auction record with a volume past 32 bits");
      errors++;
    end
  endtask

  // fill spacing of the next aggressor, with the enable always up
  task automatic start_fill_measure();
    measure_fills = 1'b1;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) last_agg_fill[i] = -1;
    max_agg_gap = 0;
    hold_cycles = 0;
    last_fill_cycle = -1;
    max_fill_gap = 0;
    fill_gaps = 0;
    en_percent = 100;
  endtask

  // one aggressor of the pro-rata iceberg cases, with its fills counted and spaced
  task automatic prorata_iceberg_sweep(string label, int instrument, side_e side, int pos, int qty,
                                       int expected, bit spaced, int stp = 0,
                                       stp_mode_e mode = STP_CANCEL_NEWEST);
    wait_idle();
    start_fill_measure();
    send_only(make_new(instrument, 9, side, pos, qty, TIF_IOC, ORD_LIMIT, stp, mode));
    wait_idle();
    measure_fills = 1'b0;
    $display("pro-rata iceberg, %s: %0d fills over %0d cycles, largest gap %0d", label,
             fill_gaps + 1, fill_span, max_fill_gap);
    if (expected > 0 && fill_gaps + 1 != expected) begin
      $display("ERROR pro-rata iceberg, %s: %0d fills, expected %0d", label, fill_gaps + 1,
               expected);
      errors++;
    end
    if (spaced && fill_span > 2 * fill_gaps) begin
      $display("ERROR pro-rata iceberg, %s: %.2f cycles a fill beyond the first, target 2", label,
               real'(fill_span) / fill_gaps);
      errors++;
    end
  endtask

  // an iceberg's place and quantities after a sweep, and its level's shown aggregate
  task automatic check_iceberg_rest(string label, handle_t handle, qty_t leaves, qty_t shown,
                                    qty_t level);
    int   idx = int'(handle[ORDER_W-1:0]);
    int   i = o_instr[idx];
    int   s = o_side[idx];
    int   c = o_pos[idx];
    bit   at_tail = book[i][s][c].size() != 0 && book[i][s][c][$] == idx;
    level_qty_t level_now = level_shown(i, s, c);
    if (!o_live[idx] || o_leaves[idx] != leaves || o_shown[idx] != shown || !at_tail
        || level_now != level) begin
      $display(
          "ERROR pro-rata iceberg, %s: leaves %0d shown %0d tail %0b level %0d, expected %0d, %0d, 1, %0d",
          label, o_leaves[idx], o_shown[idx], at_tail, level_now, leaves, shown, level);
      errors++;
    end
  endtask

  // the pro-rata build with icebergs, the model deciding every fill
  task automatic case_prorata_iceberg();
    core_msg_t short_top;
    core_msg_t short_share;
    // 8 icebergs of shown 5 and total 50, the first the level's top order: a buy of 37 is
    // divided, the top order and four more refresh to the tail, and the top bit goes
    for (int k = 0; k < 8; k++) send_only(make_iceberg(0, 1 + k % 4, SIDE_SELL, 200, 50, 5));
    prorata_iceberg_sweep("divided, top order refreshed", 0, SIDE_BUY, 200, 37, 8, 1'b0);
    prorata_iceberg_sweep("divided again, no top order", 0, SIDE_BUY, 200, 11, 0, 1'b0);
    prorata_iceberg_sweep("divided again", 0, SIDE_BUY, 200, 3, 0, 1'b0);
    // the same level against 60: the shown pass taken whole, then one hidden-pass fill
    for (int k = 0; k < 8; k++) send_only(make_iceberg(1, 1 + k % 4, SIDE_SELL, 200, 50, 5));
    prorata_iceberg_sweep("shown pass whole and hidden pass, 60", 1, SIDE_BUY, 200, 60, 9, 1'b1);
    // and against more than its total: both passes empty it
    for (int k = 0; k < 8; k++) send_only(make_iceberg(2, 1 + k % 4, SIDE_SELL, 200, 50, 5));
    prorata_iceberg_sweep("both passes, 500", 2, SIDE_BUY, 200, 500, 16, 1'b1);
    // the top order refreshes in a shown pass taken whole; the next level divided has no top
    send_only(make_iceberg(3, 1, SIDE_SELL, 200, 100, 5));
    send_only(make_new(3, 2, SIDE_SELL, 200, 20));
    send_only(make_new(3, 3, SIDE_SELL, 200, 20));
    prorata_iceberg_sweep("whole with the top order refreshed", 3, SIDE_BUY, 200, 50, 4, 1'b1);
    send_only(make_new(3, 2, SIDE_SELL, 200, 30));
    send_only(make_new(3, 3, SIDE_SELL, 200, 30));
    prorata_iceberg_sweep("divided after the top order refreshed", 3, SIDE_BUY, 200, 40, 3, 1'b0);
    // cancel oldest: the group order is cancelled, the iceberg refreshes behind the tail at
    // arrival, which is filled out and hands the head to it, and the hidden pass follows
    send_only(make_new(0, 1, SIDE_BUY, 100, 30, TIF_DAY, ORD_LIMIT, 7));
    send_only(make_iceberg(0, 2, SIDE_BUY, 100, 50, 5));
    send_only(make_new(0, 3, SIDE_BUY, 100, 3));
    prorata_iceberg_sweep("cancel oldest, then the hidden pass", 0, SIDE_SELL, 100, 20, 3, 1'b0, 7,
                          STP_CANCEL_OLDEST);
    // a level of icebergs passed whole in both passes, then a level divided, requested ahead
    for (int k = 0; k < 4; k++) send_only(make_iceberg(1, 1 + k, SIDE_SELL, 190, 20, 5));
    for (int k = 0; k < 10; k++) send_only(make_new(1, 1 + k % 4, SIDE_SELL, 191, 10));
    prorata_iceberg_sweep("two levels, the second divided", 1, SIDE_BUY, 191, 150, 18, 1'b0);
    // a level whose hidden pass ends the aggressor before the next
    for (int k = 0; k < 4; k++) send_only(make_iceberg(2, 1 + k, SIDE_SELL, 190, 20, 5));
    for (int k = 0; k < 10; k++) send_only(make_new(2, 1 + k % 4, SIDE_SELL, 191, 10));
    prorata_iceberg_sweep("ends in the hidden pass", 2, SIDE_BUY, 191, 50, 6, 1'b1);
    // divided passes that use up an iceberg's shown quantity with less than D hidden: it
    // refreshes to the rest and moves to the tail. The top order (6, D = 4) and a plain 10
    // against 8 fill 4 and 4, leaving 2 shown of 2 behind the plain 6.
    send(make_iceberg(3, 1, SIDE_BUY, 150, 6, 4), short_top);
    send_only(make_new(3, 2, SIDE_BUY, 150, 10));
    prorata_iceberg_sweep("divided, top order refreshed to its rest", 3, SIDE_SELL, 150, 8, 2,
                          1'b0);
    check_iceberg_rest("top order refreshed to its rest", short_top.handle, 2, 2, 8);
    // a plain 10 as top order, the iceberg (5, D = 3) and a plain 10 against 21: the top
    // order takes 10, and 11 over shown 3 and 10 gives shares 2 and 8 and the remaining 1 to
    // the iceberg, which refreshes to 2 shown of 2 behind the plain 2
    send_only(make_new(3, 3, SIDE_BUY, 160, 10));
    send(make_iceberg(3, 4, SIDE_BUY, 160, 5, 3), short_share);
    send_only(make_new(3, 5, SIDE_BUY, 160, 10));
    prorata_iceberg_sweep("divided, share refreshed to its rest", 3, SIDE_SELL, 160, 21, 3, 1'b0);
    check_iceberg_rest("share refreshed to its rest", short_share.handle, 2, 2, 4);
    if (divided_refreshes == 0 || divided_hidden == 0 || refresh_moves == 0 || hidden_fills == 0)
        begin
      $display("ERROR pro-rata icebergs: a divided refresh, a hidden pass after a divided pass, a move or a hidden fill is missing");
      errors++;
    end
  endtask

  // a level of icebergs swept through both passes, then plain levels, then a lone iceberg of
  // 1,000,000 with D = 1: fills two cycles apart through every refresh
  task automatic case_iceberg_sweep(int icebergs, side_e side);
    int level = (side == SIDE_BUY) ? 40 : LADDER_TICKS - 40;
    int step = (side == SIDE_BUY) ? 1 : -1;
    for (int k = 0; k < icebergs; k++) begin
      send_only(make_iceberg(2, 1 + k % 4, side_e'(!side), level, 20, 4));
    end
    for (int k = 1; k <= 4; k++) send_only(make_new(2, 5, side_e'(!side), level + k * step, 3));
    wait_idle();
    start_fill_measure();
    send_only(make_new(2, 9, side, level + 4 * step, 20 * icebergs + 12 + 5, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    $display("iceberg sweep: %0d icebergs and 4 levels: %0d fills, largest gap %0d cycles, aggressor %0d",
             icebergs, fill_gaps + 1, max_fill_gap, max_agg_gap);
    if (fill_gaps + 1 != 2 * icebergs + 4 || max_fill_gap > 2 || max_agg_gap > 2) begin
      $display("ERROR iceberg sweep: %0d fills, a fill beyond the first took %0d cycles",
               fill_gaps + 1, max_fill_gap);
      errors++;
    end
    send_only(make_iceberg(3, 1, side_e'(!side), level, 1000000, 1));
    wait_idle();
    start_fill_measure();
    send_only(make_new(3, 2, side, level, 1000000));
    wait_idle();
    measure_fills = 1'b0;
    $display("lone iceberg: %0d fills, largest gap %0d cycles", fill_gaps + 1, max_fill_gap);
    if (fill_gaps + 1 != 2 || max_fill_gap > 2) begin
      $display("ERROR lone iceberg of D = 1: %0d fills, gap %0d cycles", fill_gaps + 1, max_fill_gap);
      errors++;
    end
  endtask

  // resting single-order levels, then one aggressor across all of them
  task automatic case_sweep(int levels, int spacing, side_e side);
    int first = (side == SIDE_BUY) ? 20 : LADDER_TICKS - 20;
    int step = (side == SIDE_BUY) ? spacing : -spacing;
    for (int k = 0; k < levels; k++) begin
      send_only(make_new(2, 1 + k % 4, side_e'(!side), first + k * step, 3));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(
              2, 9, side, (side == SIDE_BUY) ? LADDER_TICKS - 1 : 0, 3 * levels + 5, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    $display("sweep: %s across %0d levels spaced %0d: %0d fills, largest gap %0d cycles",
             side == SIDE_BUY ? "buy" : "sell", levels, spacing, fill_gaps + 1, max_fill_gap);
    $display("sweep: largest gap between the aggressor's fill reports %0d cycles, %0d held cycles",
             max_agg_gap, hold_cycles);
    if (max_fill_gap > 2 || max_agg_gap > 2) begin
      $display("ERROR sweep: a fill beyond the first took %0d cycles", max_fill_gap);
      errors++;
    end
  endtask

  // one level where every order gets a share: the top order, then shares and the rest
  task automatic case_share_sweep(int orders, side_e side);
    int pos = (side == SIDE_BUY) ? MID + 10 : MID - 10;
    for (int k = 0; k < orders; k++) begin
      send_only(make_new(2, 1 + k % 4, side_e'(!side), pos, 10));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(2, 9, side, pos, 10 * orders - 1, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    $display("share sweep: %s across one level of %0d orders: %0d fills, largest gap %0d cycles",
             side == SIDE_BUY ? "buy" : "sell", orders, fill_gaps + 1, max_fill_gap);
    $display("share sweep: first fill %0d cycles after the aggressor's start, whose head step issues next",
             first_fill_cycle - last_start_cycle);
    $display("share sweep: largest gap between the aggressor's fill reports %0d cycles",
             max_agg_gap);
    if (fill_gaps + 1 != orders) begin
      $display("ERROR share sweep: %0d fills, expected one per order", fill_gaps + 1);
      errors++;
    end
    if (max_fill_gap > 2 || max_agg_gap > 2) begin
      $display("ERROR share sweep: a fill beyond the first took %0d cycles", max_fill_gap);
      errors++;
    end
  endtask

  // levels of several orders that the aggressor takes whole, measured on average over the run
  task automatic case_whole_sweep(int levels, int orders, side_e side);
    int first = (side == SIDE_BUY) ? MID + 10 : MID - 10;
    int step = (side == SIDE_BUY) ? 1 : -1;
    for (int k = 0; k < levels * orders; k++) begin
      send_only(make_new(2, 1 + k % 4, side_e'(!side), first + (k / orders) * step, 1));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(2, 9, side, first + levels * step, levels * orders, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    $display("whole sweep: %s across %0d levels of %0d orders: %0d fills over %0d cycles, %.2f cycles a fill beyond the first, largest gap %0d",
             side == SIDE_BUY ? "buy" : "sell", levels, orders, fill_gaps + 1, fill_span,
             real'(fill_span) / fill_gaps, max_fill_gap);
    if (fill_gaps + 1 != levels * orders) begin
      $display("ERROR whole sweep: %0d fills, expected %0d", fill_gaps + 1, levels * orders);
      errors++;
    end
    if (fill_span > 2 * fill_gaps) begin
      $display("ERROR whole sweep: %.2f cycles a fill beyond the first, target 2",
               real'(fill_span) / fill_gaps);
      errors++;
    end
  endtask

  // levels taken whole, then one level taken in part as the sweep's last
  task automatic case_mixed_sweep(int levels, int orders, int last_orders, int qty, int short,
                                  int expected, side_e side, string label);
    int first = (side == SIDE_BUY) ? MID + 10 : MID - 10;
    int step = (side == SIDE_BUY) ? 1 : -1;
    for (int k = 0; k < levels * orders + last_orders; k++) begin
      int level = (k / orders < levels) ? k / orders : levels;
      send_only(make_new(2, 1 + k % 4, side_e'(!side), first + level * step, qty));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(2, 9, side, first + levels * step, (levels * orders + last_orders) * qty -
                       short, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    $display("mixed sweep, %s: %0d levels of %0d orders taken whole and one of %0d in part: %0d fills over %0d cycles, %.2f cycles a fill beyond the first, largest gap %0d",
             label, levels, orders, last_orders, fill_gaps + 1, fill_span,
             real'(fill_span) / fill_gaps, max_fill_gap);
    if (fill_gaps + 1 != expected) begin
      $display("ERROR mixed sweep: %0d fills, expected %0d", fill_gaps + 1, expected);
      errors++;
    end
    if (fill_span > 2 * fill_gaps) begin
      $display("ERROR mixed sweep: %.2f cycles a fill beyond the first, target 2",
               real'(fill_span) / fill_gaps);
      errors++;
    end
  endtask

  // two instruments each with a level that needs shares, aggressors started back to back: the
  // second must be allocated beside the first, not after it
  task automatic case_two_books(int orders);
    int first_end;
    int second_start;
    for (int k = 0; k < orders; k++) begin
      send_only(make_new(0, 1 + k % 4, SIDE_SELL, MID + 10, 10));
      send_only(make_new(1, 1 + k % 4, SIDE_SELL, MID + 10, 10));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(0, 9, SIDE_BUY, MID + 10, 5 * orders, TIF_IOC));
    send_only(make_new(1, 9, SIDE_BUY, MID + 10, 5 * orders, TIF_IOC));
    wait_idle();
    measure_fills = 1'b0;
    first_end = (last_agg_fill[0] < last_agg_fill[1]) ? last_agg_fill[0] : last_agg_fill[1];
    second_start = (first_agg_fill[0] > first_agg_fill[1]) ? first_agg_fill[0] : first_agg_fill[1];
    $display("two books: fills of instrument 0 from cycle %0d to %0d, of instrument 1 from %0d to %0d",
             first_agg_fill[0], last_agg_fill[0], first_agg_fill[1], last_agg_fill[1]);
    if (second_start > first_end) begin
      $display("ERROR two books: the second aggressor's first fill came after the first's last");
      errors++;
    end
  endtask

  // an order record from before a reset must not answer a cancel after it
  task automatic case_reset();
    core_msg_t a;
    core_msg_t b;
    core_msg_t c;
    send(make_new(0, 1, SIDE_BUY, 200, 5), a);
    send(make_new(0, 1, SIDE_BUY, 201, 5), b);
    send(make_new(0, 2, SIDE_SELL, 300, 5), c);
    wait_idle();
    reset_req = 1'b1;
    while (reset_req) @(posedge clk);
    send_only(make_cancel(0, 1, a.handle));
    send_only(make_replace(0, 1, b.handle, 201, 3));
    send_only(make_new(0, 3, SIDE_SELL, 200, 2));
    send_only(make_cancel(0, 1, a.handle));
    send_only(make_cancel(0, 2, c.handle));
    send_only(make_new(0, 4, SIDE_BUY, 200, 2));
    wait_idle();
  endtask

  task automatic case_even_hold();
    even_only = 1'b1;
    for (int k = 0; k < 60; k++) begin
      send_only(make_new(0, 1, SIDE_SELL, 300 + k, 2));
      send_only(make_new(3, 1, SIDE_BUY, 200 - k, 2));
    end
    wait_idle();
    start_fill_measure();
    send_only(make_new(0, 2, SIDE_BUY, 400, 120));
    send_only(make_new(3, 2, SIDE_SELL, 100, 120));
    wait_idle();
    measure_fills = 1'b0;
    even_only = 1'b0;
    $display("even_hold: %0d fills in two instruments, largest gap between fills %0d cycles",
             fill_gaps + 1, max_fill_gap);
    $display("even_hold: largest gap between one aggressor's fills %0d cycles, %0d held cycles",
             max_agg_gap, hold_cycles);
  endtask

  task automatic case_admin();
    core_msg_t a;
    int move_positions[6] = '{210, 230, 250, 262, 270, 290};
    for (int k = 0; k < 6; k++) begin
      send_only(make_new(2, 1 + k % 3, SIDE_SELL, 300 + k % 3, 4 + k));
      send_only(make_new(2, 4 + k % 3, SIDE_BUY, 290 - k % 2, 2 + k));
    end
    send_only(make_new(2, 7, SIDE_BUY, 300, 5));
    send_only(make_admin(2, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    send_only(make_admin(2, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    // image changes without book work, which the core passes to the state hash
    send_only(make_admin(2, ADMIN_INSTR_TICK, PHASE_CONTINUOUS));
    send_only(make_admin(2, ADMIN_INSTR_ENABLE, PHASE_CONTINUOUS));
    for (int k = 0; k < 5; k++) begin
      send_only(make_new(2, 1, SIDE_SELL, 310 + 40 * k, 3));
      send_only(make_new(2, 2, SIDE_BUY, 250 - 64 * (k % 3), 3));
    end
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    send(make_new(2, 1, SIDE_SELL, 300, 3), a);
    send_only(make_new(2, 2, SIDE_BUY, 305, 3));
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    send_only(make_new(2, 3, SIDE_BUY, 300, 1));
    send_only(make_admin(2, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_cancel(2, 1, a.handle));
    // reference moves: up a word, down two words, no move, then a full purge
    foreach (move_positions[k]) begin
      send_only(make_new(2, 1 + k % 3, SIDE_BUY, move_positions[k] - 200, 2 + k));
      send_only(make_new(2, 4 + k % 3, SIDE_SELL, move_positions[k] + 200, 3 + k));
    end
    send_only(make_ref(2, 1));
    send_only(make_new(2, 7, SIDE_BUY, MID - 60, 4));
    send_only(make_new(2, 7, SIDE_SELL, 3, 50));
    send_only(make_ref(2, -2));
    send_only(make_new(2, 8, SIDE_SELL, MID + 100, 4));
    send_only(make_new(2, 8, SIDE_BUY, MID + 120, 10));
    send_only(make_ref(2, 0));
    send_only(make_new(2, 8, SIDE_BUY, MID - 100, 4));
    send_only(make_ref(2, -1000));
    send_only(make_new(2, 1, SIDE_BUY, MID, 4));
    send_only(make_new(2, 2, SIDE_SELL, MID, 1));
    wait_idle();
  endtask

  // call books on one instrument, uncrossed on opening and closing, beside traffic on the others
  // two call books of the same orders, opened and closed one after the other
  task automatic case_auction_pair();
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    send_only(make_admin(1, ADMIN_INSTR_PHASE, PHASE_CLOSING));
    for (int i = 0; i < 2; i++) begin
      send_only(make_new(i, 0, SIDE_SELL, MID - 5, 4));
      send_only(make_new(i, 1, SIDE_SELL, MID + 4, 3));
      send_only(make_new(i, 2, SIDE_BUY, MID + 3, 6));
    end
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    send_only(make_admin(1, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    wait_idle();
  endtask

  // a book crossed over every position of a range, both sides at every position
  task automatic case_auction_full(int range);
    int instrument = 2;
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    for (int p = MID - range; p < MID + range; p++) begin
      send_only(make_new(instrument, $urandom_range(0, 7), SIDE_BUY, p, $urandom_range(1, 9)));
      send_only(make_new(instrument, $urandom_range(0, 7), SIDE_SELL, p, $urandom_range(1, 9)));
    end
    wait_idle();
    auction_measure = 1'b1;
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    wait_idle();
    auction_measure = 1'b0;
  endtask

  // an instrument mass cancel of a deep book beside traffic on the other instruments
  task automatic case_clear(int orders);
    core_msg_t a;
    for (int n = 0; n < orders; n++) begin
      side_e side = side_e'(n % 2);
      int pos = (side == SIDE_BUY) ? MID - 2 - n % 50 : MID + 2 + n % 50;
      send(make_new(0, n % 8, side, pos, 1 + n % 5), a);
    end
    wait_idle();
    clear_steps = 0;
    clear_other_steps = 0;
    clear_cycles = 0;
    clear_watch = 1'b1;
    random_left = 8 * orders;
    repeat (200) @(posedge clk);
    send_only(make_admin(0, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    while (instr_busy[0]) @(posedge clk);
    clear_watch = 1'b0;
    $display("clear: %0d orders, %0d walk steps and %0d steps of other contexts while it was ready, %0d cycles",
             orders, clear_steps, clear_other_steps, clear_cycles);
    if (clear_steps < orders) begin
      $display("ERROR the clearing walk made %0d steps for %0d orders", clear_steps, orders);
      errors++;
    end
    wait_idle();
  endtask

  task automatic case_auction(int books, int depth, int width);
    core_msg_t a;
    int instrument = 1;
    case_auction_pair();
    // an opening call whose orders do not cross, so every run has an uncross without fills
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    send(make_new(instrument, 1, SIDE_BUY, MID - 5, 3), a);
    send(make_new(instrument, 2, SIDE_SELL, MID + 5, 3), a);
    send_only(make_admin(instrument, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    auction_measure = 1'b1;
    for (int k = 0; k < books; k++) begin
      int orders = $urandom_range(0, depth);
      int spread = $urandom_range(2, width);
      int overlap = $urandom_range(0, 3) == 0 ? -$urandom_range(1, 4) : $urandom_range(0, spread);
      phase_e call = (k % 2 == 0) ? PHASE_PRE_OPEN : PHASE_CLOSING;
      send_only(make_admin(instrument, ADMIN_INSTR_PHASE,
                           (call == PHASE_PRE_OPEN) ? PHASE_CLOSED : PHASE_CONTINUOUS));
      send_only(make_admin(instrument, ADMIN_INSTR_PHASE, call));
      for (int n = 0; n < orders; n++) begin
        side_e side = side_e'($urandom_range(0, 1));
        int pos = (side == SIDE_BUY) ? MID - spread + overlap + $urandom_range(0, spread)
            : MID + spread - overlap - $urandom_range(0, spread);
        begin
          int qty = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 60);
          // icebergs in the call books only when asked for, so that the other runs keep their
          // streams
          if (iceberg_pct > 0 && ALLOC_MODE != ALLOC_PRO_RATA && qty > 1
              && $urandom_range(0, 99) < iceberg_pct) begin
            send(make_iceberg(instrument, $urandom_range(0, 7), side, pos, qty,
                              $urandom_range(1, (qty - 1 < 6) ? qty - 1 : 6)), a);
          end else begin
            send(make_new(instrument, $urandom_range(0, 7), side, pos, qty), a);
          end
        end
        // cancels and market orders in the call phase, and traffic on another instrument
        if ($urandom_range(0, 5) == 0) send_only(make_cancel(instrument, a.participant, a.handle));
        if ($urandom_range(0, 7) == 0) begin
          side_e market_side = side_e'($urandom_range(0, 1));
          int limit = (market_side == SIDE_BUY) ? MID + $urandom_range(0, spread)
              : MID - $urandom_range(0, spread);
          a = make_new(instrument, $urandom_range(0, 7), market_side, 0, $urandom_range(1, 30),
                       TIF_IOC, ORD_MARKET);
          a.pos = pos_t'(limit);
          a.cidx = pos_t'(cidx_of(instrument, limit));
          a.call_price = price_t'(ladder_base[instrument] + limit);
          send_only(a);
        end
        if ($urandom_range(0, 3) == 0) send_only(random_msg(0));
      end
      a = make_admin(instrument, ADMIN_INSTR_PHASE,
                     (call == PHASE_PRE_OPEN) ? PHASE_CONTINUOUS : PHASE_CLOSED);
      if ($urandom_range(0, 2) == 0) a.cidx = pos_t'(MID - spread + $urandom_range(0, 2 * spread));
      send_only(a);
      for (int n = 0; n < 4; n++) send_only(random_msg(instrument));
    end
    wait_idle();
    auction_measure = 1'b0;
  endtask

  // the model's state of one order after a case, against what the case was written for
  task automatic expect_order(string label, core_msg_t started, bit live, bit in_stop_book);
    int idx = int'(started.handle[ORDER_W-1:0]);
    bit now_live = o_live[idx] && o_handle[idx] == started.handle;
    if (now_live != live || (live && o_stop[idx] != in_stop_book)) begin
      $display("ERROR stop case, %s: live %0b in the stop book %0b, written for %0b and %0b",
               label, now_live, o_stop[idx], live, in_stop_book);
      errors++;
    end
  endtask

  // fills trigger a buy stop, a sell stop limit that rests, a buy stop limit that fills and
  // rests, and a sell stop that finds no bid
  task automatic case_stop_fills();
    core_msg_t buy_stop, buy_limit, sell_limit, sell_stop;
    send_only(make_enable(0, MID));
    send_only(make_new(0, 1, SIDE_SELL, MID + 4, 5));
    send_only(make_new(0, 1, SIDE_SELL, MID + 6, 5));
    send_only(make_new(0, 2, SIDE_BUY, MID - 6, 5));
    send_only(make_new(0, 2, SIDE_BUY, MID - 10, 5));
    send(make_stop(0, 3, SIDE_BUY, MID + 2, 3, -1, 0, STP_CANCEL_NEWEST, 2), buy_stop);
    send(make_stop(0, 4, SIDE_BUY, MID + 5, 4, MID + 7), buy_limit);
    send(make_stop(0, 5, SIDE_SELL, MID - 4, 7, MID - 7), sell_limit);
    send(make_stop(0, 6, SIDE_SELL, MID - 9, 2), sell_stop);
    send_only(make_new(0, 7, SIDE_BUY, MID + 4, 2, TIF_IOC));
    wait_idle();
    expect_order("buy stop after a buy fill", buy_stop, 0, 0);
    expect_order("buy stop limit after a buy fill", buy_limit, 1, 1);
    send_only(make_new(0, 7, SIDE_SELL, MID - 6, 2, TIF_IOC));
    wait_idle();
    expect_order("sell stop limit rests", sell_limit, 1, 0);
    send_only(make_new(0, 7, SIDE_BUY, MID + 6, 6, TIF_IOC));
    wait_idle();
    expect_order("buy stop limit rests after a fill", buy_limit, 1, 0);
    send_only(make_new(0, 7, SIDE_SELL, MID - 10, 7, TIF_IOC));
    wait_idle();
    expect_order("sell stop without a bid", sell_stop, 0, 0);
  endtask

  // a cascade of three buy stops, then sell stops at one trigger in time order behind a
  // better trigger entered first
  task automatic case_stop_cascade();
    core_msg_t chain[3];
    core_msg_t better;
    core_msg_t same[3];
    send_only(make_enable(1, MID));
    for (int k = 0; k < 4; k++) send_only(make_new(1, 1 + k, SIDE_SELL, MID + 2 + 2 * k, 2));
    for (int k = 0; k < 3; k++) send(make_stop(1, 5 + k, SIDE_BUY, MID + 1 + 2 * k, 2), chain[k]);
    send_only(make_new(1, 8, SIDE_BUY, MID + 2, 2, TIF_IOC));
    wait_idle();
    for (int k = 0; k < 3; k++) expect_order("cascade of three", chain[k], 0, 0);
    send_only(make_new(1, 1, SIDE_BUY, MID, 1));
    send_only(make_new(1, 2, SIDE_BUY, MID - 2, 5));
    send(make_stop(1, 3, SIDE_SELL, MID - 1, 1), better);
    for (int k = 0; k < 3; k++) send(make_stop(1, 4 + k, SIDE_SELL, MID, 1), same[k]);
    send_only(make_new(1, 8, SIDE_SELL, MID, 1, TIF_IOC));
    wait_idle();
    expect_order("better trigger entered first", better, 0, 0);
    for (int k = 0; k < 3; k++) expect_order("time order at one trigger", same[k], 0, 0);
  endtask

  // stops of a call book triggered on both sides after the opening uncross, then after a
  // halt, then by INSTR_ENABLE
  task automatic case_stop_call();
    core_msg_t buy_stop, buy_limit, sell_stop, sell_limit, halted_stop;
    core_msg_t open;
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    send_only(make_enable(2, MID));
    send(make_stop(2, 1, SIDE_BUY, MID + 2, 3), buy_stop);
    send(make_stop(2, 2, SIDE_BUY, MID + 3, 2, MID + 6), buy_limit);
    send_only(make_enable(2, MID + 6));
    send(make_stop(2, 3, SIDE_SELL, MID + 4, 2), sell_stop);
    send(make_stop(2, 4, SIDE_SELL, MID + 5, 1, MID - 1), sell_limit);
    send_only(make_new(2, 5, SIDE_BUY, MID + 3, 4));
    send_only(make_new(2, 6, SIDE_SELL, MID + 3, 4));
    open = make_admin(2, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS);
    open.cidx = pos_t'(MID + 3);
    send_only(open);
    wait_idle();
    expect_order("call book, buy stop", buy_stop, 0, 0);
    expect_order("call book, buy stop limit", buy_limit, 1, 0);
    expect_order("call book, sell stop limit", sell_limit, 0, 0);
    expect_order("call book, sell stop not reached", sell_stop, 1, 1);
    send(make_stop(2, 7, SIDE_BUY, MID + 10, 2), halted_stop);
    send_only(make_new(2, 8, SIDE_SELL, MID + 12, 3));
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_HALTED));
    send_only(make_enable(2, MID + 11));
    wait_idle();
    expect_order("halted, last price past the trigger", halted_stop, 1, 1);
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    wait_idle();
    expect_order("halted to continuous", halted_stop, 0, 0);
    send_only(make_enable(2, MID + 2));
    wait_idle();
    expect_order("INSTR_ENABLE", sell_stop, 0, 0);
  endtask

  // STOP_PRICE at entry and on replace, replaces that keep and lose priority, both type
  // mismatches of design review row L5, then the triggers in the resulting order
  task automatic case_stop_replace();
    core_msg_t first, second, limit_first, limit_second, plain, rested;
    core_msg_t protected_stop, own_group_stop;
    send_only(make_enable(3, MID));
    send_only(make_stop(3, 1, SIDE_BUY, MID, 3));
    send_only(make_stop(3, 1, SIDE_BUY, MID - 5, 3));
    send_only(make_stop(3, 1, SIDE_SELL, MID, 3));
    send_only(make_stop(3, 1, SIDE_SELL, MID + 4, 3, MID + 2));
    send(make_stop(3, 2, SIDE_BUY, MID + 4, 5), first);
    send(make_stop(3, 3, SIDE_BUY, MID + 4, 5), second);
    send(make_stop(3, 4, SIDE_SELL, MID - 4, 6, MID - 6), limit_first);
    send(make_stop(3, 5, SIDE_SELL, MID - 4, 6, MID - 6), limit_second);
    send(make_new(3, 6, SIDE_BUY, MID - 30, 4), plain);
    send_only(make_replace_stop(3, 2, first.handle, ORD_STOP, MID - 1, 4));
    send_only(make_replace_stop(3, 4, limit_first.handle, ORD_STOP_LIMIT, MID + 1, 4, MID - 6));
    send_only(make_replace_stop(3, 2, first.handle, ORD_STOP, MID + 4, 4, -1, 3));
    send_only(make_replace_stop(3, 4, limit_first.handle, ORD_STOP_LIMIT, MID - 4, 5, MID - 6));
    send_only(make_replace_stop(3, 5, limit_second.handle, ORD_LIMIT, 0, 3, MID - 6));
    send_only(make_replace_stop(3, 6, plain.handle, ORD_STOP_LIMIT, MID + 9, 3, MID - 30));
    send_only(make_replace_stop(3, 3, second.handle, ORD_STOP_LIMIT, MID + 4, 3, MID + 4));
    send_only(make_replace_stop(3, 2, first.handle, ORD_STOP, MID + 4, 7));
    send_only(make_replace_stop(3, 4, limit_first.handle, ORD_STOP_LIMIT, MID - 4, 4, MID - 5));
    send_only(make_new(3, 7, SIDE_SELL, MID + 4, 3));
    send_only(make_new(3, 7, SIDE_SELL, MID + 6, 20));
    send_only(make_new(3, 8, SIDE_BUY, MID - 4, 3));
    send_only(make_new(3, 8, SIDE_BUY, MID - 6, 20));
    send_only(make_new(3, 9, SIDE_BUY, MID + 4, 1, TIF_IOC));
    wait_idle();
    expect_order("lost priority, triggered second", first, 0, 0);
    send_only(make_new(3, 9, SIDE_SELL, MID - 4, 1, TIF_IOC));
    wait_idle();
    expect_order("kept priority after the mismatch", limit_second, 0, 0);
    expect_order("stop limit rests after losing priority", limit_first, 1, 0);
    rested = limit_first;
    send_only(make_replace_stop(3, 4, rested.handle, ORD_STOP_LIMIT, MID - 4, 3, MID - 5));
    send_only(make_replace(3, 4, rested.handle, MID - 5, 3));
    send_only(make_cancel(3, 4, rested.handle));
    send_only(make_cancel(3, 6, plain.handle));
    // the protection and the self-trade mode of the last replace are the ones the run uses
    send_only(make_new(3, 9, SIDE_BUY, MID + 6, 13, TIF_IOC));
    send(make_stop(3, 10, SIDE_BUY, MID + 8, 6), protected_stop);
    send_only(make_replace_stop(3, 10, protected_stop.handle, ORD_STOP, MID + 8, 5, -1, 2));
    send_only(make_new(3, 11, SIDE_SELL, MID + 8, 1));
    for (int k = 9; k <= 11; k++) send_only(make_new(3, 11, SIDE_SELL, MID + k, 2));
    send_only(make_new(3, 9, SIDE_BUY, MID + 8, 1, TIF_IOC));
    wait_idle();
    expect_order("protection of the replace", protected_stop, 0, 0);
    send_only(make_new(3, 12, SIDE_SELL, MID + 13, 3, TIF_DAY, ORD_LIMIT, 7));
    send_only(make_new(3, 11, SIDE_SELL, MID + 14, 5));
    send(make_stop(3, 12, SIDE_BUY, MID + 13, 3, -1, 7, STP_CANCEL_NEWEST), own_group_stop);
    send_only(make_replace_stop(3, 12, own_group_stop.handle, ORD_STOP, MID + 13, 2, -1, 2,
                                STP_CANCEL_OLDEST));
    send_only(make_enable(3, MID + 13));
    wait_idle();
    expect_order("self-trade mode of the replace", own_group_stop, 0, 0);
  endtask

  // a stop limit whose limit leaves the ladder, purges by moves up and down and a full purge
  task automatic case_stop_ladder();
    core_msg_t off_ladder, up_purged, down_purged, stays;
    send_only(make_ref(1, -1000));
    send_only(make_new(1, 1, SIDE_BUY, 30, 2));
    send_only(make_new(1, 2, SIDE_SELL, 40, 2));
    send_only(make_new(1, 3, SIDE_SELL, 250, 2));
    send(make_stop(1, 4, SIDE_SELL, 20, 2), up_purged);
    send_only(make_stop(1, 5, SIDE_SELL, 40, 3, 38));
    send_only(make_stop(1, 5, SIDE_SELL, 20, 1, 18));
    send(make_stop(1, 6, SIDE_BUY, 300, 3, 40), off_ladder);
    send(make_stop(1, 7, SIDE_BUY, 460, 2), stays);
    send_only(make_ref(1, 1));
    wait_idle();
    expect_order("trigger below the new ladder", up_purged, 0, 0);
    expect_order("limit below the new ladder", off_ladder, 0, 0);
    expect_order("trigger kept by the move", stays, 1, 1);
    send(make_stop(1, 8, SIDE_BUY, 470, 2), down_purged);
    send_only(make_stop(1, 8, SIDE_BUY, 450, 2, 500));
    send_only(make_new(1, 9, SIDE_SELL, 480, 2));
    send_only(make_ref(1, -1));
    wait_idle();
    expect_order("trigger above the new ladder", down_purged, 0, 0);
    send_only(make_stop(1, 1, SIDE_SELL, 100, 2));
    send_only(make_stop(1, 2, SIDE_SELL, 100, 2, 90));
    send_only(make_stop(1, 3, SIDE_SELL, 120, 1));
    send_only(make_stop(1, 4, SIDE_BUY, 300, 2));
    send_only(make_stop(1, 5, SIDE_BUY, 400, 2, 410));
    send_only(make_new(1, 6, SIDE_SELL, 320, 2));
    send_only(make_new(1, 7, SIDE_BUY, 200, 2));
    send_only(make_ref(1, -1000));
    wait_idle();
    expect_order("full purge", stays, 0, 0);
  endtask

  // cancels and walker cancels of stops, a snapshot beside them, INSTR_CANCEL and expiry
  task automatic case_stop_cancels();
    core_msg_t stop_a, stop_b, stop_c;
    send_only(make_enable(0, MID));
    send(make_stop(0, 1, SIDE_BUY, MID + 20, 3), stop_a);
    send(make_stop(0, 2, SIDE_BUY, MID + 21, 4, MID + 25), stop_b);
    send(make_stop(0, 3, SIDE_SELL, MID - 20, 5), stop_c);
    send_only(make_cancel(0, 1, stop_a.handle));
    send_only(make_cancel(0, 2, stop_b.handle));
    send_only(make_cancel(0, 1, stop_a.handle));
    send_only(make_walker_cancel(0, 3, stop_c.handle));
    send_only(make_walker_cancel(0, 3, stop_c.handle));
    for (int k = 0; k < 3; k++) begin
      send_only(make_stop(0, 1 + k, SIDE_BUY, MID + 30 + 2 * (k % 2), 1 + k));
      send_only(make_stop(0, 4 + k, SIDE_SELL, MID - 30 - 2 * (k % 2), 1 + k, MID - 40));
      send_only(make_new(0, 7, SIDE_BUY, MID - 50 + k, 2));
      send_only(make_new(0, 8, SIDE_SELL, MID + 50 - k, 2));
    end
    send_only(make_admin(0, ADMIN_SNAPSHOT, PHASE_CONTINUOUS));
    send_only(make_admin(0, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    for (int k = 0; k < 3; k++) begin
      send_only(make_stop(0, 1 + k, SIDE_SELL, MID - 30 + 2 * (k % 2), 1 + k));
      send_only(make_stop(0, 4 + k, SIDE_BUY, MID + 30 - 2 * (k % 2), 1 + k, MID + 40));
      send_only(make_new(0, 7, SIDE_BUY, MID - 50 + k, 2));
    end
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    send_only(make_enable(0, MID));
    wait_idle();
  endtask

  // protection clipped at both ends of the ladder, a buy stop whose fill triggers a sell
  // stop, and a reference price set in a call phase that triggers after an empty uncross
  task automatic case_stop_edges();
    core_msg_t clipped_buy, clipped_sell, buy_first, sell_next, reached, call_stop;
    send_only(make_new(0, 1, SIDE_SELL, LADDER_TICKS - 3, 2));
    send_only(make_new(0, 1, SIDE_SELL, LADDER_TICKS - 1, 2));
    send_only(make_new(0, 2, SIDE_SELL, MID + 1, 1));
    send(make_stop(0, 3, SIDE_BUY, MID + 1, 10, -1, 0, STP_CANCEL_NEWEST, LADDER_TICKS + 5),
         clipped_buy);
    send_only(make_new(0, 4, SIDE_BUY, MID + 1, 1, TIF_IOC));
    wait_idle();
    expect_order("buy protection clipped", clipped_buy, 0, 0);
    send_only(make_new(0, 1, SIDE_BUY, 2, 2));
    send_only(make_new(0, 1, SIDE_BUY, 0, 2));
    send_only(make_new(0, 2, SIDE_BUY, LADDER_TICKS - 2, 1));
    send(make_stop(0, 3, SIDE_SELL, LADDER_TICKS - 2, 10, -1, 0, STP_CANCEL_NEWEST, -1),
         clipped_sell);
    send_only(make_new(0, 4, SIDE_SELL, LADDER_TICKS - 2, 1, TIF_IOC));
    wait_idle();
    expect_order("sell protection clipped", clipped_sell, 0, 0);

    send_only(make_admin(2, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    send_only(make_enable(2, MID + 8));
    send(make_stop(2, 1, SIDE_SELL, MID + 3, 1), sell_next);
    send_only(make_enable(2, MID + 4));
    send(make_stop(2, 2, SIDE_BUY, MID + 5, 1), buy_first);
    send_only(make_new(2, 3, SIDE_SELL, MID + 3, 1));
    send_only(make_new(2, 4, SIDE_BUY, MID + 1, 1));
    send_only(make_enable(2, MID + 5));
    wait_idle();
    expect_order("buy stop that falls", buy_first, 0, 0);
    expect_order("sell stop after it", sell_next, 0, 0);

    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    send_only(make_enable(2, MID));
    send(make_stop(2, 5, SIDE_BUY, MID - 1, 1), reached);
    send(make_stop(2, 6, SIDE_BUY, MID + 70, 3), call_stop);
    send_only(make_stop(2, 7, SIDE_SELL, MID - 70, 1));
    send_only(make_ref(2, 0, MID + 75));
    wait_idle();
    expect_order("STOP_PRICE in a call phase", reached, 0, 0);
    expect_order("reference price in a call phase", call_stop, 1, 1);
    send_only(make_admin(2, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    wait_idle();
    expect_order("after an uncross without volume", call_stop, 0, 0);
  endtask

  function automatic int steps_of(core_msg_t started);
    if (!steps_of_seq.exists(started.seq)) return -1;
    return steps_of_seq[started.seq];
  endfunction

  // one message on two instruments with the same book, one of them with stops that it does
  // not reach: both must take the same steps
  task automatic compare_steps(string label, core_msg_t plain_msg, core_msg_t stops_msg);
    core_msg_t plain, with_stops;
    send(plain_msg, plain);
    wait_idle();
    send(stops_msg, with_stops);
    wait_idle();
    $display("stop steps, %s: %0d steps without stops, %0d with stops not triggered", label,
             steps_of(plain), steps_of(with_stops));
    if (steps_of(plain) < 0 || steps_of(plain) != steps_of(with_stops)) begin
      $display("ERROR stop steps, %s: a check that triggers nothing took another step count",
               label);
      errors++;
    end
  endtask

  // steps of a triggering operation against the operation alone and the triggered order alone
  task automatic trigger_steps(string label, int instrument, int twin, core_msg_t stop_msg,
                               core_msg_t trigger_msg, core_msg_t alone_msg);
    core_msg_t with_trigger, without, alone, resting;
    send(stop_msg, resting);
    wait_idle();
    send(trigger_msg, with_trigger);
    wait_idle();
    trigger_msg.instrument = instr_t'(twin);
    send(trigger_msg, without);
    wait_idle();
    send(alone_msg, alone);
    wait_idle();
    expect_order({label, " triggered"}, resting, alone.ord_type == ORD_LIMIT, 1'b0);
    $display("stop steps, %s: %0d with the trigger, %0d without, %0d for the same order alone, %0d for the trigger itself",
             label, steps_of(with_trigger), steps_of(without), steps_of(alone),
             steps_of(with_trigger) - steps_of(without) - steps_of(alone));
  endtask

  task automatic case_stop_steps();
    int pairs[2] = '{0, 1};
    en_percent = 100;
    foreach (pairs[k]) begin
      int i = pairs[k];
      send_only(make_enable(i, MID));
      for (int p = 2; p <= 4; p++) send_only(make_new(i, 1, SIDE_SELL, MID + p, 3));
      send_only(make_new(i, 2, SIDE_BUY, MID - 2, 3));
      send_only(make_new(i, 2, SIDE_BUY, MID - 3, 3));
    end
    send_only(make_stop(1, 3, SIDE_BUY, MID + 40, 2));
    send_only(make_stop(1, 3, SIDE_BUY, MID + 41, 2, MID + 41));
    send_only(make_stop(1, 4, SIDE_SELL, MID - 40, 2));
    wait_idle();
    compare_steps("buy across two levels", make_new(0, 5, SIDE_BUY, MID + 3, 5, TIF_IOC),
                  make_new(1, 5, SIDE_BUY, MID + 3, 5, TIF_IOC));
    compare_steps("sell filled at one level", make_new(0, 5, SIDE_SELL, MID - 2, 1, TIF_IOC),
                  make_new(1, 5, SIDE_SELL, MID - 2, 1, TIF_IOC));
    compare_steps("market buy", make_new(0, 5, SIDE_BUY, 0, 2, TIF_IOC, ORD_MARKET),
                  make_new(1, 5, SIDE_BUY, 0, 2, TIF_IOC, ORD_MARKET));
    compare_steps("INSTR_ENABLE", make_enable(0, MID + 1), make_enable(1, MID + 1));
    compare_steps("INSTR_REF without a move", make_ref(0, 0), make_ref(1, 0));
    compare_steps("halt", make_admin(0, ADMIN_INSTR_PHASE, PHASE_HALTED),
                  make_admin(1, ADMIN_INSTR_PHASE, PHASE_HALTED));
    compare_steps("halted to continuous", make_admin(0, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS),
                  make_admin(1, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    compare_steps("halt again", make_admin(0, ADMIN_INSTR_PHASE, PHASE_HALTED),
                  make_admin(1, ADMIN_INSTR_PHASE, PHASE_HALTED));
    compare_steps("halted to pre-open", make_admin(0, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN),
                  make_admin(1, ADMIN_INSTR_PHASE, PHASE_PRE_OPEN));
    foreach (pairs[k]) send_only(make_new(pairs[k], 5, SIDE_BUY, MID + 3, 4));
    begin
      core_msg_t open_plain = make_admin(0, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS);
      core_msg_t open_stops = make_admin(1, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS);
      open_plain.cidx = pos_t'(MID + 3);
      open_stops.cidx = pos_t'(MID + 3);
      compare_steps("opening uncross", open_plain, open_stops);
    end
    foreach (pairs[k]) begin
      int i = 2 + pairs[k];
      send_only(make_enable(i, MID));
      send_only(make_new(i, 1, SIDE_SELL, MID + 2, 3));
      send_only(make_new(i, 1, SIDE_SELL, MID + 4, 3));
      send_only(make_new(i, 1, SIDE_SELL, MID + 5, 3));
    end
    wait_idle();
    trigger_steps("stop", 2, 3, make_stop(2, 6, SIDE_BUY, MID + 1, 4, -1, 0, STP_CANCEL_NEWEST, 3),
                  make_new(2, 5, SIDE_BUY, MID + 2, 1, TIF_IOC),
                  make_new(3, 6, SIDE_BUY, 0, 4, TIF_IOC, ORD_MARKET, 0, STP_CANCEL_NEWEST, 3));
    trigger_steps("stop limit", 2, 3, make_stop(2, 7, SIDE_BUY, MID + 5, 4, MID + 5),
                  make_new(2, 5, SIDE_BUY, MID + 5, 2, TIF_IOC),
                  make_new(3, 7, SIDE_BUY, MID + 5, 4));
  endtask

  // the pro-rata build: triggered stops divide levels taken in part
  task automatic case_stop_prorata();
    send_only(make_enable(0, MID));
    send_only(make_new(0, 1, SIDE_SELL, MID + 2, 10));
    send_only(make_new(0, 2, SIDE_SELL, MID + 2, 20));
    send_only(make_new(0, 3, SIDE_SELL, MID + 2, 30));
    for (int k = 0; k < 4; k++) send_only(make_new(0, 4 + k, SIDE_SELL, MID + 3, 5));
    send_only(make_stop(0, 8, SIDE_BUY, MID + 1, 25, -1, 0, STP_CANCEL_NEWEST, 1));
    send_only(make_stop(0, 9, SIDE_BUY, MID + 1, 12, MID + 2));
    send_only(make_stop(0, 10, SIDE_BUY, MID + 2, 9, MID + 3));
    send_only(make_new(0, 11, SIDE_BUY, MID + 2, 6, TIF_IOC));
    send_only(make_enable(1, MID));
    send_only(make_new(1, 1, SIDE_BUY, MID - 2, 7));
    send_only(make_new(1, 2, SIDE_BUY, MID - 2, 13));
    send_only(make_new(1, 3, SIDE_BUY, MID - 2, 8, TIF_DAY, ORD_LIMIT, 5));
    send_only(make_new(1, 4, SIDE_BUY, MID - 3, 30));
    send_only(make_stop(1, 5, SIDE_SELL, MID - 1, 11, -1, 5, STP_CANCEL_OLDEST, 1));
    send_only(make_stop(1, 6, SIDE_SELL, MID - 1, 9, MID - 3));
    send_only(make_stop(1, 7, SIDE_SELL, MID - 3, 20));
    send_only(make_new(1, 8, SIDE_SELL, MID - 2, 4, TIF_IOC));
    wait_idle();
  endtask

  // levels of both books are placed until a stop level and a book level of instrument 1 find
  // both candidate buckets full: a new stop there, a replace that moves a stop there and a
  // triggered stop limit whose limit is there get LEVELS_FULL
  // a sell stop in every word of the ladder, so that the sell stop summary is full when the book
  // closes and again when the instrument is cancelled
  task automatic case_stop_every_word();
    send_only(make_enable(0, MID));
    send_only(make_new(0, 1, SIDE_SELL, LADDER_TICKS - 2, 1));
    send_only(make_new(0, 2, SIDE_BUY, LADDER_TICKS - 2, 1));
    for (int k = 0; k < LADDER_TICKS / 64; k++) begin
      send_only(make_stop(0, 3, SIDE_SELL, 64 * k + 1, 1));
    end
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CLOSED));
    wait_idle();
    send_only(make_admin(0, ADMIN_INSTR_PHASE, PHASE_CONTINUOUS));
    for (int k = 0; k < LADDER_TICKS / 64; k++) begin
      send_only(make_stop(0, 3, SIDE_SELL, 64 * k + 2, 1));
    end
    send_only(make_admin(0, ADMIN_INSTR_CANCEL, PHASE_CONTINUOUS));
    wait_idle();
  endtask

  task automatic case_stop_buckets();
    int entry_target = -1;
    int limit_target = -1;
    int trigger_pos = -1;
    int placed = 0;
    core_msg_t keeper, limit_stop;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) send_only(make_enable(i, MID));
    send(make_stop(1, 1, SIDE_BUY, MID + 150, 2), keeper);
    for (int k = 0; k < 8 * LADDER_TICKS && (entry_target < 0 || limit_target < 0); k++) begin
      int instrument = $urandom_range(0, NUM_INSTRUMENTS - 1);
      int side = $urandom_range(0, 1);
      bit stop_level = $urandom_range(0, 1);
      int pos;
      if (stop_level) begin
        pos = (side == SIDE_BUY) ? $urandom_range(MID + 1, MID + 140) : $urandom_range(1, MID - 1);
      end else begin
        pos = (side == SIDE_BUY) ? $urandom_range(1, MID - 110) :
            $urandom_range(MID + 200, LADDER_TICKS - 2);
      end
      if (stop_level && stop_book[instrument][side][cidx_of(instrument, pos)].size() != 0) continue;
      if (!stop_level && book[instrument][side][cidx_of(instrument, pos)].size() != 0) continue;
      if (buckets_full(instrument, side, cidx_of(instrument, pos), stop_level)) continue;
      if (stop_level) send_only(make_stop(instrument, 2, side_e'(side), pos, 1));
      else send_only(make_new(instrument, 2, side_e'(side), pos, 1));
      placed++;
      for (int p = MID + 1; p <= MID + 140 && entry_target < 0; p++) begin
        int c = cidx_of(1, p);
        if (stop_book[1][SIDE_BUY][c].size() == 0 && buckets_full(1, SIDE_BUY, c, 1'b1)) begin
          entry_target = p;
        end
      end
      for (int p = MID - 100; p < MID && limit_target < 0; p++) begin
        int c = cidx_of(1, p);
        if (book[1][SIDE_BUY][c].size() == 0 && buckets_full(1, SIDE_BUY, c)) limit_target = p;
      end
    end
    for (int p = MID + 1; p <= MID + 140 && trigger_pos < 0; p++) begin
      int c = cidx_of(1, p);
      if (stop_book[1][SIDE_BUY][c].size() == 0 && book[1][SIDE_SELL][c].size() == 0
          && !buckets_full(1, SIDE_BUY, c, 1'b1) && !buckets_full(1, SIDE_SELL, c)) begin
        trigger_pos = p;
      end
    end
    $display("stop buckets: %0d levels placed, full stop level %0d, full book level %0d, trigger %0d",
             placed, entry_target, limit_target, trigger_pos);
    if (entry_target < 0 || limit_target < 0 || trigger_pos < 0) begin
      $display("ERROR stop buckets: no full candidate pair for a stop level and a book level");
      errors++;
      return;
    end
    send_only(make_stop(1, 3, SIDE_BUY, entry_target, 2));
    send_only(make_replace_stop(1, 1, keeper.handle, ORD_STOP, entry_target, 2));
    wait_idle();
    expect_order("replace into a full stop level", keeper, 0, 0);
    send(make_stop(1, 4, SIDE_BUY, trigger_pos, 3, limit_target), limit_stop);
    send_only(make_new(1, 5, SIDE_SELL, trigger_pos, 1));
    send_only(make_new(1, 6, SIDE_BUY, trigger_pos, 1, TIF_IOC));
    wait_idle();
    expect_order("triggered stop limit without a level record", limit_stop, 0, 0);
    if (reason_seen[RSN_LEVELS_FULL] < 3) begin
      $display("ERROR stop buckets: %0d LEVELS_FULL reports, expected 3",
               reason_seen[RSN_LEVELS_FULL]);
      errors++;
    end
  endtask

  initial begin
    string name;
    int count;
    errors = 0;
    cycle = 0;
    next_seq = 1;
    start_req = 1'b0;
    random_left = 0;
    even_only = 1'b0;
    measure_fills = 1'b0;
    live_count = 0;
    reports_checked = 0;
    md_checked = 0;
    unlinks_checked = 0;
    fills_dut = 0;
    fills_model = 0;
    auctions_empty = 0;
    auctions_crossed = 0;
    auction_worst_excess = -1000000;
    auction_deepest_levels = 0;
    auction_deepest_cycles = 0;
    auction_traffic = 1'b0;
    auction_measure = 1'b0;
    call_markets = 0;
    walker_cancels = 0;
    walker_gone = 0;
    hash_updates = 0;
    hash_checks = 0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      dut_hash[i] = '0;
      instr_hash[i] = '0;
      last_price[i] = '0;
      last_cidx[i] = 0;
    end
    snapshot_levels = 0;
    wide_md = '{default: 0};
    for (int i = 0; i < NUM_INSTRUMENTS; i++) phase[i] = PHASE_CONTINUOUS;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("en=%d", en_percent)) en_percent = 100;
    if (!$value$plusargs("count=%d", count)) count = 3000;
    if (!$value$plusargs("iceberg=%d", iceberg_pct)) iceberg_pct = 0;
    if (!$value$plusargs("stop=%d", stop_pct)) stop_pct = 0;
    trace = $test$plusargs("trace");
    triggered_count = 0;
    cascade_max = 0;
    stops_entered = 0;
    refreshes = 0;
    refresh_moves = 0;
    hidden_fills = 0;
    core_en = 1'b1;
    start_valid = 1'b0;
    start_ctx = '0;
    start_msg = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    driver_go = 1'b1;
    case (name)
      "directed": begin
        case_basic();
        case_walker();
        case_fok_exact();
        case_replace_cross();
        case_cancel_after_fill();
        case_no_rest();
        case_market_edges();
        case_admin();
      end
      "buckets": case_buckets_full();
      "iceberg": begin
        case_iceberg_passes();
        case_iceberg_fok();
        case_iceberg_replace();
        case_iceberg_cancels();
      end
      "iceberg_sweep": begin
        case_iceberg_sweep(8, SIDE_BUY);
        case_iceberg_sweep(5, SIDE_SELL);
      end
      "prorata_iceberg": case_prorata_iceberg();
      "iceberg_wide": case_iceberg_wide();
      "level_wide": case_level_wide();
      "level_wide_auction": case_level_wide_auction();
      "sweep": begin
        case_sweep(200, 1, SIDE_BUY);
        case_sweep(6, 64, SIDE_BUY);
        case_sweep(150, 1, SIDE_SELL);
        case_sweep(5, 65, SIDE_SELL);
      end
      "even": case_even_hold();
      "auction": begin
        int depth;
        int width;
        int full;
        if (!$value$plusargs("depth=%d", depth)) depth = 40;
        if (!$value$plusargs("width=%d", width)) width = 20;
        if ($value$plusargs("full=%d", full)) case_auction_full(full);
        case_auction(count, depth, width);
        auction_traffic = 1'b1;
        random_left = 40 * count;
        wait_idle();
      end
      "shares": begin
        case_share_sweep(100, SIDE_BUY);
        case_share_sweep(60, SIDE_SELL);
        case_sweep(40, 1, SIDE_BUY);
      end
      "whole": begin
        case_whole_sweep(16, 16, SIDE_BUY);
        case_whole_sweep(8, 5, SIDE_SELL);
      end
      "two_books": case_two_books(40);
      "mixed": begin
        int orders;
        if (!$value$plusargs("orders=%d", orders)) orders = 8;
        // every share of the last level is zero, so its fills are the rest in time order
        case_mixed_sweep(4, orders, 40, 1, 1, 4 * orders + 39, SIDE_BUY, "shares zero");
        // every order of the last level gets a share
        case_mixed_sweep(4, orders, 30, 10, 1, 4 * orders + 30, SIDE_SELL, "every order a share");
      end
      "reset": case_reset();
      "stop": begin
        case_stop_fills();
        case_stop_cascade();
        case_stop_call();
        case_stop_replace();
        case_stop_ladder();
        case_stop_cancels();
        case_stop_edges();
        for (int k = 0; k < STOP_EVENTS; k++) begin
          stop_event_e kind;
          kind = stop_event_e'(k);
          if (stop_hits[k] == 0) begin
            $display("ERROR stop cover bin %s never hit", kind.name());
            errors++;
          end
        end
      end
      "stop_steps": case_stop_steps();
      "stop_prorata": case_stop_prorata();
      "stop_buckets": case_stop_buckets();
      "stop_every_word": case_stop_every_word();
      "clear": begin
        case_clear(count);
        $display("cover: a clearing walk yielded %0d steps to other contexts", clear_yields);
        if (clear_yields == 0) begin
          $display("ERROR the clearing walk never yielded a step");
          errors++;
        end
      end
      "random": begin
        phase[NUM_INSTRUMENTS-1] = PHASE_PRE_OPEN;
        // a last price in the middle of the ladder, so that random stops sit near the book
        if (stop_pct > 0) for (int i = 0; i < NUM_INSTRUMENTS; i++) send_only(make_enable(i, MID));
        random_left = count;
        wait_idle();
      end
      default: begin
        $display("ERROR unknown test %s", name);
        errors++;
      end
    endcase
    wait_idle();
    check_hash();
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      if (exp_rpt[i].size() != 0 || exp_md[i].size() != 0) begin
        $display("ERROR instrument %0d: %0d reports and %0d md records never came", i,
                 exp_rpt[i].size(), exp_md[i].size());
        errors++;
      end
    end
    for (int i = 0; i < NUM_ORDERS; i++) begin
      if (exp_unlink[i] != 0) begin
        $display("ERROR order %0d: %0d unlinks missing", i, exp_unlink[i]);
        errors++;
      end
    end
    if (fills_dut != fills_model) begin
      $display("ERROR fills: %0d counted, %0d expected", fills_dut, fills_model);
      errors++;
    end
    $display("%s: %0d messages, %0d reports, %0d md records, %0d unlinks, %0d fills, %0d cycles",
             name, next_seq - 1, reports_checked, md_checked, unlinks_checked, fills_dut, cycle);
    $display("admin: expiry reports %0d, instrument cancel reports %0d, purge reports %0d",
             reason_seen[RSN_EXPIRY], reason_seen[RSN_INSTR_CANCEL], reason_seen[RSN_PURGE]);
    $display("walker cancels %0d, %0d of them gone, %0d snapshot level records", walker_cancels,
             walker_gone, snapshot_levels);
    $display("state hash: %0d updates, %0d instruments checked", hash_updates, hash_checks);
    if (hash_updates == 0) begin
      $display("ERROR no state hash update seen");
      errors++;
    end
    $display("uncrosses: %0d with fills, %0d without, %0d market orders in a call phase",
             auctions_crossed, auctions_empty, call_markets);
    if (auctions_crossed + auctions_empty > 0) begin
      $display("uncross time: worst %0d cycles above two a level (%0d cycles, %0d levels)",
               auction_worst_excess, auction_worst_cycles, auction_worst_levels);
      $display("uncross time: deepest book %0d levels in %0d cycles", auction_deepest_levels,
               auction_deepest_cycles);
    end
    if (name == "auction" && (auctions_crossed == 0 || auctions_empty == 0 || call_markets == 0))
        begin
      $display("ERROR no uncross of each kind");
      errors++;
    end
    if (ALLOC_MODE == ALLOC_PRO_RATA) begin
      $display("pro-rata: %0d levels of several orders divided by shares, %0d refreshes in divided passes, %0d hidden passes after one",
               shared_levels, divided_refreshes, divided_hidden);
    end
    $display("icebergs: %0d refreshes, %0d of them moved to the tail, %0d hidden-pass fills",
             refreshes, refresh_moves, hidden_fills);
    if (stops_entered > 0) begin
      $display("stops: %0d entered, %0d triggered, longest cascade %0d, stop_price %0d, purge %0d",
               stops_entered, triggered_count, cascade_max, reason_seen[RSN_STOP_PRICE],
               reason_seen[RSN_PURGE]);
      $write("stop cover:");
      for (int k = 0; k < STOP_EVENTS; k++) begin
        stop_event_e kind;
        kind = stop_event_e'(k);
        $write(" %s %0d", kind.name(), stop_hits[k]);
      end
      $write("\n");
    end
    if (stop_pct > 0 && (triggered_count == 0 || cascade_max < 2)) begin
      $display("ERROR random stops: no trigger or no cascade");
      errors++;
    end
    if ((iceberg_pct > 0 || name == "iceberg") && (refresh_moves == 0 || hidden_fills == 0
        || refreshes == refresh_moves)) begin
      $display("ERROR icebergs: no refresh with a move, in place, or no hidden-pass fill");
      errors++;
    end
    for (int k = 0; k < KINDS; k++) begin
      if (kind_count[k] != 0) begin
        $display("steps: %s: %0d messages, %0d.%02d steps on average, %0d at most", KIND_NAME[k],
                 kind_count[k], kind_steps[k] / kind_count[k],
                 (100 * kind_steps[k] / kind_count[k]) % 100, kind_max[k]);
      end
    end
    $display(
        "reasons: levels_full %0d unknown_handle %0d replace_filled %0d no_liquidity %0d fok %0d self_trade %0d ioc %0d market %0d",
        reason_seen[RSN_LEVELS_FULL], reason_seen[RSN_UNKNOWN_HANDLE],
        reason_seen[RSN_REPLACE_FILLED], reason_seen[RSN_NO_LIQUIDITY],
        reason_seen[RSN_FOK_UNFILLABLE], reason_seen[RSN_SELF_TRADE],
        reason_seen[RSN_IOC_REMAINDER], reason_seen[RSN_MARKET_REMAINDER]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
