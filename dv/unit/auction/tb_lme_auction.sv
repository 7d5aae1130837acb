module tb_lme_auction #(
    parameter int LADDER_TICKS = 256,
    parameter int COUNT = 2000
);

  import lme_pkg::*;

  localparam int WATCHDOG = 400 * COUNT * LADDER_TICKS / 64 + 100_000;
  localparam longint unsigned QTY_MAX = 64'hFFFF_FFFF;
  // every order of the largest build at the largest quantity, both sides together
  localparam longint unsigned BOOK_MAX = 64'd262144 * QTY_MAX;
  localparam int WIDE_BOOKS = 16;
  localparam int DIRECTED = 13;

  // stimulus settings, from plusargs
  int gap_pct = 30;
  int en_pct = 85;
  int small_pct = 50;
  int cross_pct = 80;
  int max_levels = 40;
  int rate = 0;
  int resets = 1;
  int wide_pct = 5;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic start;
  logic book_cross;
  pos_t ref_pos;
  price_t ref_price;
  logic low_valid;
  logic low_ready;
  auc_level_t low;
  logic high_valid;
  logic high_ready;
  auc_level_t high;
  logic busy;
  logic done;
  auc_result_t result;

  always #5 clk = !clk;

  lme_auction u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_en        (core_en),
      .i_start     (start),
      .i_cross     (book_cross),
      .i_ref_pos   (ref_pos),
      .i_ref_price (ref_price),
      .i_low_valid (low_valid),
      .o_low_ready (low_ready),
      .i_low       (low),
      .i_high_valid(high_valid),
      .o_high_ready(high_ready),
      .i_high      (high),
      .o_busy      (busy),
      .o_done      (done),
      .o_result    (result)
  );

  // book of one auction: remaining quantity per position and side
  longint unsigned buy_qty[LADDER_TICKS];
  longint unsigned sell_qty[LADDER_TICKS];
  longint tick;
  longint base;
  int ref_index;
  auc_level_t low_items[$];
  auc_level_t high_items[$];

  int errors = 0;
  longint cycle = 0;
  int auctions = 0;
  int crossed = 0;
  int wide = 0;
  int wide_levels = 0;
  int wide_decided = 0;
  int wide_imbalance = 0;
  bit wide_must_decide;
  int decided_by[5];
  int worst_margin = 1 << 30;
  int largest_levels = 0;
  int largest_cycles = 0;

  `include "tb_common.svh"

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit coin(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic price_t price_of(int p);
    return price_t'(base + longint'(p) * tick);
  endfunction

  function automatic longint unsigned random_qty();
    if (coin(small_pct)) begin
      return longint'($urandom_range(4, 1));
    end
    if (coin(wide_pct)) begin
      return QTY_MAX + 1 + ({$urandom, $urandom} & ((64'd1 << $urandom_range(44, 33)) - 1));
    end
    if (coin(10)) begin
      return QTY_MAX - longint'($urandom_range(3));
    end
    return longint'($urandom_range(1, 1000));
  endfunction

  function automatic void clear_book();
    for (int p = 0; p < LADDER_TICKS; p++) begin
      buy_qty[p]  = 0;
      sell_qty[p] = 0;
    end
    wide_must_decide = 1'b0;
  endfunction

  // random book, crossed in most auctions, sometimes with an empty side
  task automatic make_book();
    int buys;
    int sells;
    int centre;
    int overlap;
    int spread;
    clear_book();
    tick = longint'($urandom_range(5, 1));
    base = longint'($urandom_range(2000)) - 1000;
    ref_index = $urandom_range(LADDER_TICKS - 1);
    buys = $urandom_range(max_levels);
    sells = $urandom_range(max_levels);
    if (coin(5)) buys = 0;
    if (coin(5)) sells = 0;
    spread  = $urandom_range(LADDER_TICKS / 4, 2);
    centre  = $urandom_range(LADDER_TICKS - 1 - spread, spread);
    overlap = coin(cross_pct) ? $urandom_range(spread) : -$urandom_range(spread, 1);
    for (int i = 0; i < buys; i++) begin
      int p;
      p = centre - spread + overlap + $urandom_range(spread);
      if (p >= 0 && p < LADDER_TICKS) buy_qty[p] += random_qty();
    end
    for (int i = 0; i < sells; i++) begin
      int p;
      p = centre + spread - overlap - $urandom_range(spread);
      if (p >= 0 && p < LADDER_TICKS) sell_qty[p] += random_qty();
    end
    if (coin(20)) ref_index = centre;
  endtask

  // a few books that reach each rule of the price choice
  task automatic make_directed(int which);
    clear_book();
    tick = 1;
    base = 100;
    wide_must_decide = which == 8 || which == 9;
    case (which)
      // one price gives the largest volume
      0: begin
        buy_qty[20] = 10;
        sell_qty[10] = 4;
        sell_qty[15] = 3;
        ref_index = 0;
      end
      // equal volume, the imbalance decides
      1: begin
        buy_qty[20] = 10;
        buy_qty[12] = 2;
        sell_qty[10] = 10;
        ref_index = 20;
      end
      // equal volume and imbalance, nearest the reference price
      2: begin
        buy_qty[20] = 10;
        sell_qty[10] = 10;
        ref_index = 19;
      end
      // equally near on both sides: the lower price
      3: begin
        buy_qty[20] = 10;
        sell_qty[10] = 10;
        ref_index = 15;
      end
      // no crossing
      4: begin
        buy_qty[10] = 5;
        sell_qty[11] = 5;
        ref_index = 40;
      end
      // one side empty
      5: begin
        buy_qty[10] = 5;
        ref_index   = 3;
      end
      // empty book
      6: begin
        ref_index = LADDER_TICKS - 1;
      end
      // a buy level above 32 bits decides the price: cut to 32 bits it would be one lot, and the
      // price would fall to the lowest sell
      8: begin
        buy_qty[30] = QTY_MAX + 2;
        sell_qty[5] = 3;
        sell_qty[25] = 64'h8000_0000;
        ref_index = 0;
      end
      // the mirror: a sell level above 32 bits
      9: begin
        sell_qty[5] = QTY_MAX + 2;
        buy_qty[30] = 3;
        buy_qty[10] = 64'h8000_0000;
        ref_index = 40;
      end
      // volume and imbalance above 32 bits, each from levels above 32 bits
      10: begin
        buy_qty[20] = 3 * (64'd1 << 40) + 7;
        sell_qty[10] = (64'd1 << 40) + 5;
        sell_qty[12] = 64'd1 << 36;
        ref_index = 11;
      end
      // the largest book with nearly all of it on the buy side: the imbalance uses every bit
      11: begin
        buy_qty[40] = BOOK_MAX - 5;
        sell_qty[30] = 5;
        ref_index = 35;
      end
      // the largest book split evenly: the volume uses every bit but one
      12: begin
        buy_qty[40] = BOOK_MAX / 2;
        sell_qty[30] = BOOK_MAX / 2 - 1;
        sell_qty[41] = 1;
        ref_index = 45;
      end
      // a run of equal volumes across several positions
      default: begin
        buy_qty[30] = 8;
        sell_qty[10] = 8;
        buy_qty[25] = 0;
        sell_qty[14] = 0;
        ref_index = 22;
        buy_qty[31] = 1;
        sell_qty[9] = 1;
      end
    endcase
  endtask

  // two to six levels near 32 bits on each side of one position, so that the volume at that
  // position passes 32 bits whatever the random stream gives, with small levels around them
  task automatic make_wide();
    int centre;
    int width;
    int p;
    clear_book();
    tick = longint'($urandom_range(5, 1));
    base = longint'($urandom_range(2000)) - 1000;
    width = $urandom_range(12, 6);
    centre = $urandom_range(LADDER_TICKS - 2 - width, width + 1);
    ref_index = $urandom_range(LADDER_TICKS - 1);
    for (int side = 0; side < 2; side++) begin
      int wanted;
      wanted = $urandom_range(6, 2);
      while (wanted > 0) begin
        p = side == 0 ? centre + $urandom_range(width) : centre - $urandom_range(width);
        if (side == 0 && buy_qty[p] == 0) begin
          buy_qty[p] = QTY_MAX - longint'($urandom_range(1000));
          wanted--;
        end else if (side == 1 && sell_qty[p] == 0) begin
          sell_qty[p] = QTY_MAX - longint'($urandom_range(1000));
          wanted--;
        end
      end
    end
    repeat ($urandom_range(max_levels)) begin
      p = centre - width - 1 + $urandom_range(2 * width + 2);
      if (coin(50)) begin
        if (buy_qty[p] == 0) buy_qty[p] = longint'($urandom_range(4, 1));
      end else if (sell_qty[p] == 0) begin
        sell_qty[p] = longint'($urandom_range(4, 1));
      end
    end
  endtask

  // the specification's rules over every occupied position. With wrap set, each level is cut to
  // its low 32 bits, as a 32-bit level record would hold it.
  task automatic reference(output auc_result_t expect_result, output int rule,
                           input bit wrap = 1'b0);
    longint unsigned buys[LADDER_TICKS];
    longint unsigned sells[LADDER_TICKS];
    longint unsigned below[LADDER_TICKS + 1];
    longint unsigned above[LADDER_TICKS + 1];
    longint unsigned best_volume;
    longint unsigned best_imbalance;
    int best_distance;
    int candidates[$];
    int after_volume[$];
    int after_imbalance[$];
    int after_distance[$];
    longint unsigned v;
    longint unsigned b;
    longint unsigned s;
    longint unsigned imb;
    int d;
    int chosen;

    for (int p = 0; p < LADDER_TICKS; p++) begin
      buys[p]  = wrap ? buy_qty[p] & QTY_MAX : buy_qty[p];
      sells[p] = wrap ? sell_qty[p] & QTY_MAX : sell_qty[p];
    end

    // S(p) and B(p) from running sums
    below[0] = 0;
    for (int p = 0; p < LADDER_TICKS; p++) below[p+1] = below[p] + sells[p];
    above[LADDER_TICKS] = 0;
    for (int p = LADDER_TICKS - 1; p >= 0; p--) above[p] = above[p+1] + buys[p];

    for (int p = 0; p < LADDER_TICKS; p++) begin
      if (buys[p] != 0 || sells[p] != 0) candidates.push_back(p);
    end

    best_volume = 0;
    foreach (candidates[i]) begin
      b = above[candidates[i]];
      s = below[candidates[i]+1];
      v = (b < s) ? b : s;
      if (v > best_volume) best_volume = v;
    end

    expect_result = '0;
    rule = 0;
    if (best_volume == 0) begin
      expect_result.pos   = pos_t'(ref_index);
      expect_result.price = price_of(ref_index);
      return;
    end

    best_imbalance = '1;
    foreach (candidates[i]) begin
      b = above[candidates[i]];
      s = below[candidates[i]+1];
      v = (b < s) ? b : s;
      if (v == best_volume) begin
        after_volume.push_back(candidates[i]);
        imb = (b > s) ? b - s : s - b;
        if (imb < best_imbalance) best_imbalance = imb;
      end
    end
    best_distance = LADDER_TICKS;
    foreach (after_volume[i]) begin
      b   = above[after_volume[i]];
      s   = below[after_volume[i]+1];
      imb = (b > s) ? b - s : s - b;
      if (imb == best_imbalance) begin
        after_imbalance.push_back(after_volume[i]);
        d = (after_volume[i] > ref_index) ? after_volume[i] - ref_index : ref_index - after_volume[i];
        if (d < best_distance) best_distance = d;
      end
    end
    foreach (after_imbalance[i]) begin
      d = (after_imbalance[i] > ref_index) ? after_imbalance[i] - ref_index
          : ref_index - after_imbalance[i];
      if (d == best_distance) after_distance.push_back(after_imbalance[i]);
    end
    chosen = after_distance[0];
    rule = (after_volume.size() == 1) ? 1 : (after_imbalance.size() == 1) ? 2
        : (after_distance.size() == 1) ? 3 : 4;

    b = above[chosen];
    s = below[chosen+1];
    expect_result.pos = pos_t'(chosen);
    expect_result.price = price_of(chosen);
    expect_result.volume = vol_t'((b < s) ? b : s);
    expect_result.imbalance = vol_t'((b > s) ? b - s : s - b);
    expect_result.surplus = (s > b) ? SIDE_SELL : SIDE_BUY;
  endtask

  // what the core's reader hands the unit: the occupied positions from the best ask up to the
  // best bid, from each end
  function automatic bit build_streams();
    int best_bid;
    int best_ask;
    auc_level_t item;
    best_bid = -1;
    best_ask = LADDER_TICKS;
    low_items.delete();
    high_items.delete();
    for (int p = 0; p < LADDER_TICKS; p++) begin
      if (buy_qty[p] != 0) best_bid = p;
      if (sell_qty[p] != 0 && best_ask == LADDER_TICKS) best_ask = p;
    end
    if (best_bid < 0 || best_ask == LADDER_TICKS || best_bid < best_ask) begin
      return 1'b0;
    end
    for (int p = best_ask; p <= best_bid; p++) begin
      if (buy_qty[p] != 0 || sell_qty[p] != 0) begin
        item.pos = pos_t'(p);
        item.price = price_of(p);
        item.buy_qty = level_qty_t'(buy_qty[p]);
        item.sell_qty = level_qty_t'(sell_qty[p]);
        item.last = p == best_bid;
        low_items.push_back(item);
        item.last = p == best_ask;
        high_items.push_front(item);
      end
    end
    return 1'b1;
  endfunction

  function automatic int level_count();
    int levels;
    levels = 0;
    for (int p = 0; p < LADDER_TICKS; p++) begin
      levels += (buy_qty[p] != 0) + (sell_qty[p] != 0);
    end
    return levels;
  endfunction

  function automatic int levels_of(auc_level_t item);
    return (item.buy_qty != '0) + (item.sell_qty != '0);
  endfunction

  // a book never holds more than the largest build's orders at their largest quantity, so levels
  // are cut back from the top position down until it fits
  function automatic void cap_book();
    longint unsigned total;
    longint unsigned over;
    total = 0;
    for (int p = 0; p < LADDER_TICKS; p++) total += buy_qty[p] + sell_qty[p];
    for (int p = LADDER_TICKS - 1; p >= 0 && total > BOOK_MAX; p--) begin
      over = total - BOOK_MAX;
      if (buy_qty[p] > 1) begin
        if (over > buy_qty[p] - 1) over = buy_qty[p] - 1;
        buy_qty[p] -= over;
        total -= over;
      end
      over = total - BOOK_MAX;
      if (total > BOOK_MAX && sell_qty[p] > 1) begin
        if (over > sell_qty[p] - 1) over = sell_qty[p] - 1;
        sell_qty[p] -= over;
        total -= over;
      end
    end
  endfunction

  function automatic bit has_wide_level();
    for (int p = 0; p < LADDER_TICKS; p++) begin
      if (buy_qty[p] > QTY_MAX || sell_qty[p] > QTY_MAX) return 1'b1;
    end
    return 1'b0;
  endfunction

  // transfers, seen at the rising edge
  bit low_fire;
  bit high_fire;

  always @(posedge clk) begin
    low_fire  = low_valid && low_ready && core_en;
    high_fire = high_valid && high_ready && core_en;
  end

  // enable with gaps, as the core's advance enable
  always @(posedge clk) begin
    cycle++;
    core_en <= coin(en_pct);
  end

  // one auction: the unit is started, the streams are fed with gaps or at the core's rate of one
  // level every two enabled cycles, and the result is checked
  task automatic run_auction();
    auc_result_t expect_result;
    int rule;
    bit crosses;
    int levels;
    int credit;
    int enabled;
    int wait_cycles;
    bit turn;

    cap_book();
    crosses = build_streams();
    reference(expect_result, rule);
    if (has_wide_level()) begin
      auc_result_t wrapped;
      int wrapped_rule;
      wide_levels++;
      reference(wrapped, wrapped_rule, 1'b1);
      if (wrapped.pos != expect_result.pos) wide_decided++;
      if (wrapped.pos == expect_result.pos && wide_must_decide) begin
        fail($sformatf("auction %0d: levels cut to 32 bits give the same price", auctions));
      end
    end
    levels = level_count();

    @(negedge clk);
    while (!core_en) @(negedge clk);
    start = 1'b1;
    book_cross = crosses;
    ref_pos = pos_t'(ref_index);
    ref_price = price_of(ref_index);
    @(negedge clk);
    start = 1'b0;

    credit = 0;
    enabled = 1;
    turn = 1'b0;
    wait_cycles = 0;
    while (!done) begin
      // retire what the unit took in the last cycle
      if (low_fire) begin
        void'(low_items.pop_front());
        low_valid = 1'b0;
      end
      if (high_fire) begin
        void'(high_items.pop_front());
        high_valid = 1'b0;
      end
      if (core_en) begin
        enabled++;
        if (enabled % 2 == 0) credit++;
      end
      // offer the next items, held until taken
      turn = !turn;
      if (!low_valid && low_items.size() > 0 && (turn || high_valid || high_items.size() == 0)) begin
        if (rate ? credit >= levels_of(low_items[0]) : !coin(gap_pct)) begin
          if (rate) credit -= levels_of(low_items[0]);
          low = low_items[0];
          low_valid = 1'b1;
        end
      end
      if (!high_valid && high_items.size() > 0 && (!turn || low_valid || low_items.size() == 0)) begin
        if (rate ? credit >= levels_of(high_items[0]) : !coin(gap_pct)) begin
          if (rate) credit -= levels_of(high_items[0]);
          high = high_items[0];
          high_valid = 1'b1;
        end
      end
      if (!low_valid && coin(10)) begin
        low = auc_level_t'(random_wide());
      end
      @(negedge clk);
      wait_cycles++;
    end
    low_valid  = 1'b0;
    high_valid = 1'b0;

    if (result !== expect_result) begin
      fail($sformatf(
           "auction %0d: pos %0d price %0d volume %0d imbalance %0d side %0d, expected pos %0d price %0d volume %0d imbalance %0d side %0d",
           auctions,
           result.pos,
           result.price,
           result.volume,
           result.imbalance,
           result.surplus,
           expect_result.pos,
           expect_result.price,
           expect_result.volume,
           expect_result.imbalance,
           expect_result.surplus
           ));
    end
    decided_by[rule]++;
    auctions++;
    if (crosses) crossed++;
    if (expect_result.volume > vol_t'(QTY_MAX)) wide++;
    if (expect_result.imbalance > vol_t'(QTY_MAX)) wide_imbalance++;
    if (rate) begin
      if (200 + 2 * levels - enabled < worst_margin) worst_margin = 200 + 2 * levels - enabled;
      if (levels > largest_levels) begin
        largest_levels = levels;
        largest_cycles = enabled;
      end
    end
    repeat ($urandom_range(3)) @(negedge clk);
  endtask


  initial begin
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("en_pct=%d", en_pct));
    void'($value$plusargs("small_pct=%d", small_pct));
    void'($value$plusargs("cross_pct=%d", cross_pct));
    void'($value$plusargs("max_levels=%d", max_levels));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("wide_pct=%d", wide_pct));
    if (rate) en_pct = 100;

    rst_n = 1'b0;
    start = 1'b0;
    book_cross = 1'b0;
    ref_pos = '0;
    ref_price = '0;
    low_valid = 1'b0;
    high_valid = 1'b0;
    low = '0;
    high = '0;
    core_en = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int k = 0; k < DIRECTED; k++) begin
      make_directed(k);
      run_auction();
    end
    // the rate run times the search alone and keeps its random books as they were
    if (!rate) begin
      for (int k = 0; k < WIDE_BOOKS; k++) begin
        make_wide();
        run_auction();
      end
      if (wide != WIDE_BOOKS + 2) begin
        fail($sformatf("%0d of %0d wide and directed books above 32 bits", wide, WIDE_BOOKS + 2));
      end
    end
    for (int k = 0; k < COUNT; k++) begin
      make_book();
      run_auction();
      // reset in mid-auction, then the next auction from a clean unit
      if (resets > 0 && k % (COUNT / resets + 1) == COUNT / (2 * resets)) begin
        make_book();
        void'(build_streams());
        @(negedge clk);
        while (!core_en) @(negedge clk);
        start = 1'b1;
        book_cross = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat ($urandom_range(6)) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        if (busy !== 1'b0) fail("busy after reset");
      end
    end

    $display("auctions %0d, crossed %0d, volume above 32 bits %0d (%0d of them random books)",
             auctions, crossed, wide, rate ? wide : wide - WIDE_BOOKS - 2);
    $display(
        "books with a level above 32 bits %0d, price decided by such a level %0d, imbalance above 32 bits %0d",
        wide_levels, wide_decided, wide_imbalance);
    $display("decided by: no volume %0d, rule 1 %0d, rule 2 %0d, rule 3 %0d, rule 4 %0d",
             decided_by[0], decided_by[1], decided_by[2], decided_by[3], decided_by[4]);
    if (rate) begin
      $display(
          "search cycles: largest book %0d levels in %0d cycles, smallest margin to 200 + 2 a level %0d",
          largest_levels, largest_cycles, worst_margin);
      if (worst_margin < 0) fail("search above 200 cycles plus two a level");
    end
    finish_test(
        crossed > COUNT / 2 && decided_by[0] > 0 && decided_by[1] > 0
                && decided_by[2] > 0 && decided_by[3] > 0 && decided_by[4] > 0
                && wide_decided > 0 && wide_imbalance > 0);
  end

endmodule
