package lme_replay_pkg;

  import lme_pkg::*;
  import lme_ref_pkg::*;
  import lme_tb_pkg::*;

  // state hash registers
  localparam logic [15:0] REG_HASH_INSTR = 16'h180;
  localparam logic [15:0] REG_HASH_LO = 16'h184;
  localparam logic [15:0] REG_HASH_HI = 16'h188;
  localparam logic [15:0] REG_HASH_EPOCH = 16'h18C;

  typedef enum int {
    FAULT_NONE,
    FAULT_FRAME_FIRST,
    FAULT_FRAME_LAST,
    FAULT_CHECK,
    FAULT_GAP,
    FAULT_PAST_ORDER,
    FAULT_PAST_CORE
  } replay_fault_e;

  function automatic int fault_code(replay_fault_e fault);
    case (fault)
      FAULT_FRAME_FIRST, FAULT_FRAME_LAST: return RPL_ERR_FRAMING;
      FAULT_CHECK: return RPL_ERR_CHECK;
      FAULT_GAP: return RPL_ERR_GAP;
      FAULT_PAST_ORDER, FAULT_PAST_CORE: return RPL_ERR_PAST;
      default: return 0;
    endcase
  endfunction

  function automatic replay_fault_e fault_of(string name);
    case (name)
      "frame_first": return FAULT_FRAME_FIRST;
      "frame_last": return FAULT_FRAME_LAST;
      "check": return FAULT_CHECK;
      "gap": return FAULT_GAP;
      "past_order": return FAULT_PAST_ORDER;
      "past_core": return FAULT_PAST_CORE;
      default: return FAULT_NONE;
    endcase
  endfunction

  function automatic string report_text(int port, rpt_bits_t bits);
    ref_report x;
    x = new();
    x.port = port;
    x.image = report_wire_t'(bits);
    return x.describe();
  endfunction

  function automatic string md_text(md_bits_t bits);
    ref_md x;
    x = new();
    x.image = md_wire_t'(bits);
    return x.describe();
  endfunction

  // the level quantity a level record gives, or a trade leaves, with the high word of a wide form or a trade
  function automatic longint unsigned level_qty_of(md_wire_t image);
    case (image.md_type)
      MD_LEVEL_CHANGE_WIDE, MD_SNAPSHOT_LEVEL_WIDE: return {image.word_c, image.word_a};
      MD_TRADE: return {image.word_e, image.word_c};
      default: return 64'(image.word_a);
    endcase
  endfunction

  // every whole report of one gateway, as it left the port, kept once a replay test sets `keep`
  class report_tap;
    virtual lme_gw_if vif;
    virtual lme_sys_if sys;
    int port;
    bit keep;
    rpt_bits_t reports[$];
    rpt_bits_t bits;
    int beat;
    bit link_dropped;

    function new(virtual lme_gw_if vif, virtual lme_sys_if sys, int port);
      this.vif = vif;
      this.sys = sys;
      this.port = port;
      keep = 0;
      clear();
    endfunction

    function void clear();
      reports.delete();
      beat = 0;
      link_dropped = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          beat = 0;
          continue;
        end
        // a report cut by a link drop is not kept
        if (!vif.link_up) begin
          link_dropped = 1;
          beat = 0;
          continue;
        end
        if (vif.tx_valid && vif.tx_ready) begin
          bits[64*beat+:64] = vif.tx_data;
          beat++;
          if (vif.tx_last || beat == RPT_BEATS) begin
            if (keep) reports.push_back(bits);
            beat = 0;
          end
        end
      end
    endtask
  endclass

  // every record of a stream that ends each record with tlast, kept once a replay test sets `keep`, and the beats
  // offered while it must be idle
  class record_tap #(
      type RECORD_T = md_bits_t,
      int WIDTH = MD_DATA_W,
      int MAX_BEATS = MD_MAX_BEATS
  );
    virtual lme_stream_if #(WIDTH) vif;
    virtual lme_sys_if sys;
    bit keep;
    RECORD_T records[$];
    int lengths[$];
    // the beat after MAX_BEATS of each record, zero when it has none (the third beat of an extended journal
    // record, with its display quantity and trigger)
    logic [WIDTH-1:0] extra[$];
    RECORD_T bits;
    logic [WIDTH-1:0] extra_beat;
    int beat;
    bit idle_expected;
    longint unsigned beats_while_idle;

    function new(virtual lme_stream_if #(WIDTH) vif, virtual lme_sys_if sys);
      this.vif = vif;
      this.sys = sys;
      keep = 0;
      idle_expected = 0;
      clear();
    endfunction

    function void clear();
      records.delete();
      lengths.delete();
      extra.delete();
      beat = 0;
      beats_while_idle = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          beat = 0;
          continue;
        end
        if (idle_expected && vif.valid) beats_while_idle++;
        if (vif.valid && vif.ready) begin
          if (beat == 0) begin
            bits = '0;
            extra_beat = '0;
          end
          if (beat < MAX_BEATS) bits[WIDTH*beat+:WIDTH] = vif.data;
          else if (beat == MAX_BEATS) extra_beat = vif.data;
          beat++;
          if (vif.last) begin
            if (keep) begin
              records.push_back(bits);
              lengths.push_back(beat);
              extra.push_back(extra_beat);
            end
            beat = 0;
          end
        end
      end
    endtask
  endclass

  typedef record_tap#(md_bits_t, MD_DATA_W, MD_MAX_BEATS) md_tap;
  typedef record_tap#(jnl_bits_t, JNL_DATA_W, JNL_BEATS) journal_tap;

  // drives stored journal records into the replay port, with gaps, pauses and one optional fault
  class replay_driver;
    virtual lme_stream_if #(JNL_DATA_W) vif;
    virtual lme_sys_if sys;
    jnl_bits_t records[$];
    // the third beat of each record, sent when the record's extended bit is set
    jnl_beat_t display_beats[$];
    int next;
    bit active;
    int gap_percent;
    int stall_percent;
    int stall_cycles;
    // checkpoints: the driver holds after these records until released
    bit pause_after[int];
    // offer beats while the engine is held in reset
    bit drive_in_reset;
    bit paused;
    int paused_at;
    replay_fault_e fault;
    int fault_index;
    bit fault_sent;
    longint unsigned refused_beats;
    longint unsigned accepted_after_fault;
    longint unsigned beats;

    function new(virtual lme_stream_if #(JNL_DATA_W) vif, virtual lme_sys_if sys);
      this.vif = vif;
      this.sys = sys;
      gap_percent = 0;
      stall_percent = 0;
      stall_cycles = 100;
      fault = FAULT_NONE;
      fault_index = -1;
      drive_in_reset = 0;
      stop();
    endfunction

    function void idle_pins();
      vif.valid <= 1'b0;
      vif.last <= 1'b0;
      vif.data <= '0;
    endfunction

    function void stop();
      active = 0;
      paused = 0;
      paused_at = -1;
      next = 0;
      fault_sent = 0;
      refused_beats = 0;
      accepted_after_fault = 0;
      beats = 0;
    endfunction

    function void start(ref jnl_bits_t journal[$]);
      stop();
      records = journal;
      active = 1;
    endfunction

    function void release_pause();
      paused = 0;
    endfunction

    function bit done();
      return !active || next >= records.size();
    endfunction

    // the faulty copy of a record, resealed where the fault is not the check itself
    function jnl_bits_t faulty(int index);
      jnl_record_t r;
      jnl_record_t previous;
      jnl_bits_t bits;
      bits = records[index];
      r = jnl_record_t'(bits);
      case (fault)
        FAULT_CHECK: bits[$urandom_range(JNL_BITS - 1)] ^= 1'b1;
        FAULT_GAP: begin
          r.seq = $urandom_range(1) ? r.seq + 1 : r.seq - 1;
          bits = journal_seal(jnl_bits_t'(r));
        end
        FAULT_PAST_ORDER: begin
          previous = jnl_record_t'(records[index-1]);
          r.core_cycle = $urandom_range(1) ? previous.core_cycle : previous.core_cycle - 1;
          bits = journal_seal(jnl_bits_t'(r));
        end
        FAULT_PAST_CORE: begin
          r.core_cycle = 48'($urandom_range(1, 20));
          bits = journal_seal(jnl_bits_t'(r));
        end
        default: ;
      endcase
      return bits;
    endfunction

    // one beat offered until taken; 0 when the driver was stopped, or refused for `limit` cycles (0 for none)
    task automatic offer(logic [JNL_DATA_W-1:0] data, bit last, int limit, output bit taken);
      int waited;
      while ($urandom_range(99) < gap_percent) begin
        vif.valid <= 1'b0;
        @(posedge vif.clk);
      end
      vif.valid <= 1'b1;
      vif.data <= data;
      vif.last <= last;
      waited = 0;
      taken = 0;
      do begin
        @(posedge vif.clk);
        if ((!sys.rst_n && !drive_in_reset) || !active) begin
          idle_pins();
          return;
        end
        waited++;
        if (limit != 0 && waited > limit && !vif.ready) begin
          refused_beats++;
          idle_pins();
          return;
        end
      end while (!vif.ready);
      beats++;
      taken = 1;
    endtask

    task run();
      idle_pins();
      forever begin
        jnl_bits_t bits;
        bit first_last;
        bit second_last;
        bit is_fault;
        int limit;
        bit taken;
        @(posedge vif.clk);
        if (!sys.rst_n && !drive_in_reset) begin
          if (active) stop();
          idle_pins();
          continue;
        end
        if (!active || paused || next >= records.size()) begin
          idle_pins();
          continue;
        end
        if ($urandom_range(99) < stall_percent) begin
          idle_pins();
          repeat ($urandom_range(1, stall_cycles)) @(posedge vif.clk);
        end

        // the records after a fault are offered as a host unaware of it would, and any beat taken is counted;
        // a faulty beat may be refused, and one refused for long ends the run
        is_fault = next == fault_index;
        limit = fault_sent ? 2000 : is_fault ? 100_000 : 0;
        bits = is_fault ? faulty(next) : records[next];
        first_last = is_fault && fault == FAULT_FRAME_FIRST;
        second_last = !(is_fault && fault == FAULT_FRAME_LAST);
        offer(bits[JNL_DATA_W-1:0], first_last, limit, taken);
        if (taken && fault_sent) accepted_after_fault++;
        if (taken && !first_last) begin
          offer(bits[JNL_BITS-1:JNL_DATA_W], second_last && !bits[JNL_DISPLAY_BIT], limit, taken);
          if (taken && fault_sent) accepted_after_fault++;
        end
        if (taken && !first_last && bits[JNL_DISPLAY_BIT]) begin
          offer(next < display_beats.size() ? display_beats[next] : '0, second_last, limit, taken);
          if (taken && fault_sent) accepted_after_fault++;
        end
        idle_pins();
        if (!active) continue;
        if (is_fault) fault_sent = 1;
        if (!taken) begin
          if (fault_sent) active = 0;
          next++;
          continue;
        end
        if (pause_after.exists(next)) begin
          paused = 1;
          paused_at = next;
        end
        next++;
      end
    endtask
  endclass

  // random traffic with a share of small resting orders spread far over the ladder, to fill level buckets
  class level_traffic extends lme_traffic;
    int spread_percent;
    int spread;

    function new(lme_model model, int num_gateways, int instruments, int participants_per_port, int spread);
      super.new(model, num_gateways, instruments, participants_per_port);
      spread_percent = 0;
      this.spread = spread;
    endfunction

    virtual function gw_item next(int port);
      int participant;
      int instrument;
      int side;
      longint price;
      if ($urandom_range(99) >= spread_percent) return super.next(port);
      participant = participant_of(port);
      instrument = $urandom_range(instruments - 1);
      clord++;
      made++;
      side = $urandom_range(1);
      price = side == SIDE_BUY ? mid[instrument] - tick * $urandom_range(13, spread) :
          mid[instrument] + tick * $urandom_range(13, spread);
      return item_of(order_image(MSG_NEW, 8'(side), ORD_LIMIT, TIF_DAY, 16'(participant), 16'(instrument), clord, price,
                                 32'($urandom_range(1, 5)), 0, 0, 0, 0), 1, -$urandom_range(ts_jitter));
    endfunction
  endclass

  // reports of one port grouped as the scoreboard does: take, mass, or one instrument
  function automatic int report_class(rpt_bits_t bits);
    report_wire_t image;
    image = report_wire_t'(bits);
    if (image.rpt_type == RPT_MASS_ACK) return CLASS_MASS;
    if (image.rpt_type == RPT_REJECT && image.reason < RSN_LEVELS_FULL) return CLASS_TAKE;
    return int'(image.instrument);
  endfunction

  // a participant mass cancel, PART_CANCEL or disconnect sequenced before a replay fault
  class fault_walk;
    longint unsigned seq;
    int index;
    int instrument;
    bit participants[int];
    // in progress when the faulty record was taken, so its later cancels depend on messages replay never delivers
    bit open;
    int replay_cancels;
  endclass

  // an order the replay's reports leave resting
  class fault_order;
    int participant;
    int instrument;
    int side;
    longint price;
    longint unsigned remaining;
    longint unsigned seq;
    bit ended;
  endclass

  // compares two runs' outputs and counts differences
  class replay_compare;
    int errors;
    int print_limit;
    fault_walk walks[longint unsigned];
    // earliest new order of each participant and instrument, by participant * 65536 + instrument
    longint unsigned first_order[int];
    // orders the replay's reports leave resting, and the order holding each handle
    fault_order resting[$];
    int holder[int];

    function new();
      errors = 0;
      print_limit = 20;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= print_limit) $display("ERROR: replay: %s", text);
      else if (errors == print_limit + 1) $display("ERROR: replay: more differences follow, not printed");
    endfunction

    // every report of the port, in order; a port whose link went down in the live run lost the reports the
    // engine discarded, so its live stream must be a subsequence of the replay's
    function int reports(int port, ref rpt_bits_t live[$], ref rpt_bits_t replay[$], input bit lossy);
      int k;
      int skipped;
      if (!lossy) begin
        if (live.size() != replay.size())
          error($sformatf("port %0d: %0d reports live, %0d in replay", port, live.size(), replay.size()));
        for (int i = 0; i < live.size() && i < replay.size(); i++)
          if (live[i] != replay[i])
            error($sformatf("port %0d report %0d differs\n  live   %s\n  replay %s", port, i,
                            report_text(port, live[i]), report_text(port, replay[i])));
        return 0;
      end
      k = 0;
      skipped = 0;
      foreach (live[i]) begin
        int found;
        found = k;
        while (found < replay.size() && replay[found] != live[i]) found++;
        if (found == replay.size()) begin
          error($sformatf("port %0d: live report %0d not in the replay's stream: %s", port, i,
                          report_text(port, live[i])));
          continue;
        end
        skipped += found - k;
        k = found + 1;
      end
      return skipped + replay.size() - k;
    endfunction

    function void md(ref md_bits_t live[$], ref md_bits_t replay[$]);
      if (live.size() != replay.size())
        error($sformatf("%0d market data records live, %0d in replay", live.size(), replay.size()));
      for (int i = 0; i < live.size() && i < replay.size(); i++)
        if (live[i] != replay[i])
          error($sformatf("market data record %0d differs\n  live   %s\n  replay %s", i, md_text(live[i]),
                          md_text(replay[i])));
    endfunction

    // after a fault at `limit`: the live outputs of causes below it, each class and instrument in order, and
    // nothing of a later cause
    // whether every report of `part` appears in `whole`, in order
    function bit subsequence(rpt_bits_t part[$], rpt_bits_t whole[$]);
      int k;
      k = 0;
      foreach (part[i]) begin
        while (k < whole.size() && whole[k] != part[i]) k++;
        if (k == whole.size()) return 0;
        k++;
      end
      return 1;
    endfunction

    function void reports_before(int port, input rpt_bits_t live[$], input rpt_bits_t replay[$], input longint limit,
                                 input bit lossy);
      rpt_bits_t want[int][$];
      rpt_bits_t seen[int][$];
      report_wire_t image;
      foreach (live[i]) begin
        image = report_wire_t'(live[i]);
        if (longint'(image.seq) < limit) want[report_class(live[i])].push_back(without_open_count(live[i]));
      end
      foreach (replay[i]) begin
        image = report_wire_t'(replay[i]);
        if (longint'(image.seq) >= limit)
          error($sformatf("port %0d: report of a record at or after the fault: %s", port,
                          report_text(port, replay[i])));
        else seen[report_class(replay[i])].push_back(without_open_count(replay[i]));
        if (image.rpt_type == RPT_MASS_ACK && image.done && walks.exists(image.seq) && walks[image.seq].open &&
            image.qty != 32'(walks[image.seq].replay_cancels))
          error($sformatf("port %0d: closing ack counts %0d cancels, the replay's market data shows %0d: %s", port,
                          image.qty, walks[image.seq].replay_cancels, report_text(port, replay[i])));
      end
      foreach (want[c]) begin
        if (!seen.exists(c)) seen[c] = {};
        if (lossy ? !subsequence(want[c], seen[c]) : want[c] != seen[c])
          error($sformatf("port %0d class %0d: %0d reports live before the fault, %0d in replay, or they differ",
                          port, c, want[c].size(), seen[c].size()));
      end
      foreach (seen[c])
        if (!want.exists(c) && !lossy) error($sformatf("port %0d class %0d: reports in replay only", port, c));
    endfunction

    // A report of a cause before the fault goes to the home its participant has when the core produces it, so
    // in the live run it can follow a PART_CONFIG sequenced after the fault, which the replay never takes. Such a
    // report is taken out of both runs' streams when the live port is a home set by one of those commands and
    // the replay sent the same report to the participant's home at the fault.
    function void home_moves(ref jnl_bits_t journal[$], input longint limit, ref rpt_bits_t live[int][$],
                             ref rpt_bits_t replay[int][$]);
      jnl_record_t r;
      int home[int];
      bit later_home[int][int];
      int moved;
      moved = 0;
      foreach (journal[i]) begin
        r = jnl_record_t'(journal[i]);
        if (r.kind != KIND_ADMIN || r.admin_op != ADMIN_PART_CONFIG) continue;
        if (longint'(r.seq) < limit) home[int'(r.participant)] = int'(r.scope[7:4]);
        else later_home[int'(r.participant)][int'(r.scope[7:4])] = 1;
      end
      foreach (live[port])
        for (int i = live[port].size() - 1; i >= 0; i--) begin
          report_wire_t image;
          rpt_bits_t want;
          int participant;
          int at;
          int old_home;
          image = report_wire_t'(live[port][i]);
          participant = int'(image.participant);
          if (longint'(image.seq) >= limit || report_class(live[port][i]) == CLASS_TAKE ||
              !later_home.exists(participant) || !later_home[participant].exists(port))
            continue;
          want = without_open_count(live[port][i]);
          if (find_report(replay[port], want) >= 0) continue;
          old_home = home.exists(participant) ? home[participant] : 0;
          at = replay.exists(old_home) && old_home != port ? find_report(replay[old_home], want) : -1;
          if (at < 0) continue;
          live[port].delete(i);
          replay[old_home].delete(at);
          moved++;
          $display("note: report moved to port %0d by a PART_CONFIG after the fault, port %0d in replay: %s", port,
                   old_home, report_text(port, rpt_bits_t'(image)));
        end
      $display("note: %0d reports of causes before the fault went to a home set after it in the live run", moved);
    endfunction

    function int find_report(input rpt_bits_t reports[$], input rpt_bits_t want);
      foreach (reports[k]) if (without_open_count(reports[k]) == want) return k;
      return -1;
    endfunction

    // walks taken ahead of the fault, with the homes and orders the journal shows before each
    function void walks_before(ref jnl_bits_t journal[$], input longint limit);
      jnl_record_t r;
      int home[int];
      fault_walk w;
      walks.delete();
      first_order.delete();
      foreach (journal[i]) begin
        r = jnl_record_t'(journal[i]);
        if (longint'(r.seq) >= limit) break;
        if (r.kind == KIND_ADMIN && r.admin_op == ADMIN_PART_CONFIG) home[int'(r.participant)] = int'(r.scope[7:4]);
        if (r.kind == KIND_GATEWAY && r.msg_type == 4'(MSG_NEW)) begin
          int key;
          key = int'(r.participant) * 65536 + int'(r.instrument);
          if (!first_order.exists(key)) first_order[key] = r.seq;
        end
        if (!((r.kind == KIND_GATEWAY && r.msg_type == 4'(MSG_MASS_CANCEL)) ||
              (r.kind == KIND_ADMIN && r.admin_op == ADMIN_PART_CANCEL) || r.kind == KIND_DISCONNECT))
          continue;
        w = new();
        w.seq = r.seq;
        w.index = walks.num();
        w.open = 0;
        w.replay_cancels = 0;
        w.instrument = r.kind != KIND_DISCONNECT && r.scope == SCOPE_PART_INSTR ? int'(r.instrument) : -1;
        if (r.kind == KIND_DISCONNECT) begin
          foreach (home[p]) if (home[p] == int'(r.port)) w.participants[p] = 1;
        end else w.participants[int'(r.participant)] = 1;
        walks[r.seq] = w;
      end
    endfunction

    // Replays every report in cause order, so the orders left are those live when the last cause before the fault
    // ran. A walker cancel sends no report, so an order it took is still among them, also once its handle is reused.
    function void orders_after(rpt_bits_t reports[$]);
      report_wire_t images[$];
      resting.delete();
      holder.delete();
      foreach (reports[i]) images.push_back(report_wire_t'(reports[i]));
      images.sort() with ({item.seq, item.event_index});
      foreach (images[i]) begin
        report_wire_t x;
        int handle;
        x = images[i];
        handle = int'(x.handle);
        case (x.rpt_type)
          RPT_ACK: begin
            fault_order o;
            o = new();
            o.participant = int'(x.participant);
            o.instrument = int'(x.instrument);
            o.side = int'(x.side[0]);
            o.price = x.price;
            o.remaining = x.leaves;
            o.seq = x.seq;
            o.ended = 0;
            holder[handle] = resting.size();
            resting.push_back(o);
          end
          RPT_FILL, RPT_REPLACED, RPT_CANCELED, RPT_UNSOLICITED:
          if (holder.exists(handle)) begin
            fault_order o;
            o = resting[holder[handle]];
            o.remaining = x.leaves;
            if (x.rpt_type == RPT_REPLACED) o.price = x.price;
            if (x.done || x.rpt_type inside {RPT_CANCELED, RPT_UNSOLICITED}) begin
              o.ended = 1;
              holder.delete(handle);
            end
          end
          default: ;
        endcase
      end
    endfunction

    // takes the order that walker record `image` cancelled, or returns 0 when no order of the walk fits it
    function bit take_order(fault_walk w, int instrument, md_wire_t image, longint unsigned cancelled);
      foreach (resting[k]) begin
        fault_order o;
        o = resting[k];
        if (!o.ended && o.instrument == instrument && (w.instrument < 0 || w.instrument == instrument) &&
            w.participants.exists(o.participant) && o.seq < w.seq &&
            o.side == int'(image.side[0]) && o.price == image.price && o.remaining == cancelled) begin
          o.ended = 1;
          return 1;
        end
      end
      return 0;
    endfunction

    // whether `image` is a level record that walk `w` may send in `instrument`
    function bit walk_may_touch(fault_walk w, int instrument, md_wire_t image);
      if (!(image.md_type inside {MD_LEVEL_CHANGE, MD_LEVEL_CHANGE_WIDE, MD_LEVEL_DELETE})) return 0;
      if (w.instrument >= 0 && w.instrument != instrument) return 0;
      foreach (w.participants[p])
        if (first_order.exists(p * 65536 + instrument) && first_order[p * 65536 + instrument] < w.seq) return 1;
      return 0;
    endfunction

    // one instrument's records from `from` on: md_seq without a gap, and every record of a cause before the
    // fault a legal walker cancel of an open walk, one order off a level the stream shows
    function void walk_tail(string run, int instrument, md_bits_t records[$], int from, longint limit);
      longint unsigned qty[int][longint];
      int count[int][longint];
      int last_walk;
      md_wire_t image;
      last_walk = -1;
      foreach (records[i]) begin
        int side;
        image = md_wire_t'(records[i]);
        side = int'(image.side[0]);
        if (i >= from) begin
          md_wire_t previous;
          previous = i > 0 ? md_wire_t'(records[i-1]) : '0;
          if (image.md_seq != previous.md_seq + 1)
            error($sformatf("%s instrument %0d: md_seq %0d follows %0d", run, instrument, image.md_seq,
                            previous.md_seq));
        end
        if (run == "replay" && walks.exists(image.seq) &&
            image.md_type inside {MD_LEVEL_CHANGE, MD_LEVEL_CHANGE_WIDE, MD_LEVEL_DELETE} &&
            count[side].exists(image.price) &&
            !take_order(walks[image.seq], instrument, image, qty[side][image.price] - level_qty_of(image)))
          error($sformatf("replay instrument %0d: walker record cancels no resting order of its walk: %s",
                          instrument, md_text(records[i])));
        if (i >= from && longint'(image.seq) < limit) begin
          fault_walk w;
          w = walks.exists(image.seq) ? walks[image.seq] : null;
          if (w == null || !w.open || !walk_may_touch(w, instrument, image))
            error($sformatf("%s instrument %0d: record after a later cause's that no open walk can send: %s", run,
                            instrument, md_text(records[i])));
          else begin
            if (w.index < last_walk)
              error($sformatf("%s instrument %0d: walk seq %0d cancels after a later walk: %s", run, instrument,
                              w.seq, md_text(records[i])));
            last_walk = w.index;
            if (!count[side].exists(image.price) ||
                (image.md_type == MD_LEVEL_DELETE ? count[side][image.price] != 1 || image.word_a != 0 ||
                 image.word_b != 0 : image.word_b != count[side][image.price] - 1 || level_qty_of(image) == 0 ||
                 level_qty_of(image) >= qty[side][image.price]))
              error($sformatf("%s instrument %0d: walker record takes no one order off a level: %s", run,
                              instrument, md_text(records[i])));
          end
        end

        // the level as the record leaves it
        if (image.md_type inside {MD_LEVEL_ADD, MD_LEVEL_CHANGE, MD_LEVEL_CHANGE_WIDE, MD_LEVEL_DELETE, MD_TRADE}) begin
          longint unsigned after;
          after = level_qty_of(image);
          if (image.md_type == MD_TRADE) begin
            side = 1 - side;
            image.word_b = image.word_d;
          end
          if (image.md_type == MD_LEVEL_DELETE || image.word_b == 0) begin
            count[side].delete(image.price);
            qty[side].delete(image.price);
          end else begin
            count[side][image.price] = int'(image.word_b);
            qty[side][image.price] = after;
          end
        end
      end
    endfunction

    // A walk in progress at the fault can reach an order before or after the later messages that replay never
    // delivers, so each instrument is judged exactly up to the live run's first record of a cause at or after the
    // fault, and the replay may add only legal cancels of such walks after that point.
    function void md_before(ref md_bits_t live[$], ref md_bits_t replay[$], input longint limit);
      md_bits_t want[int][$];
      md_bits_t seen[int][$];
      int cut[int];
      int first_open;
      md_wire_t image;
      foreach (live[i]) begin
        image = md_wire_t'(live[i]);
        want[int'(image.instrument)].push_back(live[i]);
      end
      foreach (replay[i]) begin
        image = md_wire_t'(replay[i]);
        if (longint'(image.seq) >= limit) error($sformatf("market data of a record at or after the fault: %s",
                                                          md_text(replay[i])));
        else seen[int'(image.instrument)].push_back(replay[i]);
      end

      // walks are taken one at a time, so every walk from the first with a record past a cut is open
      first_open = walks.num();
      foreach (want[n]) begin
        cut[n] = want[n].size();
        for (int i = want[n].size() - 1; i >= 0; i--) begin
          image = md_wire_t'(want[n][i]);
          if (longint'(image.seq) >= limit) cut[n] = i;
        end
        if (cut[n] == want[n].size()) continue;
        for (int i = cut[n]; i < want[n].size(); i++) begin
          image = md_wire_t'(want[n][i]);
          if (walks.exists(image.seq) && walks[image.seq].index < first_open) first_open = walks[image.seq].index;
        end
        if (seen.exists(n))
          for (int i = cut[n]; i < seen[n].size(); i++) begin
            image = md_wire_t'(seen[n][i]);
            if (walks.exists(image.seq) && walks[image.seq].index < first_open) first_open = walks[image.seq].index;
          end
      end
      foreach (walks[s]) walks[s].open = walks[s].index >= first_open;
      $display("note: %0d walks before the fault, %0d of them open at it", walks.num(), walks.num() - first_open);
      foreach (replay[i]) begin
        image = md_wire_t'(replay[i]);
        if (walks.exists(image.seq) && image.md_type inside {MD_LEVEL_CHANGE, MD_LEVEL_CHANGE_WIDE, MD_LEVEL_DELETE})
          walks[image.seq].replay_cancels++;
      end

      foreach (want[n]) begin
        bit same;
        if (!seen.exists(n)) seen[n] = {};
        same = seen[n].size() >= cut[n];
        for (int i = 0; same && i < cut[n]; i++) same = want[n][i] == seen[n][i];
        if (cut[n] == want[n].size()) same = same && seen[n].size() == cut[n];
        if (!same)
          error($sformatf("instrument %0d: %0d md records live before the fault, %0d in replay, or they differ", n,
                          cut[n], seen[n].size()));
        else if (cut[n] < want[n].size()) begin
          walk_tail("live", n, want[n], cut[n], limit);
          walk_tail("replay", n, seen[n], cut[n], limit);
          if (seen[n].size() > cut[n])
            $display("note: instrument %0d: %0d records before a later cause's, %0d walker records after them",
                     n, cut[n], seen[n].size() - cut[n]);
        end
      end
      foreach (seen[n]) if (!want.exists(n)) error($sformatf("instrument %0d: md records in replay only", n));
    endfunction

    // the closing ack of an open walk, with qty cleared, since the live run's count can differ from the replay's
    function rpt_bits_t without_open_count(rpt_bits_t bits);
      report_wire_t image;
      image = report_wire_t'(bits);
      if (image.rpt_type == RPT_MASS_ACK && image.done && walks.exists(image.seq) && walks[image.seq].open)
        image.qty = '0;
      return rpt_bits_t'(image);
    endfunction
  endclass

endpackage
