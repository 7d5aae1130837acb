module tb_lme_auction_walk #(
    parameter int NUM_INSTRUMENTS = 4,
    parameter int NUM_LEVELS      = 1024,
    parameter int LADDER_TICKS    = 512,
    parameter int NUM_CONTEXTS    = 4,
    parameter int COUNT           = 300
);

  import lme_pkg::*;
  import lme_match_pkg::*;

  localparam int CTX_W = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1;
  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS));
  localparam int BUCKETS = 1 << BUCKET_W;
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int ORDER_SPACE = 4096;
  localparam int WATCHDOG = 20_000 * COUNT + 100_000;
  localparam longint unsigned QTY_MAX = 64'hFFFF_FFFF;
  localparam int DIRECTED = 13;

  // stimulus settings, from plusargs
  int en_pct = 85;
  int issue_pct = 70;
  int iceberg_pct = 40;
  int max_levels = 6;
  int max_orders = 5;
  int small_pct = 30;
  int directed_books = 1;
  int reset_pct = 0;
  int wide_pct = 8;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic start;
  logic [CTX_W-1:0] start_ctx;
  core_msg_t start_msg;
  hdr_t start_hdr;
  logic issued;
  logic exec;
  book_rd_t rd;
  logic busy;
  logic req;
  logic [CTX_W-1:0] req_ctx;
  plan_t plan;
  auction_step_t step;

  always #5 clk = !clk;

  lme_auction_walk #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS),
      .NUM_CONTEXTS   (NUM_CONTEXTS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_en       (core_en),
      .i_start    (start),
      .i_start_ctx(start_ctx),
      .i_start_msg(start_msg),
      .i_start_hdr(start_hdr),
      .i_issued   (issued),
      .i_exec     (exec),
      .i_rd       (rd),
      .o_busy     (busy),
      .o_req      (req),
      .o_ctx      (req_ctx),
      .o_plan     (plan),
      .o_step     (step)
  );

  // book RAMs as the core holds them; a read of an address never written gives random data
  ord_rec_t ord_mem[oidx_t];
  oidx_t next_mem[oidx_t];
  oidx_t prev_mem[oidx_t];
  lvl_rec_t lvl_mem[lidx_t];
  way_t way_mem[BUCKET_RAMS][BUCKETS][WAYS];
  word_t bmp_mem[bmp_addr_t];
  hdr_t hdr_mem[NUM_INSTRUMENTS];

  // model of one auction's book: orders by side and position in time order
  int book[2][LADDER_TICKS][$];
  qty_t m_leaves[ORDER_SPACE];
  qty_t m_shown[ORDER_SPACE];
  qty_t m_display[ORDER_SPACE];
  qty_t m_qty[ORDER_SPACE];
  handle_t m_handle[ORDER_SPACE];
  part_t m_part[ORDER_SPACE];
  clord_t m_clord[ORDER_SPACE];
  bit m_live[ORDER_SPACE];
  bit m_used[ORDER_SPACE];
  int instrument;
  int base_index;
  longint price_base;
  longint tick;
  int ref_index;
  core_msg_t msg;
  seq_t next_seq = 1;

  // expected outputs of the walk
  report_t exp_rpt[$];
  md_event_t exp_md[$];
  bit exp_unlink[ORDER_SPACE];
  bit got_unlink[ORDER_SPACE];
  bit level_deleted[2][LADDER_TICKS];

  int errors = 0;
  longint cycle = 0;
  int auctions = 0;
  int crossed = 0;
  int fills = 0;
  int refreshes = 0;
  int moves = 0;
  int hidden_fills = 0;
  int whole_icebergs = 0;
  int hidden_priced = 0;
  int both_refresh_side = 0;
  int marginal_beyond = 0;
  int resets_done = 0;
  int wide_priced = 0;
  int wide_cuts = 0;
  int wide_volumes = 0;
  // directed books that must reach a case of levels above 32 bits
  bit wide_must_price;
  bit wide_must_cut;
  bit back_seen;
  hdr_t back_hdr;

  `include "tb_common.svh"

  // cover points of the test plan: each case of the uncross rules for icebergs
  typedef enum int {
    CUT_REFRESH_MOVED,
    CUT_REFRESH_ALONE,
    CUT_HIDDEN_FILL,
    CUT_WHOLE_ICEBERG,
    CUT_BEYOND_PRICE,
    CUT_HIDDEN_PRICE,
    CUT_REFRESH_OTHER_ENDS,
    CUT_WIDE_PRICE,
    CUT_WIDE_LEVEL,
    CUT_WIDE_VOLUME
  } cut_case_e;

  covergroup auction_cut_cover with function sample (cut_case_e which);
    auction_cut: coverpoint which {
      bins refresh_moved = {CUT_REFRESH_MOVED};
      bins refresh_alone = {CUT_REFRESH_ALONE};
      bins hidden_fill = {CUT_HIDDEN_FILL};
      bins whole_iceberg = {CUT_WHOLE_ICEBERG};
      bins beyond_price = {CUT_BEYOND_PRICE};
      bins hidden_price = {CUT_HIDDEN_PRICE};
      bins refresh_other_ends = {CUT_REFRESH_OTHER_ENDS};
      bins wide_price = {CUT_WIDE_PRICE};
      bins wide_level = {CUT_WIDE_LEVEL};
      bins wide_volume = {CUT_WIDE_VOLUME};
    }
  endgroup

  auction_cut_cover cut_seen = new();

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d auction %0d: %s", cycle, auctions, message);
    end
  endfunction

  function automatic bit coin(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic price_t price_of(int p);
    return price_t'(price_base + longint'(p) * tick);
  endfunction

  function automatic key_t key_of(int side, int p);
    return {instr_t'(instrument), side_e'(side), circular_pos(pos_t'(p), pos_t'(base_index), LADDER_W)};
  endfunction

  function automatic bmp_addr_t word_addr(int side, int word);
    return bitmap_addr(instr_t'(instrument), side_e'(side),
                       circular_word(widx_t'(word), pos_t'(base_index), WORD_W), INSTR_IDX_W,
                       WORD_W);
  endfunction

  function automatic int word_index(int word);
    return int'(circular_word(widx_t'(word), pos_t'(base_index), WORD_W));
  endfunction

  // level lookup in the way RAMs, as the core's buckets hold it
  function automatic bit find_level(int side, int p, output lidx_t index);
    key_t key = key_of(side, p);
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      int b = int'(level_hash(key, r == 0 ? HASH_MUL_0 : HASH_MUL_1) >> (32 - BUCKET_W));
      for (int w = 0; w < WAYS; w++) begin
        if (way_mem[r][b][w].valid && way_mem[r][b][w].key == key) begin
          index = lidx_t'({1'(r), BUCKET_W'(b), 2'(w)});
          return 1'b1;
        end
      end
    end
    index = '0;
    return 1'b0;
  endfunction

  function automatic bit place_level(int side, int p, output lidx_t index);
    key_t key = key_of(side, p);
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      int b = int'(level_hash(key, r == 0 ? HASH_MUL_0 : HASH_MUL_1) >> (32 - BUCKET_W));
      for (int w = 0; w < WAYS; w++) begin
        if (!way_mem[r][b][w].valid) begin
          way_mem[r][b][w] = '{valid: 1'b1, key: key};
          index = lidx_t'({1'(r), BUCKET_W'(b), 2'(w)});
          return 1'b1;
        end
      end
    end
    index = '0;
    return 1'b0;
  endfunction

  function automatic longint unsigned level_total(int side, int p);
    longint unsigned sum = 0;
    for (int k = 0; k < book[side][p].size(); k++) sum += m_leaves[book[side][p][k]];
    return sum;
  endfunction

  function automatic longint unsigned level_shown(int side, int p);
    longint unsigned sum = 0;
    for (int k = 0; k < book[side][p].size(); k++) sum += m_shown[book[side][p][k]];
    return sum;
  endfunction

  function automatic int new_order(int side, int p, longint unsigned total, longint unsigned shown,
                                   longint unsigned display);
    int idx;
    do idx = $urandom_range(ORDER_SPACE - 1); while (m_used[idx]);
    m_used[idx] = 1'b1;
    m_live[idx] = 1'b1;
    m_leaves[idx] = qty_t'(total);
    m_shown[idx] = qty_t'(shown);
    m_display[idx] = qty_t'(display);
    m_qty[idx] = qty_t'(total + longint'($urandom_range(3)) * (display == 0 ? 1 : display));
    if (m_qty[idx] < m_leaves[idx]) m_qty[idx] = m_leaves[idx];
    m_handle[idx] = make_handle(12, handle_t'(idx), handle_t'($urandom));
    m_part[idx] = part_t'($urandom_range(200));
    m_clord[idx] = {$urandom, $urandom};
    book[side][p].push_back(idx);
    return idx;
  endfunction

  // an iceberg as it rests: shown at most its display quantity, and its whole remaining quantity
  // once that is smaller
  function automatic void add_iceberg(int side, int p, longint unsigned total,
                                      longint unsigned display, longint unsigned shown = 0);
    int idx;
    if (shown == 0 || shown > display) shown = display;
    if (shown > total) shown = total;
    idx = new_order(side, p, total, shown, display);
  endfunction

  function automatic void add_plain(int side, int p, longint unsigned total);
    int idx;
    idx = new_order(side, p, total, total, 0);
  endfunction

  function automatic void clear_book();
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < LADDER_TICKS; p++) begin
        book[s][p].delete();
        level_deleted[s][p] = 1'b0;
      end
    end
    for (int k = 0; k < ORDER_SPACE; k++) begin
      m_used[k] = 1'b0;
      m_live[k] = 1'b0;
      exp_unlink[k] = 1'b0;
      got_unlink[k] = 1'b0;
    end
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      for (int b = 0; b < BUCKETS; b++) begin
        for (int w = 0; w < WAYS; w++) begin
          // levels of other instruments stay, so a lookup must match the whole key
          if (way_mem[r][b][w].key[KEY_W-2-:INSTR_W] == instr_t'(instrument) || coin(30)) begin
            way_mem[r][b][w].valid = 1'b0;
          end
        end
      end
    end
  endfunction

  // the RAM images of the model's book; stale bits lie in words whose summary bit is clear
  function automatic bit write_book();
    hdr_t hdr = '0;
    hdr.base_index = pos_t'(base_index);
    for (int s = 0; s < 2; s++) begin
      for (int word = 0; word < WORDS; word++) begin
        word_t bits = '0;
        for (int b = 0; b < WORD_TICKS; b++) begin
          if (book[s][word*WORD_TICKS+b].size() != 0) bits[b] = 1'b1;
        end
        if (bits != '0) begin
          hdr.summary[s][word_index(word)] = 1'b1;
          bmp_mem[word_addr(s, word)] = bits;
        end else if (coin(30)) begin
          bmp_mem[word_addr(s, word)] = {$urandom, $urandom};
        end
      end
      for (int p = 0; p < LADDER_TICKS; p++) begin
        lidx_t index;
        int n = book[s][p].size();
        if (n == 0) continue;
        if (!place_level(s, p, index)) return 1'b0;
        lvl_mem[index] = '{
            price: price_of(p),
            qty: level_qty_t'(level_total(s, p)),
            shown: level_qty_t'(level_shown(s, p)),
            count: qty_t'(n),
            head: oidx_t'(book[s][p][0]),
            tail: oidx_t'(book[s][p][n-1]),
            top: 1'($urandom)
        };
        for (int k = 0; k < n; k++) begin
          int idx = book[s][p][k];
          ord_rec_t rec = '0;
          rec.live = 1'b1;
          rec.handle = m_handle[idx];
          rec.participant = m_part[idx];
          rec.instrument = instr_t'(instrument);
          rec.side = side_e'(s);
          rec.clord_id = m_clord[idx];
          rec.price = price_of(p);
          rec.qty = m_qty[idx];
          rec.leaves = m_leaves[idx];
          rec.shown = m_shown[idx];
          rec.display = m_display[idx];
          rec.level = index;
          rec.cidx = circular_pos(pos_t'(p), pos_t'(base_index), LADDER_W);
          ord_mem[oidx_t'(idx)] = rec;
          // the next link of a tail and the previous link of a head hold stale data
          next_mem[oidx_t'(idx)] = (k + 1 < n) ? oidx_t'(book[s][p][k+1]) : oidx_t'($urandom);
          prev_mem[oidx_t'(idx)] = (k > 0) ? oidx_t'(book[s][p][k-1]) : oidx_t'($urandom);
        end
      end
    end
    hdr_mem[instrument] = hdr;
    return 1'b1;
  endfunction

  function automatic void expect_fill(int idx, int side, price_t price, qty_t quantity);
    report_t r = '0;
    r.port = msg.port;
    r.rpt_type = RPT_FILL;
    r.reason = RSN_NONE;
    r.side = side_e'(side);
    r.late = msg.late;
    r.done = m_leaves[idx] == 0;
    r.participant = m_part[idx];
    r.instrument = instr_t'(instrument);
    r.seq = msg.seq;
    r.clord_id = m_clord[idx];
    r.handle = m_handle[idx];
    r.price = price;
    r.qty = quantity;
    r.leaves = m_leaves[idx];
    exp_rpt.push_back(r);
  endfunction

  // a level change carries bits [63:32] of the level quantity in word_c, a level delete no words
  function automatic void expect_md(md_type_e md_type, int side, price_t price,
                                    longint unsigned quantity, qty_t count);
    md_event_t e = '0;
    e.md_type = md_type;
    if (quantity[63:32] != 0 && md_type == MD_LEVEL_CHANGE) e.md_type = MD_LEVEL_CHANGE_WIDE;
    e.side = side_e'(side);
    e.instrument = instr_t'(instrument);
    e.seq = msg.seq;
    e.price = price;
    e.qty_a = quantity[31:0];
    e.qty_b = count;
    e.qty_c = quantity[63:32];
    exp_md.push_back(e);
  endfunction

  // the uncross from the specification: the price rules on total quantities, then the fills.
  // A full side is filled whole. The other side is cut at its last executable level, which
  // takes the two passes: shown quantities in time order to the tail it had when reached, each
  // refresh moving its order behind the tail, then the refreshed orders in time order.
  function automatic void model_uncross();
    longint unsigned buys[LADDER_TICKS];
    longint unsigned sells[LADDER_TICKS];
    longint unsigned shown_buys[LADDER_TICKS];
    longint unsigned shown_sells[LADDER_TICKS];
    longint unsigned wrapped_buys[LADDER_TICKS];
    longint unsigned wrapped_sells[LADDER_TICKS];
    bit wide_book;
    longint unsigned best_volume;
    longint unsigned best_imbalance;
    longint unsigned left;
    int best_distance;
    int chosen;
    int shown_chosen;
    price_t price;
    md_event_t e;
    // cursors: levels in walk order, the level and order under each
    int levels[2][$];
    int at_level[2];
    bit passes[2];
    bit hidden[2];
    int arrival_tail[2];
    int order[2];
    longint unsigned chunk[2];
    // a side whose executable quantity is above the volume is cut at its last executable level
    int cut_level[2];

    for (int p = 0; p < LADDER_TICKS; p++) begin
      buys[p] = level_total(SIDE_BUY, p);
      sells[p] = level_total(SIDE_SELL, p);
      shown_buys[p] = level_shown(SIDE_BUY, p);
      shown_sells[p] = level_shown(SIDE_SELL, p);
      wrapped_buys[p] = buys[p] & QTY_MAX;
      wrapped_sells[p] = sells[p] & QTY_MAX;
    end
    wide_book = 1'b0;
    for (int p = 0; p < LADDER_TICKS; p++) wide_book |= buys[p] > QTY_MAX || sells[p] > QTY_MAX;
    chosen = choose_price(buys, sells, best_volume, best_imbalance);

    // a level above 32 bits decides the price when its low 32 bits alone would give another
    if (wide_book && chosen >= 0) begin
      longint unsigned v;
      longint unsigned i;
      if (choose_price(wrapped_buys, wrapped_sells, v, i) != chosen) begin
        wide_priced++;
        cut_seen.sample(CUT_WIDE_PRICE);
      end else if (wide_must_price) begin
        fail("levels cut to 32 bits give the same price");
      end
      if (best_volume > QTY_MAX && best_imbalance > QTY_MAX) begin
        wide_volumes++;
        cut_seen.sample(CUT_WIDE_VOLUME);
      end
    end
    begin
      longint unsigned v;
      longint unsigned i;
      shown_chosen = choose_price(shown_buys, shown_sells, v, i);
      if (chosen >= 0 && shown_chosen != chosen) begin
        hidden_priced++;
        cut_seen.sample(CUT_HIDDEN_PRICE);
      end
    end

    e = '0;
    e.md_type = MD_AUCTION;
    e.side = SIDE_BUY;
    e.instrument = instr_t'(instrument);
    e.seq = msg.seq;
    if (chosen < 0) begin
      e.price = msg.call_price;
      exp_md.push_back(e);
      return;
    end
    crossed++;
    price = price_of(chosen);
    begin
      longint unsigned b = 0;
      longint unsigned s = 0;
      for (int q = chosen; q < LADDER_TICKS; q++) b += buys[q];
      for (int q = 0; q <= chosen; q++) s += sells[q];
      e.qty_c = (s > b) ? 1 : 0;
      cut_level = '{-1, -1};
      if (b > best_volume) begin
        for (int q = chosen; q < LADDER_TICKS && cut_level[SIDE_BUY] < 0; q++) begin
          if (buys[q] != 0) cut_level[SIDE_BUY] = q;
        end
      end
      if (s > best_volume) begin
        for (int q = chosen; q >= 0 && cut_level[SIDE_SELL] < 0; q--) begin
          if (sells[q] != 0) cut_level[SIDE_SELL] = q;
        end
      end
    end
    e.price = price;
    e.qty_a = best_volume[31:0];
    e.qty_b = best_imbalance[31:0];
    e.qty_e = best_volume[63:32];
    e.qty_f = best_imbalance[63:32];
    exp_md.push_back(e);

    for (int p = LADDER_TICKS - 1; p >= chosen; p--) if (buys[p] != 0) levels[SIDE_BUY].push_back(p);
    for (int p = 0; p <= chosen; p++) if (sells[p] != 0) levels[SIDE_SELL].push_back(p);
    at_level = '{-1, -1};
    order = '{-1, -1};
    left = best_volume;
    while (left > 0) begin
      longint unsigned q;
      bit [1:0] chunk_end;
      for (int s = 0; s < 2; s++) begin
        if (order[s] >= 0) continue;
        if (at_level[s] < 0) begin
          at_level[s] = levels[s].pop_front();
          passes[s] = at_level[s] == cut_level[s];
          hidden[s] = 1'b0;
          arrival_tail[s] = book[s][at_level[s]][$];
          // a cut level above 32 bits whose low 32 bits alone would not pass the volume left
          if (passes[s] && level_total(s, at_level[s]) > QTY_MAX) begin
            if ((level_total(s, at_level[s]) & QTY_MAX) <= left) begin
              wide_cuts++;
              cut_seen.sample(CUT_WIDE_LEVEL);
            end else if (wide_must_cut) begin
              fail("the cut level's low 32 bits pass the volume left");
            end
          end
          if (passes[s] && (s == SIDE_BUY ? at_level[s] > chosen : at_level[s] < chosen)) begin
            marginal_beyond++;
            cut_seen.sample(CUT_BEYOND_PRICE);
          end
        end
        order[s] = book[s][at_level[s]][0];
        chunk[s] = (passes[s] && !hidden[s]) ? m_shown[order[s]] : m_leaves[order[s]];
        if (passes[s] && hidden[s]) begin
          hidden_fills++;
          cut_seen.sample(CUT_HIDDEN_FILL);
        end
        if (!passes[s] && m_display[order[s]] != 0 && m_leaves[order[s]] > m_shown[order[s]]) begin
          whole_icebergs++;
          cut_seen.sample(CUT_WHOLE_ICEBERG);
        end
      end

      q = (chunk[SIDE_BUY] < chunk[SIDE_SELL]) ? chunk[SIDE_BUY] : chunk[SIDE_SELL];
      left -= q;
      fills++;
      for (int s = 0; s < 2; s++) begin
        int idx = order[s];
        bit shown_pass = passes[s] && !hidden[s];
        chunk[s] -= q;
        chunk_end[s] = chunk[s] == 0;
        m_leaves[idx] -= qty_t'(q);
        if (shown_pass) m_shown[idx] -= qty_t'(q);
        if (m_leaves[idx] == 0) m_shown[idx] = 0;
        expect_fill(idx, s, price, qty_t'(q));
      end

      // orders that leave their cursor, the level deleted or sent at the end, the buy side first
      if (chunk_end == 2'b11 && (m_leaves[order[0]] != 0 || m_leaves[order[1]] != 0)) begin
        both_refresh_side++;
        cut_seen.sample(CUT_REFRESH_OTHER_ENDS);
      end
      for (int s = 0; s < 2; s++) begin
        int idx = order[s];
        int p = at_level[s];
        bit shown_pass = passes[s] && !hidden[s];
        if (chunk_end[s]) begin
          if (m_leaves[idx] == 0) begin
            void'(book[s][p].pop_front());
            m_live[idx] = 1'b0;
            exp_unlink[idx] = 1'b1;
          end else begin
            refreshes++;
            m_shown[idx] = (m_display[idx] < m_leaves[idx]) ? m_display[idx] : m_leaves[idx];
            if (book[s][p].size() > 1) begin
              moves++;
              cut_seen.sample(CUT_REFRESH_MOVED);
              void'(book[s][p].pop_front());
              book[s][p].push_back(idx);
            end else begin
              cut_seen.sample(CUT_REFRESH_ALONE);
            end
          end
          if (shown_pass && idx == arrival_tail[s]) hidden[s] = 1'b1;
          order[s] = -1;
        end
        if (book[s][p].size() == 0) begin
          expect_md(MD_LEVEL_DELETE, s, price_of(p), '0, '0);
          level_deleted[s][p] = 1'b1;
          at_level[s] = -1;
        end else if (left == 0) begin
          if (order[s] >= 0 && m_leaves[order[s]] < m_shown[order[s]]) begin
            m_shown[order[s]] = m_leaves[order[s]];
          end
          expect_md(MD_LEVEL_CHANGE, s, price_of(p), level_shown(s, p), qty_t'(book[s][p].size()));
        end
      end
    end
  endfunction

  // the four rules: largest volume, smallest imbalance, nearest the reference, lowest
  function automatic int choose_price(longint unsigned buys[LADDER_TICKS],
                                      longint unsigned sells[LADDER_TICKS],
                                      output longint unsigned best_volume,
                                      output longint unsigned best_imbalance);
    int chosen = -1;
    int best_distance = 0;
    best_volume = 0;
    best_imbalance = 0;
    for (int p = 0; p < LADDER_TICKS; p++) begin
      longint unsigned b = 0;
      longint unsigned s = 0;
      longint unsigned v;
      longint unsigned imbalance;
      int distance;
      if (buys[p] == 0 && sells[p] == 0) continue;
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
    return chosen;
  endfunction

  // the book after the walk, from the RAMs: every level left, its orders by their links, and
  // every deleted level gone from the buckets, bitmap and summary
  function automatic void check_book();
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < LADDER_TICKS; p++) begin
        lidx_t index;
        bit found = find_level(s, p, index);
        int n = book[s][p].size();
        bit bit_set = bmp_mem.exists(word_addr(s, p / WORD_TICKS))
            && bmp_mem[word_addr(s, p / WORD_TICKS)][p%WORD_TICKS]
            && back_hdr.summary[s][word_index(p/WORD_TICKS)];
        if (n == 0) begin
          if (found) fail($sformatf("side %0d position %0d: level left in the buckets", s, p));
          if (bit_set) fail($sformatf("side %0d position %0d: bitmap bit left set", s, p));
          continue;
        end
        if (!found || !bit_set) begin
          fail($sformatf("side %0d position %0d: level lost (way %0d, bit %0d)", s, p, found,
                         bit_set));
          continue;
        end
        begin
          lvl_rec_t level = lvl_mem[index];
          int idx;
          if (level.qty != level_qty_t'(level_total(s, p))
              || level.shown != level_qty_t'(level_shown(s, p))
              || level.count != qty_t'(n) || level.price != price_of(p)
              || level.head != oidx_t'(book[s][p][0]) || level.tail != oidx_t'(book[s][p][n-1]))
          begin
            fail($sformatf(
                 "side %0d position %0d: level total %0d shown %0d count %0d head %0d tail %0d, want %0d %0d %0d %0d %0d",
                 s, p, level.qty, level.shown, level.count, level.head, level.tail,
                 level_total(s, p), level_shown(s, p), n, book[s][p][0], book[s][p][n-1]));
          end
          idx = int'(level.head);
          for (int k = 0; k < n; k++) begin
            ord_rec_t rec = ord_mem[oidx_t'(book[s][p][k])];
            if (idx != book[s][p][k]) begin
              fail($sformatf("side %0d position %0d: order %0d of the level is %0d, want %0d", s,
                             p, k, idx, book[s][p][k]));
              break;
            end
            if (k > 0 && prev_mem[oidx_t'(idx)] != oidx_t'(book[s][p][k-1])) begin
              fail($sformatf("order %0d: previous link %0d, want %0d", idx, prev_mem[oidx_t'(idx)],
                             book[s][p][k-1]));
            end
            if (!rec.live || rec.leaves != m_leaves[idx] || rec.shown != m_shown[idx]
                || rec.display != m_display[idx] || rec.handle != m_handle[idx]) begin
              fail($sformatf("order %0d: live %0d leaves %0d shown %0d, want %0d %0d", idx,
                             rec.live, rec.leaves, rec.shown, m_leaves[idx], m_shown[idx]));
            end
            if (k + 1 < n) idx = int'(next_mem[oidx_t'(idx)]);
          end
        end
      end
    end
    for (int k = 0; k < ORDER_SPACE; k++) begin
      if (m_used[k] && !m_live[k] && ord_mem[oidx_t'(k)].live) begin
        fail($sformatf("order %0d ended but its record is live", k));
      end
      if (exp_unlink[k] != got_unlink[k]) begin
        fail($sformatf("order %0d: unlinked %0d, want %0d", k, got_unlink[k], exp_unlink[k]));
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int word = 0; word < WORDS; word++) begin
        bit any = 1'b0;
        for (int b = 0; b < WORD_TICKS; b++) any |= book[s][word*WORD_TICKS+b].size() != 0;
        if (back_hdr.summary[s][word_index(word)] != any) begin
          fail($sformatf("side %0d word %0d: summary bit %0d, want %0d", s, word,
                         back_hdr.summary[s][word_index(word)], any));
        end
      end
    end
    if (exp_rpt.size() != 0) fail($sformatf("%0d reports missing", exp_rpt.size()));
    if (exp_md.size() != 0) fail($sformatf("%0d market data records missing", exp_md.size()));
  endfunction

  // the core's part: a step asked for is issued when the round robin allows, executed in the next
  // enabled cycle with the data of its reads, and its writes land at the end of that cycle
  bit step_out;
  plan_t step_plan;

  function automatic book_rd_t read_book(plan_t p);
    book_rd_t data;
    data = book_rd_t'(random_wide());
    if (p.ord_rd) begin
      data.ord = ord_mem.exists(p.ord_addr) ? ord_mem[p.ord_addr] : ord_rec_t'({8{$urandom}});
    end
    if (p.next_rd) begin
      data.next = next_mem.exists(p.link_addr) ? next_mem[p.link_addr] : oidx_t'($urandom);
    end
    if (p.prev_rd) begin
      data.prev = prev_mem.exists(p.link_addr) ? prev_mem[p.link_addr] : oidx_t'($urandom);
    end
    if (p.lvl_rd) begin
      data.lvl = lvl_mem.exists(p.lvl_addr) ? lvl_mem[p.lvl_addr] : lvl_rec_t'({8{$urandom}});
    end
    if (p.bkt_rd) begin
      for (int r = 0; r < BUCKET_RAMS; r++) begin
        for (int w = 0; w < WAYS; w++) begin
          data.way[r][w] = way_mem[r][p.bkt_addr[r][BUCKET_W-1:0]][w];
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (p.bmp_rd[s]) begin
        data.bmp[s] = bmp_mem.exists(p.bmp_addr[s]) ? bmp_mem[p.bmp_addr[s]] : word_t'({$urandom, $urandom});
      end
    end
    return data;
  endfunction

  function automatic void take_step(auction_step_t st);
    writes_t w = st.writes;
    if (w.ord_wr) ord_mem[w.ord_addr] = w.ord_data;
    if (w.next_wr) next_mem[w.next_addr] = w.next_data;
    if (w.prev_wr) prev_mem[w.prev_addr] = w.prev_data;
    if (w.lvl_wr) lvl_mem[w.lvl_addr] = w.lvl_data;
    if (w.way_wr) way_mem[w.way_sel>>WAY_W][w.way_addr[BUCKET_W-1:0]][w.way_sel[WAY_W-1:0]] = w.way_data;
    if (w.bmp_wr) bmp_mem[w.bmp_addr] = w.bmp_data;
    if (w.hdr_wr) hdr_mem[instrument] = w.hdr_data;
    if (w.next_wr && w.next_addr == w.next_data) fail("a next link points at its own order");

    for (int s = 0; s < 2; s++) begin
      if (st.rpt_valid[s]) begin
        report_t r = st.rpt[s];
        if (exp_rpt.size() == 0) begin
          fail($sformatf("unexpected fill report side %0d handle %h qty %0d", r.side, r.handle,
                         r.qty));
        end else begin
          report_t e = exp_rpt.pop_front();
          if (r != e) begin
            fail($sformatf(
                 "report: type %0d side %0d done %0d handle %h px %0d qty %0d leaves %0d, want type %0d side %0d done %0d handle %h px %0d qty %0d leaves %0d",
                 r.rpt_type, r.side, r.done, r.handle, r.price, r.qty, r.leaves, e.rpt_type,
                 e.side, e.done, e.handle, e.price, e.qty, e.leaves));
          end
        end
      end
      if (st.unlink_valid[s]) begin
        int idx = int'(st.unlink_index[s]);
        if (idx >= ORDER_SPACE || got_unlink[idx]) begin
          fail($sformatf("order %0d unlinked twice or out of range", idx));
        end else begin
          got_unlink[idx] = 1'b1;
          if (ord_mem[oidx_t'(idx)].live) fail($sformatf("order %0d unlinked before its write", idx));
        end
      end
    end
    if (st.md_valid) begin
      if (exp_md.size() == 0) begin
        fail($sformatf("unexpected market data type %0d side %0d", st.md.md_type, st.md.side));
      end else begin
        md_event_t e = exp_md.pop_front();
        if (st.md != e) begin
          fail($sformatf(
               "market data: type %0d side %0d px %0d a %0d b %0d c %0d e %0d f %0d, want type %0d side %0d px %0d a %0d b %0d c %0d e %0d f %0d",
               st.md.md_type, st.md.side, st.md.price, st.md.qty_a, st.md.qty_b, st.md.qty_c,
               st.md.qty_e, st.md.qty_f, e.md_type, e.side, e.price, e.qty_a, e.qty_b, e.qty_c,
               e.qty_e, e.qty_f));
        end
      end
    end
    if (st.back) begin
      back_seen = 1'b1;
      back_hdr  = st.hdr;
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      core_en = coin(en_pct);
      exec = 1'b0;
      issued = 1'b0;
      if (!rst_n) begin
        step_out = 1'b0;
      end else if (core_en) begin
        if (step_out) begin
          exec = 1'b1;
          rd = read_book(step_plan);
          take_step(step);
          step_out = 1'b0;
        end else if (req && coin(issue_pct)) begin
          issued = 1'b1;
          step_plan = plan;
          step_out = 1'b1;
          if (req_ctx != start_ctx) fail("step asked for another context");
        end
      end
    end
  end

  // one uncross of the model's book
  task automatic run_auction();
    if (!write_book()) begin
      $display("note: buckets full, book skipped");
      return;
    end
    msg = '0;
    msg.kind = KIND_ADMIN;
    msg.admin_op = ADMIN_INSTR_PHASE;
    msg.instrument = instr_t'(instrument);
    msg.seq = next_seq++;
    msg.port = port_t'($urandom);
    msg.late = 1'($urandom);
    msg.cidx = pos_t'(ref_index);
    msg.call_price = price_of(ref_index);
    exp_rpt.delete();
    exp_md.delete();
    model_uncross();
    back_seen = 1'b0;

    @(negedge clk);
    while (busy) @(negedge clk);
    start_ctx = CTX_W'($urandom_range(NUM_CONTEXTS - 1));
    start_msg = msg;
    start_hdr = hdr_mem[instrument];
    do begin
      start = 1'b1;
      @(posedge clk);
    end while (!core_en);
    #1 start = 1'b0;

    // a reset in mid-walk leaves a book half uncrossed, so the next book is written afresh
    if (coin(reset_pct)) begin
      int delay = $urandom_range(200, 1);
      for (int c = 0; c < delay && !back_seen; c++) @(negedge clk);
      if (!back_seen) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        if (busy || req) fail("the walk is busy in reset");
        rst_n = 1'b1;
        resets_done++;
        exp_rpt.delete();
        exp_md.delete();
        return;
      end
    end
    while (!back_seen) @(negedge clk);
    auctions++;
    check_book();
  endtask

  function automatic void new_book_frame();
    instrument = $urandom_range(NUM_INSTRUMENTS - 1);
    base_index = WORD_TICKS * $urandom_range(WORDS - 1);
    price_base = longint'($urandom_range(5000));
    tick = longint'($urandom_range(5, 1));
    wide_must_price = 1'b0;
    wide_must_cut = 1'b0;
    clear_book();
  endfunction

  // directed books: icebergs on both sides whose hidden quantity decides the price, with the
  // full side filled whole and the other side's level at the price taken by both passes
  task automatic directed(int which);
    new_book_frame();
    case (which)
      // buy side surplus: the buy level at the price takes both passes
      0: begin
        add_iceberg(SIDE_SELL, 100, 30, 5);
        add_plain(SIDE_SELL, 102, 10);
        add_plain(SIDE_BUY, 103, 12);
        add_iceberg(SIDE_BUY, 101, 40, 4);
        add_plain(SIDE_BUY, 101, 3);
        add_iceberg(SIDE_BUY, 101, 20, 6);
        ref_index = 101;
      end
      // the mirror: sell side surplus
      1: begin
        add_iceberg(SIDE_BUY, 104, 30, 5);
        add_plain(SIDE_BUY, 102, 10);
        add_plain(SIDE_SELL, 101, 12);
        add_iceberg(SIDE_SELL, 103, 40, 4);
        add_plain(SIDE_SELL, 103, 3);
        add_iceberg(SIDE_SELL, 103, 20, 6);
        ref_index = 103;
      end
      // icebergs of equal display on both sides, no imbalance: both filled whole, no refresh
      2: begin
        add_iceberg(SIDE_BUY, 100, 20, 5);
        add_iceberg(SIDE_SELL, 100, 20, 5);
        add_iceberg(SIDE_BUY, 101, 7, 2);
        add_iceberg(SIDE_SELL, 99, 7, 3);
        ref_index = 50;
      end
      // a refresh in the fill that ends the other side's order, and a refresh that
      // leaves its order alone at the level
      3: begin
        add_plain(SIDE_SELL, 200, 4);
        add_plain(SIDE_SELL, 200, 6);
        add_iceberg(SIDE_BUY, 200, 50, 4);
        add_iceberg(SIDE_BUY, 200, 50, 3, 2);
        ref_index = 200;
      end
      // an iceberg alone at the level: refreshed where it stands, then the hidden pass
      4: begin
        add_plain(SIDE_SELL, 300, 9);
        add_iceberg(SIDE_BUY, 300, 100, 2);
        ref_index = 300;
      end
      // equal volume and imbalance at two positions and the nearer one has no buys, so the
      // buy level above the price is the one the volume ends inside
      5: begin
        add_plain(SIDE_SELL, 100, 5);
        add_iceberg(SIDE_BUY, 101, 10, 2);
        add_iceberg(SIDE_BUY, 101, 6, 3);
        ref_index = 90;
      end
      // a hidden fill that leaves less than the refreshed shown quantity
      6: begin
        add_plain(SIDE_SELL, 100, 8);
        add_iceberg(SIDE_BUY, 100, 10, 6);
        ref_index = 100;
      end
      // a buy level above 32 bits decides the price: its low 32 bits alone would put the price
      // at the lowest sell. The level is left above 32 bits.
      8: begin
        add_plain(SIDE_BUY, 130, QTY_MAX);
        add_iceberg(SIDE_BUY, 130, QTY_MAX, 9);
        add_plain(SIDE_BUY, 130, 3);
        add_plain(SIDE_SELL, 105, 3);
        add_plain(SIDE_SELL, 125, 64'h8000_0000);
        ref_index = 100;
        wide_must_price = 1'b1;
      end
      // the mirror: a sell level above 32 bits
      9: begin
        add_iceberg(SIDE_SELL, 105, QTY_MAX, 12);
        add_plain(SIDE_SELL, 105, QTY_MAX);
        add_plain(SIDE_SELL, 105, 3);
        add_plain(SIDE_BUY, 130, 3);
        add_plain(SIDE_BUY, 110, 64'h8000_0000);
        ref_index = 150;
        wide_must_price = 1'b1;
      end
      // a buy cut level above 32 bits whose low 32 bits are below the volume left, taken in its
      // two passes against a full sell side that is itself above 32 bits
      10: begin
        add_plain(SIDE_SELL, 200, QTY_MAX);
        add_iceberg(SIDE_SELL, 200, 20, 3);
        add_iceberg(SIDE_BUY, 200, QTY_MAX, 7);
        add_plain(SIDE_BUY, 200, QTY_MAX);
        add_iceberg(SIDE_BUY, 200, 10, 4);
        ref_index = 200;
        wide_must_cut = 1'b1;
      end
      // the mirror: a sell cut level above 32 bits
      11: begin
        add_plain(SIDE_BUY, 200, QTY_MAX);
        add_iceberg(SIDE_BUY, 200, 20, 3);
        add_iceberg(SIDE_SELL, 200, QTY_MAX, 7);
        add_plain(SIDE_SELL, 200, QTY_MAX);
        add_iceberg(SIDE_SELL, 200, 10, 4);
        ref_index = 200;
        wide_must_cut = 1'b1;
      end
      // volume and imbalance above 32 bits from levels above 32 bits, with a full sell side and
      // a buy cut level above 32 bits
      12: begin
        repeat (5) add_plain(SIDE_BUY, 300, QTY_MAX);
        repeat (2) add_plain(SIDE_BUY, 302, QTY_MAX);
        repeat (3) add_plain(SIDE_SELL, 298, QTY_MAX);
        add_iceberg(SIDE_SELL, 299, QTY_MAX, 9);
        ref_index = 305;
        wide_must_cut = 1'b1;
      end
      // the same book of plain orders gives today's fills
      default: begin
        add_plain(SIDE_SELL, 100, 30);
        add_plain(SIDE_SELL, 102, 10);
        add_plain(SIDE_BUY, 103, 12);
        add_plain(SIDE_BUY, 101, 40);
        add_plain(SIDE_BUY, 101, 3);
        add_plain(SIDE_BUY, 101, 20);
        ref_index = 101;
      end
    endcase
    run_auction();
  endtask

  function automatic longint unsigned random_qty();
    if (coin(small_pct)) return longint'($urandom_range(6, 1));
    if (coin(wide_pct)) return QTY_MAX - longint'($urandom_range(1000));
    return longint'($urandom_range(300, 1));
  endfunction

  // random books around one position, icebergs among plain orders
  task automatic random_book();
    int centre;
    int spread;
    new_book_frame();
    spread = $urandom_range(8, 1);
    centre = $urandom_range(LADDER_TICKS - 1 - 2 * spread, 2 * spread);
    ref_index = coin(50) ? centre : $urandom_range(LADDER_TICKS - 1);
    for (int s = 0; s < 2; s++) begin
      int levels = $urandom_range(max_levels, coin(5) ? 0 : 1);
      for (int l = 0; l < levels; l++) begin
        int p = (s == SIDE_BUY) ? centre - spread + $urandom_range(2 * spread)
            : centre + spread - $urandom_range(2 * spread);
        int orders = $urandom_range(max_orders, 1);
        if (book[s][p].size() != 0) continue;
        for (int k = 0; k < orders; k++) begin
          longint unsigned total = random_qty();
          if (coin(iceberg_pct) && total > 1) begin
            longint unsigned display = longint'($urandom_range(int'(total - 1 > 20 ? 20 : total - 1), 1));
            add_iceberg(s, p, total, display, longint'($urandom_range(int'(display), 1)));
          end else begin
            add_plain(s, p, total);
          end
        end
      end
    end
    run_auction();
  endtask

  initial begin
    string name;
    void'($value$plusargs("en_pct=%d", en_pct));
    void'($value$plusargs("issue_pct=%d", issue_pct));
    void'($value$plusargs("iceberg_pct=%d", iceberg_pct));
    void'($value$plusargs("max_levels=%d", max_levels));
    void'($value$plusargs("max_orders=%d", max_orders));
    void'($value$plusargs("small_pct=%d", small_pct));
    void'($value$plusargs("directed=%d", directed_books));
    void'($value$plusargs("reset_pct=%d", reset_pct));
    void'($value$plusargs("wide_pct=%d", wide_pct));
    rst_n = 1'b0;
    start = 1'b0;
    start_ctx = '0;
    start_msg = '0;
    start_hdr = '0;
    rd = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      for (int b = 0; b < BUCKETS; b++) begin
        for (int w = 0; w < WAYS; w++) way_mem[r][b][w] = '{valid: 1'($urandom), key: key_t'($urandom)};
      end
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    if (directed_books != 0) begin
      for (int d = 0; d < DIRECTED; d++) directed(d);
    end
    for (int n = 0; n < COUNT; n++) random_book();

    $display("%0d auctions, %0d crossed, %0d fills; %0d refreshes, %0d moved to the tail, %0d hidden-pass orders, %0d icebergs filled whole",
             auctions, crossed, fills, refreshes, moves, hidden_fills, whole_icebergs);
    if (reset_pct != 0) $display("%0d resets in mid-walk", resets_done);
    $display("%0d prices decided by hidden quantity, %0d fills ending both chunks with a refresh, %0d levels taken in two passes beyond the price",
             hidden_priced, both_refresh_side, marginal_beyond);
    $display("%0d prices decided by a level above 32 bits, %0d cut levels above 32 bits whose low 32 bits would not pass, %0d volumes and imbalances above 32 bits",
             wide_priced, wide_cuts, wide_volumes);
    // books of plain orders only must still cross and fill; every other run must reach each
    // case of the iceberg rules and of levels above 32 bits
    if (reset_pct != 0 && resets_done == 0) begin
      fail("no reset fell in a walk");
    end
    if (iceberg_pct == 0 && directed_books == 0) begin
      finish_test(crossed > 0 && fills > 0 && marginal_beyond > 0 && wide_priced > 0
                  && wide_cuts > 0);
    end else begin
      finish_test(refreshes > 0 && moves > 0 && hidden_fills > 0 && whole_icebergs > 0
                  && hidden_priced > 0 && both_refresh_side > 0 && marginal_beyond > 0
                  && wide_priced > 0 && wide_cuts > 0 && wide_volumes > 0);
    end
  end

  // assertions
  a_issue_asked :
  assert property (@(posedge clk) disable iff (!rst_n) issued |-> req);

endmodule
