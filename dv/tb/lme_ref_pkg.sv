package lme_ref_pkg;

  import lme_pkg::*;

  typedef logic [MSG_BITS-1:0] msg_bits_t;
  typedef logic [RPT_BITS-1:0] rpt_bits_t;
  typedef logic [MD_BITS-1:0] md_bits_t;
  // the first two beats of a journal record, and the third that a record with a display quantity has
  typedef logic [$bits(jnl_record_t)-1:0] jnl_bits_t;
  typedef logic [JNL_DATA_W-1:0] jnl_beat_t;

  // bit 14 of a journal record: a third beat follows with D in its bits [31:0] and the trigger in [95:32]
  localparam int JNL_EXTENDED_BIT = 14;
  localparam int JNL_DISPLAY_BIT = JNL_EXTENDED_BIT;

  // report stream classes besides the per-instrument ones
  localparam int CLASS_TAKE = 65536;
  localparam int CLASS_MASS = 65537;

  // frees and allocations in flight between the allocator and the take
  localparam int STORE_SLACK = 96;

  localparam longint unsigned JNL_DELTA_MAX = 64'h7FFF_FFFF;

  // The engine's HOLD_W write lands a few cycles before the testbench sees its response, and its windows
  // follow a cycle or two later, so the late window is judged over this many cycles either side of the entry
  // and the release horizon over as many nanoseconds either side of the release.
  localparam int WINDOW_SLACK_CYCLES = 6;
  localparam longint unsigned HORIZON_SLACK_NS = 24;
  // a message enters its hold-back queue up to four cycles after its arrival, a marker up to 16 ns later still
  localparam int ENTRY_CYCLES = 4;
  localparam int MARKER_ENTRY_CYCLES = 10;

  // release window from `start` on, with the release horizon reached before it
  typedef struct {
    longint unsigned start;
    longint unsigned w;
    longint unsigned floor;
  } horizon_step_t;

  // how an aggressor came to the walk
  localparam int ENTRY_NEW = 0;
  localparam int ENTRY_REPLACE = 1;
  localparam int ENTRY_TRIGGERED = 2;

  // beats of a market-data record by type, kept apart from the package's copy so that each checks the other
  function automatic int record_beats(logic [7:0] md_type);
    return md_type inside {MD_TRADE, MD_AUCTION, MD_LEVEL_CHANGE_WIDE, MD_SNAPSHOT_LEVEL_WIDE} ? 3 : 2;
  endfunction

  // a book is keyed by the price with its sign bit flipped, because Verilator orders a signed key as unsigned
  typedef longint unsigned book_key_t;

  function automatic book_key_t book_key(longint price);
    return book_key_t'(price) ^ 64'h8000_0000_0000_0000;
  endfunction

  function automatic longint book_price(book_key_t key);
    return longint'(key ^ 64'h8000_0000_0000_0000);
  endfunction

  class ref_log;
    static int errors = 0;
    static int quiet = 0;
    static int print_limit = 40;

    static function void error(string text);
      errors++;
      if (quiet != 0) return;
      if (errors <= print_limit) $display("ERROR: %s", text);
      else if (errors == print_limit + 1) $display("ERROR: more errors follow, not printed");
    endfunction

    static function void note(string text);
      if (quiet == 0) $display("note: %s", text);
    endfunction
  endclass

  // crc-64/xz, reflected, byte 0 first
  function automatic logic [63:0] crc64_xz_step(logic [63:0] crc, logic [7:0] data);
    crc = crc ^ 64'(data);
    for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 64'hC96C_5795_D787_0F42) : (crc >> 1);
    return crc;
  endfunction

  function automatic logic [63:0] crc64_xz_string(string text);
    logic [63:0] crc;
    crc = '1;
    for (int b = 0; b < text.len(); b++) crc = crc64_xz_step(crc, text[b]);
    return ~crc;
  endfunction

  // the check covers the third beat too when the display bit is set
  function automatic logic [63:0] crc64_xz_journal(jnl_bits_t bits, jnl_beat_t third);
    logic [63:0] crc;
    crc = '1;
    for (int b = 0; b < 62; b++) crc = crc64_xz_step(crc, bits[8*b+:8]);
    if (bits[JNL_DISPLAY_BIT])
      for (int b = 0; b < JNL_DATA_W / 8; b++) crc = crc64_xz_step(crc, third[8*b+:8]);
    return ~crc;
  endfunction

  function automatic jnl_bits_t journal_seal(jnl_bits_t bits, jnl_beat_t third = '0);
    logic [63:0] crc;
    crc = crc64_xz_journal(bits, third);
    bits[511:496] = crc[15:0];
    return bits;
  endfunction

  // display quantity of new and replace, bytes 36-39
  localparam int DISPLAY_BYTE = 36;

  // order message image
  function automatic msg_bits_t order_image(logic [7:0] msg_type, logic [7:0] side, logic [7:0] ord_type,
                                            logic [7:0] tif, logic [15:0] participant,
                                            logic [15:0] instrument, logic [63:0] clord_id,
                                            logic [63:0] price, logic [31:0] qty, logic [31:0] handle,
                                            logic [15:0] stp_group, logic [7:0] scope,
                                            logic [63:0] timestamp, logic [31:0] display = '0,
                                            logic [63:0] trigger = '0);
    order_wire_t image;
    msg_bits_t bits;
    image = '0;
    image.msg_type = msg_type;
    image.side = side;
    image.ord_type = ord_type;
    image.tif = tif;
    image.participant = participant;
    image.instrument = instrument;
    image.clord_id = clord_id;
    image.price = price;
    image.qty = qty;
    image.handle = handle;
    image.stp_group = stp_group;
    image.scope = scope;
    image.timestamp = timestamp;
    image.trigger = trigger;
    bits = msg_bits_t'(image);
    bits[8*DISPLAY_BYTE+:QTY_W] = display;
    return bits;
  endfunction

  // a new stop (price 0) or stop limit, day, for the driver to stamp
  function automatic msg_bits_t stop_image(logic [7:0] side, logic [7:0] ord_type, logic [15:0] participant,
                                           logic [15:0] instrument, logic [63:0] clord_id, logic [63:0] price,
                                           logic [63:0] trigger, logic [31:0] qty, logic [15:0] stp_group = '0);
    return order_image(MSG_NEW, side, ord_type, TIF_DAY, participant, instrument, clord_id, price, qty, 0, stp_group, 0,
                       0, 0, trigger);
  endfunction

  function automatic msg_bits_t stop_replace_image(logic [7:0] ord_type, logic [15:0] participant,
                                                   logic [15:0] instrument, logic [63:0] clord_id,
                                                   logic [63:0] price, logic [63:0] trigger, logic [31:0] qty,
                                                   logic [31:0] handle);
    return order_image(MSG_REPLACE, 0, ord_type, 0, participant, instrument, clord_id, price, qty, handle, 0, 0, 0, 0,
                       trigger);
  endfunction

  class ref_msg;
    kind_e kind;
    reason_e reason;
    int port;
    logic [7:0] msg_type;
    logic [7:0] side;
    logic [7:0] ord_type;
    logic [7:0] tif;
    logic [7:0] scope;
    logic [7:0] admin_op;
    logic [15:0] participant;
    logic [15:0] instrument;
    logic [15:0] stp_group;
    logic [63:0] clord_id;
    logic [63:0] price;
    logic [63:0] trigger;
    logic [31:0] qty;
    logic [31:0] display;
    logic [31:0] handle;
    longint unsigned timestamp;
    longint unsigned arrival;
    longint unsigned arrival_last;
    longint unsigned ts_slack;
    longint unsigned ts_floor;
    longint unsigned w_first;
    // smallest and largest late window around the entry, and the window step that closes that range
    longint unsigned w_low;
    longint unsigned w_high;
    longint unsigned entry_until;
    longint unsigned arrival_cycle;
    // journaled as accepted where the model expected a TS_REGRESSION reject
    bit forced_accept;

    function new();
      kind = KIND_GATEWAY;
      reason = RSN_NONE;
      port = 0;
      msg_type = 0;
      side = 0;
      ord_type = 0;
      tif = 0;
      scope = 0;
      admin_op = 0;
      participant = 0;
      instrument = 0;
      stp_group = 0;
      clord_id = 0;
      price = 0;
      trigger = 0;
      qty = 0;
      display = 0;
      handle = 0;
      timestamp = 0;
      arrival = 0;
      arrival_last = 0;
      ts_slack = 0;
      ts_floor = 0;
      w_first = 0;
      w_low = 0;
      w_high = 0;
      entry_until = 0;
      arrival_cycle = 0;
      forced_accept = 0;
    endfunction

    function void from_image(msg_bits_t bits);
      order_wire_t image;
      image = order_wire_t'(bits);
      msg_type = image.msg_type;
      side = image.side;
      ord_type = image.ord_type;
      tif = image.tif;
      participant = image.participant;
      instrument = image.instrument;
      clord_id = image.clord_id;
      price = image.price;
      trigger = image.trigger;
      qty = image.qty;
      display = bits[8*DISPLAY_BYTE+:QTY_W];
      handle = image.handle;
      stp_group = image.stp_group;
      scope = image.scope;
      timestamp = image.timestamp;
    endfunction

    function string describe();
      return $sformatf("kind %0d type %0d port %0d part %0d instr %0d ts %0d reason %0d",
                       kind, msg_type, port, participant, instrument, timestamp, reason);
    endfunction
  endclass

  class ref_order;
    int index;
    logic [31:0] handle;
    int participant;
    int instrument;
    int side;
    int ord_type;
    int tif;
    longint price;
    longint unsigned total;
    longint unsigned filled;
    longint unsigned remaining;
    // display quantity D, 0 for a plain order, and an iceberg's shown quantity
    longint unsigned display;
    longint unsigned shown;
    logic [63:0] clord_id;
    logic [15:0] stp_group;
    longint unsigned time_priority;
    // sequence number of the new order, its place in the participant's chain
    longint unsigned entry_seq;
    // a stop type (2 or 3) until it triggers, its trigger, and whether it rests in the stop book
    int stop_type;
    longint trigger;
    bit in_stop;
    // protection and self-trade mode that pre-trade attached to the new order or its last replace
    longint unsigned protect;
    int mode;

    // the type a replace of the order must carry
    function int book_type();
      return stop_type;
    endfunction

    function bit iceberg();
      return display != 0;
    endfunction

    // the quantity the book shows: all of a plain order, the shown part of an iceberg
    function longint unsigned visible();
      return display == 0 ? remaining : shown;
    endfunction

    // shown quantity on entry and at a refresh
    function void show();
      shown = display < remaining ? display : remaining;
    endfunction
  endclass

  class ref_level;
    longint price;
    int side;
    // 1 for a level of the stop book, whose price is a trigger
    int book;
    int cidx;
    int ram;
    int bucket;
    // total and shown aggregates; market data publishes the shown one
    longint unsigned qty;
    longint unsigned shown;
    ref_order orders[$];
    // pro-rata top order, by the time priority of the order that created the level
    bit has_top;
    longint unsigned top_priority;
  endclass

  class ref_instr;
    bit enable;
    int phase;
    longint unsigned tick;
    longint unsigned lot;
    longint ref_price;
    longint ladder_base;
    int base_index;
    int ref_pos;
    longint unsigned band;
    longint unsigned max_qty;
    longint unsigned protect;
    longint unsigned min_alloc;
    ref_level bids[book_key_t];
    ref_level asks[book_key_t];
    // stop book, by trigger
    ref_level buy_stops[book_key_t];
    ref_level sell_stops[book_key_t];
    longint last_price;
    longint unsigned md_seq;
  endclass

  class ref_part;
    bit enable;
    int mode;
    int home;
  endclass

  // a participant's settings from the PART_CONFIG with this sequence number on
  class ref_part_change extends ref_part;
    longint unsigned seq;
  endclass

  class ref_report;
    int port;
    // participant whose home routes the report, or -1, and the later homes it may still go to
    int home_part;
    logic [MAX_GATEWAYS-1:0] alt_ports;
    int stream;
    bit unordered;
    bit lossy;
    // a core reject on the take stream, which leaves later than the take rejects around it
    bit floating;
    // the reports of its instrument and port that the model gave before it, for a floating reject
    ref_report ahead[$];
    // a walker cancel, whose place among the instrument's messages the engine's timing decides
    bit walk;
    longint unsigned cause;
    report_wire_t image;

    function string describe();
      return $sformatf("port %0d type %0d reason %0d side %0d flags %b part %0d instr %0d seq %0d clord %0h handle %0h ev %0d price %0d qty %0d leaves %0d",
                       port, image.rpt_type, image.reason, image.side,
                       {image.done, image.priority_kept, image.aggressor, image.late}, image.participant,
                       image.instrument, image.seq, image.clord_id, image.handle, image.event_index,
                       $signed(image.price), image.qty, image.leaves);
    endfunction
  endclass

  class ref_md;
    int beats;
    bit unordered;
    // a walker's record, which later causes of the instrument may pass
    bit walk;
    md_wire_t image;

    function string describe();
      return $sformatf("md type %0d side %0d instr %0d md_seq %0d seq %0d price %0d a %0d b %0d c %0d d %0d e %0d f %0d",
                       image.md_type, image.side, image.instrument, image.md_seq, image.seq,
                       $signed(image.price), image.word_a, image.word_b, image.word_c, image.word_d, image.word_e,
                       image.word_f);
    endfunction
  endclass

  typedef class lme_model;
  `include "lme_ref_prorata.svh"
`include "lme_ref_walk.svh"

  class lme_model;
    int num_gateways;
    int num_instruments;
    int num_orders;
    int num_levels;
    int ladder_ticks;
    int num_participants;
    int alloc_mode;
    int order_w;
    int bucket_bits;

    // ingress
    logic [63:0] rx_beats[MAX_GATEWAYS][MSG_BEATS];
    int rx_count[MAX_GATEWAYS];
    bit rx_discard[MAX_GATEWAYS];
    bit rx_down[MAX_GATEWAYS];
    longint unsigned last_ts[MAX_GATEWAYS];
    longint unsigned rate_start[MAX_GATEWAYS];
    longint unsigned rate_window[MAX_GATEWAYS];
    int rate_limit[MAX_GATEWAYS];
    int rate_count[];
    int home_copy[];
    longint unsigned hold_w;
    longint unsigned hold_w_cycle;
    longint unsigned now_cycle;
    // upper end of the stamp of a marker that is the port's last accepted stamp, until the journal shows it
    longint unsigned stamp_high[MAX_GATEWAYS];
    ref_msg last_marker[MAX_GATEWAYS];

    // sequencer windows, stepped once a cycle from the time input; without steps HOLD_W applies at once
    bit timed;
    longint unsigned time_now;
    longint unsigned steps;
    longint unsigned w_late;
    longint unsigned w_release;
    int since_fall;
    longint unsigned horizon;
    longint unsigned w_recent[$];
    ref_msg entering[$];
    horizon_step_t horizon_log[$];

    // sequencer expectations
    ref_msg held[MAX_GATEWAYS][$];
    ref_msg rejected[MAX_GATEWAYS][$];
    ref_msg admin[$];
    longint unsigned next_seq;
    longint unsigned last_core_cycle;
    bit have_key;
    longint unsigned last_key_ts;
    int last_key_rank;
    // port of the last late record journaled, -1 after reset
    int last_late_port;

    // a test that knows the walker reaches this instrument only after the instrument's next message sets it;
    // the walk's cancels there and its completion ack then follow that message
    int walk_late_instrument;
    ref_order walk_deferred[$];
    bit walk_waiting;
    ref_msg walk_cause;
    longint unsigned walk_seq;
    bit walk_late;
    int walk_home;
    int walk_count;

    // participant and disconnect walks, placed from the engine's market data
    lme_walk_ledger walks;

    // tables and book
    ref_instr instr[];
    ref_part part[];
    // every setting a participant has had, in sequence order, once a PART_CONFIG has changed it
    ref_part_change part_history[int][$];
    ref_order orders[int];
    int bucket_used[2][];

    // cause in progress
    longint unsigned cause_seq;
    bit cause_late;
    int cause_events;
    bit cause_unordered;
    bit cause_lossy;
    bit cause_walk;
    // aggressors of the cause so far: 0 for the message, then one more per triggered stop
    int cause_turn;

    // expected outputs, taken by the scoreboard
    ref_report out_reports[$];
    int home_move_part[$];
    int home_move_port[$];
    ref_md out_md[$];

    longint unsigned counter[8];
    // iceberg events, for the cover lines
    longint unsigned refreshes;
    longint unsigned uncross_refreshes;
    longint unsigned hidden_fills;
    longint unsigned fok_shown_counts;
    // D of every iceberg ack and replaced report, by handle and cause, until the invariant replay takes it
    longint unsigned display_at[logic [95:0]];
    // stop type of every ack and replaced report of an order in the stop book, kept the same way
    int stop_at[logic [95:0]];
    // stop events, for the cover lines
    longint unsigned stops_triggered;
    longint unsigned longest_cascade;
    longint unsigned stop_purges;
    longint unsigned stop_price_rejects;
    logic [31:0] admin_error_reg;
    bit irq_admin;
    int journaled;
    // ports and late flags of the journaled records, kept while a test asks for them
    bit log_ports;
    int logged_port[$];
    bit logged_late[$];

    function new(int num_gateways, int num_instruments, int num_orders, int num_levels,
                 int ladder_ticks, int num_participants, int alloc_mode);
      this.num_gateways = num_gateways;
      this.num_instruments = num_instruments;
      this.num_orders = num_orders;
      this.num_levels = num_levels;
      this.ladder_ticks = ladder_ticks;
      this.num_participants = num_participants;
      this.alloc_mode = alloc_mode;
      order_w = $clog2(num_orders);
      bucket_bits = $clog2(num_levels / 8);
      rate_count = new[MAX_GATEWAYS * num_participants];
      home_copy = new[num_participants];
      instr = new[num_instruments];
      part = new[num_participants];
      bucket_used[0] = new[1 << bucket_bits];
      bucket_used[1] = new[1 << bucket_bits];
      hold_w = 0;
      walks = new(this);
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < MAX_GATEWAYS; p++) begin
        rx_count[p] = 0;
        rx_discard[p] = 0;
        rx_down[p] = 0;
        last_ts[p] = 0;
        stamp_high[p] = 0;
        last_marker[p] = null;
        rate_start[p] = 0;
        rate_window[p] = 0;
        rate_limit[p] = 0;
        held[p].delete();
        rejected[p].delete();
      end
      foreach (rate_count[i]) rate_count[i] = 0;
      foreach (home_copy[i]) home_copy[i] = 0;
      admin.delete();
      hold_w = 0;
      hold_w_cycle = 0;
      windows_reset();
      next_seq = 1;
      last_core_cycle = 0;
      have_key = 0;
      last_late_port = -1;
      walk_late_instrument = -1;
      walk_deferred.delete();
      walk_waiting = 0;
      walks.reset();
      for (int i = 0; i < num_instruments; i++) begin
        instr[i] = new();
        instr[i].enable = 0;
        instr[i].phase = PHASE_CLOSED;
        instr[i].tick = 1;
        instr[i].lot = 1;
        instr[i].ref_price = 0;
        instr[i].ladder_base = -longint'(ladder_ticks / 2);
        instr[i].base_index = 0;
        instr[i].ref_pos = ladder_ticks / 2;
        instr[i].band = 0;
        instr[i].max_qty = 0;
        instr[i].protect = 0;
        instr[i].min_alloc = 0;
        instr[i].last_price = 0;
        instr[i].md_seq = 0;
      end
      for (int i = 0; i < num_participants; i++) begin
        part[i] = new();
        part[i].enable = 0;
        part[i].mode = STP_CANCEL_NEWEST;
        part[i].home = 0;
      end
      part_history.delete();
      orders.delete();
      for (int i = 0; i < (1 << bucket_bits); i++) begin
        bucket_used[0][i] = 0;
        bucket_used[1][i] = 0;
      end
      out_reports.delete();
      out_md.delete();
      home_move_part.delete();
      home_move_port.delete();
      foreach (counter[i]) counter[i] = 0;
      refreshes = 0;
      uncross_refreshes = 0;
      hidden_fills = 0;
      fok_shown_counts = 0;
      display_at.delete();
      stop_at.delete();
      stops_triggered = 0;
      longest_cascade = 0;
      stop_purges = 0;
      stop_price_rejects = 0;
      admin_error_reg = 0;
      irq_admin = 0;
      journaled = 0;
      auction_reset();
      hash_reset();
    endfunction

    // ---------------------------------------------------------------- ingress

    function void set_rate(int port, longint unsigned window, int limit);
      rate_window[port] = window;
      rate_limit[port] = limit;
    endfunction

    function void set_hold_w(longint unsigned value, longint unsigned cycle);
      hold_w = value > HOLD_W_MAX_NS ? HOLD_W_MAX_NS : value;
      hold_w_cycle = cycle;
      if (timed) return;

      w_late = hold_w;
      w_release = hold_w;
      // a message takes W up to four cycles after its arrival, so a recent one may see either value
      for (int p = 0; p < MAX_GATEWAYS; p++)
        for (int i = 0; i < held[p].size(); i++)
          if (held[p][i].kind == KIND_GATEWAY && held[p][i].arrival_cycle + 6 >= cycle) widen(held[p][i], hold_w);
    endfunction

    // ---------------------------------------------------------------- sequencer windows

    function void windows_reset();
      w_late = 0;
      w_release = 0;
      since_fall = SEQ_W_FALL_CYCLES;
      horizon = 0;
      w_recent.delete();
      entering.delete();
      horizon_log.delete();
      horizon_log.push_back('{start: 0, w: 0, floor: 0});
    endfunction

    function void widen(ref_msg m, longint unsigned w);
      if (w < m.w_low) m.w_low = w;
      if (w > m.w_high) m.w_high = w;
    endfunction

    // the late window a message can take: every value of W_L from a few cycles before its arrival on
    function void enter_window(ref_msg m, int entry_cycles);
      m.w_first = w_late;
      m.w_low = w_late;
      m.w_high = w_late;
      if (!timed) return;
      foreach (w_recent[i]) widen(m, w_recent[i]);
      m.entry_until = steps + entry_cycles + WINDOW_SLACK_CYCLES;
      entering.push_back(m);
    endfunction

    // One cycle of the sequencer's windows. W_L follows a fall of HOLD_W at once and a raise by the advance
    // of the time input; W_R holds through SEQ_W_FALL_CYCLES after a fall unless W_L grows past it; H is the
    // largest time - W_R.
    function void time_step(longint unsigned time_ns);
      longint unsigned advance;
      longint unsigned previous;
      longint unsigned reach;
      advance = timed && time_ns > time_now ? time_ns - time_now : 0;
      timed = 1;
      time_now = time_ns;
      steps++;

      previous = w_late;
      if (hold_w <= w_late) w_late = hold_w;
      else w_late = w_late + advance < hold_w ? w_late + advance : hold_w;

      if (w_late < previous) since_fall = 0;
      else if (since_fall < SEQ_W_FALL_CYCLES) since_fall++;
      if ((since_fall >= SEQ_W_FALL_CYCLES || w_late > w_release) && w_release != w_late) begin
        w_release = w_late;
        horizon_log.push_back('{start: time_ns, w: w_release, floor: horizon});
      end
      reach = time_ns > w_release ? time_ns - w_release : 0;
      if (reach > horizon) horizon = reach;

      w_recent.push_back(w_late);
      if (w_recent.size() > WINDOW_SLACK_CYCLES + 1) void'(w_recent.pop_front());
      for (int i = entering.size() - 1; i >= 0; i--)
        if (entering[i].entry_until < steps) entering.delete(i);
        else widen(entering[i], w_late);
    endfunction

    // the largest release horizon the engine can have reached by time t, for a shift of its windows by up to
    // HORIZON_SLACK_NS either way
    function longint unsigned horizon_at(longint unsigned t);
      longint low;
      longint from;
      longint value;
      longint best;
      low = longint'(t) - longint'(HORIZON_SLACK_NS);
      best = 0;
      for (int i = horizon_log.size() - 1; i >= 0; i--) begin
        if (horizon_log[i].start > t + HORIZON_SLACK_NS) continue;
        from = longint'(horizon_log[i].start) > low ? longint'(horizon_log[i].start) : low;
        value = longint'(horizon_log[i].floor) + longint'(t) - from;
        if (value > best) best = value;
        value = longint'(t) - longint'(horizon_log[i].w);
        if (value > best) best = value;
        if (longint'(horizon_log[i].start) <= low) break;
      end
      return $unsigned(best);
    endfunction

    function void link_change(int port, bit up, longint unsigned time_ns);
      ref_msg m;
      if (!up && !rx_down[port]) begin
        rx_down[port] = 1;
        rx_count[port] = 0;
        rx_discard[port] = 0;
        // the port registers the drop up to 16 ns late, and the marker never goes below the last accepted stamp
        m = new();
        m.kind = KIND_DISCONNECT;
        m.port = port;
        m.arrival = time_ns;
        m.arrival_last = time_ns + 16;
        m.ts_floor = last_ts[port];
        m.timestamp = time_ns > last_ts[port] ? time_ns : last_ts[port];
        m.ts_slack = m.arrival_last > m.timestamp ? m.arrival_last - m.timestamp : 0;
        enter_window(m, MARKER_ENTRY_CYCLES);
        held[port].push_back(m);

        // the marker's stamp becomes the port's last accepted one
        last_ts[port] = m.timestamp;
        stamp_high[port] = m.timestamp + m.ts_slack;
        last_marker[port] = m;
      end else if (up) begin
        rx_down[port] = 0;
      end
    endfunction

    function void rx_beat(int port, logic [63:0] data, bit last, longint unsigned time_ns);
      msg_bits_t bits;
      if (rx_discard[port]) begin
        if (last) begin
          rx_discard[port] = 0;
          for (int b = 0; b < MSG_BEATS; b++) bits[64*b+:64] = rx_beats[port][b];
          length_reject(port, bits, time_ns);
        end
        return;
      end
      rx_beats[port][rx_count[port]] = data;
      rx_count[port]++;
      if (last) begin
        for (int b = 0; b < MSG_BEATS; b++) bits[64*b+:64] = b < rx_count[port] ? rx_beats[port][b] : 64'd0;
        if (rx_count[port] < MSG_BEATS) length_reject(port, bits, time_ns);
        else complete(port, bits, time_ns);
        rx_count[port] = 0;
      end else if (rx_count[port] == MSG_BEATS) begin
        rx_discard[port] = 1;
        rx_count[port] = 0;
      end
    endfunction

    function void length_reject(int port, msg_bits_t bits, longint unsigned time_ns);
      ref_msg m;
      m = new();
      m.from_image(bits);
      m.kind = KIND_REJECT;
      m.reason = RSN_LENGTH;
      m.port = port;
      m.arrival = time_ns;
      rejected[port].push_back(m);
    endfunction

    function reason_e field_check(ref_msg m, msg_bits_t bits);
      order_wire_t image;
      image = order_wire_t'(bits);
      if (bits[8*(DISPLAY_BYTE-1)+:8] != 0 || image.reserved_hi != 0) return RSN_FIELD;
      case (m.msg_type)
        MSG_NEW: begin
          if (m.side > 1 || m.ord_type > 3 || m.tif > 2 || m.handle != 0 || m.scope != 0) return RSN_FIELD;
          if (m.ord_type == ORD_MARKET && (m.price != 0 || m.tif == TIF_DAY)) return RSN_FIELD;
          if (m.ord_type < 2 && m.trigger != 0) return RSN_FIELD;
          // a stop type is a day order without D, and a stop carries no price
          if (m.ord_type >= 2 && m.tif != TIF_DAY) return RSN_FIELD;
          if (m.ord_type == ORD_STOP && m.price != 0) return RSN_FIELD;
          // D only on a day limit order, and below its quantity
          if (m.display != 0 && (m.ord_type != ORD_LIMIT || m.tif != TIF_DAY || m.display >= m.qty)) return RSN_FIELD;
        end
        MSG_CANCEL: begin
          if (m.side != 0 || m.ord_type != 0 || m.tif != 0 || m.price != 0 || m.qty != 0 ||
              m.stp_group != 0 || m.scope != 0 || m.display != 0 || m.trigger != 0)
            return RSN_FIELD;
        end
        MSG_REPLACE: begin
          // the type of the order it names: 0 limit, 2 stop, 3 stop limit
          if (m.side != 0 || m.ord_type == ORD_MARKET || m.ord_type > 3 || m.tif != 0 || m.stp_group != 0 ||
              m.scope != 0)
            return RSN_FIELD;
          if (m.ord_type == ORD_LIMIT && m.trigger != 0) return RSN_FIELD;
          if (m.ord_type == ORD_STOP && m.price != 0) return RSN_FIELD;
          if (m.display != 0 && (m.ord_type != ORD_LIMIT || m.display >= m.qty)) return RSN_FIELD;
        end
        MSG_MASS_CANCEL: begin
          if (m.side != 0 || m.ord_type != 0 || m.tif != 0 || m.price != 0 || m.qty != 0 ||
              m.handle != 0 || m.stp_group != 0 || m.scope > 1 || m.display != 0 || m.trigger != 0)
            return RSN_FIELD;
          if (m.scope == 0 && m.instrument != 0) return RSN_FIELD;
        end
        default: return RSN_FIELD;
      endcase
      return RSN_NONE;
    endfunction

    function void complete(int port, msg_bits_t bits, longint unsigned time_ns);
      ref_msg m;
      reason_e reason;
      bit uses_instrument;
      int slot;
      m = new();
      m.from_image(bits);
      m.port = port;
      m.arrival = time_ns;
      m.arrival_last = time_ns;

      // rate window
      if (time_ns >= rate_start[port] + rate_window[port]) begin
        rate_start[port] = time_ns;
        for (int i = 0; i < num_participants; i++) rate_count[port*num_participants+i] = 0;
      end

      reason = field_check(m, bits);
      uses_instrument = m.msg_type != MSG_MASS_CANCEL || m.scope == SCOPE_PART_INSTR;
      if (reason == RSN_NONE && m.participant >= num_participants) reason = RSN_PARTICIPANT;
      if (reason == RSN_NONE && uses_instrument && m.instrument >= num_instruments) reason = RSN_INSTRUMENT;
      if (reason == RSN_NONE && (m.msg_type == MSG_NEW || m.msg_type == MSG_REPLACE) && m.qty == 0)
        reason = RSN_QUANTITY;
      if (reason == RSN_NONE && home_copy[m.participant] != port) reason = RSN_HOME_GATEWAY;
      if (reason == RSN_NONE && m.timestamp < last_ts[port]) reason = RSN_TS_REGRESSION;
      if (reason == RSN_NONE && m.timestamp < stamp_high[port])
        ref_log::error($sformatf("ingress port %0d: stamp %0d lies among the stamps %0d to %0d that the marker ahead of it may have, so its TS_REGRESSION check is undecided",
                                 port, m.timestamp, last_ts[port], stamp_high[port]));
      if (reason == RSN_NONE && m.timestamp > time_ns + TS_AHEAD_MAX_NS) reason = RSN_TS_AHEAD;
      if (reason == RSN_NONE && rate_window[port] != 0 && rate_limit[port] != 0 &&
          rate_count[port*num_participants+m.participant] >= rate_limit[port])
        reason = RSN_RATE;

      if (reason != RSN_NONE) begin
        m.kind = KIND_REJECT;
        m.reason = reason;
        rejected[port].push_back(m);
        return;
      end
      last_ts[port] = m.timestamp;
      stamp_high[port] = m.timestamp;
      last_marker[port] = null;
      rate_count[port*num_participants+m.participant]++;
      m.kind = KIND_GATEWAY;
      m.arrival_cycle = now_cycle;
      enter_window(m, ENTRY_CYCLES);
      held[port].push_back(m);
    endfunction

    function void admin_write(logic [7:0] op, logic [31:0] arg0, logic [31:0] arg1, logic [31:0] arg2,
                              logic [31:0] arg3, logic [31:0] arg4, logic [31:0] arg5);
      ref_msg m;
      m = new();
      m.kind = KIND_ADMIN;
      m.admin_op = op;
      m.instrument = arg0[15:0];
      m.participant = arg0[31:16];
      m.price = {arg2, arg1};
      m.qty = arg3;
      m.handle = arg4;
      m.scope = arg5[7:0];
      admin.push_back(m);
      if (op == ADMIN_PART_CONFIG && arg0[31:16] < num_participants)
        home_copy[arg0[31:16]] = int'(arg5[7:4]);
    endfunction

    function int pending_inputs();
      int n;
      n = admin.size();
      for (int p = 0; p < MAX_GATEWAYS; p++) n += held[p].size() + rejected[p].size();
      return n;
    endfunction

    // ---------------------------------------------------------------- journal

    function int rank_of(longint unsigned ts, int port);
      int slot;
      slot = int'((ts / ROTATE_NS) % longint'(num_gateways));
      return (port - slot + num_gateways) % num_gateways;
    endfunction

    function jnl_record_t expected_record(ref_msg m, longint unsigned seq);
      jnl_record_t e;
      e = '0;
      e.kind = m.kind;
      e.msg_type = m.msg_type[3:0];
      e.side = m.side[0];
      e.ord_type_lo = m.ord_type[0];
      e.ord_type_hi = m.ord_type[1];
      e.tif = m.tif[1:0];
      e.port = 4'(m.port);
      e.reason = m.kind == KIND_REJECT ? m.reason : 8'd0;
      e.participant = m.participant;
      e.instrument = m.instrument;
      e.seq = seq;
      e.timestamp = m.timestamp;
      e.price = m.price;
      e.clord_id = m.clord_id;
      e.qty = m.qty;
      e.handle = m.handle;
      e.stp_group = m.stp_group;
      e.scope = m.scope;
      e.admin_op = m.admin_op;
      return e;
    endfunction

    // a gateway new or replace with a nonzero D or of a stop type, pre-trade rejects included, has the third beat
    function bit journals_extended(ref_msg m);
      return m.kind == KIND_GATEWAY && m.msg_type inside {MSG_NEW, MSG_REPLACE} &&
          (m.display != 0 || m.ord_type inside {ORD_STOP, ORD_STOP_LIMIT});
    endfunction

    function jnl_beat_t display_beat(ref_msg m);
      jnl_extra_t third;
      third = '0;
      if (journals_extended(m)) begin
        third.display_qty = m.display;
        third.trigger = m.trigger;
      end
      return jnl_beat_t'(third);
    endfunction

    // journal record as the engine would write it, for the model's own tests
    function jnl_bits_t build_record(ref_msg m, longint unsigned seq, bit late, bit handle_valid,
                                     logic [31:0] handle, longint release_delta, longint unsigned cycle);
      jnl_record_t e;
      jnl_bits_t bits;
      e = expected_record(m, seq);
      e.late = late;
      e.handle_valid = handle_valid;
      if (handle_valid) e.handle = handle;
      e.release_delta = 32'(release_delta);
      e.core_cycle = 48'(cycle);
      bits = jnl_bits_t'(e);
      bits[JNL_EXTENDED_BIT] = journals_extended(m);
      return journal_seal(bits, display_beat(m));
    endfunction

    function void compare_record(jnl_record_t r, jnl_record_t e, ref_msg m);
      string where;
      where = $sformatf("journal seq %0d (%s)", r.seq, m.describe());
      if (r.kind != e.kind) ref_log::error($sformatf("%s: kind %0d, expected %0d", where, r.kind, e.kind));
      if (r.msg_type != e.msg_type) ref_log::error($sformatf("%s: msg_type %0d, expected %0d", where, r.msg_type, e.msg_type));
      if (r.side != e.side || {r.ord_type_hi, r.ord_type_lo} != {e.ord_type_hi, e.ord_type_lo} || r.tif != e.tif)
        ref_log::error($sformatf("%s: side/ord_type/tif %0d/%0d/%0d, expected %0d/%0d/%0d", where,
                                 r.side, {r.ord_type_hi, r.ord_type_lo}, r.tif, e.side, {e.ord_type_hi, e.ord_type_lo},
                                 e.tif));
      if (r.port != e.port) ref_log::error($sformatf("%s: port %0d, expected %0d", where, r.port, e.port));
      if (r.reason != e.reason) ref_log::error($sformatf("%s: reason %0d, expected %0d", where, r.reason, e.reason));
      if (r.participant != e.participant || r.instrument != e.instrument)
        ref_log::error($sformatf("%s: participant/instrument %0d/%0d, expected %0d/%0d", where,
                                 r.participant, r.instrument, e.participant, e.instrument));
      if (r.timestamp < e.timestamp || r.timestamp > e.timestamp + m.ts_slack)
        ref_log::error($sformatf("%s: timestamp %0d, expected %0d", where, r.timestamp, e.timestamp));
      if (r.price != e.price) ref_log::error($sformatf("%s: price %0d, expected %0d", where, r.price, e.price));
      if (r.clord_id != e.clord_id) ref_log::error($sformatf("%s: clord_id %0h, expected %0h", where, r.clord_id, e.clord_id));
      if (r.qty != e.qty) ref_log::error($sformatf("%s: qty %0d, expected %0d", where, r.qty, e.qty));
      if (r.stp_group != e.stp_group || r.scope != e.scope || r.admin_op != e.admin_op)
        ref_log::error($sformatf("%s: stp/scope/op %0d/%0d/%0d, expected %0d/%0d/%0d", where,
                                 r.stp_group, r.scope, r.admin_op, e.stp_group, e.scope, e.admin_op));
    endfunction

    function ref_msg pop_expected(jnl_record_t r);
      int port;
      port = int'(r.port);
      case (r.kind)
        KIND_GATEWAY, KIND_DISCONNECT: begin
          if (held[port].size() == 0) return accepted_regression(r);
          return held[port].pop_front();
        end
        KIND_REJECT: begin
          if (rejected[port].size() == 0) return null;
          return rejected[port].pop_front();
        end
        KIND_ADMIN: begin
          if (admin.size() == 0) return null;
          return admin.pop_front();
        end
        default: return null;
      endcase
    endfunction

    // A gateway record where the model expected a TS_REGRESSION reject of the same message: flagged, then
    // taken as accepted so that its order and the book still follow the engine.
    function ref_msg accepted_regression(jnl_record_t r);
      ref_msg m;
      int port;
      port = int'(r.port);
      if (r.kind != KIND_GATEWAY || rejected[port].size() == 0) return null;
      m = rejected[port][0];
      if (m.reason != RSN_TS_REGRESSION || m.clord_id != r.clord_id) return null;
      void'(rejected[port].pop_front());
      ref_log::error($sformatf("journal seq %0d: port %0d message stamped %0d accepted, expected a TS_REGRESSION reject below the last accepted stamp",
                               r.seq, port, r.timestamp));
      m.kind = KIND_GATEWAY;
      m.reason = RSN_NONE;
      m.forced_accept = 1;
      return m;
    endfunction

    // of two late heads, the port that goes first: round-robin from the port after the last late one taken
    function int late_first(int port_a, int port_b);
      int start;
      start = (last_late_port + 1) % num_gateways;
      return (port_a - start + num_gateways) % num_gateways <= (port_b - start + num_gateways) % num_gateways ?
          port_a : port_b;
    endfunction

    function bit late_rule(longint unsigned arrival, longint unsigned ts, longint unsigned w);
      return arrival + SEQ_D_NS > ts + w;
    endfunction

    function void sequencing_checks(jnl_record_t r, ref_msg m);
      longint unsigned ts;
      longint unsigned delta;
      longint unsigned arrival_first;
      longint unsigned arrival_last;
      int rank;
      string where;
      where = $sformatf("journal seq %0d (%s)", r.seq, m.describe());
      ts = r.timestamp;

      // a marker stamped above its last accepted stamp carries its own arrival time, and one stamped with that
      // stamp arrived no later than it
      arrival_first = m.arrival;
      arrival_last = m.arrival_last;
      if (m.kind == KIND_DISCONNECT && arrival_last > ts) arrival_last = ts;
      if (m.kind == KIND_DISCONNECT && ts > m.ts_floor) begin
        arrival_first = ts;
        arrival_last = ts;
      end
      // late with the smallest window it can have had, not late with the largest
      if (!m.forced_accept) begin
        if (r.late ? !late_rule(arrival_last, ts, m.w_low) : late_rule(arrival_first, ts, m.w_high))
          ref_log::error($sformatf("%s: late %0d, expected %0d (arrival %0d, W_L %0d to %0d)", where, r.late,
                                   !r.late, r.late ? arrival_last : arrival_first, m.w_low, m.w_high));
      end
      if (r.late) return;

      // released with its stamp at most the release horizon
      delta = longint'($signed(r.release_delta));
      if ($signed(r.release_delta) < 0)
        ref_log::error($sformatf("%s: release_delta %0d", where, $signed(r.release_delta)));
      else if (delta != JNL_DELTA_MAX && !timed && delta < m.w_low)
        ref_log::error($sformatf("%s: release_delta %0d below W %0d", where, $signed(r.release_delta), m.w_low));
      else if (delta != JNL_DELTA_MAX && timed && ts > horizon_at(ts + delta))
        ref_log::error($sformatf("%s: released at %0d, stamp above the release horizon %0d", where, ts + delta,
                                 horizon_at(ts + delta)));

      // every message that is not late leaves in (timestamp, rank) order, disconnect markers included
      rank = rank_of(ts, m.port);
      if (have_key && (ts < last_key_ts || (ts == last_key_ts && rank < last_key_rank)))
        ref_log::error($sformatf("%s: key (%0d, %0d) released after key (%0d, %0d)", where, ts, rank,
                                 last_key_ts, last_key_rank));
      have_key = 1;
      last_key_ts = ts;
      last_key_rank = rank;
    endfunction

    function void journal(jnl_bits_t bits, jnl_beat_t third = '0);
      jnl_record_t r;
      jnl_record_t e;
      ref_msg m;
      logic [63:0] crc;
      bit is_new;
      int index;

      r = jnl_record_t'(bits);
      journaled++;
      crc = crc64_xz_journal(bits, third);
      if (r.check != crc[15:0])
        ref_log::error($sformatf("journal seq %0d: check %04h, expected %04h", r.seq, r.check, crc[15:0]));
      if (r.seq != next_seq) ref_log::error($sformatf("journal seq %0d, expected %0d", r.seq, next_seq));
      next_seq = r.seq + 1;
      if (longint'(r.core_cycle) < last_core_cycle)
        ref_log::error($sformatf("journal seq %0d: core cycle %0d below %0d", r.seq, r.core_cycle, last_core_cycle));
      last_core_cycle = r.core_cycle;

      if (log_ports) begin
        logged_port.push_back(int'(r.port));
        logged_late.push_back(r.late);
      end
      if (r.late && (r.kind == KIND_GATEWAY || r.kind == KIND_DISCONNECT)) last_late_port = int'(r.port);
      m = pop_expected(r);
      if (m == null) begin
        ref_log::error($sformatf("journal seq %0d: kind %0d port %0d, nothing of that kind is pending", r.seq,
                                 r.kind, r.port));
        return;
      end
      e = expected_record(m, r.seq);
      compare_record(r, e, m);
      if (bits[23:20] != 0) ref_log::error($sformatf("journal seq %0d: reserved bits set", r.seq));
      if (bits[JNL_EXTENDED_BIT] != journals_extended(m) || third != display_beat(m))
        ref_log::error($sformatf("journal seq %0d: extended bit %0d, D %0d and trigger %0d, expected %0d, %0d and %0d",
                                 r.seq, bits[JNL_EXTENDED_BIT], third[QTY_W-1:0], $signed(third[QTY_W+:PRICE_W]),
                                 journals_extended(m), m.display, $signed(m.trigger)));
      if (m.kind == KIND_DISCONNECT) begin
        ref_log::note($sformatf("marker of port %0d stamped %0d, link seen low at %0d, last accepted stamp %0d",
                                m.port, r.timestamp, m.arrival, m.ts_floor));
        m.timestamp = r.timestamp;
        if (last_marker[m.port] == m) begin
          last_ts[m.port] = r.timestamp;
          stamp_high[m.port] = r.timestamp;
        end
      end

      if (m.kind == KIND_GATEWAY || m.kind == KIND_DISCONNECT) sequencing_checks(r, m);
      else if (r.late) ref_log::error($sformatf("journal seq %0d: immediate message flagged late", r.seq));

      // handles
      is_new = m.kind == KIND_GATEWAY && m.msg_type == MSG_NEW;
      if (!is_new) begin
        if (r.handle_valid) ref_log::error($sformatf("journal seq %0d: handle_valid on a message that allocates none", r.seq));
        if (r.handle != m.handle) ref_log::error($sformatf("journal seq %0d: handle %0h, expected the message's %0h", r.seq, r.handle, m.handle));
      end else if (r.handle_valid) begin
        index = int'(r.handle & ((32'd1 << order_w) - 1));
        if (r.handle != make_handle(order_w, r.handle, r.seq[31:0]))
          ref_log::error($sformatf("journal seq %0d: handle %0h does not carry the sequence number", r.seq, r.handle));
        if (orders.exists(index) && !walks.displace(orders[index], r.seq))
          ref_log::error($sformatf("journal seq %0d: handle index %0d handed out while live", r.seq, index));
      end else if (orders.size() < num_orders - STORE_SLACK) begin
        ref_log::error($sformatf("journal seq %0d: no handle with %0d of %0d orders live", r.seq, orders.size(), num_orders));
      end

      counter[0]++;
      if (r.late) counter[3]++;
      if (walks.route(m, r)) execute(m, r);
    endfunction

    // A record that the handle allocator took in replay runs as it did when journaled, and live sequencing
    // continues with the number after the last such record.
    function void replay_taken(jnl_bits_t bits, jnl_beat_t third = '0);
      jnl_record_t r;
      jnl_extra_t extra;
      ref_msg m;
      r = jnl_record_t'(bits);
      extra = jnl_extra_t'(third);
      if (r.seq != next_seq) ref_log::error($sformatf("replayed seq %0d, expected %0d", r.seq, next_seq));
      next_seq = r.seq + 1;
      last_core_cycle = r.core_cycle;
      m = new();
      m.kind = kind_e'(r.kind);
      m.reason = reason_e'(r.reason);
      m.port = int'(r.port);
      m.msg_type = 8'(r.msg_type);
      m.side = 8'(r.side);
      m.ord_type = 8'({r.ord_type_hi, r.ord_type_lo});
      m.tif = 8'(r.tif);
      m.scope = r.scope;
      m.admin_op = r.admin_op;
      m.participant = r.participant;
      m.instrument = r.instrument;
      m.stp_group = r.stp_group;
      m.clord_id = r.clord_id;
      m.price = r.price;
      m.qty = r.qty;
      m.handle = r.handle;
      m.timestamp = r.timestamp;
      if (bits[JNL_EXTENDED_BIT]) begin
        m.display = extra.display_qty;
        m.trigger = extra.trigger;
      end
      if (walks.route(m, r)) execute(m, r);
    endfunction

    // ---------------------------------------------------------------- outputs

    // A PART_CONFIG takes effect at its place in sequence, and the model runs it when its record is journaled.
    // A message held behind a walk runs later, so it looks up the settings as they were at its own place.
    function ref_part part_at(int participant, longint unsigned seq);
      if (!part_history.exists(participant)) return part[participant];
      for (int k = part_history[participant].size() - 1; k >= 0; k--)
        if (part_history[participant][k].seq < seq) return part_history[participant][k];
      return part_history[participant][0];
    endfunction

    function void remember_part(int participant, longint unsigned seq);
      ref_part_change change;
      change = new();
      change.seq = seq;
      change.enable = part[participant].enable;
      change.mode = part[participant].mode;
      change.home = part[participant].home;
      part_history[participant].push_back(change);
    endfunction

    function int home_of(int participant);
      if (participant < num_participants) return part_at(participant, cause_seq).home;
      return 0;
    endfunction

    function void report(int port, int stream, rpt_type_e rpt_type, reason_e reason, int side, bit aggressor,
                         bit kept, bit done, logic [15:0] participant, logic [15:0] instrument,
                         logic [63:0] clord_id, logic [31:0] handle, longint price, longint unsigned qty,
                         longint unsigned leaves, int home_part = -1);
      ref_report x;
      x = new();
      x.port = port;
      x.home_part = home_part;
      x.alt_ports = '0;
      x.stream = stream;
      x.unordered = cause_unordered || stream == CLASS_MASS;
      x.lossy = cause_lossy;
      x.walk = cause_walk || walks.open_walks.exists(cause_seq);
      x.cause = cause_seq;
      x.image = '0;
      x.image.rpt_type = rpt_type;
      x.image.reason = reason;
      x.image.side = 8'(side);
      x.image.late = cause_late;
      x.image.aggressor = aggressor;
      x.image.priority_kept = kept;
      x.image.done = done;
      x.image.participant = participant;
      x.image.instrument = instrument;
      x.image.seq = cause_seq;
      x.image.clord_id = clord_id;
      x.image.handle = handle;
      x.image.event_index = cause_events;
      x.image.price = price;
      x.image.qty = 32'(qty);
      x.image.leaves = 32'(leaves);
      // a home set by a PART_CONFIG sequenced after the cause and already run may take the report
      if (home_part >= 0 && part_history.exists(home_part))
        foreach (part_history[home_part][k])
          if (part_history[home_part][k].seq > cause_seq && part_history[home_part][k].home != port)
            x.alt_ports[part_history[home_part][k].home] = 1'b1;
      cause_events++;
      out_reports.push_back(x);
    endfunction

    function void order_report(ref_order o, rpt_type_e rpt_type, reason_e reason, bit aggressor, bit kept,
                               bit done, longint price, longint unsigned qty, longint unsigned leaves);
      if (o.iceberg() && rpt_type inside {RPT_ACK, RPT_REPLACED}) display_at[{o.handle, cause_seq}] = o.display;
      if (o.stop_type != 0 && rpt_type inside {RPT_ACK, RPT_REPLACED}) stop_at[{o.handle, cause_seq}] = o.stop_type;
      report(home_of(o.participant), o.instrument, rpt_type, reason, o.side, aggressor, kept, done,
             16'(o.participant), 16'(o.instrument), o.clord_id, o.handle, price, qty, leaves, int'(o.participant));
    endfunction

    // One record. Words c to f go out only in the third beat of the types that have one, and every word a
    // record's type leaves empty stays zero.
    function void md(int instrument, md_type_e md_type, int side, longint price, longint unsigned a = 0,
                     longint unsigned b = 0, longint unsigned c = 0, longint unsigned d = 0,
                     longint unsigned e = 0, longint unsigned f = 0);
      ref_md x;
      ref_instr in;
      longint unsigned words[6];
      in = instr[instrument];
      in.md_seq++;
      x = new();
      x.beats = record_beats(md_type);
      x.unordered = cause_unordered;
      x.walk = cause_walk;
      words = '{a, b, c, d, e, f};
      foreach (words[k])
        if (words[k] > 64'hFFFF_FFFF)
          ref_log::error($sformatf("model: md type %0d word %0d is %0d, past 32 bits", md_type, k, words[k]));
      x.image = '0;
      x.image.md_type = md_type;
      x.image.side = 8'(side);
      x.image.instrument = 16'(instrument);
      x.image.md_seq = 32'(in.md_seq);
      x.image.seq = cause_seq;
      x.image.price = price;
      x.image.word_a = 32'(a);
      x.image.word_b = 32'(b);
      if (x.beats == 3) begin
        x.image.word_c = 32'(c);
        x.image.word_d = 32'(d);
        x.image.word_e = 32'(e);
        x.image.word_f = 32'(f);
      end
      out_md.push_back(x);
    endfunction

    // A level change or snapshot level past 32 bits takes its wide form, with the high word in word c. A level
    // add carries one order's quantity and a delete nothing.
    function void level_md(int instrument, md_type_e md_type, int side, longint price, longint unsigned qty,
                           longint unsigned count);
      case (md_type)
        MD_LEVEL_DELETE: md(instrument, md_type, side, price);
        MD_LEVEL_ADD: md(instrument, md_type, side, price, qty, count);
        default: begin
          if (qty > 64'hFFFF_FFFF)
            md_type = md_type == MD_SNAPSHOT_LEVEL ? MD_SNAPSHOT_LEVEL_WIDE : MD_LEVEL_CHANGE_WIDE;
          md(instrument, md_type, side, price, qty[31:0], count, qty[63:32]);
        end
      endcase
    endfunction

    // the level after the aggressor in words c, d and e
    function void trade_md(int instrument, int side, longint price, longint unsigned traded,
                           longint unsigned orders, longint unsigned after, longint unsigned count_after);
      md(instrument, MD_TRADE, side, price, traded, orders, after[31:0], count_after, after[63:32]);
    endfunction

    function void level_record(int instrument, ref_level level);
      level_md(instrument, level.orders.size() == 0 ? MD_LEVEL_DELETE : MD_LEVEL_CHANGE, level.side, level.price,
               level.shown, level.orders.size());
    endfunction

    // an order's quantities enter or leave its level's aggregates; a change of a resting order is a leave,
    // the change, then a join
    function void level_join(ref_level level, ref_order o);
      level.qty += o.remaining;
      level.shown += o.visible();
    endfunction

    function void level_leave(ref_level level, ref_order o);
      level.qty -= o.remaining;
      level.shown -= o.visible();
    endfunction

    // ---------------------------------------------------------------- levels

    // level key {book, instrument, side, circular index}, the book bit set for the stop book
    function int bucket_of(int ram, int instrument, int side, int cidx, int book = 0);
      logic [63:0] key;
      logic [63:0] product;
      key = (64'(book & 1) << 30) | (64'(instrument & 16'hFFFF) << 14) | (64'(side) << 13) | 64'(cidx & 13'h1FFF);
      product = key * (ram == 0 ? 64'h9E37_79B1 : 64'h85EB_CA6B);
      return int'(product[31:0] >> (32 - bucket_bits));
    endfunction

    function int position_of(ref_instr in, longint price);
      return int'((price - in.ladder_base) / longint'(in.tick));
    endfunction

    function ref_level find_level(ref_instr in, int side, longint price);
      if (side == SIDE_BUY) return in.bids.exists(book_key(price)) ? in.bids[book_key(price)] : null;
      return in.asks.exists(book_key(price)) ? in.asks[book_key(price)] : null;
    endfunction

    function ref_level find_stop_level(ref_instr in, int side, longint trigger);
      if (side == SIDE_BUY) return in.buy_stops.exists(book_key(trigger)) ? in.buy_stops[book_key(trigger)] : null;
      return in.sell_stops.exists(book_key(trigger)) ? in.sell_stops[book_key(trigger)] : null;
    endfunction

    function ref_level find_any_level(ref_instr in, int side, longint price, int book);
      return book != 0 ? find_stop_level(in, side, price) : find_level(in, side, price);
    endfunction

    // a level that does not exist yet needs a way in one of its two buckets
    function bit level_room(int instrument, int side, longint price, int book = 0);
      ref_instr in;
      int cidx;
      int b0, b1;
      in = instr[instrument];
      if (find_any_level(in, side, price, book) != null) return 1;
      cidx = (in.base_index + position_of(in, price)) % ladder_ticks;
      b0 = bucket_of(0, instrument, side, cidx, book);
      b1 = bucket_of(1, instrument, side, cidx, book);
      return bucket_used[0][b0] < 4 || bucket_used[1][b1] < 4;
    endfunction

    function ref_level make_level(int instrument, int side, longint price, int book = 0);
      ref_instr in;
      ref_level level;
      int b0, b1;
      in = instr[instrument];
      level = new();
      level.price = price;
      level.side = side;
      level.book = book;
      level.qty = 0;
      level.shown = 0;
      level.cidx = (in.base_index + position_of(in, price)) % ladder_ticks;
      b0 = bucket_of(0, instrument, side, level.cidx, book);
      b1 = bucket_of(1, instrument, side, level.cidx, book);
      if (bucket_used[0][b0] >= 4 && bucket_used[1][b1] >= 4) return null;
      if (bucket_used[0][b0] <= bucket_used[1][b1]) begin
        level.ram = 0;
        level.bucket = b0;
      end else begin
        level.ram = 1;
        level.bucket = b1;
      end
      bucket_used[level.ram][level.bucket]++;
      if (book != 0 && side == SIDE_BUY) in.buy_stops[book_key(price)] = level;
      else if (book != 0) in.sell_stops[book_key(price)] = level;
      else if (side == SIDE_BUY) in.bids[book_key(price)] = level;
      else in.asks[book_key(price)] = level;
      return level;
    endfunction

    function void drop_level(int instrument, ref_level level);
      ref_instr in;
      in = instr[instrument];
      bucket_used[level.ram][level.bucket]--;
      if (level.book != 0 && level.side == SIDE_BUY) in.buy_stops.delete(book_key(level.price));
      else if (level.book != 0) in.sell_stops.delete(book_key(level.price));
      else if (level.side == SIDE_BUY) in.bids.delete(book_key(level.price));
      else in.asks.delete(book_key(level.price));
    endfunction

    function void end_order(ref_order o);
      if (orders.exists(o.index) && orders[o.index] == o) orders.delete(o.index);
      else void'(walks.end_displaced(o));
    endfunction

    // take an order out of its level, with one level record; a stop leaves the stop book without one
    function void unlink(ref_order o, bit record);
      ref_instr in;
      ref_level level;
      if (o.in_stop) begin
        stop_unlink(o);
        return;
      end
      in = instr[o.instrument];
      level = find_level(in, o.side, o.price);
      if (level == null) begin
        ref_log::error($sformatf("model: order %0h has no level", o.handle));
        return;
      end
      foreach (level.orders[i])
        if (level.orders[i] == o) begin
          level.orders.delete(i);
          break;
        end
      level_leave(level, o);
      if (record) level_record(o.instrument, level);
      if (level.orders.size() == 0) drop_level(o.instrument, level);
    endfunction

    // rest at the tail of the level; 0 when no level record could be had
    function bit rest(ref_order o);
      ref_instr in;
      ref_level level;
      bit added;
      bit top;
      in = instr[o.instrument];
      level = find_level(in, o.side, o.price);
      added = level == null;
      top = added && ref_prorata::top_on_create(in, o.side, o.price);
      if (added) level = make_level(o.instrument, o.side, o.price);
      if (level == null) return 0;
      if (top) begin
        level.has_top = 1;
        level.top_priority = o.time_priority;
      end
      if (o.iceberg()) o.show();
      level.orders.push_back(o);
      level_join(level, o);
      level_md(o.instrument, added ? MD_LEVEL_ADD : MD_LEVEL_CHANGE, o.side, level.price, level.shown,
               level.orders.size());
      return 1;
    endfunction

    // ---------------------------------------------------------------- stop book

    function void stop_unlink(ref_order o);
      ref_level level;
      level = find_stop_level(instr[o.instrument], o.side, o.trigger);
      o.in_stop = 0;
      if (level == null) begin
        ref_log::error($sformatf("model: stop %0h has no stop level", o.handle));
        return;
      end
      foreach (level.orders[i])
        if (level.orders[i] == o) begin
          level.orders.delete(i);
          break;
        end
      level.qty -= o.remaining;
      if (level.orders.size() == 0) drop_level(o.instrument, level);
    endfunction

    // tail of the level of its trigger; 0 when no level record could be had
    function bit rest_stop(ref_order o);
      ref_level level;
      level = find_stop_level(instr[o.instrument], o.side, o.trigger);
      if (level == null) level = make_level(o.instrument, o.side, o.trigger, 1);
      if (level == null) return 0;
      level.orders.push_back(o);
      level.qty += o.remaining;
      o.in_stop = 1;
      return 1;
    endfunction

    // a buy stop is reached at or below the last price, a sell stop at or above it
    function bit stop_reached(ref_instr in, int side, longint trigger);
      return side == SIDE_BUY ? trigger <= in.last_price : trigger >= in.last_price;
    endfunction

    // the next stop to release: buy stops first, the lowest buy or highest sell trigger, then time
    function ref_order next_triggered(ref_instr in);
      book_key_t key;
      if (in.phase != PHASE_CONTINUOUS) return null;
      if (in.buy_stops.first(key) != 0 && stop_reached(in, SIDE_BUY, book_price(key)))
        return in.buy_stops[key].orders[0];
      if (in.sell_stops.last(key) != 0 && stop_reached(in, SIDE_SELL, book_price(key)))
        return in.sell_stops[key].orders[0];
      return null;
    endfunction

    // the cascade runs to its end in the context of the message that started it
    function void trigger_check(int instrument);
      ref_instr in;
      ref_order o;
      longint unsigned released;
      in = instr[instrument];
      released = 0;
      for (o = next_triggered(in); o != null; o = next_triggered(in)) begin
        release_stop(o);
        released++;
      end
      if (released > longest_cascade) longest_cascade = released;
    endfunction

    function bit on_ladder(ref_instr in, longint price);
      logic signed [127:0] offset;
      offset = 128'(price) - 128'(in.ladder_base);
      return offset >= 0 && offset < 128'(in.tick) * 128'(ladder_ticks);
    endfunction

    // A triggered stop runs as a market IOC order and a stop limit as a day limit order, with no ack. A stop
    // limit whose limit left the ladder in a reference move is cancelled at once.
    function void release_stop(ref_order o);
      int stop_type;
      stop_unlink(o);
      stops_triggered++;
      cause_turn++;
      order_report(o, RPT_TRIGGERED, RSN_NONE, 0, 0, 0, o.trigger, o.total, o.remaining);
      stop_type = o.stop_type;
      o.stop_type = 0;
      o.ord_type = stop_type == ORD_STOP ? ORD_MARKET : ORD_LIMIT;
      o.tif = stop_type == ORD_STOP ? TIF_IOC : TIF_DAY;
      o.time_priority = now_priority();
      if (stop_type == ORD_STOP_LIMIT && !on_ladder(instr[o.instrument], o.price)) begin
        stop_purges++;
        cancel_resting(o, RSN_PURGE);
        return;
      end
      void'(aggress(null, o, ENTRY_TRIGGERED));
    endfunction

    // stops of one side in release order, or in expiry order (sell from the lowest trigger, buy from the
    // highest) when `expiry`
    function void stop_side(ref_instr in, int side, bit expiry, ref ref_order found[$]);
      book_key_t key;
      bit ascending;
      bit more;
      ascending = expiry ? side == SIDE_SELL : side == SIDE_BUY;
      if (side == SIDE_BUY) more = ascending ? in.buy_stops.first(key) != 0 : in.buy_stops.last(key) != 0;
      else more = ascending ? in.sell_stops.first(key) != 0 : in.sell_stops.last(key) != 0;
      while (more) begin
        ref_level level;
        level = side == SIDE_BUY ? in.buy_stops[key] : in.sell_stops[key];
        foreach (level.orders[k]) found.push_back(level.orders[k]);
        if (side == SIDE_BUY) more = ascending ? in.buy_stops.next(key) != 0 : in.buy_stops.prev(key) != 0;
        else more = ascending ? in.sell_stops.next(key) != 0 : in.sell_stops.prev(key) != 0;
      end
    endfunction

    // sell stops, then buy stops, each walked as expiry walks it
    function void collect_stops(int instrument, ref ref_order found[$]);
      stop_side(instr[instrument], SIDE_SELL, 1, found);
      stop_side(instr[instrument], SIDE_BUY, 1, found);
    endfunction

    function void stop_book(int instrument, int side, ref ref_order found[$]);
      found.delete();
      stop_side(instr[instrument], side, 0, found);
    endfunction

    function int stop_count(int instrument);
      int n;
      n = 0;
      foreach (instr[instrument].buy_stops[key]) n += instr[instrument].buy_stops[key].orders.size();
      foreach (instr[instrument].sell_stops[key]) n += instr[instrument].sell_stops[key].orders.size();
      return n;
    endfunction

    function longint last_price(int instrument);
      return instr[instrument].last_price;
    endfunction

    function bit best_price(ref_instr in, int side, output longint price);
      book_key_t key;
      bit found;
      if (side == SIDE_BUY) found = in.bids.last(key) != 0;
      else found = in.asks.first(key) != 0;
      price = book_price(key);
      return found;
    endfunction

    // ---------------------------------------------------------------- execution

    // Time priority of an order that rests or refreshes now. The stops of a cascade run under the sequence number
    // of the message that started it, so each aggressor of the cause takes a turn of its own.
    function longint unsigned now_priority();
      return (cause_seq << 16) | longint'(cause_turn);
    endfunction

    function void execute(ref_msg m, jnl_record_t r);
      cause_turn = 0;
      cause_seq = r.seq;
      cause_late = r.late;
      cause_events = 0;
      cause_unordered = 0;
      cause_lossy = 0;
      cause_walk = 0;
      case (m.kind)
        KIND_REJECT: begin
          counter[1]++;
          report(m.port, CLASS_TAKE, RPT_REJECT, m.reason, m.side[0], 0, 0, 4'(m.msg_type) == 4'(MSG_NEW),
                 m.participant, m.instrument, m.clord_id, m.handle, m.price, m.qty, 0);
        end
        KIND_DISCONNECT: disconnect(m.port);
        KIND_ADMIN: admin_command(m, r);
        default: gateway(m, r.handle_valid, r.handle);
      endcase
      if (walk_waiting && m.kind == KIND_GATEWAY && m.msg_type != MSG_MASS_CANCEL &&
          int'(m.instrument) == walk_late_instrument)
        finish_walk();
    endfunction

    // the walker reaches the deferred orders: one still live is cancelled, one already gone is skipped
    function void finish_walk();
      walk_waiting = 0;
      cause_seq = walk_seq;
      cause_late = walk_late;
      cause_events = 1;
      cause_unordered = 1;
      cause_lossy = 0;
      cause_walk = 1;
      foreach (walk_deferred[k])
        if (orders.exists(walk_deferred[k].index) && orders[walk_deferred[k].index] == walk_deferred[k]) begin
          unlink(walk_deferred[k], 1);
          end_order(walk_deferred[k]);
          walk_count++;
        end
      walk_deferred.delete();
      report(walk_home, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 1, walk_cause.participant,
             walk_cause.instrument, walk_cause.clord_id, 0, 0, walk_count, 0, int'(walk_cause.participant));
    endfunction

    function bit phase_allows(ref_msg m, int phase);
      case (m.msg_type)
        MSG_NEW:
        if (m.ord_type == ORD_LIMIT && m.tif != TIF_DAY) return phase == PHASE_CONTINUOUS;
        else return phase == PHASE_PRE_OPEN || phase == PHASE_CONTINUOUS || phase == PHASE_CLOSING;
        MSG_CANCEL: return phase != PHASE_CLOSED;
        MSG_REPLACE: return phase == PHASE_PRE_OPEN || phase == PHASE_CONTINUOUS || phase == PHASE_CLOSING;
        default: return 1;
      endcase
    endfunction

    function logic signed [127:0] ladder_offset(ref_instr in, logic [63:0] price);
      return 128'(signed'(price)) - 128'(in.ladder_base);
    endfunction

    function bit off_ladder(ref_instr in, logic [63:0] price);
      logic signed [127:0] offset;
      offset = ladder_offset(in, price);
      return offset < 0 || offset >= 128'(in.tick) * 128'(ladder_ticks);
    endfunction

    function bit off_tick(ref_instr in, logic [63:0] price);
      return ladder_offset(in, price) % 128'(in.tick) != 0;
    endfunction

    // LADDER and TICK take the limit price of a limit order or stop limit and the trigger of a stop type; BAND
    // takes the limit price alone
    function reason_e pretrade(ref_msg m, bit handle_valid);
      ref_instr in;
      ref_part pa;
      bit is_new;
      bit limit;
      bit stop;
      longint position;
      longint distance;
      in = instr[m.instrument];
      pa = part_at(m.participant, cause_seq);
      is_new = m.msg_type == MSG_NEW;
      limit = m.ord_type == ORD_LIMIT || m.ord_type == ORD_STOP_LIMIT;
      stop = m.ord_type == ORD_STOP || m.ord_type == ORD_STOP_LIMIT;
      if (is_new && !in.enable) return RSN_INSTR_DISABLED;
      if (is_new && !pa.enable) return RSN_PART_DISABLED;
      if (!phase_allows(m, in.phase)) return RSN_PHASE;
      if (m.msg_type == MSG_CANCEL) return RSN_NONE;
      if (in.max_qty != 0 && m.qty > in.max_qty) return RSN_MAX_QTY;
      if (longint'(m.qty) % longint'(in.lot) != 0 || longint'(m.display) % longint'(in.lot) != 0) return RSN_LOT;
      if ((limit && off_ladder(in, m.price)) || (stop && off_ladder(in, m.trigger))) return RSN_LADDER;
      if ((limit && off_tick(in, m.price)) || (stop && off_tick(in, m.trigger))) return RSN_TICK;
      if (limit) begin
        position = longint'(ladder_offset(in, m.price) / 128'(in.tick));
        distance = position - in.ref_pos;
        if (distance < 0) distance = -distance;
        if (in.band != 0 && distance > longint'(in.band)) return RSN_BAND;
      end
      if (is_new && !handle_valid) return RSN_STORE_FULL;
      return RSN_NONE;
    endfunction

    // whether pre-trade rejects a gateway message, judged with the tables as they stand
    function bit pretrade_rejects(ref_msg m, jnl_record_t r);
      longint unsigned seq;
      bit rejected;
      if (m.kind != KIND_GATEWAY || m.msg_type == MSG_MASS_CANCEL) return 0;
      seq = cause_seq;
      cause_seq = r.seq;
      rejected = pretrade(m, r.handle_valid) != RSN_NONE;
      cause_seq = seq;
      return rejected;
    endfunction

    function void gateway(ref_msg m, bit handle_valid, logic [31:0] handle);
      reason_e reason;
      if (m.msg_type == MSG_MASS_CANCEL) begin
        mass_cancel(m);
        return;
      end
      reason = pretrade(m, handle_valid);
      if (reason != RSN_NONE) begin
        counter[2]++;
        report(home_of(m.participant), CLASS_TAKE, RPT_REJECT, reason, m.side[0], 0, 0,
               m.msg_type == MSG_NEW, m.participant, m.instrument, m.clord_id,
               handle_valid ? handle : m.handle, m.price, m.qty, 0, int'(m.participant));
        return;
      end
      case (m.msg_type)
        MSG_NEW: new_order(m, handle);
        MSG_CANCEL: cancel(m);
        default: replace(m);
      endcase
    endfunction

    // core reject of a message, in the instrument's stream
    function void core_reject(ref_msg m, reason_e reason, logic [31:0] handle);
      report(home_of(m.participant), m.instrument, RPT_REJECT, reason, m.side[0], 0, 0,
             m.msg_type == MSG_NEW, m.participant, m.instrument, m.clord_id, handle, m.price, m.qty, 0,
             int'(m.participant));
    endfunction

    // core reject of a replace that names an order of another type; the reason is below the core's codes, so
    // the report is looked for on the take stream
    function void core_field_reject(ref_msg m);
      report(home_of(m.participant), CLASS_TAKE, RPT_REJECT, RSN_FIELD, m.side[0], 0, 0, 0, m.participant,
             m.instrument, m.clord_id, m.handle, m.price, m.qty, 0, int'(m.participant));
      out_reports[out_reports.size()-1].floating = 1;
    endfunction

    function void new_order(ref_msg m, logic [31:0] handle);
      ref_order o;
      ref_instr in;
      in = instr[m.instrument];
      o = new();
      o.index = int'(handle & ((32'd1 << order_w) - 1));
      o.handle = handle;
      o.participant = m.participant;
      o.instrument = m.instrument;
      o.side = m.side[0];
      o.ord_type = m.ord_type == ORD_MARKET ? ORD_MARKET : ORD_LIMIT;
      o.stop_type = m.ord_type >= ORD_STOP ? int'(m.ord_type) : 0;
      o.trigger = m.trigger;
      o.in_stop = 0;
      o.protect = in.protect;
      o.mode = part_at(m.participant, cause_seq).mode;
      o.tif = m.tif[1:0];
      o.price = m.price;
      o.total = m.qty;
      o.filled = 0;
      o.remaining = m.qty;
      o.display = m.display;
      o.clord_id = m.clord_id;
      o.stp_group = m.stp_group;
      o.time_priority = now_priority();
      o.entry_seq = cause_seq;
      if (o.stop_type != 0) begin
        new_stop(m, o);
        return;
      end
      if (in.phase == PHASE_CONTINUOUS) begin
        if (aggress(m, o, ENTRY_NEW)) trigger_check(o.instrument);
        return;
      end
      if (o.ord_type == ORD_MARKET) begin
        o.price = call_limit(in, o.side);
        o.ord_type = ORD_LIMIT;
        o.tif = TIF_DAY;
      end
      if (!level_room(o.instrument, o.side, o.price)) begin
        core_reject(m, RSN_LEVELS_FULL, handle);
        return;
      end
      walks.put(o);
      order_report(o, RPT_ACK, RSN_NONE, 0, 0, 0, o.price, o.total, o.remaining);
      void'(rest(o));
    endfunction

    // a stop whose trigger is already reached is refused in every phase, else it rests in the stop book
    function void new_stop(ref_msg m, ref_order o);
      if (stop_reached(instr[o.instrument], o.side, o.trigger)) begin
        stop_price_rejects++;
        core_reject(m, RSN_STOP_PRICE, o.handle);
        return;
      end
      if (!level_room(o.instrument, o.side, o.trigger, 1)) begin
        core_reject(m, RSN_LEVELS_FULL, o.handle);
        return;
      end
      walks.put(o);
      order_report(o, RPT_ACK, RSN_NONE, 0, 0, 0, o.price, o.total, o.remaining);
      void'(rest_stop(o));
    endfunction

    function bit crosses(ref_order o, longint limit, longint price);
      return o.side == SIDE_BUY ? price <= limit : price >= limit;
    endfunction

    // Totals of the crossing levels. With a self-trade group under cancel newest or cancel both, the level of
    // the first group order adds only the shown quantity of the orders ahead of it, because the icebergs among
    // them refresh behind it; under cancel oldest the group's orders are left out.
    function longint unsigned fok_quantity(ref_order o, longint limit);
      ref_instr in;
      book_key_t key;
      longint unsigned sum;
      int mode;
      bit found;
      in = instr[o.instrument];
      mode = part_at(o.participant, cause_seq).mode;
      sum = 0;
      if (o.side == SIDE_BUY) found = in.asks.first(key) != 0;
      else found = in.bids.last(key) != 0;
      while (found && crosses(o, limit, book_price(key))) begin
        ref_level level;
        longint unsigned total;
        longint unsigned ahead;
        level = o.side == SIDE_BUY ? in.asks[key] : in.bids[key];
        total = 0;
        ahead = 0;
        foreach (level.orders[i]) begin
          if (o.stp_group != 0 && level.orders[i].stp_group == o.stp_group) begin
            if (mode == STP_CANCEL_OLDEST) continue;
            if (total != ahead) fok_shown_counts++;
            return sum + ahead;
          end
          total += level.orders[i].remaining;
          ahead += level.orders[i].visible();
        end
        sum += total;
        if (o.side == SIDE_BUY) found = in.asks.next(key) != 0;
        else found = in.bids.prev(key) != 0;
      end
      return sum;
    endfunction

    // whether the walk would fill previous it rests or stops
    function bit would_fill(ref_order o, longint limit);
      ref_instr in;
      book_key_t key;
      int mode;
      bit found;
      in = instr[o.instrument];
      mode = part_at(o.participant, cause_seq).mode;
      if (o.side == SIDE_BUY) found = in.asks.first(key) != 0;
      else found = in.bids.last(key) != 0;
      while (found && crosses(o, limit, book_price(key))) begin
        ref_level level;
        level = o.side == SIDE_BUY ? in.asks[key] : in.bids[key];
        foreach (level.orders[i]) begin
          if (o.stp_group != 0 && level.orders[i].stp_group == o.stp_group) begin
            if (mode == STP_CANCEL_OLDEST) continue;
            return 0;
          end
          return 1;
        end
        if (o.side == SIDE_BUY) found = in.asks.next(key) != 0;
        else found = in.bids.prev(key) != 0;
      end
      return 0;
    endfunction

    function void cancel_resting(ref_order r, reason_e reason);
      order_report(r, RPT_UNSOLICITED, reason, 0, 0, 1, r.price, r.remaining, 0);
      r.remaining = 0;
      end_order(r);
    endfunction

    // One fill of the aggressor against a resting order. A fill of the hidden pass takes hidden quantity
    // first, and its order was counted among the orders filled in the shown pass.
    function void fill_resting(ref_order o, ref_order r, ref_level level, longint unsigned q, bit hidden,
                               inout longint unsigned traded, inout int filled_orders, inout int fills);
      level_leave(level, r);
      o.remaining -= q;
      o.filled += q;
      r.remaining -= q;
      r.filled += q;
      if (r.iceberg()) begin
        if (!hidden) r.shown -= q;
        if (r.shown > r.remaining) r.shown = r.remaining;
      end
      level_join(level, r);
      traded += q;
      if (!hidden) filled_orders++;
      fills++;
      counter[4]++;
      order_report(o, RPT_FILL, RSN_NONE, 1, 0, o.remaining == 0, level.price, q, o.remaining);
      order_report(r, RPT_FILL, RSN_NONE, 0, 0, r.remaining == 0, level.price, q, r.remaining);
    endfunction

    // An iceberg whose shown quantity ran out with hidden quantity left shows min(D, remaining) again, takes
    // the time of the refresh and goes to the tail of its level, where an order alone stays. A top order that
    // refreshes is no longer the top order.
    function void refresh(ref_level level, ref_order r);
      level_leave(level, r);
      r.show();
      r.time_priority = now_priority();
      level_join(level, r);
      if (level.orders.size() > 0 && level.orders[0] == r) level.has_top = 0;
      foreach (level.orders[i])
        if (level.orders[i] == r) begin
          level.orders.delete(i);
          break;
        end
      level.orders.push_back(r);
      refreshes++;
    endfunction

    // the shown pass: orders in time order, each up to its shown quantity, with refresh, and self-trade
    // prevention at each order of the aggressor's group; it ends at the level's tail at arrival
    function void shown_pass(ref_order o, ref_level level, int mode, inout longint unsigned traded,
                             inout int filled_orders, inout int cancelled, inout bit stopped, inout bit cancel_self,
                             inout int fills, output bit reached_tail);
      ref_order tail;
      reached_tail = 0;
      if (level.orders.size() == 0) return;
      tail = level.orders[level.orders.size()-1];
      while (!reached_tail && level.orders.size() > 0 && o.remaining > 0 && !stopped) begin
        ref_order r;
        longint unsigned q;
        r = level.orders[0];
        if (o.stp_group != 0 && r.stp_group == o.stp_group) begin
          if (mode == STP_CANCEL_NEWEST) begin
            stopped = 1;
            cancel_self = 1;
          end else begin
            void'(level.orders.pop_front());
            level_leave(level, r);
            cancel_resting(r, RSN_SELF_TRADE);
            cancelled++;
            reached_tail = r == tail;
            if (mode == STP_CANCEL_BOTH) begin
              stopped = 1;
              cancel_self = 1;
            end
          end
          continue;
        end
        reached_tail = r == tail;
        q = o.remaining < r.visible() ? o.remaining : r.visible();
        fill_resting(o, r, level, q, 0, traded, filled_orders, fills);
        if (r.remaining == 0) begin
          void'(level.orders.pop_front());
          end_order(r);
        end else if (r.visible() == 0) begin
          refresh(level, r);
        end
      end
    endfunction

    // the hidden pass: the level holds only icebergs refreshed by this aggressor, each filled once with
    // min(aggressor remaining, its remaining), in time order and with no move
    function void hidden_pass(ref_order o, ref_level level, inout longint unsigned traded, inout int filled_orders,
                              inout int fills);
      int k;
      k = 0;
      while (o.remaining > 0 && k < level.orders.size()) begin
        ref_order r;
        longint unsigned q;
        r = level.orders[k];
        if (!r.iceberg() || r.time_priority != now_priority())
          ref_log::error($sformatf("model: hidden pass of seq %0d meets order %0h, which did not refresh", cause_seq,
                                   r.handle));
        q = o.remaining < r.remaining ? o.remaining : r.remaining;
        fill_resting(o, r, level, q, 1, traded, filled_orders, fills);
        hidden_fills++;
        if (r.remaining == 0) begin
          level.orders.delete(k);
          end_order(r);
        end else begin
          k++;
        end
      end
    endfunction

    // one level in time order: the shown pass, then the hidden pass when the shown pass reached its end
    function void walk_time_order(ref_order o, ref_level level, int mode, inout longint unsigned traded,
                                  inout int filled_orders, inout int cancelled, inout bit stopped,
                                  inout bit cancel_self, inout int fills);
      bit reached_tail;
      shown_pass(o, level, mode, traded, filled_orders, cancelled, stopped, cancel_self, fills, reached_tail);
      if (reached_tail && !stopped) hidden_pass(o, level, traded, filled_orders, fills);
    endfunction

    // Continuous trading: walk the opposite side, then the remainder. Every fill sets the last price, and the
    // result is 1 when the walk filled. A triggered stop uses the protection and mode kept with it.
    function bit aggress(ref_msg m, ref_order o, int entry);
      ref_instr in;
      longint limit;
      longint best;
      longint top;
      longint unsigned protect;
      int opposite;
      int mode;
      bit stopped;
      bit filled;
      int fills;
      in = instr[o.instrument];
      opposite = o.side == SIDE_BUY ? SIDE_SELL : SIDE_BUY;
      mode = entry == ENTRY_TRIGGERED ? o.mode : part_at(o.participant, cause_seq).mode;
      protect = entry == ENTRY_TRIGGERED ? o.protect : in.protect;
      filled = 0;

      if (o.ord_type == ORD_MARKET) begin
        if (!best_price(in, opposite, best)) begin
          if (entry == ENTRY_TRIGGERED) cancel_resting(o, RSN_NO_LIQUIDITY);
          else core_reject(m, RSN_NO_LIQUIDITY, o.handle);
          return 0;
        end
        if (o.side == SIDE_BUY) begin
          top = in.ladder_base + longint'(ladder_ticks - 1) * longint'(in.tick);
          limit = best + longint'(protect) * longint'(in.tick);
          if (limit > top) limit = top;
        end else begin
          limit = best - longint'(protect) * longint'(in.tick);
          if (limit < in.ladder_base) limit = in.ladder_base;
        end
      end else begin
        limit = o.price;
      end

      if (o.tif == TIF_FOK && fok_quantity(o, limit) < o.remaining) begin
        core_reject(m, RSN_FOK_UNFILLABLE, o.handle);
        return 0;
      end

      if (entry == ENTRY_NEW && o.ord_type == ORD_LIMIT && o.tif == TIF_DAY && !would_fill(o, limit) &&
          !level_room(o.instrument, o.side, o.price)) begin
        core_reject(m, RSN_LEVELS_FULL, o.handle);
        return 0;
      end

      walks.put(o);
      if (entry == ENTRY_NEW) order_report(o, RPT_ACK, RSN_NONE, 0, 0, 0, o.price, o.total, o.remaining);

      stopped = 0;
      fills = 0;
      while (o.remaining > 0 && !stopped && best_price(in, opposite, best) && crosses(o, limit, best)) begin
        ref_level level;
        longint unsigned traded;
        int filled_orders;
        int cancelled;
        bit cancel_self;
        level = find_level(in, opposite, best);
        traded = 0;
        filled_orders = 0;
        cancelled = 0;
        cancel_self = 0;
        if (alloc_mode == ALLOC_PRO_RATA)
          ref_prorata::walk_level(this, o, level, mode, traded, filled_orders, cancelled, stopped, cancel_self, fills);
        else walk_time_order(o, level, mode, traded, filled_orders, cancelled, stopped, cancel_self, fills);
        if (traded > 0) begin
          trade_md(o.instrument, o.side, level.price, traded, filled_orders, level.shown, level.orders.size());
          in.last_price = level.price;
          filled = 1;
        end else if (cancelled > 0) begin
          level_record(o.instrument, level);
        end
        if (level.orders.size() == 0) drop_level(o.instrument, level);
        if (cancel_self) begin
          order_report(o, RPT_UNSOLICITED, RSN_SELF_TRADE, 0, 0, 1, o.price, o.remaining, 0);
          o.remaining = 0;
        end
      end

      if (o.remaining == 0) begin
        end_order(o);
        return filled;
      end
      if (o.ord_type == ORD_MARKET || o.tif != TIF_DAY) begin
        order_report(o, RPT_UNSOLICITED, o.ord_type == ORD_MARKET ? RSN_MARKET_REMAINDER : RSN_IOC_REMAINDER,
                     0, 0, 1, o.price, o.remaining, 0);
        end_order(o);
        return filled;
      end
      if (!rest(o)) begin
        order_report(o, RPT_UNSOLICITED, RSN_LEVELS_FULL, 0, 0, 1, o.price, o.remaining, 0);
        end_order(o);
      end
      return filled;
    endfunction

    function ref_order lookup(ref_msg m);
      int index;
      ref_order o;
      index = int'(m.handle & ((32'd1 << order_w) - 1));
      o = orders.exists(index) ? orders[index] : null;
      if (o == null || o.handle != m.handle) o = walks.find_displaced(m.handle);
      if (o == null) return null;
      if (o.handle != m.handle || o.participant != m.participant || o.instrument != m.instrument) return null;
      return o;
    endfunction

    function void cancel(ref_msg m);
      ref_order o;
      o = lookup(m);
      if (o == null) begin
        core_reject(m, RSN_UNKNOWN_HANDLE, m.handle);
        return;
      end
      order_report(o, RPT_CANCELED, RSN_NONE, 0, 0, 1, o.price, o.remaining, 0);
      unlink(o, 1);
      end_order(o);
    endfunction

    function void replace(ref_msg m);
      ref_order o;
      ref_instr in;
      ref_level level;
      longint unsigned q;
      o = lookup(m);
      if (o == null) begin
        core_reject(m, RSN_UNKNOWN_HANDLE, m.handle);
        return;
      end
      if (int'(m.ord_type) != o.book_type()) begin
        core_field_reject(m);
        return;
      end
      q = m.qty;
      // the order is known, so the reject carries its side
      if (q <= o.filled) begin
        report(home_of(m.participant), m.instrument, RPT_REJECT, RSN_REPLACE_FILLED, o.side, 0, 0, 0,
               m.participant, m.instrument, m.clord_id, m.handle, m.price, m.qty, o.remaining, int'(m.participant));
        return;
      end
      if (o.in_stop) begin
        replace_stop(m, o);
        return;
      end
      in = instr[o.instrument];
      o.clord_id = m.clord_id;
      // the same price, a lower total and the same D keep the place, and a level whose shown aggregate stays
      // as it was gets no record
      if (longint'(m.price) == o.price && q < o.total && longint'(m.display) == o.display) begin
        longint unsigned shown_before;
        level = find_level(in, o.side, o.price);
        shown_before = level.shown;
        level_leave(level, o);
        o.total = q;
        o.remaining = q - o.filled;
        if (o.shown > o.remaining) o.shown = o.remaining;
        level_join(level, o);
        order_report(o, RPT_REPLACED, RSN_NONE, 0, 1, 0, o.price, o.total, o.remaining);
        if (level.shown != shown_before) level_record(o.instrument, level);
        return;
      end
      unlink(o, 1);
      o.price = m.price;
      o.total = q;
      o.remaining = q - o.filled;
      o.display = m.display;
      o.time_priority = now_priority();
      order_report(o, RPT_REPLACED, RSN_NONE, 0, 0, 0, o.price, o.total, o.remaining);
      if (in.phase == PHASE_CONTINUOUS) begin
        if (aggress(m, o, ENTRY_REPLACE)) trigger_check(o.instrument);
        return;
      end
      if (!rest(o)) begin
        order_report(o, RPT_UNSOLICITED, RSN_LEVELS_FULL, 0, 0, 1, o.price, o.remaining, 0);
        end_order(o);
      end
    endfunction

    // A replace of a stop never trades and never triggers. It keeps its place when the trigger and the limit
    // stay and the quantity goes down, else it goes to the tail of its new trigger.
    function void replace_stop(ref_msg m, ref_order o);
      ref_instr in;
      ref_level level;
      longint unsigned q;
      in = instr[o.instrument];
      q = m.qty;
      if (stop_reached(in, o.side, longint'(m.trigger))) begin
        stop_price_rejects++;
        core_reject(m, RSN_STOP_PRICE, m.handle);
        return;
      end
      o.clord_id = m.clord_id;
      o.protect = in.protect;
      o.mode = part_at(m.participant, cause_seq).mode;
      if (longint'(m.trigger) == o.trigger && longint'(m.price) == o.price && q < o.total) begin
        level = find_stop_level(in, o.side, o.trigger);
        level.qty -= o.remaining;
        o.total = q;
        o.remaining = q - o.filled;
        level.qty += o.remaining;
        order_report(o, RPT_REPLACED, RSN_NONE, 0, 1, 0, o.price, o.total, o.remaining);
        return;
      end
      stop_unlink(o);
      o.price = m.price;
      o.trigger = m.trigger;
      o.total = q;
      o.remaining = q - o.filled;
      o.time_priority = now_priority();
      order_report(o, RPT_REPLACED, RSN_NONE, 0, 0, 0, o.price, o.total, o.remaining);
      if (!rest_stop(o)) begin
        order_report(o, RPT_UNSOLICITED, RSN_LEVELS_FULL, 0, 0, 1, o.price, o.remaining, 0);
        end_order(o);
      end
    endfunction

    // resting orders of a participant, or of the participants homed on `home` as of sequence number `at` (the
    // cause's when 0), in book order, and then the stop book when `stops`
    function void collect(int participant, int instrument, int home, ref ref_order found[$],
                          input longint unsigned at = 0, input bit stops = 0);
      if (at == 0) at = cause_seq;
      for (int i = 0; i < num_instruments; i++) begin
        ref_instr in;
        if (instrument >= 0 && i != instrument) continue;
        in = instr[i];
        foreach (in.bids[key])
          foreach (in.bids[key].orders[k]) found.push_back(in.bids[key].orders[k]);
        foreach (in.asks[key])
          foreach (in.asks[key].orders[k]) found.push_back(in.asks[key].orders[k]);
        if (stops) collect_stops(i, found);
      end
      for (int k = found.size() - 1; k >= 0; k--) begin
        if (participant >= 0 && found[k].participant != participant) found.delete(k);
        else if (home >= 0 && part_at(found[k].participant, at).home != home) found.delete(k);
      end
    endfunction

    function int sweep(input bit silent, input reason_e reason, ref ref_order found[$]);
      foreach (found[k]) begin
        unlink(found[k], 1);
        if (!silent) order_report(found[k], RPT_UNSOLICITED, reason, 0, 0, 1, found[k].price,
                                  found[k].remaining, 0);
        end_order(found[k]);
      end
      return found.size();
    endfunction

    function void mass_cancel(ref_msg m);
      ref_order found[$];
      int count;
      int home;
      home = home_of(m.participant);
      cause_unordered = 1;
      cause_walk = 1;
      report(home, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 0, m.participant, m.instrument,
             m.clord_id, 0, 0, 0, 0, int'(m.participant));
      if (walks.judged()) begin
        walks.start(m, home, cause_seq, cause_late, 0);
        return;
      end
      collect(m.participant, m.scope == SCOPE_PART_INSTR ? int'(m.instrument) : -1, -1, found, 0, 1);
      if (walk_late_instrument >= 0 && !walk_waiting) begin
        walk_deferred.delete();
        for (int k = found.size() - 1; k >= 0; k--)
          if (found[k].instrument == walk_late_instrument) begin
            walk_deferred.push_front(found[k]);
            found.delete(k);
          end
        if (walk_deferred.size() > 0) begin
          walk_waiting = 1;
          walk_cause = m;
          walk_seq = cause_seq;
          walk_late = cause_late;
          walk_home = home;
          walk_count = sweep(1, RSN_MASS_CANCEL, found);
          return;
        end
      end
      count = sweep(1, RSN_MASS_CANCEL, found);
      report(home, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 1, m.participant, m.instrument,
             m.clord_id, 0, 0, count, 0, int'(m.participant));
    endfunction

    function void disconnect(int port);
      ref_order found[$];
      int count;
      cause_unordered = 1;
      cause_lossy = 1;
      cause_walk = 1;
      report(port, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      if (walks.judged()) begin
        walks.start(null, port, cause_seq, cause_late, 1);
        return;
      end
      collect(-1, -1, port, found, 0, 1);
      count = sweep(1, RSN_DISCONNECT, found);
      report(port, CLASS_MASS, RPT_MASS_ACK, RSN_NONE, 0, 0, 0, 1, 0, 0, 0, 0, 0, count, 0);
    endfunction

    // ---------------------------------------------------------------- admin

    function bit phase_step_ok(int from, int to);
      case (from)
        PHASE_CLOSED: return to == PHASE_PRE_OPEN || to == PHASE_CONTINUOUS;
        PHASE_PRE_OPEN: return to == PHASE_CONTINUOUS || to == PHASE_CLOSED;
        PHASE_CONTINUOUS: return to == PHASE_HALTED || to == PHASE_CLOSING || to == PHASE_CLOSED;
        PHASE_HALTED: return to == PHASE_CONTINUOUS || to == PHASE_PRE_OPEN || to == PHASE_CLOSED;
        PHASE_CLOSING: return to == PHASE_CLOSED;
        default: return 0;
      endcase
    endfunction

    function bit book_crossed(ref_instr in);
      longint bid, ask;
      if (!best_price(in, SIDE_BUY, bid) || !best_price(in, SIDE_SELL, ask)) return 0;
      return bid >= ask;
    endfunction

    // D of an order as its ack or replaced report of cause `seq` left it, 0 for a plain order
    function longint unsigned take_display(logic [31:0] handle, longint unsigned seq);
      longint unsigned display;
      if (!display_at.exists({handle, seq})) return 0;
      display = display_at[{handle, seq}];
      display_at.delete({handle, seq});
      return display;
    endfunction

    // stop type of an order as its ack or replaced report of cause `seq` left it, 0 outside the stop book
    function int take_stop(logic [31:0] handle, longint unsigned seq);
      int stop_type;
      if (!stop_at.exists({handle, seq})) return 0;
      stop_type = stop_at[{handle, seq}];
      stop_at.delete({handle, seq});
      return stop_type;
    endfunction

    function void admin_error(longint unsigned seq, reason_e cause);
      counter[7]++;
      admin_error_reg = {seq[23:0], 8'(cause)};
      irq_admin = 1;
    endfunction

    function void admin_command(ref_msg m, jnl_record_t r);
      int op;
      bit instr_op;
      ref_instr in;
      logic signed [127:0] offset;
      longint d;
      longint s;
      longint r_price;
      longint old_base;
      ref_order found[$];

      op = m.admin_op;
      instr_op = op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_LIMITS, ADMIN_INSTR_PROTECT,
                            ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT};
      if (op == 0 || op > ADMIN_CHECKPOINT) begin
        admin_error(r.seq, RSN_FIELD);
        return;
      end
      if ((op == ADMIN_PART_CONFIG || op == ADMIN_PART_CANCEL) && m.participant >= num_participants) begin
        admin_error(r.seq, RSN_PARTICIPANT);
        return;
      end
      if ((instr_op && m.instrument >= num_instruments) ||
          (op == ADMIN_PART_CANCEL && m.scope == SCOPE_PART_INSTR && m.instrument >= num_instruments)) begin
        admin_error(r.seq, RSN_INSTRUMENT);
        return;
      end
      if (instr_op) in = instr[m.instrument];
      r_price = m.price;

      case (op)
        ADMIN_INSTR_REF: begin
          offset = 128'(signed'(m.price)) - 128'(in.ladder_base);
          if (offset % 128'(in.tick) != 0) begin
            admin_error(r.seq, RSN_TICK);
            return;
          end
          d = longint'(offset / 128'(in.tick));
          cause_unordered = 1;
          in.ref_price = r_price;
          old_base = in.ladder_base;
          // the book's purge, then the stops whose trigger leaves the ladder, sell side first
          if (offset >= 0 && d < ladder_ticks) begin
            s = (d / WORD_TICKS) - ladder_ticks / (2 * WORD_TICKS);
            collect(-1, m.instrument, -1, found);
            collect_stops(m.instrument, found);
            for (int k = found.size() - 1; k >= 0; k--) begin
              longint position;
              position = ((found[k].in_stop ? found[k].trigger : found[k].price) - old_base) / longint'(in.tick);
              if (!((s > 0 && position < WORD_TICKS * s) || (s < 0 && position >= ladder_ticks + WORD_TICKS * s)))
                found.delete(k);
            end
            stop_purges += purged_stops(found);
            void'(sweep(0, RSN_PURGE, found));
            in.ladder_base = old_base + WORD_TICKS * s * longint'(in.tick);
            in.base_index = int'(((longint'(in.base_index) + WORD_TICKS * s) % ladder_ticks + ladder_ticks) % ladder_ticks);
            in.ref_pos = int'(d - WORD_TICKS * s);
          end else begin
            collect(-1, m.instrument, -1, found);
            collect_stops(m.instrument, found);
            stop_purges += purged_stops(found);
            void'(sweep(0, RSN_PURGE, found));
            in.ladder_base = r_price - longint'(ladder_ticks / 2) * longint'(in.tick);
            in.ref_pos = ladder_ticks / 2;
          end
          in.last_price = r_price;
          cause_unordered = 0;
          trigger_check(m.instrument);
        end
        ADMIN_INSTR_TICK: begin
          if (in.phase != PHASE_CLOSED) begin
            admin_error(r.seq, RSN_PHASE);
            return;
          end
          if (m.qty == 0 || m.handle == 0 || (in.ref_price % longint'(m.qty)) != 0) begin
            admin_error(r.seq, RSN_TICK);
            return;
          end
          in.tick = m.qty;
          in.lot = m.handle;
          in.ladder_base = in.ref_price - longint'(ladder_ticks / 2) * longint'(in.tick);
          in.ref_pos = ladder_ticks / 2;
          in.last_price = in.ref_price;
        end
        ADMIN_INSTR_LIMITS: begin
          in.max_qty = m.qty;
          in.band = m.handle;
        end
        ADMIN_INSTR_PROTECT: begin
          in.protect = m.qty;
          in.min_alloc = m.handle;
        end
        ADMIN_INSTR_PHASE: begin
          if (!phase_step_ok(in.phase, m.scope)) begin
            admin_error(r.seq, RSN_PHASE);
            return;
          end
          if (uncross_step(in.phase, m.scope)) uncross(m.instrument, r);
          note_phase(m.instrument, r.seq, m.scope);
          // the phase record follows the uncross and leads the expiries, which come in any order, or the
          // trigger check
          in.phase = m.scope;
          md(m.instrument, MD_PHASE, 0, 0, m.scope);
          if (m.scope == PHASE_CLOSED) begin
            cause_unordered = 1;
            collect(-1, m.instrument, -1, found);
            collect_stops(m.instrument, found);
            void'(sweep(0, RSN_EXPIRY, found));
          end
          trigger_check(m.instrument);
        end
        ADMIN_INSTR_ENABLE: begin
          in.enable = m.scope[0];
          in.last_price = in.ref_price;
          trigger_check(m.instrument);
        end
        ADMIN_PART_CONFIG: begin
          // reports still in flight for the participant may go to the new home from the take on
          if (part[m.participant].home != int'(m.scope[7:4])) begin
            home_move_part.push_back(int'(m.participant));
            home_move_port.push_back(int'(m.scope[7:4]));
          end
          if (!part_history.exists(m.participant)) remember_part(int'(m.participant), 0);
          part[m.participant].enable = m.scope[0];
          part[m.participant].mode = m.scope[2:1];
          part[m.participant].home = m.scope[7:4];
          remember_part(int'(m.participant), cause_seq);
        end
        ADMIN_INSTR_CANCEL: begin
          cause_unordered = 1;
          collect(-1, m.instrument, -1, found);
          collect_stops(m.instrument, found);
          void'(sweep(0, RSN_INSTR_CANCEL, found));
        end
        ADMIN_PART_CANCEL: mass_cancel(m);
        ADMIN_SNAPSHOT: begin
          md(m.instrument, MD_SNAPSHOT_BEGIN, 0, 0);
          foreach (in.bids[key])
            level_md(m.instrument, MD_SNAPSHOT_LEVEL, SIDE_BUY, book_price(key), in.bids[key].shown,
                     in.bids[key].orders.size());
          foreach (in.asks[key])
            level_md(m.instrument, MD_SNAPSHOT_LEVEL, SIDE_SELL, book_price(key), in.asks[key].shown,
                     in.asks[key].orders.size());
          md(m.instrument, MD_SNAPSHOT_END, 0, 0);
        end
        ADMIN_CHECKPOINT: take_checkpoint();
        default: ;
      endcase
    endfunction

    function int purged_stops(ref ref_order found[$]);
      int n;
      n = 0;
      foreach (found[k]) if (found[k].in_stop) n++;
      return n;
    endfunction

    // ---------------------------------------------------------------- book views

    function longint unsigned resting_quantity(int instrument, int side, longint price);
      ref_level level;
      level = find_level(instr[instrument], side, price);
      return level == null ? 0 : level.qty;
    endfunction

    function int live_orders();
      return orders.size() + walks.displaced.size();
    endfunction

    // internal consistency: both aggregates of every level, each order's shown quantity and an uncrossed
    // continuous book
    function void check_level(int instrument, ref_level level);
      longint unsigned sum;
      longint unsigned shown;
      sum = 0;
      shown = 0;
      foreach (level.orders[k]) begin
        ref_order o;
        o = level.orders[k];
        sum += o.remaining;
        shown += o.visible();
        if (o.remaining == 0 || (o.iceberg() && (o.shown == 0 || o.shown > o.display || o.shown > o.remaining)))
          ref_log::error($sformatf("model: order %0h rests with %0d left, %0d shown, D %0d", o.handle, o.remaining,
                                   o.shown, o.display));
      end
      if (sum != level.qty || shown != level.shown)
        ref_log::error($sformatf("model: level %0d side %0d of %0d sums %0d and %0d shown, holds %0d and %0d",
                                 level.price, level.side, instrument, sum, shown, level.qty, level.shown));
    endfunction

    function void self_check();
      for (int i = 0; i < num_instruments; i++) begin
        ref_instr in;
        in = instr[i];
        foreach (in.bids[key]) check_level(i, in.bids[key]);
        foreach (in.asks[key]) check_level(i, in.asks[key]);
        if (in.phase == PHASE_CONTINUOUS && book_crossed(in))
          ref_log::error($sformatf("model: instrument %0d crossed in continuous trading", i));
        foreach (in.buy_stops[key]) check_stop_level(i, in.buy_stops[key]);
        foreach (in.sell_stops[key]) check_stop_level(i, in.sell_stops[key]);
        if (next_triggered(in) != null)
          ref_log::error($sformatf("model: instrument %0d holds stop %0h triggered by the last price %0d", i,
                                   next_triggered(in).handle, in.last_price));
      end
    endfunction

    function void check_stop_level(int instrument, ref_level level);
      longint unsigned sum;
      sum = 0;
      foreach (level.orders[k]) begin
        ref_order o;
        o = level.orders[k];
        sum += o.remaining;
        if (!o.in_stop || o.stop_type == 0 || o.trigger != level.price || o.side != level.side || o.filled != 0)
          ref_log::error($sformatf("model: stop %0h of instrument %0d sits at trigger %0d with trigger %0d, type %0d",
                                   o.handle, instrument, level.price, o.trigger, o.stop_type));
      end
      if (sum != level.qty || level.orders.size() == 0)
        ref_log::error($sformatf("model: stop level %0d side %0d of %0d sums %0d, holds %0d", level.price, level.side,
                                 instrument, sum, level.qty));
    endfunction
`include "lme_ref_auction.svh"

    `include "lme_ref_hash.svh"
  endclass

endpackage
