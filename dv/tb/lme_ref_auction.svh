    // call auctions, part of lme_model

    class ref_uncross;
      int instrument;
      longint unsigned seq;
      longint unsigned core_cycle;
      int levels;
      longint price;
      longint unsigned volume;
      longint unsigned imbalance;
      int imbalance_side;
      int fills;
      // the cut side's last executable level, which alone takes the two passes
      bit has_cut;
      int cut_side;
      longint cut_price;
    endclass

    // every uncross in sequence order, for the tests that time or inspect them
    ref_uncross uncrosses[$];

    // accepted phase changes in sequence order, for the invariant replay
    int phase_instrument[$];
    longint unsigned phase_seq[$];
    int phase_to[$];

    function void auction_reset();
      uncrosses.delete();
      phase_instrument.delete();
      phase_seq.delete();
      phase_to.delete();
    endfunction

    function bit uncross_step(int from, int to);
      return (from == PHASE_PRE_OPEN && to == PHASE_CONTINUOUS) || (from == PHASE_CLOSING && to == PHASE_CLOSED);
    endfunction

    // a market order entered in a call phase becomes a day limit order at the reference position plus or
    // minus the protection, clipped to the ladder
    function longint call_limit(ref_instr in, int side);
      longint position;
      if (side == SIDE_BUY) position = longint'(in.ref_pos) + longint'(in.protect);
      else position = longint'(in.ref_pos) - longint'(in.protect);
      if (position < 0) position = 0;
      if (position > ladder_ticks - 1) position = ladder_ticks - 1;
      return in.ladder_base + position * longint'(in.tick);
    endfunction

    // prices sort as unsigned offset values, because one simulator sorts a queue of longint unsigned
    function longint unsigned ordered(longint price);
      return longint'(price) ^ 64'h8000_0000_0000_0000;
    endfunction

    function longint unsigned price_distance(longint a, longint b);
      return a > b ? longint'(a - b) : longint'(b - a);
    endfunction

    // volume and imbalance can pass 32 bits, so their high words go in words e and f
    function void auction_record(int instrument, longint price, longint unsigned volume,
                                 longint unsigned imbalance, int side);
      md(instrument, MD_AUCTION, 0, price, volume[31:0], imbalance[31:0], side, 0, volume[63:32], imbalance[63:32]);
    endfunction

    // the cursor of one side leaves its level or stops in it: one level record
    function void leave_level(int instrument, ref_level level);
      level_record(instrument, level);
      if (level.orders.size() == 0) drop_level(instrument, level);
    endfunction

    function void uncross(int instrument, jnl_record_t r);
      ref_instr in;
      ref_uncross u;
      longint candidate[$];
      longint bid_prices[$];
      longint ask_prices[$];
      int bid_next;
      int ask_next;
      longint unsigned buy_above[$];
      longint unsigned sell_below[$];
      longint unsigned sum;
      int k;
      int best;
      longint unsigned best_volume;
      longint unsigned best_gap;
      longint unsigned best_distance;
      longint unsigned left;
      ref_level bid;
      ref_level ask;
      ref_level bid_marginal;
      ref_level ask_marginal;
      bit bid_hidden;
      bit ask_hidden;
      ref_order bid_tail;
      ref_order ask_tail;

      in = instr[instrument];
      u = new();
      u.instrument = instrument;
      u.seq = r.seq;
      u.core_cycle = longint'(r.core_cycle);
      u.levels = in.bids.num() + in.asks.num();
      u.fills = 0;

      // candidates: every occupied price of either side, ascending
      foreach (in.bids[p]) candidate.push_back(book_price(p));
      foreach (in.asks[p]) candidate.push_back(book_price(p));
      candidate.sort(x) with (ordered(x));
      for (int i = candidate.size() - 1; i > 0; i--) if (candidate[i] == candidate[i-1]) candidate.delete(i);

      // cumulative sell quantity at or below each candidate, buy quantity at or above it
      sell_below = {};
      buy_above = {};
      foreach (candidate[i]) begin
        sell_below.push_back(0);
        buy_above.push_back(0);
      end
      sum = 0;
      k = 0;
      foreach (in.asks[p]) ask_prices.push_back(book_price(p));
      ask_prices.sort(x) with (ordered(x));
      foreach (ask_prices[j]) begin
        while (candidate[k] < ask_prices[j]) begin
          sell_below[k] = sum;
          k++;
        end
        sum += in.asks[book_key(ask_prices[j])].qty;
      end
      for (; k < candidate.size(); k++) sell_below[k] = sum;
      sum = 0;
      k = candidate.size() - 1;
      foreach (in.bids[p]) bid_prices.push_back(book_price(p));
      bid_prices.rsort(x) with (ordered(x));
      foreach (bid_prices[j]) begin
        while (candidate[k] > bid_prices[j]) begin
          buy_above[k] = sum;
          k--;
        end
        sum += in.bids[book_key(bid_prices[j])].qty;
      end
      for (; k >= 0; k--) buy_above[k] = sum;

      // most volume, then least imbalance, then nearest the reference, then the lower price
      best = -1;
      best_volume = 0;
      best_gap = 0;
      best_distance = 0;
      foreach (candidate[i]) begin
        longint unsigned volume;
        longint unsigned gap;
        longint unsigned near;
        volume = buy_above[i] < sell_below[i] ? buy_above[i] : sell_below[i];
        gap = buy_above[i] > sell_below[i] ? buy_above[i] - sell_below[i] : sell_below[i] - buy_above[i];
        near = price_distance(candidate[i], in.ref_price);
        if (volume == 0) continue;
        if (best < 0 || volume > best_volume || (volume == best_volume && gap < best_gap) ||
            (volume == best_volume && gap == best_gap && near < best_distance)) begin
          best = i;
          best_volume = volume;
          best_gap = gap;
          best_distance = near;
        end
      end

      if (best < 0) begin
        u.price = in.ref_price;
        u.volume = 0;
        u.imbalance = 0;
        u.imbalance_side = 0;
        uncrosses.push_back(u);
        auction_record(instrument, in.ref_price, 0, 0, 0);
        return;
      end
      u.price = candidate[best];
      in.last_price = u.price;
      u.volume = best_volume;
      u.imbalance = best_gap;
      u.imbalance_side = sell_below[best] > buy_above[best] ? 1 : 0;
      uncrosses.push_back(u);
      auction_record(instrument, u.price, u.volume, u.imbalance, u.imbalance_side);

      // The side whose crossing quantity equals the volume is filled whole, and so is every level of the other
      // side that the volume covers. Only that side's last level, where its cursor stops, takes the two passes.
      bid_marginal = null;
      ask_marginal = null;
      if (buy_above[best] != best_volume) bid_marginal = cut_level(in, SIDE_BUY, bid_prices, u.price, best_volume);
      if (sell_below[best] != best_volume) ask_marginal = cut_level(in, SIDE_SELL, ask_prices, u.price, best_volume);
      u.has_cut = bid_marginal != null || ask_marginal != null;
      u.cut_side = bid_marginal != null ? SIDE_BUY : SIDE_SELL;
      u.cut_price = bid_marginal != null ? bid_marginal.price : ask_marginal != null ? ask_marginal.price : 0;

      // two cursors in price-time order, buys from the top and sells from the bottom
      bid_next = 0;
      ask_next = 0;
      bid = in.bids[book_key(bid_prices[0])];
      ask = in.asks[book_key(ask_prices[0])];
      bid_hidden = 0;
      ask_hidden = 0;
      bid_tail = bid == bid_marginal ? bid.orders[bid.orders.size()-1] : null;
      ask_tail = ask == ask_marginal ? ask.orders[ask.orders.size()-1] : null;
      left = best_volume;
      while (left > 0) begin
        ref_order buy;
        ref_order sell;
        bit buy_shown;
        bit sell_shown;
        longint unsigned buy_can;
        longint unsigned sell_can;
        longint unsigned q;
        buy = bid.orders[0];
        sell = ask.orders[0];
        buy_shown = bid == bid_marginal && !bid_hidden;
        sell_shown = ask == ask_marginal && !ask_hidden;
        buy_can = buy_shown ? buy.visible() : buy.remaining;
        sell_can = sell_shown ? sell.visible() : sell.remaining;
        q = buy_can < sell_can ? buy_can : sell_can;
        uncross_take(bid, buy, q, buy_shown);
        uncross_take(ask, sell, q, sell_shown);
        left -= q;
        u.fills++;
        counter[4]++;
        order_report(buy, RPT_FILL, RSN_NONE, 0, 0, buy.remaining == 0, u.price, q, buy.remaining);
        order_report(sell, RPT_FILL, RSN_NONE, 0, 0, sell.remaining == 0, u.price, q, sell.remaining);
        if (uncross_settle(bid, buy, buy_shown, bid_tail)) bid_hidden = 1;
        if (uncross_settle(ask, sell, sell_shown, ask_tail)) ask_hidden = 1;

        // the buy side's record goes first when both cursors move at one fill
        if (bid.orders.size() == 0 || left == 0) begin
          leave_level(instrument, bid);
          bid_next++;
          if (left > 0) begin
            bid = in.bids[book_key(bid_prices[bid_next])];
            if (bid == bid_marginal) bid_tail = bid.orders[bid.orders.size()-1];
          end
        end
        if (ask.orders.size() == 0 || left == 0) begin
          leave_level(instrument, ask);
          ask_next++;
          if (left > 0) begin
            ask = in.asks[book_key(ask_prices[ask_next])];
            if (ask == ask_marginal) ask_tail = ask.orders[ask.orders.size()-1];
          end
        end
      end
    endfunction

    // the cut side's last executable level, its worst price at or better than the auction price; the levels
    // ahead of it are filled completely, so they hold at most the volume
    function ref_level cut_level(ref_instr in, int side, longint prices[$], longint price, longint unsigned volume);
      ref_level last;
      longint unsigned ahead;
      last = null;
      ahead = 0;
      foreach (prices[j]) begin
        if (side == SIDE_BUY ? prices[j] < price : prices[j] > price) break;
        if (last != null) ahead += last.qty;
        last = side == SIDE_BUY ? in.bids[book_key(prices[j])] : in.asks[book_key(prices[j])];
      end
      if (ahead > volume)
        ref_log::error($sformatf("model: uncross at %0d leaves %0d on side %0d ahead of its cut level, above the volume %0d",
                                 price, ahead, side, volume));
      return last;
    endfunction

    // one side of an uncross fill: up to the shown quantity in a shown pass, else from the whole remainder
    function void uncross_take(ref_level level, ref_order o, longint unsigned q, bit shown_pass);
      level_leave(level, o);
      o.remaining -= q;
      o.filled += q;
      if (o.iceberg()) begin
        if (shown_pass) o.shown -= q;
        if (o.shown > o.remaining) o.shown = o.remaining;
      end
      level_join(level, o);
    endfunction

    // after an uncross fill: an ended order leaves, and an iceberg of the shown pass that ran out refreshes;
    // 1 when that was the tail at arrival, which ends the shown pass
    function bit uncross_settle(ref_level level, ref_order o, bit shown_pass, ref_order tail);
      if (o.remaining == 0) begin
        void'(level.orders.pop_front());
        end_order(o);
        return shown_pass && o == tail;
      end
      if (shown_pass && o.visible() == 0) begin
        refresh(level, o);
        uncross_refreshes++;
        return o == tail;
      end
      return 0;
    endfunction

    function void note_phase(int instrument, longint unsigned seq, int to);
      phase_instrument.push_back(instrument);
      phase_seq.push_back(seq);
      phase_to.push_back(to);
    endfunction
