module tb_lme_alloc_prorata #(
    parameter int NUM_ORDERS = 1024,
    parameter int LEVELS     = 6,
    parameter int WATCHDOG   = 4000000
);

  import lme_pkg::*;
  import lme_alloc_prorata_pkg::*;

  localparam int ORDER_W = $clog2(NUM_ORDERS);
  localparam int COUNT_W = ORDER_W + 1;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic flush;
  int   errors = 0;

  always #5 clk = !clk;

  // core side of the unit
  logic ord_wr;
  logic [ORDER_W-1:0] ord_index;
  qty_t ord_shown;
  logic ord_hidden;
  stp_group_t ord_group;
  logic next_wr;
  logic [ORDER_W-1:0] next_index;
  logic [ORDER_W-1:0] next_link;
  logic hold;
  logic req_valid;
  logic req_ready;
  alloc_req_t req;
  logic out_ready;
  alloc_entry_t out_entry;

  lme_alloc_prorata #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_dut (
      .i_clk       (clk),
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
      .i_ready     (out_ready),
      .o_entry     (out_entry)
  );

  `include "tb_common.svh"

  // book model: each level is a queue of order indexes, oldest first. The unit divides the
  // shown quantities; an iceberg (display above 0) refreshes from its total.
  int unsigned shown_m[NUM_ORDERS];
  int unsigned total_m[NUM_ORDERS];
  int unsigned display_m[NUM_ORDERS];
  int unsigned group_m[NUM_ORDERS];
  bit moved_m[NUM_ORDERS];
  int book[LEVELS][$];
  bit top_m[LEVELS];
  int free_list[$];

  // expected entries of one aggression
  typedef struct {
    bit rest_valid;
    int index;
    longint unsigned fill;
    bit rest_cancel;
    bit agg_cancel;
    bit level_end;
    int level;
  } expect_t;

  expect_t expected[$];

  // settings of the run
  string test;
  int aggressions;
  int flush_percent;
  int iceberg_percent;
  int flushes = 0;
  int cut;
  bit cutting;
  int en_percent;
  bit en_at_edge;
  int ready_percent;
  int entries_seen = 0;
  int levels_seen = 0;
  int cancels_seen = 0;
  int agg_cancels_seen = 0;
  int zero_share_levels = 0;
  int wide_levels = 0;
  int known_levels = 0;
  int bound_zero_levels = 0;
  int narrow_levels = 0;
  int refreshes_seen = 0;
  int moved_tails_seen = 0;

  // measured in the cost tests
  int request_cycle;
  int first_entry_cycle;
  int last_entry_cycle;
  int entry_cycles[$];
  int cycle = 0;

  always @(posedge clk) cycle++;

  // reference allocation of one level, written from the rules of the pro-rata build
  function automatic longint unsigned allocate_level(int level, longint unsigned qty,
                                                     int unsigned group, stp_mode_e mode,
                                                     longint unsigned min_alloc);
    int count;
    int boundary;
    bit top_eligible;
    longint unsigned top_fill;
    longint unsigned rest_qty;
    longint unsigned total;
    longint unsigned share[$];
    longint unsigned share_sum;
    longint unsigned rest;
    longint unsigned fill;
    longint unsigned left;
    bit eligible[$];
    bit in_group[$];
    bit zero_shares;
    expect_t e;
    count = book[level].size();
    boundary = count;
    for (int i = 0; i < count; i++) begin
      in_group.push_back(group != 0 && group_m[book[level][i]] == group);
    end
    if (group != 0 && mode != STP_CANCEL_OLDEST) begin
      for (int i = count - 1; i >= 0; i--) if (in_group[i]) boundary = i;
    end
    for (int i = 0; i < count; i++) eligible.push_back(i < boundary && !in_group[i]);
    top_eligible = top_m[level] && eligible[0];
    top_fill = 0;
    if (top_eligible) top_fill = (qty < shown_m[book[level][0]]) ? qty : shown_m[book[level][0]];
    rest_qty = qty - top_fill;
    total = 0;
    for (int i = 0; i < count; i++) begin
      if (eligible[i] && !(i == 0 && top_eligible)) total += shown_m[book[level][i]];
    end
    if (total > 64'hFFFF_FFFF) wide_levels++;
    // Without a group the unit takes T from the request and bounds the largest quantity by
    // T less one lot for each other order; a level where that bound already makes every
    // share zero skips its sum pass. Q' below 2^16 takes the narrow divider.
    if (group == 0 && count > 1 && rest_qty < total) begin
      longint unsigned bound;
      known_levels++;
      bound = total - (count - 1 - top_m[level]);
      if (bound > 64'hFFFF_FFFF) bound = 64'hFFFF_FFFF;
      if (rest_qty * bound < total) bound_zero_levels++;
      if (rest_qty < 64'h1_0000) narrow_levels++;
    end
    share_sum   = 0;
    zero_shares = 1'b1;
    for (int i = 0; i < count; i++) begin
      longint unsigned s;
      s = 0;
      if (eligible[i] && !(i == 0 && top_eligible) && rest_qty < total) begin
        s = (rest_qty * longint'(shown_m[book[level][i]])) / total;
        if (s != 0) zero_shares = 1'b0;
        if (s < min_alloc) s = 0;
      end
      share.push_back(s);
      share_sum += s;
    end
    if (rest_qty < total && zero_shares) zero_share_levels++;
    rest = rest_qty - share_sum;
    left = qty;
    for (int i = 0; i < count; i++) begin
      e = '{default: 0};
      e.level = level;
      e.index = book[level][i];
      if (in_group[i] && mode == STP_CANCEL_OLDEST) begin
        e.rest_valid  = 1'b1;
        e.rest_cancel = 1'b1;
        expected.push_back(e);
      end else if (eligible[i]) begin
        if (i == 0 && top_eligible) begin
          fill = top_fill;
        end else if (rest_qty >= total) begin
          fill = shown_m[book[level][i]];
        end else begin
          longint unsigned extra;
          extra = shown_m[book[level][i]] - share[i];
          if (extra > rest) extra = rest;
          rest -= extra;
          fill = share[i] + extra;
        end
        left -= fill;
        if (fill != 0) begin
          e.rest_valid = 1'b1;
          e.fill = fill;
          expected.push_back(e);
        end
      end
    end
    // the aggressor meets the first order of its group with quantity left
    if (boundary < count && left != 0) begin
      e = '{default: 0};
      e.level = level;
      e.index = book[level][boundary];
      e.agg_cancel = 1'b1;
      e.rest_valid = mode == STP_CANCEL_BOTH;
      e.rest_cancel = mode == STP_CANCEL_BOTH;
      expected.push_back(e);
      left = 0;
    end
    if (expected.size() == 0 || expected[$].level != level || expected[$].level_end) begin
      e = '{default: 0};
      e.level = level;
      expected.push_back(e);
    end
    expected[$].level_end = 1'b1;
    return left;
  endfunction

  // mirror writes, one of each kind a cycle, with the enable up
  task automatic write_order(int index);
    @(negedge clk);
    ord_wr = 1'b1;
    ord_index = ORDER_W'(index);
    ord_shown = shown_m[index];
    ord_hidden = total_m[index] > shown_m[index];
    ord_group = stp_group_t'(group_m[index]);
    do @(posedge clk); while (!core_en);
    #1 ord_wr = 1'b0;
  endtask

  task automatic write_link(int index, int link);
    @(negedge clk);
    next_wr = 1'b1;
    next_index = ORDER_W'(index);
    next_link = ORDER_W'(link);
    do @(posedge clk); while (!core_en);
    #1 next_wr = 1'b0;
  endtask

  task automatic add_order(int level, int unsigned qty, int unsigned group);
    add_iceberg(level, qty, 0, group);
  endtask

  task automatic add_iceberg(int level, int unsigned qty, int unsigned display, int unsigned group);
    int index;
    index = free_list.pop_front();
    total_m[index] = qty;
    display_m[index] = display;
    shown_m[index] = (display != 0 && display < qty) ? display : qty;
    group_m[index] = group;
    write_order(index);
    if (book[level].size() != 0) write_link(book[level][$], index);
    if (book[level].size() == 0) top_m[level] = ($urandom_range(0, 1) == 1);
    book[level].push_back(index);
  endtask

  task automatic clear_level(int level);
    while (book[level].size() != 0) free_list.push_back(book[level].pop_front());
    top_m[level] = 1'b0;
  endtask

  function automatic int unsigned random_qty(int kind);
    case (kind)
      0: return $urandom_range(1, 10);
      1: return $urandom_range(1, 1000);
      2: return $urandom_range(32'hF000_0000, 32'hFFFF_FFFF);
      default: return $urandom_range(1, 100000);
    endcase
  endfunction

  // one order in iceberg_percent is an iceberg showing a part of its quantity
  task automatic fill_level(int level, int orders, int kind, int unsigned group, int group_percent,
                            int iceberg_percent = 0);
    clear_level(level);
    for (int i = 0; i < orders; i++) begin
      int unsigned qty;
      int unsigned display;
      qty = random_qty(kind);
      display = 0;
      if (qty > 1 && $urandom_range(1, 100) <= iceberg_percent) begin
        display = $urandom_range(1, qty - 1);
        if ($urandom_range(0, 1) == 1) display = (display + 9) / 10;
      end
      add_iceberg(level, qty, display, ($urandom_range(1, 100) <= group_percent) ? group : 0);
    end
  endtask

  // apply one entry to the book as the core would. An order whose shown quantity is filled out
  // with quantity left refreshes to min(display, total) and moves to the tail, unless it is
  // alone, and a head that leaves or refreshes clears the top bit.
  task automatic apply_entry(int level, int position, bit cancel, longint unsigned fill);
    int index;
    index = book[level][position];
    if (cancel || fill == total_m[index]) begin
      if (position == 0) top_m[level] = 1'b0;
      book[level].delete(position);
      free_list.push_back(index);
      if (position != 0 && position < book[level].size()) begin
        write_link(book[level][position-1], book[level][position]);
      end
    end else if (fill == shown_m[index]) begin
      if (position == 0) top_m[level] = 1'b0;
      total_m[index] -= fill;
      shown_m[index] = (display_m[index] < total_m[index]) ? display_m[index] : total_m[index];
      write_order(index);
      if (book[level].size() > 1) begin
        book[level].delete(position);
        write_link(book[level][$], index);
        book[level].push_back(index);
      end
    end else begin
      total_m[index] -= fill;
      shown_m[index] -= fill;
      write_order(index);
    end
  endtask

  // one aggression, one level a request
  task automatic aggress(int level_list[$], longint unsigned qty, int unsigned group,
                         stp_mode_e mode, longint unsigned min_alloc);
    longint unsigned left;
    int position[LEVELS];
    int got;
    int done_levels;
    expected.delete();
    moved_m = '{default: 0};
    left = qty;
    foreach (level_list[k]) left = allocate_level(level_list[k], left, group, mode, min_alloc);
    // now and then the aggressor is cut short and the unit flushed, as the core does when a
    // walk ends
    cut = ($urandom_range(1, 100) <= flush_percent) ? $urandom_range(0, expected.size() - 1) : -1;
    cutting = 1'b0;
    got = 0;
    done_levels = 0;
    entry_cycles.delete();
    fork
      begin
        foreach (level_list[k]) begin
          @(negedge clk);
          req_valid = 1'b1;
          req = '0;
          req.head = ALLOC_ORDER_W'(book[level_list[k]][0]);
          req.count = ALLOC_COUNT_W'(book[level_list[k]].size());
          req.top = top_m[level_list[k]];
          req.shown = level_qty_t'(level_total(level_list[k]));
          req.qty = QTY_W'(qty);
          req.group = stp_group_t'(group);
          req.mode = mode;
          req.min_alloc = QTY_W'(min_alloc);
          do @(posedge clk); while (!(req_ready && core_en) && !cutting);
          if (k == 0) request_cycle = cycle;
          #1 req_valid = 1'b0;
          if (cutting) break;
        end
      end
      begin
        foreach (level_list[k]) position[level_list[k]] = 0;
        while (got < expected.size() && got != cut) begin
          @(negedge clk);
          out_ready = ($urandom_range(1, 100) <= ready_percent);
          @(posedge clk);
          if (out_entry.valid && out_ready && core_en) begin
            expect_t e;
            int level;
            int p;
            bit refresh;
            alloc_entry_t o;
            o = out_entry;
            e = expected[got];
            level = e.level;
            if (got == 0) first_entry_cycle = cycle;
            last_entry_cycle = cycle;
            entry_cycles.push_back(cycle);
            #1 out_ready = 1'b0;
            if ((o.index | o.prev | o.next) >> ORDER_W != '0) begin
              $display("ERROR entry %0d: an order index past %0d bits", got, ORDER_W);
              errors++;
            end
            if (o.rest_valid !== e.rest_valid || o.rest_cancel !== e.rest_cancel ||
                o.agg_cancel !== e.agg_cancel || o.level_end !== e.level_end ||
                (e.rest_valid && (int'(o.index) != e.index || o.fill != QTY_W'(e.fill)))) begin
              $display(
                  "ERROR entry %0d of level %0d: rest %0b order %0d fill %0d cancel %0b agg %0b end %0b, expected rest %0b order %0d fill %0d cancel %0b agg %0b end %0b",
                  got, level, o.rest_valid, o.index, o.fill, o.rest_cancel, o.agg_cancel,
                  o.level_end, e.rest_valid, e.index, e.fill, e.rest_cancel, e.agg_cancel,
                  e.level_end);
              errors++;
            end
            if (e.rest_valid && errors == 0) begin
              // the order's place in the level, and its neighbours now
              p = position[level];
              while (p < book[level].size() && book[level][p] != e.index) p++;
              if (p == book[level].size()) begin
                $display("ERROR order %0d not in level %0d", e.index, level);
                errors++;
              end else begin
                if (o.prev_valid !== (p != 0) || (p != 0 && int'(o.prev) != book[level][p-1])) begin
                  $display("ERROR order %0d: previous %0b %0d, expected %0b %0d", e.index,
                           o.prev_valid, o.prev, p != 0, (p != 0) ? book[level][p-1] : -1);
                  errors++;
                end
                if (o.next_valid !== (p + 1 < book[level].size()) ||
                    (p + 1 < book[level].size() && int'(o.next) != book[level][p+1])) begin
                  $display("ERROR order %0d: next %0b %0d", e.index, o.next_valid, o.next);
                  errors++;
                end
                if (!e.rest_cancel && o.leaves != shown_m[e.index] - QTY_W'(e.fill)) begin
                  $display("ERROR order %0d: shown quantity left %0d", e.index, o.leaves);
                  errors++;
                end
                // an iceberg whose shown quantity is filled out refreshes and moves to the tail
                refresh = !e.rest_cancel && e.fill == shown_m[e.index]
                    && total_m[e.index] > shown_m[e.index];
                if (refresh) refreshes_seen++;
                if (o.next_valid && moved_m[o.next]) moved_tails_seen++;
                if (refresh) moved_m[e.index] = 1'b1;
                apply_entry(level, p, o.rest_cancel, e.fill);
                position[level] = (p < book[level].size() && book[level][p] == e.index) ? p + 1 : p;
              end
            end
            if (e.rest_cancel) cancels_seen++;
            if (e.agg_cancel) agg_cancels_seen++;
            if (e.level_end) levels_seen++;
            entries_seen++;
            got++;
          end
        end
        cutting = 1'b1;
      end
    join
    if (cut >= 0) flush_unit();
    if (errors != 0) finish_test(1'b0);
  endtask

  // a flush drops every entry and request; nothing comes out until the next request
  task automatic flush_unit();
    @(negedge clk);
    flush = 1'b1;
    do @(posedge clk); while (!core_en);
    #1 flush = 1'b0;
    repeat (8) begin
      @(posedge clk);
      if (out_entry.valid) begin
        $display("ERROR an entry after a flush");
        errors++;
      end
    end
    flushes++;
  endtask

  // enable gaps, changed at the falling edge or, like the core controller's register, at the
  // rising edge, where a flush in the last enabled cycle meets the enable's fall
  always @(negedge clk) begin
    if (!en_at_edge) core_en = ($urandom_range(1, 100) <= en_percent);
  end

  always @(posedge clk) begin
    if (en_at_edge && rst_n) core_en <= ($urandom_range(1, 100) <= en_percent);
  end

  function automatic stp_mode_e random_mode();
    return stp_mode_e'($urandom_range(0, 2));
  endfunction

  function automatic longint unsigned level_total(int level);
    longint unsigned total;
    total = 0;
    for (int i = 0; i < book[level].size(); i++) total += shown_m[book[level][i]];
    return total;
  endfunction

  task automatic random_aggression();
    int level_list[$];
    int level;
    longint unsigned total;
    longint unsigned qty;
    int unsigned group;
    level = $urandom_range(0, LEVELS - 1);
    group = ($urandom_range(0, 1) == 1) ? $urandom_range(1, 3) : 0;
    if (book[level].size() == 0 || $urandom_range(0, 3) == 0) begin
      // now and then a level longer than the divider, so an early end stops the scan mid-pass
      fill_level(level, ($urandom_range(0, 7) == 0) ? $urandom_range(40, 100) : $urandom_range(1, 24
                 ), $urandom_range(0, 3), $urandom_range(1, 3), 20, iceberg_percent);
    end
    level_list.push_back(level);
    total = level_total(level);
    case ($urandom_range(
        0, 5
    ))
      0: qty = 1;
      1: qty = total;
      2: qty = (total > 1) ? total - 1 : 1;
      default: qty = ($urandom() % total) + 1;
    endcase
    if (qty > 64'hFFFF_FFFF) qty = 64'hFFFF_FFFF;
    aggress(level_list, qty, group, random_mode(), ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(
            1, 50));
  endtask

  // one level, every order its own share
  task automatic directed_level(int orders, int kind, longint unsigned qty, int unsigned group,
                                int group_percent, stp_mode_e mode, longint unsigned min_alloc,
                                bit top);
    int level_list[$];
    fill_level(0, orders, kind, $urandom_range(1, 3), 0);
    for (int i = 0; i < book[0].size(); i++) begin
      if (group != 0 && $urandom_range(1, 100) <= group_percent) begin
        group_m[book[0][i]] = group;
        write_order(book[0][i]);
      end
    end
    top_m[0] = top;
    level_list.push_back(0);
    aggress(level_list, qty, group, mode, min_alloc);
  endtask


  // one level of ten orders against the level total less short
  task automatic whole_level(int short, bit top, longint unsigned min_alloc);
    int level_list[$] = '{0};
    fill_level(0, 10, 1, 1, 0);
    top_m[0] = top;
    aggress(level_list, level_total(0) - short, 0, STP_CANCEL_NEWEST, min_alloc);
  endtask

  // one level of the given quantities, no top order, and an aggressor whose group, if any, is
  // not in the level
  task automatic listed_level(int unsigned quantities[$], longint unsigned qty,
                              int unsigned group = 0);
    int level_list[$] = '{0};
    clear_level(0);
    foreach (quantities[i]) add_order(0, quantities[i], 0);
    top_m[0] = 1'b0;
    aggress(level_list, qty, group, STP_CANCEL_NEWEST, 0);
  endtask

  task automatic edge_cases();
    // every share zero
    directed_level(16, 1, 5, 0, 0, STP_CANCEL_NEWEST, 0, 1'b0);
    // every share zero by the bound from T: one-lot orders, and an aggressor within the top
    // order
    listed_level('{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}, 11);
    directed_level(10, 1, 1, 0, 0, STP_CANCEL_NEWEST, 0, 1'b1);
    // Q' from 2^16 up takes the wide divider
    directed_level(24, 2, 64'h1_0000, 0, 0, STP_CANCEL_NEWEST, 0, 1'b0);
    directed_level(24, 2, 64'h1_0001, 0, 0, STP_CANCEL_NEWEST, 0, 1'b1);
    // Q' x q equal to T for the largest order, whose share is then one, and one below
    listed_level('{5, 5}, 2);
    listed_level('{3, 7, 10}, 2);
    listed_level('{4, 9, 7}, 1);
    listed_level('{5, 5}, 2, 7);
    listed_level('{3, 7, 10}, 2, 7);
    listed_level('{4, 9, 7}, 1, 7);
    // the same with the bound from T exact: T less one lot for each other order
    listed_level('{1, 1, 1, 3}, 2);
    listed_level('{1, 1, 1, 3}, 1);
    // every share below the minimum
    directed_level(12, 3, 200, 0, 0, STP_CANCEL_NEWEST, 1000, 1'b0);
    directed_level(12, 3, 3000, 0, 0, STP_CANCEL_NEWEST, 100000, 1'b1);
    // Q equal to T and one below
    whole_level(0, 1'b0, 0);
    whole_level(1, 1'b0, 0);
    whole_level(1, 1'b1, 7);
    // a single order, with and without the top flag
    directed_level(1, 1, 3, 0, 0, STP_CANCEL_NEWEST, 0, 1'b0);
    directed_level(1, 1, 5000, 0, 0, STP_CANCEL_NEWEST, 0, 1'b1);
    // totals past 32 bits
    for (int i = 0; i < 6; i++) begin
      directed_level(8 + i, 2, 64'hFFFF_FFFF - longint'(i), 0, 0, STP_CANCEL_NEWEST, i * 1000,
                     i[0]);
    end
    directed_level(20, 2, 64'h8000_0001, 5, 30, STP_CANCEL_OLDEST, 0, 1'b1);
    // each self-trade mode, with the group at the head, in the middle and absent
    for (int mode = 0; mode < 3; mode++) begin
      for (int i = 0; i < 6; i++) begin
        directed_level(10, 1, $urandom_range(1, 3000), 2, i * 20, stp_mode_e'(mode), 0, i[0]);
      end
    end
    // the aggressor ends inside the level, then a request follows at once
    fill_level(1, 5, 1, 1, 0);
    fill_level(2, 5, 1, 1, 0);
    begin
      int level_list[$] = '{1};
      aggress(level_list, level_total(1) / 2, 0, STP_CANCEL_NEWEST, 0);
      level_list = '{2};
      aggress(level_list, level_total(2) / 2, 0, STP_CANCEL_NEWEST, 0);
    end
    // cancel newest stops the aggressor inside the level
    fill_level(1, 5, 1, 1, 0);
    group_m[book[1][2]] = 4;
    write_order(book[1][2]);
    begin
      int level_list[$] = '{1};
      aggress(level_list, level_total(1) + 10, 4, STP_CANCEL_NEWEST, 0);
    end
    // cancel oldest with a large group order: Q' covers the others, and quantity is left
    fill_level(1, 6, 1, 1, 0);
    group_m[book[1][1]] = 4;
    shown_m[book[1][1]] = 5000;
    write_order(book[1][1]);
    begin
      int level_list[$] = '{1};
      aggress(level_list, level_total(1) - 10, 4, STP_CANCEL_OLDEST, 0);
    end
  endtask

  // one level of listed orders, each a quantity and a display (0 for a plain order)
  task automatic iceberg_level(int unsigned quantities[$], int unsigned displays[$],
                               longint unsigned qty, bit top);
    int level_list[$] = '{0};
    clear_level(0);
    foreach (quantities[i]) add_iceberg(0, quantities[i], displays[i], 0);
    top_m[0] = top;
    aggress(level_list, qty, 0, STP_CANCEL_NEWEST, 0);
  endtask

  task automatic check_top(bit expected_top);
    if (top_m[0] !== expected_top) begin
      $display("ERROR top bit %0b after the aggression, expected %0b", top_m[0], expected_top);
      errors++;
    end
  endtask

  task automatic iceberg_cases();
    int level_list[$] = '{0};
    int unsigned eight_totals[$] = '{50, 50, 50, 50, 50, 50, 50, 50};
    int unsigned eight_displays[$] = '{5, 5, 5, 5, 5, 5, 5, 5};
    // 8 icebergs of shown 5 and total 50: a buy of 37 is divided into shares of 4, and the
    // rest of 5 fills out the first five, which refresh and move to the tail in time order
    iceberg_level(eight_totals, eight_displays, 37, 1'b0);
    if (refreshes_seen != 5 || total_m[book[0][3]] != 45 || shown_m[book[0][3]] != 5
        || total_m[book[0][2]] != 46 || shown_m[book[0][2]] != 1) begin
      $display("ERROR %0d refreshes, expected the first five orders refreshed at the tail",
               refreshes_seen);
      errors++;
    end
    // the same level again, now of shown 1 and the moved order's 5
    aggress(level_list, 11, 0, STP_CANCEL_NEWEST, 0);
    aggress(level_list, 3, 0, STP_CANCEL_NEWEST, 0);
    // the top order refreshes and loses its top bit; the next aggression sees no top order
    iceberg_level(eight_totals, eight_displays, 20, 1'b1);
    check_top(1'b0);
    aggress(level_list, 20, 0, STP_CANCEL_NEWEST, 0);
    // a top order taken in part keeps the bit
    iceberg_level(eight_totals, eight_displays, 3, 1'b1);
    check_top(1'b1);
    // the tail at arrival after a refresh: its next is the order that moved
    iceberg_level('{50, 3, 10}, '{5, 0, 0}, 17, 1'b0);
    iceberg_level('{50, 30, 10}, '{5, 3, 0}, 17, 1'b0);
    // Q at or above the shown aggregate, as cancel oldest can leave: the unit gives every
    // order its shown quantity, all eight refresh, and the tail at arrival moves behind the
    // first
    iceberg_level(eight_totals, eight_displays, 60, 1'b0);
    iceberg_level(eight_totals, eight_displays, 500, 1'b1);
    check_top(1'b0);
    // cancel oldest: the group order at the tail leaves after a refresh, and an iceberg left
    // alone refreshes in place
    clear_level(0);
    add_iceberg(0, 50, 5, 0);
    add_iceberg(0, 3, 0, 0);
    add_iceberg(0, 10, 0, 6);
    top_m[0] = 1'b0;
    aggress(level_list, 15, 6, STP_CANCEL_OLDEST, 0);
    clear_level(0);
    add_iceberg(0, 10, 0, 6);
    add_iceberg(0, 50, 5, 0);
    top_m[0] = 1'b1;
    aggress(level_list, 8, 6, STP_CANCEL_OLDEST, 0);
    if (book[0].size() != 1 || shown_m[book[0][0]] != 5 || total_m[book[0][0]] != 45) begin
      $display("ERROR the iceberg left alone did not refresh in place");
      errors++;
    end
    // cancel both with an iceberg ahead of the group order
    clear_level(0);
    add_iceberg(0, 50, 5, 0);
    add_iceberg(0, 4, 0, 0);
    add_iceberg(0, 10, 0, 6);
    add_iceberg(0, 7, 0, 0);
    top_m[0] = 1'b1;
    aggress(level_list, 12, 6, STP_CANCEL_BOTH, 0);
    // random levels with icebergs, each against a quantity below its shown total
    for (int i = 0; i < 200; i++) begin
      longint unsigned shown;
      longint unsigned min_alloc;
      fill_level(0, $urandom_range(2, 30), $urandom_range(0, 1), 1, 0, 60);
      top_m[0] = $urandom_range(0, 1);
      shown = level_total(0);
      min_alloc = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 5);
      aggress(level_list, $urandom_range(1, shown - 1), 0, STP_CANCEL_NEWEST, min_alloc);
      if (book[0].size() != 0) begin
        aggress(level_list, $urandom_range(1, level_total(0)), 0, STP_CANCEL_NEWEST, 0);
      end
    end
    if (moved_tails_seen == 0 || refreshes_seen < 20) begin
      $display("ERROR too few refreshes (%0d) or moved tails (%0d)", refreshes_seen,
               moved_tails_seen);
      errors++;
    end
  endtask

  // scan cost: a long level where most shares are zero, then one where every order gets a share
  task automatic cost();
    int level_list[$] = '{0};
    int orders;
    int gaps;
    int worst;
    orders = 200;
    fill_level(0, orders, 1, 1, 0);
    top_m[0] = 1'b0;
    aggress(level_list, 20, 0, STP_CANCEL_NEWEST, 0);
    $display(
        "COST sparse level: %0d orders, %0d entries, %0d cycles from request to last entry, %.2f cycles per order",
        orders, entry_cycles.size(), last_entry_cycle - request_cycle,
        real'(last_entry_cycle - request_cycle) / orders);
    fill_level(0, orders, 1, 1, 0);
    top_m[0] = 1'b0;
    aggress(level_list, level_total(0) - 1, 0, STP_CANCEL_NEWEST, 0);
    worst = 0;
    for (int i = 1; i < entry_cycles.size(); i++) begin
      gaps = entry_cycles[i] - entry_cycles[i-1];
      if (gaps > worst) worst = gaps;
    end
    $display(
        "COST dense level: %0d orders, %0d entries, first entry %0d cycles after the request, %0d cycles to the last, widest gap %0d",
        orders, entry_cycles.size(), first_entry_cycle - request_cycle,
        last_entry_cycle - request_cycle, worst);
    if (worst > 1) begin
      $display("ERROR entries of a dense level more than one cycle apart: %0d", worst);
      errors++;
    end
    fill_level(0, orders, 1, 1, 0);
    top_m[0] = 1'b0;
    aggress(level_list, level_total(0) + 5, 0, STP_CANCEL_NEWEST, 0);
    $display("COST full level: %0d orders, %0d cycles from request to last entry", orders,
             last_entry_cycle - request_cycle);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("count=%d", aggressions)) aggressions = 300;
    if (!$value$plusargs("en=%d", en_percent)) en_percent = 100;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("flush=%d", flush_percent)) flush_percent = 0;
    if (!$value$plusargs("iceberg=%d", iceberg_percent)) iceberg_percent = 0;
    en_at_edge = $test$plusargs("en_edge");
    flush = 1'b0;
    for (int i = 0; i < NUM_ORDERS; i++) free_list.push_back(i);
    rst_n = 1'b0;
    core_en = 1'b1;
    ord_wr = 1'b0;
    next_wr = 1'b0;
    req_valid = 1'b0;
    out_ready = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    // the unit takes a request in the first enabled cycle after reset
    @(negedge clk);
    #1;
    if (core_en && req_ready !== 1'b1) begin
      $display("ERROR no request taken in the first cycle after reset");
      errors++;
    end
    case (test)
      "edges":   edge_cases();
      "iceberg": iceberg_cases();
      "cost": begin
        en_percent = 100;
        ready_percent = 100;
        cost();
      end
      default: begin
        for (int i = 0; i < aggressions; i++) random_aggression();
      end
    endcase
    repeat (10) @(posedge clk);
    if (test == "edges" && (bound_zero_levels < 2 || narrow_levels == 0 ||
                            narrow_levels == known_levels)) begin
      $display("ERROR edges: %0d levels zero by the bound, %0d of %0d known levels narrow",
               bound_zero_levels, narrow_levels, known_levels);
      errors++;
    end
    $display(
        "%0d levels without a group divided, %0d of them with every share zero by the bound from T, %0d below 2^16",
        known_levels, bound_zero_levels, narrow_levels);
    $display(
        "%0d entries, %0d levels, %0d resting cancels, %0d aggressor cancels, %0d levels with every share zero, %0d levels past 32 bits, %0d flushes, %0d refreshes, %0d tails followed by a moved order",
        entries_seen, levels_seen, cancels_seen, agg_cancels_seen, zero_share_levels, wide_levels,
        flushes, refreshes_seen, moved_tails_seen);
    finish_test(levels_seen > 0);
  end

endmodule
