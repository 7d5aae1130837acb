  typedef class lme_model;

  // allocation of one aggressor within one level of the pro-rata build
  class ref_prorata;

    // levels walked by each path, read by the model's self-test
    static int whole_levels;
    static int divided_levels;

    // a level's top order: it created the level at a price better than its side's best, and is still the head
    static function bit top_on_create(ref_instr in, int side, longint price);
      book_key_t best;
      if (side == SIDE_BUY) return in.bids.last(best) == 0 || book_key(price) > best;
      return in.asks.first(best) == 0 || book_key(price) < best;
    endfunction

    static function bit has_top(ref_level level);
      return level.has_top && level.orders.size() > 0 && level.orders[0].time_priority == level.top_priority;
    endfunction

    // fills and self-trade cancels per order of the level, in time order; stop when the aggressor's remainder
    // is cancelled after the level
    static function void allocate(ref ref_order orders[$], input bit top, input longint unsigned quantity,
                                  input logic [15:0] group, input int mode, input longint unsigned min_alloc,
                                  output longint unsigned fill[$], output bit cancel[$], output bit stop);
      bit eligible[$];
      int first_group;
      int start;
      longint unsigned left;
      logic [127:0] total;
      logic [127:0] given;
      logic [127:0] share;
      longint unsigned rest;

      fill.delete();
      cancel.delete();
      stop = 0;
      first_group = orders.size();

      // eligible orders
      foreach (orders[i]) begin
        fill.push_back(0);
        cancel.push_back(0);
        eligible.push_back(1);
        if (group != 0 && orders[i].stp_group == group) begin
          if (mode == STP_CANCEL_OLDEST) begin
            eligible[i] = 0;
            cancel[i] = 1;
          end else if (first_group == orders.size()) begin
            first_group = i;
          end
        end
      end
      if (mode != STP_CANCEL_OLDEST)
        for (int i = first_group; i < orders.size(); i++) eligible[i] = 0;

      // top order first
      left = quantity;
      start = 0;
      if (top && orders.size() > 0 && eligible[0]) begin
        fill[0] = left < orders[0].visible() ? left : orders[0].visible();
        left -= fill[0];
        start = 1;
      end

      // shares of the others, then the rest in time order
      total = 0;
      for (int i = start; i < orders.size(); i++) if (eligible[i]) total += 128'(orders[i].visible());
      if (128'(left) >= total) begin
        for (int i = start; i < orders.size(); i++) if (eligible[i]) fill[i] = orders[i].visible();
        left -= longint'(total);
      end else begin
        given = 0;
        for (int i = start; i < orders.size(); i++) begin
          if (!eligible[i]) continue;
          share = (128'(left) * 128'(orders[i].visible())) / total;
          if (share < 128'(min_alloc)) share = 0;
          fill[i] = longint'(share);
          given += share;
        end
        rest = left - longint'(given);
        for (int i = start; i < orders.size() && rest > 0; i++) begin
          longint unsigned take;
          if (!eligible[i]) continue;
          take = orders[i].visible() - fill[i];
          if (take > rest) take = rest;
          fill[i] += take;
          rest -= take;
        end
        left = 0;
      end

      // cancel newest and cancel both stop at the first order of the group
      if (mode != STP_CANCEL_OLDEST && first_group < orders.size() && left > 0) begin
        stop = 1;
        if (mode == STP_CANCEL_BOTH) cancel[first_group] = 1;
      end
    endfunction

    // Q at or above the shown quantity of every order of the level, same-group orders included
    static function bit taken_whole(ref_order o, ref_level level);
      logic [127:0] total;
      total = 0;
      foreach (level.orders[i]) total += 128'(level.orders[i].visible());
      return 128'(o.remaining) >= total;
    endfunction

    // The level's reports in time order, as the price-time walk gives them per order. A level whose shown
    // aggregate the aggressor covers takes the shown pass whole, in time order, and then the hidden pass; any
    // other level divides its shown pass, and icebergs that the division empties refresh to the tail in time
    // order.
    static function void walk_level(lme_model model, ref_order o, ref_level level, int mode,
                                    inout longint unsigned traded, inout int filled_orders, inout int cancelled,
                                    inout bit stopped, inout bit cancel_self, inout int fills);
      ref_order orders[$];
      ref_order moved[$];
      longint unsigned fill[$];
      bit cancel[$];
      bit stop;
      bit reached_tail;

      // a level taken whole fills as in the price-time build, with no shares
      if (taken_whole(o, level)) begin
        longint unsigned filled_before[$];
        whole_levels++;
        orders = level.orders;
        foreach (orders[i]) filled_before.push_back(orders[i].filled);
        allocate(orders, has_top(level), o.remaining, o.stp_group, mode, model.instr[o.instrument].min_alloc, fill,
                 cancel, stop);
        model.shown_pass(o, level, mode, traded, filled_orders, cancelled, stopped, cancel_self, fills, reached_tail);

        // the allocation rules must give the same fills of the shown pass, cancels and stop
        foreach (orders[i])
          if (orders[i].filled - filled_before[i] != fill[i] ||
              (orders[i].remaining == 0 && orders[i].filled == filled_before[i]) != cancel[i])
            ref_log::error($sformatf("model: order %0h of a level taken whole: fill %0d, cancel %0d, by the allocation rules %0d and %0d",
                                     orders[i].handle, orders[i].filled - filled_before[i],
                                     orders[i].remaining == 0 && orders[i].filled == filled_before[i], fill[i],
                                     cancel[i]));
        if (stopped != stop)
          ref_log::error($sformatf("model: a level taken whole stops the aggressor %0h: %0d, the allocation: %0d",
                                   o.handle, stopped, stop));
        if (reached_tail && !stopped) model.hidden_pass(o, level, traded, filled_orders, fills);
        return;
      end

      divided_levels++;
      orders = level.orders;
      allocate(orders, has_top(level), o.remaining, o.stp_group, mode, model.instr[o.instrument].min_alloc, fill,
               cancel, stop);
      level.orders.delete();
      foreach (orders[i]) begin
        ref_order r;
        longint unsigned q;
        r = orders[i];
        if (cancel[i]) begin
          model.level_leave(level, r);
          model.cancel_resting(r, RSN_SELF_TRADE);
          cancelled++;
          continue;
        end
        q = fill[i];
        if (q > 0) model.fill_resting(o, r, level, q, 0, traded, filled_orders, fills);
        if (r.remaining == 0) begin
          model.end_order(r);
        end else if (r.visible() == 0) begin
          model.level_leave(level, r);
          r.show();
          r.time_priority = model.now_priority();
          model.level_join(level, r);
          if (i == 0) level.has_top = 0;
          model.refreshes++;
          moved.push_back(r);
        end else begin
          level.orders.push_back(r);
        end
      end
      foreach (moved[i]) level.orders.push_back(moved[i]);
      if (stop) begin
        stopped = 1;
        cancel_self = 1;
      end

      // under cancel oldest the eligible orders can be filled whole below a shown aggregate that the group's
      // orders raise, and the aggressor then meets the refreshed icebergs in the hidden pass
      if (!stopped && o.remaining > 0 && moved.size() > 0) model.hidden_pass(o, level, traded, filled_orders, fills);
    endfunction
  endclass

