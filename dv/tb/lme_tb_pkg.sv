package lme_tb_pkg;

  import lme_pkg::*;
  import lme_ref_pkg::*;

  // register map
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_HOLD_W = 16'h010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h014;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h018;
  localparam logic [15:0] REG_ADMIN_ERROR = 16'h01C;
  localparam logic [15:0] REG_RATE_WINDOW = 16'h020;
  localparam logic [15:0] REG_RATE_LIMIT = 16'h024;
  localparam logic [15:0] REG_CMD_ARG0 = 16'h100;
  localparam logic [15:0] REG_CMD = 16'h118;
  localparam logic [15:0] REG_TBL_INDEX = 16'h140;
  localparam logic [15:0] REG_TBL_SELECT = 16'h144;
  localparam logic [15:0] REG_TBL_DATA0 = 16'h148;
  localparam logic [15:0] REG_COUNTER = 16'h200;

  localparam logic [31:0] ID_VALUE = 32'h4C4D_4531;

  // cycles the engine may take to see a link drop, 16 ns rounded up
  localparam int LINK_DROP_CYCLES = 6;

  // beats of a journal record without its display beat
  localparam int JNL_RECORD_BEATS = $bits(jnl_bits_t) / JNL_DATA_W;

  class gw_item;
    msg_bits_t bits;
    int beats;
    int last_at;
    bit stamp;
    longint ts_offset;

    function new(msg_bits_t bits, bit stamp = 1, longint ts_offset = 0, int beats = MSG_BEATS,
                 int last_at = MSG_BEATS);
      this.bits = bits;
      this.stamp = stamp;
      this.ts_offset = ts_offset;
      this.beats = beats;
      this.last_at = last_at;
    endfunction
  endclass

  // builds the next message of a port when the driver is about to send
  virtual class gw_source;
    pure virtual function gw_item next(int port);
  endclass

  class gw_driver;
    virtual lme_gw_if vif;
    virtual lme_sys_if sys;
    int port;
    int gap_percent;
    gw_item pending[$];
    gw_source source;
    int source_left;
    bit busy;
    bit abort;
    longint unsigned last_ts;
    longint unsigned sent;
    longint unsigned last_beat_cycle;

    function new(virtual lme_gw_if vif, virtual lme_sys_if sys, int port);
      this.vif = vif;
      this.sys = sys;
      this.port = port;
      gap_percent = 0;
      source_left = 0;
      busy = 0;
      abort = 0;
      last_ts = 0;
      sent = 0;
    endfunction

    function void idle_pins();
      vif.rx_valid <= 1'b0;
      vif.rx_last <= 1'b0;
      vif.rx_data <= '0;
    endfunction

    function void flush();
      pending.delete();
      source_left = 0;
      abort = busy;
      last_ts = 0;
    endfunction

    function bit idle();
      return !busy && pending.size() == 0 && source_left == 0;
    endfunction

    task run();
      gw_item item;
      idle_pins();
      forever begin
        @(posedge vif.clk);
        if (pending.size() == 0 && source_left > 0 && source != null) begin
          source_left--;
          pending.push_back(source.next(port));
        end
        if (pending.size() == 0 || !vif.link_up) continue;
        item = pending.pop_front();
        busy = 1;
        abort = 0;
        if (item.stamp) begin
          longint unsigned ts;
          ts = longint'(sys.time_ns) + item.ts_offset;
          if (ts < last_ts) ts = last_ts;
          item.bits[40*8+:64] = ts;
        end
        last_ts = item.bits[40*8+:64];
        send(item);
        busy = 0;
        sent++;
      end
    endtask

    task send(gw_item item);
      for (int b = 0; b < item.beats; b++) begin
        while ($urandom_range(99) < gap_percent) begin
          vif.rx_valid <= 1'b0;
          @(posedge vif.clk);
        end
        vif.rx_valid <= 1'b1;
        vif.rx_data <= item.bits[64*(b%MSG_BEATS)+:64];
        vif.rx_last <= b == item.last_at - 1;
        do begin
          @(posedge vif.clk);
          if (abort || !vif.link_up) begin
            idle_pins();
            return;
          end
        end while (!vif.rx_ready);
      end
      idle_pins();
    endtask
  endclass

  // feeds accepted beats and link changes to the model
  class gw_monitor;
    virtual lme_gw_if vif;
    virtual lme_sys_if sys;
    lme_model model;
    int port;
    bit link_seen;
    longint unsigned last_beat_cycle;
    longint unsigned beats;

    function new(virtual lme_gw_if vif, virtual lme_sys_if sys, lme_model model, int port);
      this.vif = vif;
      this.sys = sys;
      this.model = model;
      this.port = port;
      link_seen = 0;
      beats = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          link_seen = vif.link_up;
          continue;
        end
        if (vif.link_up !== link_seen) begin
          model.link_change(port, vif.link_up, sys.time_ns);
          link_seen = vif.link_up;
        end
        if (vif.rx_valid && vif.rx_ready) begin
          if (!vif.link_up) ref_log::error($sformatf("port %0d accepted a beat with its link down", port));
          model.rx_beat(port, vif.rx_data, vif.rx_last, sys.time_ns);
          last_beat_cycle = sys.cycle;
          beats++;
        end
      end
    endtask
  endclass

  typedef class lme_invariants;
  typedef class iceberg_watch;

  class lme_scoreboard;
    lme_model model;
    int num_gateways;
    ref_report expected[longint][$];
    ref_report observed[longint][$];
    ref_md md_expected[int][$];
    ref_md md_observed[int][$];
    longint unsigned md_next[int];
    bit lossy_port[MAX_GATEWAYS];
    // every report seen, kept only for a test that looks back at them
    bit keep_reports;
    ref_report all_reports[$];
    // the invariant replay takes each report once every report of an earlier cause has been seen
    lme_invariants invariants;
    longint unsigned since_settle;
    longint unsigned reports_seen;
    longint unsigned md_seen;
    longint unsigned discarded;
    longint unsigned moved;
    bit trace;
    // set while outputs are judged elsewhere, as in a replay run
    bit muted;
    int type_hits[int];
    int reason_hits[int];

    // cover points of the test plan; LEVELS_FULL and the reserved codes 50 and 51 are not aimed at
    covergroup report_cover with function sample (int rpt_type, int reason);
      report_type: coverpoint rpt_type {
        bins ack = {RPT_ACK};
        bins reject = {RPT_REJECT};
        bins fill = {RPT_FILL};
        bins canceled = {RPT_CANCELED};
        bins unsolicited = {RPT_UNSOLICITED};
        bins replaced = {RPT_REPLACED};
        bins mass_ack = {RPT_MASS_ACK};
        bins triggered = {RPT_TRIGGERED};
      }
      report_reason: coverpoint reason {
        bins length = {RSN_LENGTH};
        bins field = {RSN_FIELD};
        bins participant = {RSN_PARTICIPANT};
        bins instrument = {RSN_INSTRUMENT};
        bins quantity = {RSN_QUANTITY};
        bins home_gateway = {RSN_HOME_GATEWAY};
        bins ts_regression = {RSN_TS_REGRESSION};
        bins ts_ahead = {RSN_TS_AHEAD};
        bins rate = {RSN_RATE};
        bins instr_disabled = {RSN_INSTR_DISABLED};
        bins part_disabled = {RSN_PART_DISABLED};
        bins phase = {RSN_PHASE};
        bins max_qty = {RSN_MAX_QTY};
        bins lot = {RSN_LOT};
        bins tick = {RSN_TICK};
        bins ladder = {RSN_LADDER};
        bins band = {RSN_BAND};
        bins store_full = {RSN_STORE_FULL};
        bins unknown_handle = {RSN_UNKNOWN_HANDLE};
        bins replace_filled = {RSN_REPLACE_FILLED};
        bins no_liquidity = {RSN_NO_LIQUIDITY};
        bins fok_unfillable = {RSN_FOK_UNFILLABLE};
        bins self_trade = {RSN_SELF_TRADE};
        bins stop_price = {RSN_STOP_PRICE};
        bins ioc_remainder = {RSN_IOC_REMAINDER};
        bins market_remainder = {RSN_MARKET_REMAINDER};
        bins purge = {RSN_PURGE};
        bins expiry = {RSN_EXPIRY};
        bins instr_cancel = {RSN_INSTR_CANCEL};
      }
    endgroup

    covergroup home_cover with function sample (bit home_after_cause);
      home_moved: coverpoint home_after_cause {bins moved = {1'b1};}
    endgroup

    function new(lme_model model, int num_gateways);
      this.model = model;
      this.num_gateways = num_gateways;
      keep_reports = 0;
      invariants = null;
      report_cover = new();
      home_cover = new();
      flush();
    endfunction

    function void flush();
      expected.delete();
      observed.delete();
      md_expected.delete();
      md_observed.delete();
      md_next.delete();
      all_reports.delete();
      if (invariants != null) invariants.reset();
      since_settle = 0;
      foreach (lossy_port[p]) lossy_port[p] = 0;
      reports_seen = 0;
      md_seen = 0;
      discarded = 0;
      moved = 0;
    endfunction

    function longint key_of(int port, int stream);
      return longint'(port) * 1_000_000 + stream;
    endfunction

    function int stream_of(report_wire_t image);
      if (image.rpt_type == RPT_MASS_ACK) return CLASS_MASS;
      if (image.rpt_type == RPT_REJECT && image.reason < RSN_LEVELS_FULL) return CLASS_TAKE;
      return int'(image.instrument);
    endfunction

    // a record taken in replay, which the model runs and after which live sequencing continues
    function void replay_taken(jnl_bits_t bits, jnl_beat_t third = '0);
      model.replay_taken(bits, third);
      collect();
    endfunction

    // take what the model produced for the records seen so far
    function void collect();
      while (model.out_reports.size() > 0) collect_reports();
      while (model.out_md.size() > 0) collect_md();
      while (model.home_move_part.size() > 0)
        move_home(model.home_move_part.pop_front(), model.home_move_port.pop_front());
    endfunction

    // A report of an unordered cause can match any report of its cause on its port, so every report of the
    // cause is queued before the first match. Otherwise a seen report taken ahead of the model's order would
    // be judged before its own expected report is in the list.
    function void collect_reports();
      longint unsigned cause;
      longint keys[$];
      bit touched[longint];
      cause = model.out_reports[0].cause;
      while (model.out_reports.size() > 0 && model.out_reports[0].cause == cause) begin
        ref_report x;
        longint key;
        x = model.out_reports.pop_front();
        key = key_of(x.port, x.stream);
        if (x.floating && expected.exists(key_of(x.port, int'(x.image.instrument))))
          x.ahead = expected[key_of(x.port, int'(x.image.instrument))];
        expected[key].push_back(x);
        if (!touched.exists(key)) begin
          touched[key] = 1;
          keys.push_back(key);
        end
        // the report may already have been seen at a home set after its cause
        for (int p = 0; p < num_gateways; p++)
          if (x.alt_ports[p] && !touched.exists(key_of(p, x.stream))) begin
            touched[key_of(p, x.stream)] = 1;
            keys.push_back(key_of(p, x.stream));
          end
      end
      foreach (keys[k]) if (observed.exists(keys[k])) match(keys[k]);
    endfunction

    // market data in the same way, one cause at a time
    function void collect_md();
      longint unsigned cause;
      int instruments[$];
      bit touched[int];
      cause = model.out_md[0].image.seq;
      while (model.out_md.size() > 0 && model.out_md[0].image.seq == cause) begin
        ref_md x;
        int instrument;
        x = model.out_md.pop_front();
        instrument = int'(x.image.instrument);
        md_expected[instrument].push_back(x);
        if (!touched.exists(instrument)) begin
          touched[instrument] = 1;
          instruments.push_back(instrument);
        end
      end
      foreach (instruments[k]) match_md(instruments[k]);
    endfunction

    // a PART_CONFIG taken: every report of the participant not yet seen may also go to the new home
    function void move_home(int participant, int port);
      foreach (expected[key])
        foreach (expected[key][i])
          if (expected[key][i].home_part == participant) expected[key][i].alt_ports[port] = 1'b1;
      foreach (observed[key]) if (observed[key].size() > 0) match(key);
    endfunction

    // a report expected on another port that the home change lets come here
    function bit match_moved(ref_report seen);
      foreach (expected[other]) begin
        if (other % 1_000_000 != seen.stream || other / 1_000_000 == seen.port) continue;
        foreach (expected[other][i]) begin
          ref_report want;
          want = expected[other][i];
          if (!want.alt_ports[seen.port] || want.home_part != int'(seen.image.participant)) continue;
          if (want.image == seen.image || (want.unordered && same_but_event(want.image, seen.image))) begin
            expected[other].delete(i);
            moved++;
            home_cover.sample(1'b1);
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function void observe_report(int port, rpt_bits_t bits);
      ref_report x;
      longint key;
      if (muted) return;
      x = new();
      x.port = port;
      x.image = report_wire_t'(bits);
      x.stream = stream_of(x.image);
      x.cause = x.image.seq;
      if (trace) $display("trace: report seen %s", x.describe());
      reports_seen++;
      if (keep_reports) all_reports.push_back(x);
      replay_invariants(x);
      type_hits[int'(x.image.rpt_type)]++;
      reason_hits[int'(x.image.reason)]++;
      report_cover.sample(int'(x.image.rpt_type), int'(x.image.reason));
      key = key_of(port, x.stream);
      observed[key].push_back(x);
      match(key);
      if (model.walks.held(int'(x.image.instrument))) begin
        model.walks.progress(int'(x.image.instrument));
        collect();
      end
    endfunction

    function bit any_lossy();
      foreach (lossy_port[p]) if (lossy_port[p]) return 1;
      return 0;
    endfunction

    // the model has run every cause below this sequence number
    function longint unsigned run_seq();
      longint unsigned low;
      low = model.next_seq;
      if (model.walk_waiting && model.walk_seq < low) low = model.walk_seq;
      return model.walks.oldest_open(low);
    endfunction

    // every report of a cause below this sequence number has been seen, as far as the model knows
    function longint unsigned settled_seq();
      longint unsigned low;
      low = run_seq();
      foreach (expected[key])
        if (!lossy_port[key / 1_000_000])
          foreach (expected[key][i]) if (expected[key][i].cause < low) low = expected[key][i].cause;
      return low;
    endfunction

    // Reports go to the invariant replay as they arrive and leave it in cause order. Once a link has gone
    // down the replay stops, because discarded reports would leave its shadow book incomplete.
    function void replay_invariants(ref_report x);
      if (invariants == null || !invariants.enabled || invariants.stopped) return;
      if (any_lossy()) begin
        invariants.stop();
        return;
      end
      invariants.add(x);
      if (++since_settle < 64) return;
      since_settle = 0;
      invariants.advance(settled_seq());
    endfunction

    function bit same_but_event(report_wire_t a, report_wire_t b);
      a.event_index = 0;
      b.event_index = 0;
      return a == b;
    endfunction

    // A core reject on the take stream can leave after take rejects of later messages, so it matches at any
    // place, and any report may pass the core rejects ahead of it.
    function int floating_match(longint key, ref_report seen);
      bit passed_only_floating;
      passed_only_floating = 1;
      foreach (expected[key][i]) begin
        if (expected[key][i].image == seen.image && (expected[key][i].floating || passed_only_floating)) return i;
        if (!expected[key][i].floating) passed_only_floating = 0;
      end
      return -1;
    endfunction

    // the model has not yet run the cause, or has run it and its reports are not yet taken
    function bit cause_pending(longint unsigned cause);
      if (cause >= run_seq()) return 1;
      foreach (model.out_reports[i]) if (model.out_reports[i].cause == cause) return 1;
      return 0;
    endfunction

    function bit only_floating(longint key);
      foreach (expected[key][i]) if (!expected[key][i].floating) return 0;
      return 1;
    endfunction

    // A floating reject still leaves after every report that the model gave before it for its instrument and
    // port. Walker cancels and reports that may go to another home are left out, because their order against
    // the reject is not fixed.
    function void check_after_instrument(ref_report reject);
      longint key;
      key = key_of(reject.port, int'(reject.image.instrument));
      if (lossy_port[reject.port] || !expected.exists(key)) return;
      foreach (reject.ahead[k]) begin
        if (reject.ahead[k].walk || reject.ahead[k].alt_ports != 0) continue;
        foreach (expected[key][i])
          if (expected[key][i] == reject.ahead[k]) begin
            ref_log::error($sformatf("core reject ahead of a report of its instrument\n  seen     %s\n  before   %s",
                                     reject.describe(), reject.ahead[k].describe()));
            return;
          end
      end
    endfunction

    function void match(longint key);
      ref_report later[$];
      while (observed.exists(key) && observed[key].size() > 0) begin
        ref_report seen;
        ref_report want;
        int found;
        seen = observed[key][0];
        if (!expected.exists(key) || expected[key].size() == 0) begin
          if (match_moved(seen)) begin
            void'(observed[key].pop_front());
            continue;
          end
          break;
        end
        void'(observed[key].pop_front());
        want = expected[key][0];
        found = -1;
        if (want.image == seen.image) found = 0;
        else if (seen.stream == CLASS_MASS) begin
          // acks of different mass cancels interleave, and each carries its own event index
          foreach (expected[key][i])
            if (expected[key][i].image == seen.image) begin
              found = i;
              break;
            end
          // An ack whose cause the model has not yet run comes later: its journal record or its walk is
          // still to come, and one that never matches is left for the final check. The acks behind it are
          // matched meanwhile, because a walk can wait on the acks of a later request.
          if (found < 0) begin
            if (match_moved(seen)) continue;
            later.push_back(seen);
            continue;
          end
        end else if (want.unordered) begin
          foreach (expected[key][i])
            if (expected[key][i].cause == want.cause && same_but_event(expected[key][i].image, seen.image)) begin
              found = i;
              break;
            end
        end
        if (found < 0) found = floating_match(key, seen);
        // A take reject can reach its port before the model has its journal record. It waits for its cause while
        // only floating rejects are ahead of it, or while it may be a floating reject itself.
        if (found < 0 && seen.stream == CLASS_TAKE && cause_pending(seen.cause) &&
            (only_floating(key) || seen.image.reason == RSN_FIELD)) begin
          observed[key].push_front(seen);
          break;
        end
        if (found < 0 && lossy_port[seen.port]) begin
          foreach (expected[key][i])
            if (expected[key][i].image == seen.image ||
                (expected[key][i].unordered && same_but_event(expected[key][i].image, seen.image))) begin
              found = i;
              break;
            end
          if (found > 0) begin
            discarded += found;
            repeat (found) void'(expected[key].pop_front());
            found = 0;
          end
        end
        if (found < 0 && match_moved(seen)) continue;
        if (found < 0) begin
          ref_log::error($sformatf("report mismatch on port %0d\n  seen     %s\n  expected %s", seen.port,
                                   seen.describe(), want.describe()));
          void'(expected[key].pop_front());
        end else begin
          if (expected[key][found].floating) check_after_instrument(expected[key][found]);
          expected[key].delete(found);
        end
      end
      for (int i = later.size() - 1; i >= 0; i--) observed[key].push_front(later[i]);
    endfunction

    function void observe_md(md_bits_t bits, int beats);
      ref_md x;
      int instrument;
      if (muted) return;
      x = new();
      x.image = md_wire_t'(bits);
      x.beats = beats;
      if (beats != record_beats(x.image.md_type) || beats != md_beats(md_type_e'(x.image.md_type)))
        ref_log::error($sformatf("md record of type %0d has %0d beats, the layout gives %0d", x.image.md_type, beats,
                                 record_beats(x.image.md_type)));
      if (md_layout_fault(x.image) != "")
        ref_log::error($sformatf("md record layout: %s: %s", md_layout_fault(x.image), x.describe()));
      if (trace) $display("trace: %s seen", x.describe());
      md_seen++;
      instrument = int'(x.image.instrument);
      if (!md_next.exists(instrument)) md_next[instrument] = 1;
      if (x.image.md_seq != 32'(md_next[instrument]))
        ref_log::error($sformatf("md instrument %0d: md_seq %0d, expected %0d", instrument, x.image.md_seq,
                                 md_next[instrument]));
      md_next[instrument] = x.image.md_seq + 1;
      md_observed[instrument].push_back(x);
      match_md(instrument);
      if (model.walks.held(instrument)) begin
        model.walks.progress(instrument);
        collect();
      end
    endfunction

    // The words a record's type leaves empty must be zero, and so must the bits of a 64-bit quantity above
    // the level quantity's width. A wide form stands exactly for a level quantity past 32 bits.
    function string md_layout_fault(md_wire_t image);
      logic [31:0] high_bits;
      high_bits = ~32'((64'd1 << (LEVEL_QTY_W - 32)) - 1);
      case (image.md_type)
        MD_LEVEL_ADD, MD_LEVEL_CHANGE, MD_SNAPSHOT_LEVEL: ;
        MD_LEVEL_CHANGE_WIDE, MD_SNAPSHOT_LEVEL_WIDE: begin
          if (image.word_d != 0 || image.word_e != 0 || image.word_f != 0) return "words d, e and f not zero";
          if (image.word_c == 0) return "wide form of a level quantity within 32 bits";
          if ((image.word_c & high_bits) != 0) return "level quantity past its width";
        end
        MD_LEVEL_DELETE: if (image.word_a != 0 || image.word_b != 0) return "words a and b not zero";
        MD_TRADE: begin
          if (image.word_f != 0) return "word f not zero";
          if ((image.word_e & high_bits) != 0) return "level quantity after past its width";
        end
        MD_AUCTION: begin
          if (image.word_d != 0) return "word d not zero";
          if (image.word_c > 1) return "imbalance side neither 0 nor 1";
          if (((image.word_e | image.word_f) & high_bits) != 0) return "volume or imbalance past its width";
        end
        MD_PHASE: if (image.word_b != 0) return "word b not zero";
        MD_SNAPSHOT_BEGIN, MD_SNAPSHOT_END:
          if (image.price != 0 || image.word_a != 0 || image.word_b != 0) return "price and words not zero";
        default: return "unknown type";
      endcase
      return "";
    endfunction

    function bit md_same(md_wire_t a, md_wire_t b);
      a.md_seq = 0;
      b.md_seq = 0;
      return a == b;
    endfunction

    // index of the expected record that `seen` may stand for, starting at `from`: the record itself, or one of
    // its cause when that cause's records come in any order
    function int md_find(int instrument, int from, ref_md seen);
      ref_md want;
      want = md_expected[instrument][from];
      if (md_same(want.image, seen.image)) return from;
      if (want.unordered)
        for (int i = from; i < md_expected[instrument].size(); i++)
          if (md_expected[instrument][i].image.seq == want.image.seq &&
              md_same(md_expected[instrument][i].image, seen.image))
            return i;
      return -1;
    endfunction

    function void match_md(int instrument);
      while (md_expected.exists(instrument) && md_observed.exists(instrument) &&
             md_expected[instrument].size() > 0 && md_observed[instrument].size() > 0) begin
        ref_md seen;
        ref_md want;
        int found;
        seen = md_observed[instrument].pop_front();
        want = md_expected[instrument][0];
        found = md_find(instrument, 0, seen);
        // the walker's cancels reach the instrument while its later messages run, so those may pass them
        if (found < 0 && want.walk) begin
          int first;
          first = 0;
          while (first < md_expected[instrument].size() && md_expected[instrument][first].walk) begin
            if (md_same(md_expected[instrument][first].image, seen.image)) break;
            first++;
          end
          if (first < md_expected[instrument].size()) found = md_find(instrument, first, seen);
        end
        // a record missing from the engine's stream costs one error, not every later record
        if (found < 0)
          foreach (md_expected[instrument][i])
            if (md_same(md_expected[instrument][i].image, seen.image)) begin
              for (int k = 0; k < i; k++)
                ref_log::error($sformatf("md record never sent: %s", md_expected[instrument][k].describe()));
              repeat (i) void'(md_expected[instrument].pop_front());
              found = 0;
              break;
            end
        if (found < 0) begin
          ref_log::error($sformatf("md mismatch\n  seen     %s\n  expected %s", seen.describe(), want.describe()));
          void'(md_expected[instrument].pop_front());
        end else begin
          md_expected[instrument].delete(found);
        end
      end
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (expected[key]) if (!lossy_port[key / 1_000_000]) n += expected[key].size();
      foreach (md_expected[i]) n += md_expected[i].size();
      return n;
    endfunction

    // A walk ends with its closing ack, and a walk of a long chain can step over the participant's other orders
    // without an output for far longer than any quiet time, so the drain waits for that ack. The ack of a
    // disconnect, or of a walk whose home link has gone down, may be discarded, so such a walk is left to the
    // quiet time.
    function bit walk_unended();
      if (muted) return 0;
      foreach (model.walks.open_walks[seq])
        if (!model.walks.open_walks[seq].lossy && !lossy_port[model.walks.open_walks[seq].home] &&
            !closing_ack_seen(seq))
          return 1;
      return 0;
    endfunction

    function bit closing_ack_seen(longint unsigned seq);
      foreach (observed[key])
        if (key % 1_000_000 == CLASS_MASS)
          foreach (observed[key][i])
            if (observed[key][i].image.rpt_type == RPT_MASS_ACK && observed[key][i].image.done &&
                observed[key][i].cause == seq)
              return 1;
      return 0;
    endfunction

    function void dump_outstanding(int limit = 6);
      int shown;
      shown = 0;
      foreach (expected[key])
        foreach (expected[key][i])
          if (shown++ < limit) $display("note: waiting for report %s", expected[key][i].describe());
      foreach (md_expected[n])
        foreach (md_expected[n][i])
          if (shown++ < limit) $display("note: waiting for %s", md_expected[n][i].describe());
    endfunction

    function void print_cover();
      string text;
      text = "cover: report types";
      foreach (type_hits[t]) text = {text, $sformatf(" %0d:%0d", t, type_hits[t])};
      $display("%s", text);
      $display("cover: %0d reports went to a home set after their cause", moved);
      if (model.walks.judged()) $display("%s", model.walks.summary());
      text = "cover: reasons";
      foreach (reason_hits[r]) text = {text, $sformatf(" %0d:%0d", r, reason_hits[r])};
      $display("%s", text);
      if (model.stops_triggered > 0 || model.stop_price_rejects > 0)
        $display("%s", $sformatf("cover: stops: %0d triggered, longest cascade %0d, %0d purged, %0d STOP_PRICE rejects",
                                 model.stops_triggered, model.longest_cascade, model.stop_purges,
                                 model.stop_price_rejects));
      if (model.refreshes > 0 || model.hidden_fills > 0 || model.fok_shown_counts > 0)
        $display("%s", $sformatf({"cover: icebergs: %0d refreshes (%0d at an uncross), %0d hidden-pass fills, %0d FOK counts of ",
                                  "shown quantity at the own group's level"},
                                 model.refreshes, model.uncross_refreshes, model.hidden_fills, model.fok_shown_counts));
    endfunction

    function void final_check();
      foreach (expected[key])
        foreach (expected[key][i]) begin
          if (lossy_port[key / 1_000_000]) discarded++;
          else ref_log::error($sformatf("report never seen: %s", expected[key][i].describe()));
        end
      foreach (observed[key])
        foreach (observed[key][i]) ref_log::error($sformatf("report not expected: %s", observed[key][i].describe()));
      foreach (md_expected[n])
        foreach (md_expected[n][i]) ref_log::error($sformatf("md record never seen: %s", md_expected[n][i].describe()));
      foreach (md_observed[n])
        foreach (md_observed[n][i]) ref_log::error($sformatf("md record not expected: %s", md_observed[n][i].describe()));
    endfunction
  endclass

`include "lme_tb_walk.svh"

  // checks on the observed reports alone, replayed in cause order
  class lme_invariants;
    class shadow_order;
      int instrument;
      int side;
      bit market;
      longint price;
      longint unsigned total;
      longint unsigned filled;
      longint unsigned cancelled;
      // time priority as (sequence number, event index): the ack or replace, or the fill that refreshed it
      logic [127:0] rest_time;
      longint unsigned first_seq;
      // an iceberg's D and shown quantity, the shown one worked out at its first resting fill
      longint unsigned display;
      longint unsigned shown;
      bit shown_known;
      longint unsigned refreshed_in;
      // the aggressor of that cause, because the stops of a cascade aggress under the seq of the first message
      logic [31:0] refreshed_by;
      int participant;
      // a walker may have cancelled it, which sends no report
      bit doubt;
      bit live;
      // in the stop book: neither filled nor in the book until its TRIGGERED report
      bit stop;
    endclass

    shadow_order orders[logic [31:0]];
    // handle resting under each store index, so that an order the walker ended leaves when its index is reused
    logic [31:0] index_handle[int];
    logic [31:0] index_mask;
    bit call_phase[int];
    int violations;
    longint unsigned refreshes;
    longint unsigned triggers;
    // time priority within a level holds in the price-time build only
    bit time_priority;
    // accepted phase changes in sequence order, from the journal
    lme_model model;
    bit enabled;
    bit stopped;
    // reports not yet replayed, by sequence number, event index and arrival
    ref_report waiting[logic [127:0]];
    longint unsigned arrivals;
    longint unsigned replayed;
    longint unsigned stopped_at;
    ref_report pending_aggressor;
    ref_report pending_auction;
    longint unsigned cause;
    int cause_instrument;
    int next_phase;
    // the top's iceberg cover points, handed each report before it is applied
    iceberg_watch watch;

    function new(lme_model model, int num_orders);
      this.model = model;
      index_mask = 32'(num_orders - 1);
      violations = 0;
      time_priority = 1;
      enabled = 1;
      watch = null;
      reset();
    endfunction

    function void reset();
      orders.delete();
      index_handle.delete();
      call_phase.delete();
      waiting.delete();
      stopped = 0;
      arrivals = 0;
      replayed = 0;
      stopped_at = 0;
      pending_aggressor = null;
      pending_auction = null;
      cause = 0;
      cause_instrument = -1;
      next_phase = 0;
      refreshes = 0;
      triggers = 0;
    endfunction

    function void add(ref_report x);
      waiting[{x.image.seq, x.image.event_index, 32'(arrivals)}] = x;
      arrivals++;
    endfunction

    // replays every waiting report of a cause below `limit`
    function void advance(longint unsigned limit);
      logic [127:0] key;
      while (waiting.first(key) != 0 && key[127:64] < limit) begin
        step(waiting[key]);
        waiting.delete(key);
      end
    endfunction

    function void stop();
      stopped = 1;
      stopped_at = cause;
      waiting.delete();
      orders.delete();
      index_handle.delete();
    endfunction

    // the rest of the reports, then the checks that close the run
    function void close();
      advance(64'hFFFF_FFFF_FFFF_FFFF);
      if (pending_auction != null) flag($sformatf("seq %0d: uncross fill of %0h has no sell fill",
                                                  pending_auction.image.seq, pending_auction.image.handle));
      if (cause_instrument >= 0) check_book(cause_instrument);
    endfunction

    function void flag(string text);
      violations++;
      ref_log::error($sformatf("invariant: %s", text));
    endfunction

    // a fill that answers `first`: the next report of the cause, same price and quantity, other side
    function bit pairs(ref_report first, report_wire_t r);
      return first != null && first.image.seq == r.seq && first.image.event_index + 1 == r.event_index &&
          first.image.price == r.price && first.image.qty == r.qty && first.image.side != r.side;
    endfunction

    function bit earlier(ref_report a, ref_report b);
      if (a.image.seq != b.image.seq) return a.image.seq < b.image.seq;
      return a.image.event_index < b.image.event_index;
    endfunction

    function void check_book(int instrument);
      longint bid;
      longint ask;
      bit have_bid;
      bit have_ask;
      if (call_phase.exists(instrument)) return;
      have_bid = 0;
      have_ask = 0;
      foreach (orders[h]) begin
        shadow_order o;
        o = orders[h];
        if (!o.live || o.doubt || o.stop || o.instrument != instrument || o.market) continue;
        if (o.side == SIDE_BUY && (!have_bid || o.price > bid)) begin
          bid = o.price;
          have_bid = 1;
        end
        if (o.side == SIDE_SELL && (!have_ask || o.price < ask)) begin
          ask = o.price;
          have_ask = 1;
        end
      end
      if (have_bid && have_ask && bid >= ask)
        flag($sformatf("instrument %0d crossed: bid %0d ask %0d", instrument, bid, ask));
    endfunction

    // The shown quantity of a resting iceberg after one of its fills. A fill of the hidden pass comes after a
    // refresh of the same cause and takes hidden quantity first. Any other fill takes shown quantity, and one
    // that uses it up with quantity left is a refresh, from which the order's time counts. At an uncross only
    // the cut level takes the passes, and every other order there is filled whole.
    function void iceberg_fill(shadow_order o, report_wire_t r, bit uncross, logic [31:0] aggressor);
      longint unsigned leaves_before;
      leaves_before = longint'(r.leaves) + longint'(r.qty);
      if (!o.shown_known) begin
        o.shown = o.display < leaves_before ? o.display : leaves_before;
        o.shown_known = 1;
      end
      if ((o.refreshed_in == r.seq && o.refreshed_by == aggressor) || (uncross && !at_cut_level(o, r.seq))) begin
        if (o.shown > r.leaves) o.shown = r.leaves;
        return;
      end
      if (r.qty > o.shown) begin
        flag($sformatf("seq %0d: iceberg %0h filled %0d in a shown pass with %0d shown", r.seq, r.handle, r.qty,
                       o.shown));
        o.shown = r.qty;
      end
      o.shown -= r.qty;
      if (o.shown == 0 && r.leaves > 0) begin
        o.shown = o.display < r.leaves ? o.display : r.leaves;
        o.rest_time = {r.seq, 32'(r.event_index), 32'd0};
        o.refreshed_in = r.seq;
        o.refreshed_by = aggressor;
        refreshes++;
      end
    endfunction

    function bit at_cut_level(shadow_order o, longint unsigned seq);
      foreach (model.uncrosses[k])
        if (model.uncrosses[k].seq == seq)
          return model.uncrosses[k].has_cut && model.uncrosses[k].cut_side == o.side &&
              model.uncrosses[k].cut_price == o.price;
      return 0;
    endfunction

    function void step(ref_report x);
      report_wire_t r;
      shadow_order o;
      bit uncross;
      logic [31:0] aggressor;
      r = x.image;
      replayed++;
      if (r.seq != cause) begin
        if (cause_instrument >= 0) check_book(cause_instrument);
        cause = r.seq;
        cause_instrument = -1;
        while (next_phase < model.phase_seq.size() && model.phase_seq[next_phase] <= cause) begin
          if (model.phase_to[next_phase] inside {PHASE_PRE_OPEN, PHASE_CLOSING})
            call_phase[model.phase_instrument[next_phase]] = 1;
          else call_phase.delete(model.phase_instrument[next_phase]);
          next_phase++;
        end
      end
      if (r.handle != 0 && orders.exists(r.handle)) o = orders[r.handle];
      else o = null;
      if (pending_auction != null && (r.rpt_type != RPT_FILL || r.aggressor || o == null)) begin
        flag($sformatf("seq %0d: uncross fill of %0h has no sell fill", pending_auction.image.seq,
                       pending_auction.image.handle));
        pending_auction = null;
      end
      if (watch != null) watch.step(this, x, o);
      case (r.rpt_type)
        RPT_ACK: begin
          // the order that held this index has ended, though a walker may have ended it without a report
          if (index_handle.exists(int'(r.handle & index_mask)) && index_handle[int'(r.handle & index_mask)] != r.handle)
            orders.delete(index_handle[int'(r.handle & index_mask)]);
          index_handle[int'(r.handle & index_mask)] = r.handle;
          o = new();
          o.instrument = r.instrument;
          o.side = r.side;
          o.market = r.price == 0;
          o.price = r.price;
          o.total = r.qty;
          o.filled = 0;
          o.cancelled = 0;
          o.rest_time = {r.seq, 64'd0};
          o.first_seq = r.seq;
          o.display = model.take_display(r.handle, r.seq);
          o.shown_known = 0;
          o.refreshed_in = 0;
          o.refreshed_by = 0;
          o.participant = r.participant;
          o.doubt = 0;
          o.live = 1;
          o.stop = model.take_stop(r.handle, r.seq) != 0;
          orders[r.handle] = o;
          cause_instrument = r.instrument;
        end
        // the stop leaves the stop book and runs as an aggressor from here, with nothing filled or cancelled
        RPT_TRIGGERED: if (o != null) begin
          if (!o.stop) flag($sformatf("seq %0d: order %0h triggered outside the stop book", r.seq, r.handle));
          if (r.done || r.aggressor || r.leaves != o.total - o.filled - o.cancelled || r.qty != o.total)
            flag($sformatf("seq %0d: TRIGGERED of %0h with qty %0d leaves %0d done %0d, quantity %0d filled %0d",
                           r.seq, r.handle, r.qty, r.leaves, r.done, o.total, o.filled));
          o.stop = 0;
          o.rest_time = {r.seq, 32'(r.event_index), 32'd0};
          triggers++;
          cause_instrument = r.instrument;
        end
        RPT_REPLACED: if (o != null) begin
          if (o.stop != (model.take_stop(r.handle, r.seq) != 0))
            flag($sformatf("seq %0d: replace of %0h moves it between the book and the stop book", r.seq, r.handle));
          if (!(r.priority_kept && longint'(r.price) == o.price)) begin
            o.rest_time = {r.seq, 64'd0};
            o.shown_known = 0;
          end else if (o.shown > r.leaves) begin
            o.shown = r.leaves;
          end
          o.display = model.take_display(r.handle, r.seq);
          o.price = r.price;
          o.total = r.qty;
          cause_instrument = r.instrument;
        end
        RPT_FILL: if (o != null) begin
          if (o.stop) flag($sformatf("seq %0d: stop %0h filled in the stop book", r.seq, r.handle));
          if (!r.aggressor) begin
            // nothing on the resting side may stand ahead of the order that fills
            foreach (orders[h]) begin
              shadow_order other;
              other = orders[h];
              if (other == o || !other.live || other.doubt || other.stop || other.instrument != o.instrument ||
                  other.side != o.side ||
                  other.rest_time >= {r.seq, 32'(r.event_index), 32'd0})
                continue;
              if ((o.side == SIDE_BUY && (other.price > o.price || (time_priority && other.price == o.price && other.rest_time < o.rest_time))) ||
                  (o.side == SIDE_SELL && (other.price < o.price || (time_priority && other.price == o.price && other.rest_time < o.rest_time))))
                flag($sformatf("seq %0d: order %0h filled at %0d ahead of order %0h at %0d", r.seq, r.handle,
                               $signed(r.price), h, other.price));
            end
            // an uncross pairs two resting orders at one price within both limits, the buy's fill first
            uncross = 0;
            aggressor = pending_aggressor != null ? pending_aggressor.image.handle : '0;
            if (pending_auction != null) begin
              uncross = 1;
              if (!pairs(pending_auction, r) || r.side != SIDE_SELL)
                flag($sformatf("seq %0d: uncross fill of %0h not paired with a buy fill", r.seq, r.handle));
              if (longint'(r.price) < o.price)
                flag($sformatf("seq %0d: sell %0h filled at %0d below its limit %0d", r.seq, r.handle, $signed(r.price), o.price));
              pending_auction = null;
            end else if (pairs(pending_aggressor, r) && pending_aggressor.image.aggressor) begin
              if (longint'(r.price) != o.price) flag($sformatf("seq %0d: resting order %0h filled away from its price", r.seq, r.handle));
            end else if (r.side == SIDE_BUY) begin
              if (longint'(r.price) > o.price)
                flag($sformatf("seq %0d: buy %0h filled at %0d above its limit %0d", r.seq, r.handle, $signed(r.price), o.price));
              uncross = 1;
              pending_auction = x;
            end else begin
              flag($sformatf("seq %0d: resting fill of %0h not paired with an aggressor fill", r.seq, r.handle));
            end
            pending_aggressor = null;
            if (o.display != 0) iceberg_fill(o, r, uncross, uncross ? 32'd0 : aggressor);
          end else begin
            if (!o.market && ((o.side == SIDE_BUY && longint'(r.price) > o.price) ||
                              (o.side == SIDE_SELL && longint'(r.price) < o.price)))
              flag($sformatf("seq %0d: aggressor %0h filled at %0d beyond its limit %0d", r.seq, r.handle,
                             $signed(r.price), o.price));
            pending_aggressor = x;
          end
          o.filled += r.qty;
          cause_instrument = r.instrument;
        end
        RPT_CANCELED, RPT_UNSOLICITED: if (o != null) begin
          o.cancelled += r.qty;
          cause_instrument = r.instrument;
        end
        // the participant's older orders may end from here on without a report (scope 1 names its instrument)
        RPT_MASS_ACK:
        foreach (orders[h])
          if (orders[h].participant == int'(r.participant) && orders[h].first_seq < r.seq &&
              (r.instrument == 0 || orders[h].instrument == int'(r.instrument)))
            orders[h].doubt = 1;
        default: ;
      endcase
      if (o != null && r.rpt_type inside {RPT_FILL, RPT_CANCELED, RPT_UNSOLICITED, RPT_REPLACED, RPT_TRIGGERED}) begin
        if (o.filled + o.cancelled > o.total)
          flag($sformatf("order %0h: filled %0d plus cancelled %0d above quantity %0d", r.handle, o.filled,
                         o.cancelled, o.total));
        else if (r.leaves != o.total - o.filled - o.cancelled)
          flag($sformatf("seq %0d: order %0h leaves %0d, quantity %0d filled %0d cancelled %0d", r.seq, r.handle,
                         r.leaves, o.total, o.filled, o.cancelled));
        // an ended order leaves the shadow book, so the scans stay as short as the live book
        if (r.done) begin
          o.live = 0;
          orders.delete(r.handle);
          if (index_handle.exists(int'(r.handle & index_mask)) && index_handle[int'(r.handle & index_mask)] == r.handle)
            index_handle.delete(int'(r.handle & index_mask));
        end
      end
    endfunction
  endclass

  typedef enum int {
    TOP_REFRESH_MOVE,
    TOP_REFRESH_IN_PLACE,
    TOP_HIDDEN_FILL,
    TOP_FOK_SHOWN_AHEAD,
    TOP_KEEP_NO_MD,
    TOP_SHOWN_FILL,
    TOP_DIVIDED_SHOWN
  } top_ice_event_e;

  // The iceberg cases of the core's unit testbench, seen at the top from the reports as the invariant replay
  // takes them in cause order, with D, the self-trade group and the time in force from the journal. The
  // scoreboard matches the same reports and market data with the model, so a case counts only in a run that
  // passes.
  class iceberg_watch;
    lme_model model;
    bit prorata;
    stp_group_t group_of[logic [31:0]];
    bit fok_of[logic [31:0]];
    // causes that sent market data, until the replay passes them
    bit md_causes[longint unsigned];
    longint unsigned last_seq;
    longint unsigned hits[7];
    longint unsigned divided_refreshes;
    longint unsigned unknown_tails;
    longint unsigned open_counts;
    // resting icebergs cancelled with hidden quantity by self-trade prevention, by the aggressor's mode
    longint unsigned hidden_stp_cancels[3];
    // the level the current aggressor is taking, and whether its shown pass there is divided
    logic [159:0] level_key;
    bit level_divided;
    // the order of the cause that aggresses, for the mode of its participant
    logic [31:0] cause_handle;
    int cause_participant;

    covergroup event_cover with function sample (int kind);
      top_iceberg_event: coverpoint kind {
        bins refresh_move = {TOP_REFRESH_MOVE};
        bins refresh_in_place = {TOP_REFRESH_IN_PLACE};
        bins hidden_fill = {TOP_HIDDEN_FILL};
        bins fok_shown_ahead = {TOP_FOK_SHOWN_AHEAD};
        bins keep_no_md = {TOP_KEEP_NO_MD};
        bins shown_fill = {TOP_SHOWN_FILL};
        bins divided_shown = {TOP_DIVIDED_SHOWN};
      }
    endgroup

    function new(lme_model model, bit prorata);
      this.model = model;
      this.prorata = prorata;
      event_cover = new();
      foreach (hits[k]) hits[k] = 0;
      foreach (hidden_stp_cancels[k]) hidden_stp_cancels[k] = 0;
      divided_refreshes = 0;
      unknown_tails = 0;
      open_counts = 0;
      clear();
    endfunction

    function void clear();
      group_of.delete();
      fok_of.delete();
      md_causes.delete();
      last_seq = 0;
      level_key = '0;
      level_divided = 0;
      cause_handle = '0;
      cause_participant = -1;
    endfunction

    function void hit(top_ice_event_e kind);
      hits[int'(kind)]++;
      event_cover.sample(int'(kind));
    endfunction

    // every journal record; sequence numbers start again after a reset
    function void journal(jnl_record_t r);
      if (r.seq <= last_seq) clear();
      last_seq = r.seq;
      if (r.kind == 4'd0 && r.msg_type == 4'(MSG_NEW) && r.handle_valid) begin
        group_of[r.handle] = r.stp_group;
        fok_of[r.handle] = r.tif == TIF_FOK && {r.ord_type_hi, r.ord_type_lo} == 2'(ORD_LIMIT);
      end
    endfunction

    function void md(md_wire_t image);
      md_causes[image.seq] = 1;
    endfunction

    function longint unsigned leaves_of(lme_invariants::shadow_order o);
      return o.total - o.filled - o.cancelled;
    endfunction

    // an iceberg shows min(D, leaves) until its first fill tells the replay more
    function longint unsigned shown_of(lme_invariants::shadow_order o);
      longint unsigned leaves;
      leaves = leaves_of(o);
      if (o.display == 0) return leaves;
      if (o.shown_known) return o.shown;
      return o.display < leaves ? o.display : leaves;
    endfunction

    function bit at_level(lme_invariants::shadow_order a, lme_invariants::shadow_order b);
      return a.live && !a.stop && a.instrument == b.instrument && a.side == b.side && a.price == b.price;
    endfunction

    // A fill of a resting order in continuous trading, before the replay applies it. The first fill of an
    // aggressor at a level finds the shown aggregate S there, which the pro-rata build divides when the
    // aggressor's quantity is below it.
    function void resting_fill(lme_invariants inv, report_wire_t r, lme_invariants::shadow_order o);
      ref_report aggressor;
      logic [159:0] key;
      bit hidden;
      longint unsigned shown;
      aggressor = inv.pending_aggressor;
      if (aggressor == null || !aggressor.image.aggressor || !inv.pairs(aggressor, r)) return;
      key = {r.seq, aggressor.image.handle, r.price};
      if (key != level_key) begin
        longint unsigned level_shown;
        level_shown = 0;
        foreach (inv.orders[h]) if (!inv.orders[h].doubt && at_level(inv.orders[h], o)) level_shown += shown_of(inv.orders[h]);
        level_key = key;
        level_divided = prorata && longint'(aggressor.image.leaves) + longint'(aggressor.image.qty) < level_shown;
      end
      if (o.display == 0) return;
      if (level_divided) hit(TOP_DIVIDED_SHOWN);
      hidden = o.refreshed_in == r.seq && o.refreshed_by == aggressor.image.handle;
      if (hidden) begin
        hit(TOP_HIDDEN_FILL);
        return;
      end
      hit(TOP_SHOWN_FILL);
      shown = shown_of(o);
      if (r.qty < shown || r.leaves == 0) return;
      if (level_divided) divided_refreshes++;
      // the order stays when it is its level's tail; an order the walker may have ended leaves this open
      begin
        bit behind;
        bit doubtful;
        behind = 0;
        doubtful = 0;
        foreach (inv.orders[h])
          if (inv.orders[h] != o && at_level(inv.orders[h], o) && inv.orders[h].rest_time > o.rest_time) begin
            if (inv.orders[h].doubt) doubtful = 1;
            else behind = 1;
          end
        if (behind) hit(TOP_REFRESH_MOVE);
        else if (doubtful) unknown_tails++;
        else hit(TOP_REFRESH_IN_PLACE);
      end
    endfunction

    // A FOK of a self-trade group under cancel newest or cancel both counts only the shown quantity ahead of
    // the group's first order at that level. The case is met when hidden quantity stands ahead of it there.
    function void fok_count(lme_invariants inv, report_wire_t r);
      logic [31:0] crossing[logic [191:0]];
      stp_group_t group;
      longint unsigned leaves_ahead;
      longint unsigned shown_ahead;
      longint price;
      bit first;
      ref_part setting;
      if (!fok_of.exists(r.handle) || !fok_of[r.handle] || !group_of.exists(r.handle)) return;
      group = group_of[r.handle];
      if (group == 0 || int'(r.participant) >= model.num_participants) return;
      setting = model.part_at(int'(r.participant), r.seq);
      if (setting.mode == STP_CANCEL_OLDEST) return;
      // keyed in match order: best price first, then time
      foreach (inv.orders[h]) begin
        lme_invariants::shadow_order x;
        logic [63:0] rank;
        x = inv.orders[h];
        if (!x.live || x.stop || x.instrument != int'(r.instrument) || x.side == int'(r.side)) continue;
        if (r.side == SIDE_BUY ? x.price > longint'(r.price) : x.price < longint'(r.price)) continue;
        rank = {~x.price[63], x.price[62:0]};
        if (r.side == SIDE_SELL) rank = ~rank;
        crossing[{rank, x.rest_time}] = h;
      end
      first = 1;
      foreach (crossing[key]) begin
        lme_invariants::shadow_order x;
        x = inv.orders[crossing[key]];
        // an order the walker may have ended, met before the count is decided, leaves the case open
        if (x.doubt || !group_of.exists(crossing[key])) begin
          open_counts++;
          return;
        end
        if (first || x.price != price) begin
          price = x.price;
          leaves_ahead = 0;
          shown_ahead = 0;
          first = 0;
        end
        if (group_of[crossing[key]] == group) begin
          if (leaves_ahead != shown_ahead) hit(TOP_FOK_SHOWN_AHEAD);
          return;
        end
        leaves_ahead += leaves_of(x);
        shown_ahead += shown_of(x);
      end
    endfunction

    // Each report as the invariant replay takes it, before the replay applies it, with the replay's order of
    // that handle or null.
    function void step(lme_invariants inv, ref_report x, lme_invariants::shadow_order o);
      report_wire_t r;
      r = x.image;
      if (r.rpt_type inside {RPT_ACK, RPT_REPLACED, RPT_TRIGGERED} ||
          (r.rpt_type == RPT_REJECT && r.reason == RSN_FOK_UNFILLABLE)) begin
        cause_handle = r.handle;
        cause_participant = int'(r.participant);
      end
      case (r.rpt_type)
        RPT_ACK: fok_count(inv, r);
        RPT_REJECT: if (r.reason == RSN_FOK_UNFILLABLE) fok_count(inv, r);
        RPT_FILL: if (o != null && !r.aggressor && !o.stop) resting_fill(inv, r, o);
        RPT_UNSOLICITED:
        if (o != null && r.reason == RSN_SELF_TRADE && r.handle != cause_handle && o.display != 0 &&
            r.qty > shown_of(o) && cause_participant >= 0 && cause_participant < model.num_participants) begin
          ref_part setting;
          setting = model.part_at(cause_participant, r.seq);
          hidden_stp_cancels[setting.mode]++;
        end
        RPT_REPLACED:
        // a replace that keeps the place cuts hidden quantity alone when the shown quantity fits the new leaves
        if (o != null && r.priority_kept && o.display != 0 && !o.stop && shown_of(o) <= longint'(r.leaves) &&
            !md_causes.exists(r.seq))
          hit(TOP_KEEP_NO_MD);
        default: ;
      endcase
      if (r.done && r.handle != 0) begin
        group_of.delete(r.handle);
        fok_of.delete(r.handle);
      end
      begin
        longint unsigned seq;
        while (md_causes.first(seq) != 0 && seq < r.seq) md_causes.delete(seq);
      end
    endfunction

    function void print();
      $display("cover: top_iceberg_event refresh_move %0d, refresh_in_place %0d, hidden_fill %0d, fok_shown_ahead %0d, keep_no_md %0d, shown_fill %0d, divided_shown %0d",
               hits[TOP_REFRESH_MOVE], hits[TOP_REFRESH_IN_PLACE], hits[TOP_HIDDEN_FILL], hits[TOP_FOK_SHOWN_AHEAD],
               hits[TOP_KEEP_NO_MD], hits[TOP_SHOWN_FILL], hits[TOP_DIVIDED_SHOWN]);
      $display("cover: top_iceberg_event %0d refreshes in a divided pass; left open by orders a walker may have ended: %0d refreshes, %0d FOK counts",
               divided_refreshes, unknown_tails, open_counts);
      $display("cover: resting icebergs cancelled with hidden quantity by self-trade prevention: %0d under cancel newest, %0d under cancel oldest, %0d under cancel both",
               hidden_stp_cancels[STP_CANCEL_NEWEST], hidden_stp_cancels[STP_CANCEL_OLDEST],
               hidden_stp_cancels[STP_CANCEL_BOTH]);
    endfunction
  endclass

  typedef enum int {
    PIN_AWVALID,
    PIN_WVALID,
    PIN_BREADY,
    PIN_ARVALID,
    PIN_RREADY
  } axil_pin_e;

  class axil_driver;
    virtual lme_axil_if vif;

    function new(virtual lme_axil_if vif);
      this.vif = vif;
    endfunction

    function void idle_pins();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
      vif.awaddr <= '0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.araddr <= '0;
    endfunction

    // Single pins, for tests that place every edge themselves. Verilator commits the nonblocking writes of a
    // module's process to one signal in the order of their lines, not the order they ran, so a pin lowered at
    // the end of one pass of a loop and raised at the start of the next stays low. Made here, in the class, they
    // keep their order, so the tests drive the bus only through these.
    function void set_pin(axil_pin_e pin, logic value);
      case (pin)
        PIN_AWVALID: vif.awvalid <= value;
        PIN_WVALID: vif.wvalid <= value;
        PIN_BREADY: vif.bready <= value;
        PIN_ARVALID: vif.arvalid <= value;
        default: vif.rready <= value;
      endcase
    endfunction

    function void set_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      vif.awaddr <= addr;
      vif.wdata <= data;
      vif.wstrb <= strb;
    endfunction

    function void set_read(logic [15:0] addr);
      vif.araddr <= addr;
    endfunction

    task write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp, input logic [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      vif.awvalid <= 1'b1;
      vif.awaddr <= addr;
      vif.wvalid <= 1'b1;
      vif.wdata <= data;
      vif.wstrb <= strb;
      vif.bready <= 1'b1;
      aw_done = 0;
      w_done = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awready && vif.awvalid) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wready && vif.wvalid) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
      end
      do @(posedge vif.clk); while (!vif.bvalid);
      resp = vif.bresp;
      vif.bready <= 1'b0;
    endtask

    task read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      vif.rready <= 1'b1;
      do @(posedge vif.clk); while (!vif.arready);
      vif.arvalid <= 1'b0;
      while (!vif.rvalid) @(posedge vif.clk);
      data = vif.rdata;
      resp = vif.rresp;
      @(posedge vif.clk);
      vif.rready <= 1'b0;
    endtask
  endclass

  // random order traffic: participant p is homed on port p mod NUM_GATEWAYS
  class lme_traffic extends gw_source;
    lme_model model;
    int num_gateways;
    int instruments;
    int participants_per_port;
    int cross_percent;
    int bad_percent;
    int cancel_percent;
    int replace_percent;
    int ioc_percent;
    int market_percent;
    int mass_percent;
    int live_cap;
    int ts_jitter;
    int tick;
    // share of new orders that are icebergs or the large aggressors that reach their hidden quantity; at 0 the
    // traffic draws exactly the random values it drew before icebergs
    int iceberg_percent;
    // share of new orders that are stops or stop limits (+stop_pct); at 0 the traffic draws exactly what it drew
    // before stops
    int stop_percent;
    // share of new limit orders and icebergs in self-trade group 1 or 2 (+stp_group_pct); at 0 a quarter of
    // them, drawn as before
    int group_percent;
    int lot[];
    longint mid[];
    longint unsigned clord;
    longint unsigned made;
    // with a live cap, handles already named by a cancel or replace, so that no order is named twice
    bit targeted[logic [31:0]];

    function new(lme_model model, int num_gateways, int instruments, int participants_per_port);
      this.model = model;
      this.num_gateways = num_gateways;
      this.instruments = instruments;
      this.participants_per_port = participants_per_port;
      cross_percent = 30;
      bad_percent = 0;
      cancel_percent = 15;
      replace_percent = 8;
      ioc_percent = 8;
      market_percent = 2;
      mass_percent = 0;
      live_cap = 0;
      ts_jitter = 40;
      tick = 1;
      iceberg_percent = 0;
      stop_percent = 0;
      void'($value$plusargs("stop_pct=%d", stop_percent));
      group_percent = 0;
      void'($value$plusargs("stp_group_pct=%d", group_percent));
      lot = new[instruments];
      foreach (lot[i]) lot[i] = 1;
      mid = new[instruments];
      foreach (mid[i]) mid[i] = 0;
      clord = 1;
      made = 0;
    endfunction

    function gw_item item_of(msg_bits_t bits, bit stamp, longint ts_offset, int beats = MSG_BEATS,
                             int last_at = MSG_BEATS);
      gw_item item;
      item = new(bits, stamp, ts_offset, beats, last_at);
      return item;
    endfunction

    function int group_draw();
      if (group_percent > 0) return $urandom_range(99) < group_percent ? $urandom_range(1, 2) : 0;
      return $urandom_range(3) == 0 ? $urandom_range(1, 2) : 0;
    endfunction

    function int participant_of(int port);
      return port + num_gateways * $urandom_range(participants_per_port - 1);
    endfunction

    // a live order of the participant, from the model's book, or none
    function ref_order pick_order(int participant, int instrument);
      int index;
      int tries;
      tries = 0;
      if (model.orders.size() == 0) return null;
      // start at a random index so every part of the store is reached
      index = $urandom_range(model.num_orders - 1);
      if (!model.orders.exists(index) && model.orders.next(index) == 0) void'(model.orders.first(index));
      while (tries < 64) begin
        ref_order o;
        o = model.orders[index];
        if (o.participant == participant && (live_cap == 0 || !targeted.exists(o.handle))) begin
          if (live_cap > 0) targeted[o.handle] = 1'b1;
          return o;
        end
        if (model.orders.next(index) == 0) void'(model.orders.first(index));
        tries++;
      end
      return null;
    endfunction

    // handles of orders that have ended leave the targeted set
    function void prune_targeted();
      logic [31:0] gone[$];
      foreach (targeted[h]) begin
        int index;
        index = int'(h & 32'(model.num_orders - 1));
        if (!model.orders.exists(index) || model.orders[index].handle != h) gone.push_back(h);
      end
      foreach (gone[k]) targeted.delete(gone[k]);
    endfunction

    function msg_bits_t bad_message(int port, int participant, int instrument);
      msg_bits_t bits;
      bits = order_image(MSG_NEW, SIDE_BUY, ORD_LIMIT, TIF_DAY, 16'(participant), 16'(instrument), clord, 0, 10,
                         0, 0, 0, 0);
      case ($urandom_range(6))
        0: bits[7:0] = 8'($urandom_range(5, 255));
        1: bits[15:8] = 8'd2;
        2: bits[31:24] = 8'd3;
        3: bits[8*35+:8] = 8'h01;
        4: bits[8*4+:16] = 16'hFFFF;
        5: bits[8*6+:16] = 16'hFFFF;
        default: bits[8*24+:32] = 0;
      endcase
      return bits;
    endfunction

    // a price on the instrument's side of the mid, or one that crosses it
    function longint price_near(int instrument, int side, bit crossing);
      if (crossing)
        return side == SIDE_BUY ? mid[instrument] + tick * $urandom_range(3) : mid[instrument] - tick * $urandom_range(3);
      return side == SIDE_BUY ? mid[instrument] - tick * $urandom_range(1, 12) : mid[instrument] + tick * $urandom_range(1, 12);
    endfunction

    // An iceberg that mostly rests, with D of a few lots so that its fills refresh it, or a large plain
    // aggressor (day, IOC or FOK) that sweeps shown and hidden quantity. One in eight breaks a D rule: D at or
    // above the quantity, D on an IOC, FOK or market order, or D off the lot.
    function gw_item iceberg_order(int participant, int instrument, int side);
      int unit;
      int lots;
      longint unsigned qty;
      longint unsigned display;
      longint price;
      int tif;
      int ord_type;
      unit = lot[instrument];
      ord_type = ORD_LIMIT;
      tif = TIF_DAY;
      case ($urandom_range(15))
        0, 1, 2, 3: begin
          lots = $urandom_range(20, 120);
          qty = unit * lots;
          display = 0;
          tif = $urandom_range(2);
          price = price_near(instrument, side, 1);
          if (tif == TIF_FOK && $urandom_range(1) == 0) price += side == SIDE_BUY ? tick * 8 : -tick * 8;
        end
        4: begin
          qty = unit * $urandom_range(2, 40);
          display = $urandom_range(0, 1) == 0 ? qty : qty + unit * $urandom_range(1, 4);
          price = price_near(instrument, side, 0);
        end
        5: begin
          qty = unit * $urandom_range(2, 40);
          display = unit * $urandom_range(1, 2);
          tif = $urandom_range(1, 2);
          ord_type = $urandom_range(3) == 0 ? ORD_MARKET : ORD_LIMIT;
          price = ord_type == ORD_MARKET ? 0 : price_near(instrument, side, 1);
          if (ord_type == ORD_MARKET) tif = TIF_IOC;
        end
        6: begin
          qty = unit * $urandom_range(4, 40);
          display = unit > 1 ? unit * $urandom_range(1, 2) + 1 : unit * $urandom_range(1, 3);
          price = price_near(instrument, side, $urandom_range(3) == 0);
        end
        default: begin
          lots = $urandom_range(2, 60);
          qty = unit * lots;
          display = unit * $urandom_range(1, lots - 1 < 8 ? lots - 1 : 8);
          price = price_near(instrument, side, $urandom_range(4) == 0);
        end
      endcase
      return item_of(order_image(MSG_NEW, 8'(side), 8'(ord_type), 8'(tif), 16'(participant), 16'(instrument), clord,
                                 price, 32'(qty), 0, 16'(group_draw()), 0, 0,
                                 32'(display)), 1, -$urandom_range(ts_jitter));
    endfunction

    // a replace that keeps D, gives a new one or clears it; D at or above the new quantity is a FIELD reject
    function gw_item iceberg_replace(int participant, ref_order o, longint price);
      longint unsigned qty;
      longint unsigned display;
      int unit;
      unit = lot[o.instrument];
      qty = o.total - unit * $urandom_range(2) + unit * $urandom_range(3);
      case ($urandom_range(9))
        0, 1: display = 0;
        2, 3: display = unit * $urandom_range(1, 6);
        default: display = o.display;
      endcase
      if ($urandom_range(3) != 0) price = o.price;
      return item_of(order_image(MSG_REPLACE, 0, 0, 0, 16'(participant), 16'(o.instrument), clord, price, 32'(qty),
                                 o.handle, 0, 0, 0, 32'(display)), 1, -$urandom_range(ts_jitter));
    endfunction

    // A trigger a few ticks beyond the model's last price on the side where it rests: above for a buy stop,
    // below for a sell stop. With `reached` it is at or past the last price, so the core refuses it.
    function longint trigger_near(int instrument, int side, bit reached);
      longint last;
      last = model.last_price(instrument);
      if (reached)
        return side == SIDE_BUY ? last - tick * $urandom_range(2) : last + tick * $urandom_range(2);
      return side == SIDE_BUY ? last + tick * $urandom_range(1, 6) : last - tick * $urandom_range(1, 6);
    endfunction

    // a stop limit's limit: at the trigger or up to three ticks past it, so that it mostly fills when it triggers
    function longint stop_limit_near(int side, longint trigger);
      return side == SIDE_BUY ? trigger + tick * $urandom_range(3) : trigger - tick * $urandom_range(3);
    endfunction

    // a directed stop for a test, through a driver's queue: stop_item(...) then drivers[port].pending
    function gw_item stop_item(int participant, int instrument, int side, int ord_type, bit reached = 0,
                               int qty = 0, int stp = 0);
      longint trigger;
      longint price;
      trigger = trigger_near(instrument, side, reached);
      price = ord_type == ORD_STOP_LIMIT ? stop_limit_near(side, trigger) : 0;
      if (qty == 0) qty = $urandom_range(1, 20) * lot[instrument];
      clord++;
      return item_of(stop_image(8'(side), 8'(ord_type), 16'(participant), 16'(instrument), clord, price, trigger,
                                32'(qty), 16'(stp)), 1, -$urandom_range(ts_jitter));
    endfunction

    // One in eight is already reached (STOP_PRICE). Among the rest the self-trade groups are those of the
    // limit traffic.
    function gw_item stop_order(int participant, int instrument, int side);
      int ord_type;
      ord_type = $urandom_range(1) == 0 ? ORD_STOP : ORD_STOP_LIMIT;
      return stop_item(participant, instrument, side, ord_type, $urandom_range(7) == 0, 0,
                       $urandom_range(3) == 0 ? $urandom_range(1, 2) : 0);
    endfunction

    // A replace of a stop with its own type: the trigger moves by up to two ticks or stays, the quantity goes
    // down, stays or goes up. One in twelve carries another type, which the core refuses with FIELD.
    function gw_item stop_replace(int participant, ref_order o);
      longint trigger;
      longint price;
      int ord_type;
      int qty;
      ord_type = o.stop_type;
      trigger = $urandom_range(2) == 0 ? o.trigger : o.trigger + tick * ($urandom_range(4) - 2);
      price = o.price;
      if (ord_type == ORD_STOP_LIMIT && $urandom_range(3) == 0) price = o.price + tick * ($urandom_range(2) - 1);
      qty = int'(o.total) + lot[o.instrument] * ($urandom_range(2) - 1);
      if (qty <= 0) qty = lot[o.instrument];
      if ($urandom_range(11) == 0) begin
        ord_type = ord_type == ORD_STOP ? ($urandom_range(1) == 0 ? ORD_LIMIT : ORD_STOP_LIMIT) : ORD_STOP;
        if (ord_type == ORD_STOP) price = 0;
        if (ord_type == ORD_LIMIT) begin
          price = trigger;
          trigger = 0;
        end
      end
      return item_of(stop_replace_image(8'(ord_type), 16'(participant), 16'(o.instrument), clord, price, trigger,
                                        32'(qty), o.handle), 1, -$urandom_range(ts_jitter));
    endfunction

    virtual function gw_item next(int port);
      int participant;
      int instrument;
      int roll;
      int side;
      longint price;
      int qty;
      ref_order o;
      participant = participant_of(port);
      instrument = $urandom_range(instruments - 1);
      clord++;
      made++;
      if (live_cap > 0 && made % 4096 == 0) prune_targeted();
      roll = $urandom_range(99);
      if (roll < bad_percent) begin
        // a trigger on a limit order, or a stop that is not a day order, both FIELD
        if (stop_percent > 0 && $urandom_range(7) == 0) begin
          msg_bits_t bits;
          if ($urandom_range(1) == 0)
            bits = order_image(MSG_NEW, SIDE_BUY, ORD_LIMIT, TIF_DAY, 16'(participant), 16'(instrument), clord, 0, 10,
                               0, 0, 0, 0, 0, 64'd5);
          else
            bits = order_image(MSG_NEW, SIDE_SELL, ORD_STOP, TIF_IOC, 16'(participant), 16'(instrument), clord, 0, 10,
                               0, 0, 0, 0, 0, -64'sd5);
          return item_of(bits, 1, -$urandom_range(ts_jitter));
        end
        if ($urandom_range(3) == 0)
          return item_of(bad_message(port, participant, instrument), 1, -$urandom_range(ts_jitter), MSG_BEATS,
                     $urandom_range(1, 7));
        return item_of(bad_message(port, participant, instrument), 1, -$urandom_range(ts_jitter));
      end
      roll = $urandom_range(99);
      // above the cap every message that finds a live order of its participant cancels it
      if (live_cap > 0 && model.orders.size() > live_cap) roll = 0;
      if (roll < cancel_percent || (roll < cancel_percent + replace_percent)) begin
        o = pick_order(participant, instrument);
        if (o != null) begin
          if (roll < cancel_percent)
            return item_of(order_image(MSG_CANCEL, 0, 0, 0, 16'(participant), 16'(o.instrument), clord, 0, 0, o.handle,
                                   0, 0, 0), 1, -$urandom_range(ts_jitter));
          if (o.stop_type != 0) return stop_replace(participant, o);
          // a replace of a limit order that names it as a stop, refused by the core
          if (stop_percent > 0 && $urandom_range(19) == 0)
            return item_of(stop_replace_image(ORD_STOP, 16'(participant), 16'(o.instrument), clord, 0,
                                              model.last_price(o.instrument) + tick * 4, 32'(o.total), o.handle), 1,
                           -$urandom_range(ts_jitter));
          price = o.price + tick * ($urandom_range(4) - 2);
          if (iceberg_percent > 0) return iceberg_replace(participant, o, price);
          return item_of(order_image(MSG_REPLACE, 0, 0, 0, 16'(participant), 16'(o.instrument), clord, price,
                                 32'(o.total - $urandom_range(1) + $urandom_range(2)), o.handle, 0, 0, 0), 1,
                     -$urandom_range(ts_jitter));
        end
      end
      if ($urandom_range(99) < mass_percent)
        return item_of(order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(participant), 16'(instrument), clord, 0, 0, 0, 0, 1, 0), 1,
                   -$urandom_range(ts_jitter));
      side = $urandom_range(1);
      qty = $urandom_range(1, 20);
      if (stop_percent > 0 && $urandom_range(99) < stop_percent) return stop_order(participant, instrument, side);
      if (iceberg_percent > 0 && $urandom_range(99) < iceberg_percent)
        return iceberg_order(participant, instrument, side);
      qty *= lot[instrument];
      if ($urandom_range(99) < market_percent)
        return item_of(order_image(MSG_NEW, 8'(side), ORD_MARKET, TIF_IOC, 16'(participant), 16'(instrument), clord, 0,
                               32'(qty), 0, 0, 0, 0), 1, -$urandom_range(ts_jitter));
      if ($urandom_range(99) < cross_percent)
        price = side == SIDE_BUY ? mid[instrument] + tick * $urandom_range(3) : mid[instrument] - tick * $urandom_range(3);
      else
        price = side == SIDE_BUY ? mid[instrument] - tick * $urandom_range(1, 12) : mid[instrument] + tick * $urandom_range(1, 12);
      return item_of(order_image(MSG_NEW, 8'(side), ORD_LIMIT, 8'($urandom_range(99) < ioc_percent ? $urandom_range(1, 2) : 0),
                             16'(participant), 16'(instrument), clord, price, 32'(qty), 0,
                             16'(group_draw()), 0, 0), 1,
                 -$urandom_range(ts_jitter));
    endfunction
  endclass

  class report_sink;
    virtual lme_gw_if vif;
    virtual lme_sys_if sys;
    lme_scoreboard scoreboard;
    int port;
    int ready_percent;
    rpt_bits_t bits;
    int beat;
    longint unsigned first_beat_cycle;
    int down_cycles;
    longint unsigned cut;
    longint unsigned taken;

    function new(virtual lme_gw_if vif, virtual lme_sys_if sys, lme_scoreboard scoreboard, int port);
      this.vif = vif;
      this.sys = sys;
      this.scoreboard = scoreboard;
      this.port = port;
      ready_percent = 100;
      beat = 0;
      first_beat_cycle = 0;
      down_cycles = 0;
      cut = 0;
      taken = 0;
    endfunction

    function void flush();
      beat = 0;
    endfunction

    task run();
      vif.tx_ready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        // a report under way when the link drops is cut, and nothing may leave while the link stays down
        if (!vif.link_up) begin
          if (beat != 0) begin
            cut++;
            $display("note: report on port %0d cut after %0d beats by the link drop", port, beat);
          end
          beat = 0;
          if (sys.rst_n && vif.tx_valid && vif.tx_ready && down_cycles > LINK_DROP_CYCLES)
            ref_log::error($sformatf("report beat on port %0d with its link down for %0d cycles", port, down_cycles));
          down_cycles++;
        end else begin
          down_cycles = 0;
          if (sys.rst_n && vif.tx_valid && vif.tx_ready) begin
            if (first_beat_cycle == 0) first_beat_cycle = sys.cycle;
            bits[64*beat+:64] = vif.tx_data;
            if (vif.tx_last != (beat == RPT_BEATS - 1))
              ref_log::error($sformatf("report on port %0d: tlast %0d on beat %0d", port, vif.tx_last, beat));
            beat++;
            if (vif.tx_last || beat == RPT_BEATS) begin
              taken++;
              scoreboard.observe_report(port, bits);
              beat = 0;
            end
          end
        end
        vif.tx_ready <= $urandom_range(99) < ready_percent;
      end
    endtask
  endclass

  class md_sink;
    virtual lme_stream_if #(MD_DATA_W) vif;
    virtual lme_sys_if sys;
    lme_scoreboard scoreboard;
    int ready_percent;
    md_bits_t bits;
    int beat;

    function new(virtual lme_stream_if #(MD_DATA_W) vif, virtual lme_sys_if sys, lme_scoreboard scoreboard);
      this.vif = vif;
      this.sys = sys;
      this.scoreboard = scoreboard;
      ready_percent = 100;
      beat = 0;
    endfunction

    function void flush();
      beat = 0;
    endfunction

    task run();
      vif.ready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (sys.rst_n && vif.valid && vif.ready) begin
          if (beat == 0) bits = '0;
          if (beat < MD_MAX_BEATS) bits[MD_DATA_W*beat+:MD_DATA_W] = vif.data;
          beat++;
          if (vif.last) begin
            scoreboard.observe_md(bits, beat);
            beat = 0;
          end else if (beat > MD_MAX_BEATS) begin
            ref_log::error("md record longer than three beats");
          end
        end
        vif.ready <= $urandom_range(99) < ready_percent;
      end
    endtask
  endclass

  // the journal host: stores nothing, hands every record to the model
  class journal_sink;
    virtual lme_stream_if #(JNL_DATA_W) vif;
    virtual lme_sys_if sys;
    lme_model model;
    lme_scoreboard scoreboard;
    int ready_percent;
    jnl_bits_t bits;
    jnl_beat_t third;
    int beat;
    longint unsigned records;
    longint unsigned last_record_cycle;

    function new(virtual lme_stream_if #(JNL_DATA_W) vif, virtual lme_sys_if sys, lme_model model,
                 lme_scoreboard scoreboard);
      this.vif = vif;
      this.sys = sys;
      this.model = model;
      this.scoreboard = scoreboard;
      ready_percent = 100;
      beat = 0;
      records = 0;
    endfunction

    function void flush();
      beat = 0;
    endfunction

    task run();
      vif.ready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        // the sequencer's windows follow HOLD_W and the time input cycle by cycle
        model.time_step(sys.time_ns);
        if (sys.rst_n && vif.valid && vif.ready) begin
          int beats;
          if (beat < JNL_RECORD_BEATS) bits[JNL_DATA_W*beat+:JNL_DATA_W] = vif.data;
          else third = vif.data;
          beats = bits[JNL_DISPLAY_BIT] ? JNL_RECORD_BEATS + 1 : JNL_RECORD_BEATS;
          if (vif.last != (beat == beats - 1))
            ref_log::error($sformatf("journal: tlast %0d on beat %0d", vif.last, beat));
          beat++;
          if (beat == beats) begin
            if (!bits[JNL_DISPLAY_BIT]) third = '0;
            if (!scoreboard.muted) begin
              model.journal(bits, third);
              scoreboard.collect();
            end
            records++;
            last_record_cycle = sys.cycle;
            beat = 0;
          end
        end
        vif.ready <= $urandom_range(99) < ready_percent;
      end
    endtask
  endclass

endpackage
