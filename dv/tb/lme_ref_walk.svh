  // the engine's outputs seen but not yet explained by the model, one instrument at a time
  virtual class walk_md_view;
    pure virtual function ref_md peek(int instrument, int depth = 0);
    // the report of this cause and event index on the port and stream, or null while none is seen
    pure virtual function ref_report peek_report(int port, int stream, longint unsigned seq, int event_index);
  endclass

  class walk_level_save;
    ref_level level;
    longint unsigned qty;
    longint unsigned shown;
    bit has_top;
    ref_order orders[$];
  endclass

  class walk_order_save;
    ref_order order;
    longint price;
    longint unsigned total;
    longint unsigned filled;
    longint unsigned remaining;
    longint unsigned display;
    longint unsigned shown;
    logic [63:0] clord_id;
    longint unsigned time_priority;
    int ord_type;
    int tif;
    int stop_type;
    longint trigger;
    bit in_stop;
    longint unsigned protect;
    int mode;
  endclass

  // one instrument's book and the model's shared counts, kept while a message runs on trial
  class walk_snapshot;
    int instrument;
    longint unsigned md_seq;
    ref_level bids[book_key_t];
    ref_level asks[book_key_t];
    ref_level buy_stops[book_key_t];
    ref_level sell_stops[book_key_t];
    // the instrument's table fields and last price, which a held admin command can change
    ref_instr fields;
    walk_level_save levels[$];
    walk_order_save orders[$];
    bit present[int];
    ref_order occupant[int];
    // bucket ways in use, by ram * 2^20 + bucket, for the buckets the trial can touch, or all of them when a
    // triggered stop limit can rest anywhere
    int buckets[int];
    bit all_buckets;
    int bucket_copy[2][];
    longint unsigned counter[8];
    longint unsigned refreshes;
    longint unsigned hidden_fills;
    longint unsigned fok_shown_counts;
    int whole_levels;
    int divided_levels;
    longint unsigned display_at[logic [95:0]];
    int stop_at[logic [95:0]];
    longint unsigned stop_counts[4];
    int uncross_count;
    int phase_count;
    logic [31:0] admin_error_reg;
    bit irq_admin;
    ref_order displaced[logic [31:0]];
    int reports;
    int records;
  endclass

  class walk_run;
    longint unsigned seq;
    bit late;
    bit lossy;
    int home;
    int home_part;
    int port;
    logic [15:0] participant;
    logic [15:0] instrument;
    logic [63:0] clord_id;
    // instruments whose entries are not yet taken, and entries not yet reached
    int markers_left;
    int open;
    int count;
    bit is_disconnect;
  endclass

  class walk_entry;
    ref_order order;
    walk_run walk;
  endclass

  // a journaled message, or the start of a walk in one instrument, waiting for its turn
  class walk_item;
    ref_msg m;
    jnl_record_t r;
    walk_run walk;
  endclass

  // Judges participant mass cancels and disconnect walks against the engine's own placement. The model holds
  // an instrument's later messages while a walk has orders there that the walker has not reached, and takes
  // the place of each walker cancel from the engine's market data: a level record that carries the request's
  // sequence number, at its place in the instrument's md_seq order.
  class lme_walk_ledger;
    lme_model model;
    walk_md_view view;
    walk_item queue[int][$];
    walk_entry pending[int][$];
    walk_item held_global[$];
    // walks started and not yet closed, by the request's sequence number
    walk_run open_walks[longint unsigned];
    // orders put aside when the engine hands out their index again before the model has ended them, and the
    // sequence number of the take that reused the index
    ref_order displaced[logic [31:0]];
    longint unsigned freed_before[logic [31:0]];
    longint unsigned walks_started;
    longint unsigned walker_cancels;
    longint unsigned skipped_gone;
    longint unsigned held_messages;
    int max_held;
    // walker cancels placed against a held message by its reports
    longint unsigned trial_placed;
    // held messages that a walker cancel does not change, run ahead of it because a later one was placed there
    longint unsigned passed_over;
    // walker cancels of stops, which have no market data
    longint unsigned stop_cancels;
    // the market data of the last trial that kept it
    ref_md trial_records[$];
    bit trace;

    function new(lme_model model);
      this.model = model;
      view = null;
      trace = 0;
      reset();
    endfunction

    function void reset();
      queue.delete();
      pending.delete();
      held_global.delete();
      open_walks.delete();
      displaced.delete();
      freed_before.delete();
      walks_started = 0;
      walker_cancels = 0;
      skipped_gone = 0;
      held_messages = 0;
      max_held = 0;
      trial_placed = 0;
      passed_over = 0;
      stop_cancels = 0;
    endfunction

    function bit judged();
      return view != null && model.walk_late_instrument < 0;
    endfunction

    function bit held(int instrument);
      return (queue.exists(instrument) && queue[instrument].size() > 0) ||
          (pending.exists(instrument) && pending[instrument].size() > 0);
    endfunction

    function bit any_held();
      foreach (queue[i]) if (queue[i].size() > 0) return 1;
      foreach (pending[i]) if (pending[i].size() > 0) return 1;
      return held_global.size() > 0;
    endfunction

    // the oldest cause whose outputs the model still holds back, or `low` when none is older
    function longint unsigned oldest_open(longint unsigned low);
      foreach (queue[i])
        foreach (queue[i][k]) begin
          longint unsigned seq;
          seq = queue[i][k].walk != null ? queue[i][k].walk.seq : longint'(queue[i][k].r.seq);
          if (seq < low) low = seq;
        end
      foreach (pending[i]) foreach (pending[i][k]) if (pending[i][k].walk.seq < low) low = pending[i][k].walk.seq;
      foreach (held_global[k]) if (held_global[k].r.seq < low) low = held_global[k].r.seq;
      return low;
    endfunction

    function string summary();
      return $sformatf({"cover: %0d walks, %0d walker cancels placed (%0d of stops), %0d orders found gone, ",
                        "%0d messages held (at most %0d in one instrument), %0d placed by their reports, ",
                        "%0d run ahead unchanged"},
                       walks_started, walker_cancels, stop_cancels, skipped_gone, held_messages, max_held,
                       trial_placed, passed_over);
    endfunction

    // order identity

    function bit live(ref_order o);
      if (model.orders.exists(o.index) && model.orders[o.index] == o) return 1;
      return displaced.exists(o.handle) && displaced[o.handle] == o;
    endfunction

    // the engine reused the index of an order whose end the model still holds back, at the take of `seq`
    function bit displace(ref_order o, longint unsigned seq);
      if (!judged() || !held(o.instrument)) return 0;
      displaced[o.handle] = o;
      freed_before[o.handle] = seq;
      model.orders.delete(o.index);
      if (trace) $display("trace: order %0h put aside, its index handed out again", o.handle);
      return 1;
    endfunction

    // an order rests under its index; one that still holds the index is put aside. A replace stores its order
    // again, which must leave an order already put aside where it is.
    function void put(ref_order o);
      ref_order occupant;
      if (displaced.exists(o.handle) && displaced[o.handle] == o) return;
      if (model.orders.exists(o.index)) begin
        occupant = model.orders[o.index];
        if (occupant != o) begin
          displaced[occupant.handle] = occupant;
          if (trace) $display("trace: order %0h put aside for %0h", occupant.handle, o.handle);
        end
      end
      model.orders[o.index] = o;
    endfunction

    function ref_order find_displaced(logic [31:0] handle);
      return displaced.exists(handle) ? displaced[handle] : null;
    endfunction

    function bit end_displaced(ref_order o);
      if (!displaced.exists(o.handle) || displaced[o.handle] != o) return 0;
      displaced.delete(o.handle);
      freed_before.delete(o.handle);
      return 1;
    endfunction

    // routing at the take

    // the instrument a message works on alone, or -1 when it reaches across instruments
    function int local_instrument(ref_msg m);
      case (m.kind)
        KIND_GATEWAY:
        if (m.msg_type == MSG_MASS_CANCEL && m.scope != SCOPE_PART_INSTR) return -1;
        else return int'(m.instrument);
        KIND_ADMIN: begin
          if (m.instrument >= model.num_instruments) return -1;
          if (m.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_LIMITS, ADMIN_INSTR_PROTECT,
                                 ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT})
            return int'(m.instrument);
          if (m.admin_op == ADMIN_PART_CANCEL && m.scope == SCOPE_PART_INSTR &&
              m.participant < model.num_participants)
            return int'(m.instrument);
          return -1;
        end
        default: return -1;
      endcase
    endfunction

    // messages across instruments that start no walk see every table as it is in sequence order
    function bit needs_barrier(ref_msg m);
      if (m.kind == KIND_ADMIN)
        return !(m.admin_op == ADMIN_CHECKPOINT || part_config(m) ||
                 (m.admin_op == ADMIN_PART_CANCEL && m.participant < model.num_participants));
      return 0;
    endfunction

    // the model keeps every participant setting with its sequence number, so a PART_CONFIG runs at once
    function bit part_config(ref_msg m);
      return m.kind == KIND_ADMIN && m.admin_op == ADMIN_PART_CONFIG && m.participant < model.num_participants;
    endfunction

    // 1 when the model runs the message now, 0 when it waits behind the instrument's walk
    function bit route(ref_msg m, jnl_record_t r);
      walk_item item;
      if (!judged() || m.kind == KIND_REJECT || part_config(m)) return 1;
      if (held_global.size() > 0 || (needs_barrier(m) && any_held())) begin
        item = new();
        item.m = m;
        item.r = r;
        held_global.push_back(item);
        held_messages++;
        return 0;
      end
      return place(m, r);
    endfunction

    function bit place(ref_msg m, jnl_record_t r);
      walk_item item;
      int instrument;
      instrument = local_instrument(m);
      if (instrument < 0 || !held(instrument)) return 1;
      // A message that pre-trade rejects never reaches the core, so its reject leaves in sequence order on the
      // take stream and must not wait for the walk. A held command of the instrument can still change the
      // tables, so the message waits behind one.
      if (!admin_held(instrument) && model.pretrade_rejects(m, r)) return 1;
      item = new();
      item.m = m;
      item.r = r;
      queue[instrument].push_back(item);
      held_messages++;
      if (queue[instrument].size() > max_held) max_held = queue[instrument].size();
      progress(instrument);
      return 0;
    endfunction

    function bit admin_held(int instrument);
      if (!queue.exists(instrument)) return 0;
      foreach (queue[instrument][k])
        if (queue[instrument][k].m != null && queue[instrument][k].m.kind == KIND_ADMIN) return 1;
      return 0;
    endfunction

    // walk start

    // a disconnect has no message here, and `home` is the marker's port
    function void start(ref_msg m, int home, longint unsigned seq, bit late, bit is_disconnect);
      walk_run w;
      w = new();
      w.seq = seq;
      w.late = late;
      w.lossy = is_disconnect;
      w.home = home;
      w.home_part = -1;
      w.port = home;
      w.participant = 0;
      w.instrument = 0;
      w.clord_id = 0;
      if (!is_disconnect) begin
        w.home_part = int'(m.participant);
        w.participant = m.participant;
        w.instrument = m.instrument;
        w.clord_id = m.clord_id;
      end
      w.is_disconnect = is_disconnect;
      w.markers_left = 0;
      w.open = 0;
      w.count = 0;
      walks_started++;
      open_walks[seq] = w;
      if (!is_disconnect && m.scope == SCOPE_PART_INSTR) begin
        w.markers_left = 1;
        take(w, int'(m.instrument));
      end else begin
        w.markers_left = model.num_instruments;
        for (int i = 0; i < model.num_instruments; i++) begin
          if (held(i)) begin
            walk_item item;
            item = new();
            item.walk = w;
            queue[i].push_back(item);
          end else begin
            take(w, i);
          end
        end
      end
      close_if_done(w);
    endfunction

    // the walk's eligible orders of one instrument, in chain order, as they stand at its place in sequence
    function void take(walk_run w, int instrument);
      ref_order found[$];
      if (w.is_disconnect) model.collect(-1, instrument, w.port, found, w.seq, 1);
      else model.collect(int'(w.participant), instrument, -1, found, w.seq, 1);
      found.sort(o) with (o.entry_seq);
      foreach (found[k]) begin
        walk_entry e;
        e = new();
        e.order = found[k];
        e.walk = w;
        pending[instrument].push_back(e);
        if (trace) $display("trace: walk seq %0d takes %s %0h of instrument %0d side %0d price %0d leaves %0d",
                            w.seq, e.order.in_stop ? "stop" : "order", e.order.handle, instrument, e.order.side,
                            e.order.price, e.order.remaining);
        w.open++;
      end
      w.markers_left--;
    endfunction

    function void close_if_done(walk_run w);
      if (w.markers_left != 0 || w.open != 0) return;
      open_walks.delete(w.seq);
      model.cause_seq = w.seq;
      model.cause_late = w.late;
      model.cause_events = 1;
      model.cause_unordered = 1;
      model.cause_lossy = w.lossy;
      model.cause_walk = 0;
      model.report(w.home, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 1, w.participant, w.instrument,
                   w.clord_id, 0, 0, w.count, 0, w.home_part);
    endfunction

    // placement

    // entries whose order has ended are reached silently, whenever the walker gets there
    function void drop_gone(int instrument);
      for (int k = pending[instrument].size() - 1; k >= 0; k--) begin
        walk_entry e;
        e = pending[instrument][k];
        if (!live(e.order)) begin
          pending[instrument].delete(k);
          if (trace) $display("trace: walk seq %0d finds order %0h gone", e.walk.seq, e.order.handle);
          skipped_gone++;
          e.walk.open--;
          close_if_done(e.walk);
        end
      end
    endfunction

    function bit record_of(walk_entry e, ref_md seen);
      ref_level level;
      int count;
      longint unsigned qty;
      if (e.order.in_stop) return 0;
      level = model.find_level(model.instr[e.order.instrument], e.order.side, e.order.price);
      if (level == null) return 0;
      count = level.orders.size() - 1;
      qty = level.shown - e.order.visible();
      return seen.image.md_type == (count == 0 ? MD_LEVEL_DELETE : qty > 64'hFFFF_FFFF ? MD_LEVEL_CHANGE_WIDE :
                                    MD_LEVEL_CHANGE) &&
          seen.image.side == 8'(e.order.side) && seen.image.price == e.order.price &&
          seen.image.word_a == qty[31:0] && seen.image.word_b == 32'(count) && seen.image.word_c == qty[63:32];
    endfunction

    function walk_run walk_of(int instrument, ref_md seen);
      if (!(seen.image.md_type inside {MD_LEVEL_CHANGE, MD_LEVEL_CHANGE_WIDE, MD_LEVEL_DELETE})) return null;
      foreach (pending[instrument][k])
        if (pending[instrument][k].walk.seq == seen.image.seq) return pending[instrument][k].walk;
      return null;
    endfunction

    // the walker's record `seen` cancels one eligible order: the first live one of its participant's chain
    function int chosen_entry(int instrument, walk_run w, ref_md seen, output bit skipped);
      int chosen;
      int first_of[int];
      chosen = -1;
      skipped = 0;
      foreach (pending[instrument][k]) begin
        walk_entry e;
        e = pending[instrument][k];
        // an older walk's stop may still be placed against the held messages
        if (e.walk.seq < w.seq && e.order.in_stop) continue;
        if (e.walk.seq < w.seq) begin
          ref_log::error($sformatf("walk seq %0d cancels in instrument %0d before walk seq %0d has reached order %0h",
                                   w.seq, instrument, e.walk.seq, e.order.handle));
          return -1;
        end
        // the walker's cancel of a stop publishes nothing, so the chain order is kept among book orders here
        if (e.walk != w || e.order.in_stop) continue;
        if (!first_of.exists(e.order.participant)) begin
          first_of[e.order.participant] = k;
          if (chosen < 0 && record_of(e, seen)) chosen = k;
        end
      end
      if (chosen < 0)
        foreach (pending[instrument][k])
          if (pending[instrument][k].walk == w && record_of(pending[instrument][k], seen)) begin
            skipped = 1;
            chosen = k;
            break;
          end
      if (chosen < 0) begin
        ref_log::error($sformatf("walk seq %0d: level record fits no order eligible for it in instrument %0d (%s)",
                                 w.seq, instrument, seen.describe()));
      end
      return chosen;
    endfunction

    function void apply(int instrument, int k);
      walk_entry e;
      e = pending[instrument][k];
      pending[instrument].delete(k);
      if (trace) $display("trace: walk seq %0d cancels order %0h", e.walk.seq, e.order.handle);
      model.cause_seq = e.walk.seq;
      model.cause_late = e.walk.late;
      model.cause_events = 0;
      model.cause_unordered = 0;
      model.cause_lossy = e.walk.lossy;
      model.cause_walk = 0;
      model.unlink(e.order, 1);
      model.end_order(e.order);
      walker_cancels++;
      e.walk.count++;
      e.walk.open--;
      close_if_done(e.walk);
    endfunction

    function void run_item(int instrument, walk_item item);
      if (item.walk != null) begin
        take(item.walk, instrument);
        close_if_done(item.walk);
      end else begin
        if (trace) $display("trace: held seq %0d runs", item.r.seq);
        model.execute(item.m, item.r);
      end
    endfunction

    // trial runs

    function void keep_index(walk_snapshot snap, int index);
      if (snap.present.exists(index)) return;
      snap.present[index] = model.orders.exists(index);
      if (snap.present[index]) snap.occupant[index] = model.orders[index];
    endfunction

    function void keep_level(walk_snapshot snap, ref_level level);
      walk_level_save l;
      l = new();
      l.level = level;
      l.qty = level.qty;
      l.shown = level.shown;
      l.has_top = level.has_top;
      l.orders = level.orders;
      snap.levels.push_back(l);
      foreach (level.orders[k]) begin
        walk_order_save o;
        o = new();
        o.order = level.orders[k];
        o.price = o.order.price;
        o.total = o.order.total;
        o.filled = o.order.filled;
        o.remaining = o.order.remaining;
        o.display = o.order.display;
        o.shown = o.order.shown;
        o.clord_id = o.order.clord_id;
        o.time_priority = o.order.time_priority;
        o.ord_type = o.order.ord_type;
        o.tif = o.order.tif;
        o.stop_type = o.order.stop_type;
        o.trigger = o.order.trigger;
        o.in_stop = o.order.in_stop;
        o.protect = o.order.protect;
        o.mode = o.order.mode;
        snap.orders.push_back(o);
        keep_index(snap, o.order.index);
      end
    endfunction

    function void keep_bucket(walk_snapshot snap, int ram, int bucket);
      snap.buckets[(ram << 20) + bucket] = model.bucket_used[ram][bucket];
    endfunction

    function walk_snapshot save(int instrument, int last);
      walk_snapshot snap;
      ref_instr in;
      snap = new();
      in = model.instr[instrument];
      snap.instrument = instrument;
      snap.md_seq = in.md_seq;
      snap.bids = in.bids;
      snap.asks = in.asks;
      snap.buy_stops = in.buy_stops;
      snap.sell_stops = in.sell_stops;
      snap.fields = new in;
      foreach (in.bids[price]) keep_level(snap, in.bids[price]);
      foreach (in.asks[price]) keep_level(snap, in.asks[price]);
      foreach (in.buy_stops[price]) keep_level(snap, in.buy_stops[price]);
      foreach (in.sell_stops[price]) keep_level(snap, in.sell_stops[price]);
      foreach (snap.levels[k]) keep_bucket(snap, snap.levels[k].level.ram, snap.levels[k].level.bucket);
      snap.all_buckets = in.buy_stops.num() + in.sell_stops.num() > 0;
      for (int n = 0; n <= last; n++)
        if (queue[instrument][n].m != null && queue[instrument][n].m.ord_type inside {ORD_STOP, ORD_STOP_LIMIT})
          snap.all_buckets = 1;
      if (snap.all_buckets) begin
        snap.bucket_copy[0] = model.bucket_used[0];
        snap.bucket_copy[1] = model.bucket_used[1];
      end

      // the only levels a trial can add are at the held messages' own prices
      for (int n = 0; n <= last; n++) begin
        walk_item item;
        longint position;
        item = queue[instrument][n];
        keep_index(snap, int'(item.r.handle & ((32'd1 << model.order_w) - 1)));
        position = (longint'(item.m.price) - in.ladder_base) / longint'(in.tick);
        if (position >= 0 && position < model.ladder_ticks) begin
          int cidx;
          cidx = int'((longint'(in.base_index) + position) % model.ladder_ticks);
          for (int side = 0; side < 2; side++) begin
            keep_bucket(snap, 0, model.bucket_of(0, instrument, side, cidx));
            keep_bucket(snap, 1, model.bucket_of(1, instrument, side, cidx));
          end
        end
      end
      snap.counter = model.counter;
      snap.refreshes = model.refreshes;
      snap.hidden_fills = model.hidden_fills;
      snap.fok_shown_counts = model.fok_shown_counts;
      snap.whole_levels = ref_prorata::whole_levels;
      snap.divided_levels = ref_prorata::divided_levels;
      snap.display_at = model.display_at;
      snap.stop_at = model.stop_at;
      snap.stop_counts = '{model.stops_triggered, model.longest_cascade, model.stop_purges, model.stop_price_rejects};
      snap.uncross_count = model.uncrosses.size();
      snap.phase_count = model.phase_seq.size();
      snap.admin_error_reg = model.admin_error_reg;
      snap.irq_admin = model.irq_admin;
      snap.displaced = displaced;
      snap.reports = model.out_reports.size();
      snap.records = model.out_md.size();
      return snap;
    endfunction

    // the scalar fields of an instrument as they were; its book arrays are restored on their own
    function void restore_fields(ref_instr in, ref_instr saved);
      in.enable = saved.enable;
      in.phase = saved.phase;
      in.tick = saved.tick;
      in.lot = saved.lot;
      in.ref_price = saved.ref_price;
      in.ladder_base = saved.ladder_base;
      in.base_index = saved.base_index;
      in.ref_pos = saved.ref_pos;
      in.band = saved.band;
      in.max_qty = saved.max_qty;
      in.protect = saved.protect;
      in.min_alloc = saved.min_alloc;
      in.last_price = saved.last_price;
    endfunction

    function void restore(walk_snapshot snap);
      ref_instr in;
      in = model.instr[snap.instrument];
      in.md_seq = snap.md_seq;
      in.bids = snap.bids;
      in.asks = snap.asks;
      in.buy_stops = snap.buy_stops;
      in.sell_stops = snap.sell_stops;
      restore_fields(in, snap.fields);
      foreach (snap.levels[k]) begin
        snap.levels[k].level.qty = snap.levels[k].qty;
        snap.levels[k].level.shown = snap.levels[k].shown;
        snap.levels[k].level.has_top = snap.levels[k].has_top;
        snap.levels[k].level.orders = snap.levels[k].orders;
      end
      foreach (snap.orders[k]) begin
        walk_order_save o;
        o = snap.orders[k];
        o.order.price = o.price;
        o.order.total = o.total;
        o.order.filled = o.filled;
        o.order.remaining = o.remaining;
        o.order.display = o.display;
        o.order.shown = o.shown;
        o.order.clord_id = o.clord_id;
        o.order.time_priority = o.time_priority;
        o.order.ord_type = o.ord_type;
        o.order.tif = o.tif;
        o.order.stop_type = o.stop_type;
        o.order.trigger = o.trigger;
        o.order.in_stop = o.in_stop;
        o.order.protect = o.protect;
        o.order.mode = o.mode;
      end
      foreach (snap.present[index])
        if (snap.present[index]) model.orders[index] = snap.occupant[index];
        else if (model.orders.exists(index)) model.orders.delete(index);
      if (snap.all_buckets) begin
        model.bucket_used[0] = snap.bucket_copy[0];
        model.bucket_used[1] = snap.bucket_copy[1];
      end else begin
        foreach (snap.buckets[key]) model.bucket_used[key >> 20][key & 20'hFFFFF] = snap.buckets[key];
      end
      model.counter = snap.counter;
      model.refreshes = snap.refreshes;
      model.hidden_fills = snap.hidden_fills;
      model.fok_shown_counts = snap.fok_shown_counts;
      ref_prorata::whole_levels = snap.whole_levels;
      ref_prorata::divided_levels = snap.divided_levels;
      model.display_at = snap.display_at;
      model.stop_at = snap.stop_at;
      model.stops_triggered = snap.stop_counts[0];
      model.longest_cascade = snap.stop_counts[1];
      model.stop_purges = snap.stop_counts[2];
      model.stop_price_rejects = snap.stop_counts[3];
      while (model.uncrosses.size() > snap.uncross_count) void'(model.uncrosses.pop_back());
      while (model.phase_seq.size() > snap.phase_count) begin
        void'(model.phase_seq.pop_back());
        void'(model.phase_instrument.pop_back());
        void'(model.phase_to.pop_back());
      end
      model.admin_error_reg = snap.admin_error_reg;
      model.irq_admin = snap.irq_admin;
      displaced = snap.displaced;
      while (model.out_reports.size() > snap.reports) void'(model.out_reports.pop_back());
      while (model.out_md.size() > snap.records) void'(model.out_md.pop_back());
    endfunction

    // Runs the held messages up to `last` on trial, the earlier ones ahead of the walker cancel at `k`, and
    // gives the outputs of the last one. It goes after the cancel when `walk_first`.
    function void trial(int instrument, int last, int k, bit walk_first, output int records,
                        output ref_report reports[$], input bit keep_records = 0);
      walk_snapshot snap;
      int first;
      int report_first;
      snap = save(instrument, last);
      for (int n = 0; n < last; n++) model.execute(queue[instrument][n].m, queue[instrument][n].r);
      if (walk_first) cancel_through(instrument, k);
      first = model.out_md.size();
      report_first = model.out_reports.size();
      reports.delete();
      model.execute(queue[instrument][last].m, queue[instrument][last].r);
      records = model.out_md.size() - first;
      for (int n = report_first; n < model.out_reports.size(); n++) reports.push_back(model.out_reports[n]);
      trial_records.delete();
      if (keep_records) for (int n = first; n < model.out_md.size(); n++) trial_records.push_back(model.out_md[n]);
      restore(snap);
    endfunction

    // Where the held message at `n` falls against the walker cancel at `k`, with the held messages ahead of
    // it run first: 0 while the engine has not shown it, 1 after the cancel, 2 ahead of it, 3 when its
    // outputs are the same on either side. The walker's record is the next one seen, so a message that
    // publishes a record when it goes first must follow the cancel. Otherwise its own records after the
    // walker's, or the first of its reports that differs between the two orders, place it, and `by_report`
    // tells which.
    function int side_of(int instrument, int n, int k, bit settle, output bit by_report);
      walk_item item;
      int records_first;
      int records_after;
      ref_report first[$];
      ref_report after[$];
      ref_md next;
      int depth;
      item = queue[instrument][n];
      by_report = 0;
      if (item.walk != null || item.m.kind != KIND_GATEWAY || item.m.msg_type == MSG_MASS_CANCEL) return 1;
      trial(instrument, n, k, 0, records_first, first);
      if (records_first > 0) return 1;
      trial(instrument, n, k, 1, records_after, after);
      // Later records of the same walk say nothing about the message, because it can follow several walker
      // cancels. The first record of another cause decides.
      depth = 1;
      while (records_after > 0) begin
        next = view.peek(instrument, depth++);
        if (next == null) return settle ? 2 : 0;
        if (next.image.seq == item.r.seq) return 1;
        if (next.image.seq != pending[instrument][k].walk.seq) return 2;
      end
      for (int m = 0; m < first.size() || m < after.size(); m++) begin
        ref_report want;
        ref_report seen;
        if (m < first.size() && m < after.size() && first[m].image == after[m].image) continue;
        // a report that only one order gives is looked for as it is
        want = m < first.size() ? first[m] : after[m];
        seen = view.peek_report(want.port, want.stream, want.cause, int'(want.image.event_index));
        if (seen == null) return settle ? 1 : 0;
        by_report = 1;
        if (m < first.size() && seen.image == first[m].image) return 2;
        if (m < after.size() && seen.image == after[m].image) return 1;
        ref_log::error($sformatf("held seq %0d fits neither side of walk seq %0d in instrument %0d (%s)",
                                 item.r.seq, pending[instrument][k].walk.seq, instrument, seen.describe()));
        return 1;
      end
      return 3;
    endfunction

    // stops

    // A stop of the stop book with only stops ahead of it among the entries of its walk and participant here.
    // The walker may have passed them all at any point from now on, and its cancels publish nothing.
    function bit floating(int instrument, int k);
      walk_entry e;
      e = pending[instrument][k];
      if (!e.order.in_stop) return 0;
      for (int j = 0; j < k; j++) begin
        walk_entry earlier;
        earlier = pending[instrument][j];
        if (earlier.walk.seq < e.walk.seq) return 0;
        if (earlier.walk == e.walk && earlier.order.participant == e.order.participant && !earlier.order.in_stop)
          return 0;
      end
      return 1;
    endfunction

    // the walker cancels of the entry at `k` and of the stops of its chain ahead of it, on trial
    function void cancel_through(int instrument, int k);
      walk_entry e;
      e = pending[instrument][k];
      for (int j = 0; j < k; j++) begin
        walk_entry earlier;
        earlier = pending[instrument][j];
        if (earlier.walk == e.walk && earlier.order.participant == e.order.participant && earlier.order.in_stop &&
            live(earlier.order)) begin
          model.unlink(earlier.order, 1);
          model.end_order(earlier.order);
        end
      end
      if (live(e.order)) begin
        model.unlink(e.order, 1);
        model.end_order(e.order);
      end
    endfunction

    // Where the walker cancel of the stop at `k` falls against the first held message: 0 while the engine has
    // not shown it, 1 ahead of the message, 2 after it or when the message's outputs are the same either way.
    // An index the engine handed out again before the message's take ended the stop before it. Otherwise the
    // message runs on trial twice, with the stops of the chain up to `k` resting and cancelled, and the first
    // report that differs and that the engine has sent decides, or else the first market-data record that
    // differs, since the instrument's records come in order. A walk of its own, or a mass cancel, is not
    // changed by the stop.
    function int stop_against(int instrument, int k, bit settle);
      walk_item item;
      int records;
      ref_report first[$];
      ref_report after[$];
      ref_md first_records[$];
      ref_md after_records[$];
      logic [31:0] handle;
      item = queue[instrument][0];
      if (item.walk != null || item.m.msg_type == MSG_MASS_CANCEL && item.m.kind == KIND_GATEWAY ||
          item.m.kind == KIND_ADMIN && item.m.admin_op == ADMIN_PART_CANCEL)
        return 2;
      handle = pending[instrument][k].order.handle;
      if (freed_before.exists(handle) && freed_before[handle] < item.r.seq) return 1;
      trial(instrument, 0, k, 0, records, first, 1);
      first_records = trial_records;
      trial(instrument, 0, k, 1, records, after, 1);
      after_records = trial_records;
      for (int m = 0; m < first.size() || m < after.size(); m++) begin
        if (m < first.size() && m < after.size() && first[m].image == after[m].image) continue;
        // each run's report is looked for where it would stand, and the first one the engine has sent decides
        for (int side = 0; side < 2; side++) begin
          ref_report want;
          ref_report seen;
          if (side == 0 ? m >= first.size() : m >= after.size()) continue;
          want = side == 0 ? first[m] : after[m];
          seen = view.peek_report(want.port, want.stream, want.cause, int'(want.image.event_index));
          if (seen == null || seen.image != want.image) continue;
          trial_placed++;
          return side == 0 ? 2 : 1;
        end
      end
      for (int p = 0; p < first_records.size() || p < after_records.size(); p++) begin
        ref_md seen;
        if (p < first_records.size() && p < after_records.size() &&
            first_records[p].image == after_records[p].image)
          continue;
        seen = message_record(instrument, p);
        if (seen == null) return settle ? 1 : 0;
        trial_placed++;
        if (p < first_records.size() && md_equal(seen, first_records[p])) return 2;
        if (p < after_records.size() && md_equal(seen, after_records[p])) return 1;
        if (seen.image.seq != item.r.seq && first_records.size() == p) return 2;
        if (seen.image.seq != item.r.seq && after_records.size() == p) return 1;
        ref_log::error($sformatf("held seq %0d fits neither side of the walk seq %0d cancel of stop %0h (%s)",
                                 item.r.seq, pending[instrument][k].walk.seq, handle, seen.describe()));
        return 1;
      end
      if (first.size() != after.size()) return settle ? 1 : 0;
      foreach (first[m]) if (first[m].image != after[m].image) return settle ? 1 : 0;
      return 2;
    endfunction

    // the record at `depth` among the instrument's records seen, walker records left out
    function ref_md message_record(int instrument, int depth);
      ref_md seen;
      for (int d = 0; ; d++) begin
        seen = view.peek(instrument, d);
        if (seen == null) return null;
        if (walk_of(instrument, seen) != null) continue;
        if (depth-- == 0) return seen;
      end
    endfunction

    function bit md_equal(ref_md a, ref_md b);
      md_wire_t x;
      md_wire_t y;
      x = a.image;
      y = b.image;
      x.md_seq = 0;
      y.md_seq = 0;
      return x == y;
    endfunction

    // 0 to wait, 1 when a stop was cancelled, 2 when every floating stop stays past the first held message
    function int place_stops(int instrument, bit settle);
      for (int k = 0; k < pending[instrument].size(); k++) begin
        int side;
        if (!floating(instrument, k)) continue;
        side = stop_against(instrument, k, settle);
        if (side == 0) return 0;
        if (side == 1) begin
          stop_cancels++;
          apply(instrument, apply_ahead(instrument, k));
          return 1;
        end
      end
      return 2;
    endfunction

    // the walker passed the stops of the participant's chain ahead of the order at `k`; returns the new index
    function int apply_ahead(int instrument, int k);
      walk_entry e;
      e = pending[instrument][k];
      for (int j = k - 1; j >= 0; j--) begin
        walk_entry earlier;
        earlier = pending[instrument][j];
        if (earlier.walk == e.walk && earlier.order.participant == e.order.participant && earlier.order.in_stop) begin
          stop_cancels++;
          apply(instrument, j);
          k--;
        end
      end
      return k;
    endfunction

    // A walk starts only once the walks before it have ended, so their stops here were passed silently. When
    // two walks hold one stop, the older walk cancelled it and the younger one finds it gone.
    function void pass_earlier_stops(int instrument, walk_run w);
      int k;
      k = 0;
      while (k < pending[instrument].size()) begin
        walk_entry e;
        e = pending[instrument][k];
        if (!live(e.order)) begin
          drop_gone(instrument);
          k = 0;
        end else if ((w == null || e.walk.seq < w.seq) && e.order.in_stop) begin
          stop_cancels++;
          apply(instrument, k);
        end else begin
          k++;
        end
      end
    endfunction

    function bit book_pending(int instrument);
      foreach (pending[instrument][k]) if (!pending[instrument][k].order.in_stop) return 1;
      return 0;
    endfunction

    // The walker cancel falls between two held messages. A message whose outputs the cancel does not change
    // can sit on either side, so the search goes on past it to the first message that is placed. One placed
    // ahead of the cancel runs, and so does every message before it. Otherwise the cancel goes first and the
    // messages it does not change stay held, because a later cancel of the walk can still change them.
    // Returns 0 to wait, 1 for the walker first, 2 for the first held message first.
    function int order_against(int instrument, int k, bit settle);
      for (int n = 0; n < queue[instrument].size(); n++) begin
        int side;
        bit by_report;
        side = side_of(instrument, n, k, settle, by_report);
        if (side == 3) continue;
        if (side == 2 && n > 0) passed_over++;
        if (by_report && (side == 1 || n == 0)) trial_placed++;
        return side;
      end
      return 1;
    endfunction

    // run what the engine's market data has decided; `settle` once the engine is quiet
    function void progress(int instrument, bit settle = 0);
      int guard;
      guard = 0;
      if (!queue.exists(instrument)) queue[instrument] = {};
      if (!pending.exists(instrument)) pending[instrument] = {};
      while (guard++ < 1_000_000) begin
        drop_gone(instrument);
        if (pending[instrument].size() > 0 && queue[instrument].size() > 0) begin
          int verdict;
          verdict = place_stops(instrument, settle);
          if (verdict == 0) break;
          if (verdict == 1) continue;
          // only stops are left, and the next message is not affected by them
          if (!book_pending(instrument)) begin
            run_item(instrument, queue[instrument].pop_front());
            continue;
          end
        end
        if (pending[instrument].size() > 0) begin
          ref_md seen;
          walk_run w;
          seen = view.peek(instrument);
          w = seen == null ? null : walk_of(instrument, seen);
          if (w != null) begin
            int k;
            int order;
            bit skipped;
            walk_entry e;
            k = chosen_entry(instrument, w, seen, skipped);
            if (k < 0) begin
              abandon(instrument);
              continue;
            end
            order = queue[instrument].size() == 0 ? 1 : order_against(instrument, k, settle);
            if (order == 0) break;
            if (order == 1) begin
              if (skipped)
                ref_log::error($sformatf("walk seq %0d cancels order %0h out of chain order in instrument %0d (%s)",
                                         w.seq, pending[instrument][k].order.handle, instrument, seen.describe()));
              // the entry's index moves when the older walks' stops ahead of it leave
              e = pending[instrument][k];
              pass_earlier_stops(instrument, w);
              drop_gone(instrument);
              k = -1;
              foreach (pending[instrument][j]) if (pending[instrument][j] == e) k = j;
              if (k >= 0) apply(instrument, apply_ahead(instrument, k));
              continue;
            end
          end else begin
            if (seen == null && !settle) break;
            if (queue[instrument].size() == 0) begin
              if (!settle) break;
              // the engine is quiet, so the walker has passed every stop that nothing after it has shown
              pass_earlier_stops(instrument, null);
              foreach (pending[instrument][k])
                ref_log::error($sformatf("walk seq %0d never reached order %0h of instrument %0d",
                                         pending[instrument][k].walk.seq, pending[instrument][k].order.handle,
                                         instrument));
              abandon(instrument);
              break;
            end
          end
        end else if (queue[instrument].size() == 0) begin
          break;
        end
        run_item(instrument, queue[instrument].pop_front());
      end
      if (!any_held_local()) release_global();
    endfunction

    // a placement that cannot be judged: the instrument's entries are dropped and the scoreboard shows the rest
    function void abandon(int instrument);
      foreach (pending[instrument][k]) begin
        pending[instrument][k].walk.open--;
        close_if_done(pending[instrument][k].walk);
      end
      pending[instrument].delete();
    endfunction

    function bit any_held_local();
      foreach (queue[i]) if (queue[i].size() > 0) return 1;
      foreach (pending[i]) if (pending[i].size() > 0) return 1;
      return 0;
    endfunction

    // messages held behind one that reaches across instruments
    function void release_global();
      while (held_global.size() > 0) begin
        walk_item item;
        item = held_global[0];
        if (needs_barrier(item.m) && any_held_local()) return;
        void'(held_global.pop_front());
        if (place(item.m, item.r)) model.execute(item.m, item.r);
      end
    endfunction

    function void progress_all(bit settle = 0);
      int names[$];
      foreach (queue[i]) names.push_back(i);
      foreach (pending[i]) if (!queue.exists(i)) names.push_back(i);
      if (!settle && view == null) return;
      foreach (names[k]) progress(names[k], settle);
      if (settle && any_held()) begin
        foreach (names[k]) progress(names[k], settle);
        release_global();
      end
    endfunction
  endclass
