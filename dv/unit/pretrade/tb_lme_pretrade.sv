module tb_lme_pretrade
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS  = 8,
    parameter int NUM_PARTICIPANTS = 16,
    parameter int LADDER_TICKS     = 512,
    parameter int MESSAGES         = 20000
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WATCHDOG = 200 * MESSAGES + 20000;
  localparam int NUM_PHASES = 5;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  alloc_msg_t in_msg;
  logic out_valid;
  logic out_ready;
  core_msg_t out_msg;
  logic tbl_rd_valid;
  logic tbl_rd_select;
  logic [15:0] tbl_rd_index;
  logic tbl_rd_done;
  logic [TBL_DATA_W-1:0] tbl_rd_data;
  logic reject;
  logic admin_error;
  reason_e admin_error_reason;
  seq_t admin_error_seq;
  logic init_done;

  always #5 clk = !clk;

  lme_pretrade #(
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .LADDER_TICKS    (LADDER_TICKS)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_valid             (in_valid),
      .o_ready             (in_ready),
      .i_msg               (in_msg),
      .o_valid             (out_valid),
      .i_ready             (out_ready),
      .o_msg               (out_msg),
      .i_tbl_rd_valid      (tbl_rd_valid),
      .i_tbl_rd_select     (tbl_rd_select),
      .i_tbl_rd_index      (tbl_rd_index),
      .o_tbl_rd_done       (tbl_rd_done),
      .o_tbl_rd_data       (tbl_rd_data),
      .o_reject            (reject),
      .o_admin_error       (admin_error),
      .o_admin_error_reason(admin_error_reason),
      .o_admin_error_seq   (admin_error_seq),
      .o_init_done         (init_done)
  );

  // model tables
  instr_entry_t instr_m[ NUM_INSTRUMENTS];
  part_entry_t  part_m [NUM_PARTICIPANTS];

  typedef struct {
    core_msg_t msg;
    logic admin_error;
    reason_e admin_reason;
    int take_cycle;
  } expect_t;

  expect_t expected_q[$];
  alloc_msg_t stim_q[$];
  int errors = 0;
  int cycle = 0;
  int delivered = 0;
  int rejects_seen = 0;
  int hash_deltas = 0;
  int rejects_expected = 0;
  int call_markets = 0;
  int tbl_reads = 0;
  int max_latency = 0;
  int back_to_back = 0;
  int display_lot = 0;
  int display_kept = 0;
  int stop_percent = 15;
  // stop types: reasons by trigger or limit, passes by phase and type, replaces by type
  int stop_reason[256][2];
  int stop_passed[NUM_PHASES][2];
  int stop_replaced[3];
  int stop_phase_reject[NUM_PHASES];
  int trigger_beyond_band = 0;
  int trigger_wrapped = 0;
  int admin_price_ref = 0;
  seq_t next_seq = 1;
  int valid_percent = 90;
  int ready_percent = 90;
  int tbl_percent = 2;
  int stall_max = 0;
  int young_read_percent = 0;

  // youngest taken message, the entries it found and where the ports place it
  typedef enum logic [1:0] {
    PLACE_STAGE0,
    PLACE_LATER,
    PLACE_UNKNOWN
  } place_e;

  logic young_admin = 1'b0;
  logic young_gateway = 1'b0;
  seq_t young_seq = '0;
  int young_instr = 0;
  int young_part = 0;
  instr_entry_t young_instr_before;
  part_entry_t young_part_before;
  place_e place = PLACE_LATER;
  place_e place_prev = PLACE_LATER;
  logic ready_prev = 1'b0;
  logic stall_prev = 1'b0;

  // table reads: promptness, judgement and reads that went ahead of a held stage 0
  logic read_pending = 1'b0;
  logic read_may_wait = 1'b0;
  int reads_exact = 0;
  int reads_either = 0;
  int read_rise = 0;
  int read_delay[3];
  int read_longest = 0;
  int held_orders = 0;
  int held_orders_other = 0;
  int held_admins = 0;
  int held_admins_changed = 0;

  // coverage: reason by phase for messages, refused and allowed transitions, admin errors
  int reason_phase[256][NUM_PHASES];
  int transition_seen[8][8];
  int admin_reason_seen[256];
  int ref_moves[3];

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  `include "tb_common.svh"
  `include "tb_crc64.svh"

  // state hash image of an instrument, from the specification's table, 40 bytes with a last
  // price that pre-trade leaves zero
  function automatic logic [319:0] hash_image(instr_entry_t entry, int instrument);
    return {64'b0, entry.lot_size, entry.tick_size, entry.ladder_base, entry.ref_price, 3'b0,
            entry.ref_pos, 3'b0, entry.base_index, 16'(instrument), 12'b0, entry.phase, entry.enable};
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      instr_m[i] = '0;
      instr_m[i].phase = PHASE_CLOSED;
      instr_m[i].tick_size = 1;
      instr_m[i].lot_size = 1;
      instr_m[i].ladder_base = -price_t'(LADDER_TICKS / 2);
      instr_m[i].ref_pos = pos_t'(LADDER_TICKS / 2);
    end
    for (int i = 0; i < NUM_PARTICIPANTS; i++) begin
      part_m[i] = '0;
      part_m[i].stp_mode = STP_CANCEL_NEWEST;
    end
  endtask

  // an entry in the TBL_DATA layout, before the youngest taken message when asked
  function automatic logic [TBL_DATA_W-1:0] table_data(logic select, int index, bit before_young);
    logic [TBL_DATA_W-1:0] data;
    instr_entry_t ie;
    part_entry_t pe;
    data = '0;
    if (index < 0 || index >= (select ? NUM_PARTICIPANTS : NUM_INSTRUMENTS)) index = 0;
    if (select) begin
      pe = (before_young && index == young_part) ? young_part_before : part_m[index];
      data[31:0] = {24'd0, pe.home, 1'b0, pe.stp_mode, pe.enable};
    end else begin
      ie = (before_young && index == young_instr) ? young_instr_before : instr_m[index];
      data[31:0] = {28'd0, ie.phase, ie.enable};
      data[63:32] = ie.tick_size;
      data[95:64] = ie.lot_size;
      data[159:96] = ie.ref_price;
      data[191:160] = ie.band_ticks;
      data[223:192] = ie.max_qty;
      data[255:224] = ie.protect_ticks;
      data[287:256] = ie.min_alloc;
    end
    return data;
  endfunction

  function automatic bit transition_allowed(phase_e from, logic [7:0] to);
    case (from)
      PHASE_CLOSED: return to == PHASE_PRE_OPEN || to == PHASE_CONTINUOUS;
      PHASE_PRE_OPEN: return to == PHASE_CONTINUOUS || to == PHASE_CLOSED;
      PHASE_CONTINUOUS: return to == PHASE_HALTED || to == PHASE_CLOSING || to == PHASE_CLOSED;
      PHASE_HALTED: return to == PHASE_CONTINUOUS || to == PHASE_PRE_OPEN || to == PHASE_CLOSED;
      PHASE_CLOSING: return to == PHASE_CLOSED;
      default: return 1'b0;
    endcase
  endfunction

  // the expected output of one message, applied to the model tables in sequence order
  function automatic expect_t model(alloc_msg_t a);
    expect_t e;
    msg_t m;
    int ii;
    int pi;
    bit instr_ok;
    bit part_ok;
    instr_entry_t ie;
    part_entry_t pe;
    m = a.sm.msg;
    instr_ok = int'(m.instrument) < NUM_INSTRUMENTS;
    part_ok = int'(m.participant) < NUM_PARTICIPANTS;
    ii = instr_ok ? int'(m.instrument) : 0;
    pi = part_ok ? int'(m.participant) : 0;
    ie = instr_m[ii];
    pe = part_m[pi];

    e.msg = '0;
    e.admin_error = 1'b0;
    e.admin_reason = RSN_NONE;
    e.msg.kind = m.kind;
    e.msg.reason = m.reason;
    e.msg.seq = a.sm.seq;
    e.msg.late = a.sm.late;
    e.msg.port = m.port;
    e.msg.msg_type = m.msg_type;
    e.msg.side = m.side;
    e.msg.ord_type = m.ord_type;
    e.msg.tif = m.tif;
    e.msg.participant = m.participant;
    e.msg.instrument = m.instrument;
    e.msg.clord_id = m.clord_id;
    e.msg.price = m.price;
    e.msg.trigger = m.trigger;
    e.msg.qty = m.qty;
    e.msg.display = m.display;
    e.msg.handle_valid = a.handle_valid;
    e.msg.handle = a.handle_valid ? a.handle : m.handle;
    e.msg.stp_group = m.stp_group;
    e.msg.scope = m.scope;
    e.msg.admin_op = m.admin_op;
    e.msg.timestamp = m.timestamp;
    e.msg.release_time = a.sm.release_time;
    e.msg.replay_cycle = a.replay_cycle;
    e.msg.phase = ie.phase;
    e.msg.protect_ticks = ie.protect_ticks;
    e.msg.min_alloc = ie.min_alloc;
    e.msg.call_price = ie.ref_price;
    e.msg.stp_mode = pe.stp_mode;
    e.msg.home = pe.home;

    if (m.kind == KIND_GATEWAY && m.reason == RSN_NONE) begin
      bit is_new;
      bit is_replace;
      bit phase_ok;
      bit limit;
      bit stop;
      logic signed [PRICE_W:0] diff;
      logic signed [PRICE_W:0] trigger_diff;
      logic signed [PRICE_W:0] span;
      logic signed [PRICE_W:0] tick;
      bit in_ladder;
      bit trigger_in_ladder;
      longint pos;
      longint trigger_pos;
      longint band_distance;
      reason_e r;
      is_new = m.msg_type == MSG_NEW;
      is_replace = m.msg_type == MSG_REPLACE;
      phase_ok = 1'b1;
      if ((is_new && ((m.ord_type == ORD_LIMIT && m.tif == TIF_DAY) || m.ord_type != ORD_LIMIT))
          || is_replace) begin
        phase_ok = ie.phase inside {PHASE_PRE_OPEN, PHASE_CONTINUOUS, PHASE_CLOSING};
      end else if (is_new) begin
        phase_ok = ie.phase == PHASE_CONTINUOUS;
      end else if (m.msg_type == MSG_CANCEL) begin
        phase_ok = ie.phase != PHASE_CLOSED;
      end
      // the limit price of a limit order or stop limit, the trigger of a stop or stop limit
      limit = (is_new || is_replace) && m.ord_type inside {ORD_LIMIT, ORD_STOP_LIMIT};
      stop = (is_new || is_replace) && m.ord_type inside {ORD_STOP, ORD_STOP_LIMIT};
      diff = (PRICE_W + 1)'(m.price) - (PRICE_W + 1)'(ie.ladder_base);
      trigger_diff = (PRICE_W + 1)'(m.trigger) - (PRICE_W + 1)'(ie.ladder_base);
      tick = ie.tick_size;
      span = tick * LADDER_TICKS;
      in_ladder = diff >= 0 && diff < span;
      trigger_in_ladder = trigger_diff >= 0 && trigger_diff < span;
      pos = in_ladder ? longint'(diff / tick) : 0;
      trigger_pos = trigger_in_ladder ? longint'(trigger_diff / tick) : 0;
      band_distance = (pos > ie.ref_pos) ? pos - ie.ref_pos : ie.ref_pos - pos;
      r = RSN_NONE;
      if (is_new && !ie.enable) r = RSN_INSTR_DISABLED;
      else if (is_new && !pe.enable) r = RSN_PART_DISABLED;
      else if (!phase_ok) r = RSN_PHASE;
      else if ((is_new || is_replace) && ie.max_qty != 0 && m.qty > ie.max_qty) r = RSN_MAX_QTY;
      else if ((is_new || is_replace) && m.qty % ie.lot_size != 0) r = RSN_LOT;
      else if ((is_new || is_replace) && m.display % ie.lot_size != 0) r = RSN_LOT;
      else if ((limit && !in_ladder) || (stop && !trigger_in_ladder)) r = RSN_LADDER;
      else if ((limit && diff % tick != 0) || (stop && trigger_diff % tick != 0)) r = RSN_TICK;
      else if (limit && ie.band_ticks != 0 && band_distance > ie.band_ticks) r = RSN_BAND;
      else if (is_new && !a.handle_valid) r = RSN_STORE_FULL;
      e.msg.reason = r;
      if (limit) begin
        e.msg.pos  = pos_t'(pos);
        e.msg.cidx = pos_t'((longint'(ie.base_index) + pos) % LADDER_TICKS);
      end
      if (stop && trigger_in_ladder) begin
        e.msg.trigger_pos  = pos_t'(trigger_pos);
        e.msg.trigger_cidx = pos_t'((longint'(ie.base_index) + trigger_pos) % LADDER_TICKS);
        if (longint'(ie.base_index) + trigger_pos >= LADDER_TICKS) trigger_wrapped++;
      end
      if (stop) begin
        // which check a stop type failed on: 0 the limit price, 1 the trigger
        if (r inside {RSN_LADDER, RSN_TICK}) begin
          stop_reason[r][(limit && (!in_ladder || diff % tick != 0)) ? 0 : 1]++;
        end else begin
          stop_reason[r][0]++;
        end
        if (r == RSN_PHASE) stop_phase_reject[ie.phase]++;
        if (r == RSN_NONE) begin
          longint trigger_distance;
          stop_passed[ie.phase][m.ord_type == ORD_STOP_LIMIT]++;
          if (is_replace) stop_replaced[m.ord_type - 1]++;
          trigger_distance = (trigger_pos > ie.ref_pos) ? trigger_pos - ie.ref_pos
              : ie.ref_pos - trigger_pos;
          if (ie.band_ticks != 0 && trigger_distance > ie.band_ticks) trigger_beyond_band++;
        end
      end else if (is_replace && r == RSN_NONE) begin
        stop_replaced[0]++;
      end
      // a market order in a call phase rests at its protection limit
      if (is_new && m.ord_type == ORD_MARKET && ie.phase inside {PHASE_PRE_OPEN, PHASE_CLOSING})
          begin
        longint limit_pos;
        if (m.side == SIDE_BUY) begin
          limit_pos = longint'(ie.ref_pos) + longint'(ie.protect_ticks);
          if (limit_pos > LADDER_TICKS - 1) limit_pos = LADDER_TICKS - 1;
        end else begin
          limit_pos = longint'(ie.ref_pos) - longint'(ie.protect_ticks);
          if (limit_pos < 0) limit_pos = 0;
        end
        e.msg.pos = pos_t'(limit_pos);
        e.msg.cidx = pos_t'((longint'(ie.base_index) + limit_pos) % LADDER_TICKS);
        e.msg.call_price = price_t'(ie.ladder_base + limit_pos * longint'(ie.tick_size));
        call_markets++;
      end
      reason_phase[r][ie.phase]++;
      if (m.display != 0 && r == RSN_LOT && m.qty % ie.lot_size == 0) display_lot++;
      if (m.display != 0 && r == RSN_NONE) display_kept++;
    end else if (m.kind == KIND_ADMIN) begin
      bit err;
      reason_e why;
      bit needs_instr;
      bit needs_part;
      instr_entry_t ni;
      part_entry_t np;
      err = 1'b0;
      why = RSN_NONE;
      ni = ie;
      np = pe;
      needs_instr = m.admin_op inside {ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_LIMITS,
          ADMIN_INSTR_PROTECT, ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL,
          ADMIN_SNAPSHOT} || (m.admin_op == ADMIN_PART_CANCEL && m.scope == 1);
      needs_part = m.admin_op inside {ADMIN_PART_CONFIG, ADMIN_PART_CANCEL};
      if (m.admin_op == ADMIN_NONE || m.admin_op > ADMIN_CHECKPOINT) begin
        err = 1'b1;
        why = RSN_FIELD;
      end else if (needs_instr && !instr_ok) begin
        err = 1'b1;
        why = RSN_INSTRUMENT;
      end else if (needs_part && !part_ok) begin
        err = 1'b1;
        why = RSN_PARTICIPANT;
      end else begin
        case (m.admin_op)
          ADMIN_INSTR_REF: begin
            logic signed [PRICE_W:0] diff;
            logic signed [PRICE_W:0] d;
            logic signed [PRICE_W:0] tick;
            diff = (PRICE_W + 1)'(m.price) - (PRICE_W + 1)'(ie.ladder_base);
            tick = ie.tick_size;
            if (diff % tick != 0) begin
              err = 1'b1;
              why = RSN_TICK;
            end else begin
              d = diff / tick;
              ni.ref_price = m.price;
              e.msg.cidx = ie.base_index;
              if (d >= 0 && d < LADDER_TICKS) begin
                longint s;
                s = longint'(d) / WORD_TICKS - LADDER_TICKS / (2 * WORD_TICKS);
                ni.ladder_base = ie.ladder_base + price_t'(WORD_TICKS * s * longint'(ie.tick_size));
                ni.base_index = pos_t'((longint'(ie.base_index) + WORD_TICKS * s
                                        + 4 * LADDER_TICKS) % LADDER_TICKS);
                ni.ref_pos = pos_t'(longint'(d) - WORD_TICKS * s);
                e.msg.ref_shift = (POS_W + 1)'(s);
                ref_moves[(s>0)?2 : (s<0)?0 : 1]++;
              end else begin
                ni.ladder_base = m.price - price_t'(longint'(ie.tick_size) * (LADDER_TICKS / 2));
                ni.ref_pos = pos_t'(LADDER_TICKS / 2);
                e.msg.ref_shift = {1'b1, {POS_W{1'b0}}};
              end
              e.msg.pos = ni.ref_pos;
            end
          end
          ADMIN_INSTR_TICK: begin
            if (ie.phase != PHASE_CLOSED) begin
              err = 1'b1;
              why = RSN_PHASE;
            end else if (m.qty == 0 || m.handle == 0 || ie.ref_price % longint'(m.qty) != 0) begin
              err = 1'b1;
              why = RSN_TICK;
            end else begin
              ni.tick_size = m.qty;
              ni.lot_size = m.handle;
              ni.ladder_base = ie.ref_price - price_t'(longint'(m.qty) * (LADDER_TICKS / 2));
              ni.ref_pos = pos_t'(LADDER_TICKS / 2);
              e.msg.pos = pos_t'(LADDER_TICKS / 2);
              admin_price_ref++;
            end
          end
          ADMIN_INSTR_LIMITS: begin
            ni.max_qty = m.qty;
            ni.band_ticks = m.handle;
          end
          ADMIN_INSTR_PROTECT: begin
            ni.protect_ticks = m.qty;
            ni.min_alloc = m.handle;
          end
          ADMIN_INSTR_PHASE: begin
            transition_seen[ie.phase][m.scope[2:0]]++;
            if (m.scope < 8 && transition_allowed(ie.phase, m.scope)) begin
              ni.phase = phase_e'(m.scope[2:0]);
            end else begin
              err = 1'b1;
              why = RSN_PHASE;
            end
            e.msg.pos = pos_t'(ie.phase);
            e.msg.cidx = ie.ref_pos;
          end
          ADMIN_INSTR_ENABLE: begin
            // the reference position for the core's last price, whose price is call_price
            ni.enable = m.scope[0];
            e.msg.pos = ie.ref_pos;
            e.msg.cidx = ie.base_index;
            admin_price_ref++;
          end
          ADMIN_PART_CONFIG: begin
            np.enable = m.scope[0];
            np.stp_mode = stp_mode_e'(m.scope[2:1]);
            np.home = m.scope[7:4];
          end
          default: ;
        endcase
      end
      if (err) begin
        e.msg.price = m.price;
        e.msg.ref_shift = '0;
        e.msg.pos = (m.admin_op == ADMIN_INSTR_PHASE && why == RSN_PHASE) ? pos_t'(ie.phase) : '0;
        e.msg.cidx = '0;
        ni = ie;
        np = pe;
      end
      e.msg.reason   = err ? RSN_ADMIN : RSN_NONE;
      e.admin_error  = err;
      e.admin_reason = why;
      if (err) admin_reason_seen[why]++;
      if (!err && instr_ok) instr_m[ii] = ni;
      if (!err && instr_ok) begin
        e.msg.hash_delta = crc64_serial(hash_image(ie, ii), 320) ^ crc64_serial(hash_image(ni, ii), 320);
        if (e.msg.hash_delta != 0) hash_deltas++;
      end
      if (!err && part_ok && m.admin_op == ADMIN_PART_CONFIG) part_m[pi] = np;
      e.msg.phase = ni.phase;
      e.msg.protect_ticks = ni.protect_ticks;
      e.msg.min_alloc = ni.min_alloc;
      e.msg.call_price = ni.ref_price;
      if (!err && m.admin_op == ADMIN_PART_CONFIG) begin
        e.msg.stp_mode = np.stp_mode;
        e.msg.home = np.home;
      end
    end
    return e;
  endfunction

  // stimulus
  function automatic alloc_msg_t base_msg();
    alloc_msg_t a;
    a = '0;
    a.sm.seq = next_seq;
    next_seq++;
    a.sm.late = $urandom_range(1);
    a.sm.release_time = {$urandom(), $urandom()};
    a.sm.msg.timestamp = {$urandom(), $urandom()};
    a.sm.msg.port = port_t'($urandom());
    a.sm.msg.clord_id = {$urandom(), $urandom()};
    a.replay_cycle = {$urandom(), $urandom()};
    return a;
  endfunction

  function automatic alloc_msg_t admin_msg(admin_op_e op, int instrument, int participant,
                                           price_t price, qty_t arg_a, handle_t arg_b,
                                           logic [7:0] scope);
    alloc_msg_t a;
    a = base_msg();
    a.sm.msg.kind = KIND_ADMIN;
    a.sm.msg.admin_op = op;
    a.sm.msg.instrument = instr_t'(instrument);
    a.sm.msg.participant = part_t'(participant);
    a.sm.msg.price = price;
    a.sm.msg.qty = arg_a;
    a.sm.msg.handle = arg_b;
    a.sm.msg.scope = scope;
    return a;
  endfunction

  // a price near the ladder of the model's current table, mostly on a tick
  function automatic price_t pick_price(int instrument);
    instr_entry_t ie;
    longint k;
    ie = instr_m[instrument];
    case ($urandom_range(
        9
    ))
      0: k = -longint'($urandom_range(4, 1));
      1: k = LADDER_TICKS + longint'($urandom_range(4));
      default: k = longint'(ie.ref_pos) + longint'($urandom_range(60)) - 30;
    endcase
    return ie.ladder_base + price_t'(k * longint'(ie.tick_size)) + (($urandom_range(
        9
    ) == 0) ? price_t'($urandom_range(
        ie.tick_size
    )) : 0);
  endfunction

  function automatic alloc_msg_t order_msg(int instrument);
    alloc_msg_t a;
    instr_entry_t ie;
    int kind;
    a = base_msg();
    ie = instr_m[instrument];
    a.sm.msg.kind = KIND_GATEWAY;
    a.sm.msg.instrument = instr_t'(instrument);
    a.sm.msg.participant = part_t'($urandom_range(NUM_PARTICIPANTS - 1));
    a.sm.msg.side = side_e'($urandom_range(1));
    a.sm.msg.stp_group = stp_group_t'($urandom_range(3));
    kind = $urandom_range(99);
    if (kind < 50) begin
      a.sm.msg.msg_type = MSG_NEW;
      a.sm.msg.tif = tif_e'(($urandom_range(3) == 0) ? $urandom_range(2, 1) : 0);
      if ($urandom_range(7) == 0) begin
        a.sm.msg.ord_type = ORD_MARKET;
        a.sm.msg.tif = tif_e'($urandom_range(2, 1));
      end
      a.handle_valid = $urandom_range(15) != 0;
      a.handle = a.handle_valid ? handle_t'($urandom()) : '0;
    end else if (kind < 65) begin
      a.sm.msg.msg_type = MSG_CANCEL;
      a.sm.msg.handle   = handle_t'($urandom());
    end else if (kind < 85) begin
      a.sm.msg.msg_type = MSG_REPLACE;
      a.sm.msg.handle   = handle_t'($urandom());
    end else begin
      a.sm.msg.msg_type = MSG_MASS_CANCEL;
      a.sm.msg.scope = 8'($urandom_range(1));
    end
    // stop types on a new order or a replace, day and without a display quantity
    if (a.sm.msg.msg_type inside {MSG_NEW, MSG_REPLACE}) begin
      if ($urandom_range(99) < stop_percent) begin
        a.sm.msg.ord_type = ord_type_e'($urandom_range(3, 2));
        a.sm.msg.tif = TIF_DAY;
      end else if (a.sm.msg.msg_type == MSG_REPLACE) begin
        a.sm.msg.ord_type = ORD_LIMIT;
      end
    end
    if (a.sm.msg.msg_type inside {MSG_NEW, MSG_REPLACE}) begin
      longint lots;
      lots = $urandom_range(20, 1);
      a.sm.msg.qty = qty_t'(lots * longint'(ie.lot_size));
      if ($urandom_range(9) == 0) a.sm.msg.qty = a.sm.msg.qty + qty_t'($urandom_range(3, 1));
      if ($urandom_range(19) == 0 && ie.max_qty != 0) a.sm.msg.qty = ie.max_qty + 1;
      if (a.sm.msg.ord_type inside {ORD_LIMIT, ORD_STOP_LIMIT}) begin
        a.sm.msg.price = pick_price(instrument);
      end
      if (a.sm.msg.ord_type inside {ORD_STOP, ORD_STOP_LIMIT}) begin
        a.sm.msg.trigger = pick_price(instrument);
      end
      // display quantity: whole lots below the quantity, sometimes off a lot
      if (a.sm.msg.ord_type == ORD_LIMIT && a.sm.msg.tif == TIF_DAY && lots > 1
          && $urandom_range(3) == 0) begin
        a.sm.msg.display = qty_t'(longint'($urandom_range(lots - 1, 1)) * longint'(ie.lot_size));
        if ($urandom_range(4) == 0) a.sm.msg.display = a.sm.msg.display + qty_t'($urandom_range(3, 1));
      end
    end
    return a;
  endfunction

  function automatic alloc_msg_t passing_msg();
    alloc_msg_t a;
    a = base_msg();
    if ($urandom_range(1)) begin
      a.sm.msg.kind = KIND_REJECT;
      a.sm.msg.reason = reason_e'($urandom_range(9, 1));
      a.sm.msg.msg_type = msg_type_e'($urandom_range(4, 1));
      a.sm.msg.instrument = instr_t'($urandom());
      a.sm.msg.participant = part_t'($urandom());
      a.sm.msg.price = {$urandom(), $urandom()};
      a.sm.msg.qty = $urandom();
      a.sm.msg.display = $urandom();
      a.sm.msg.ord_type = ord_type_e'($urandom_range(3));
      a.sm.msg.trigger = {$urandom(), $urandom()};
    end else begin
      a.sm.msg.kind = KIND_DISCONNECT;
    end
    return a;
  endfunction

  function automatic alloc_msg_t random_admin(int instrument);
    instr_entry_t ie;
    int pick;
    int bad_instr;
    ie = instr_m[instrument];
    // an instrument past the table, a quarter of them the first index past it
    bad_instr = ($urandom_range(19) == 0)
        ? NUM_INSTRUMENTS + (($urandom_range(3) == 0) ? 0 : $urandom_range(100, 1)) : instrument;
    pick = $urandom_range(99);
    if (pick < 25) begin
      return admin_msg(ADMIN_INSTR_PHASE, bad_instr, 0, 0, 0, 0, 8'($urandom_range(6)));
    end else if (pick < 35) begin
      // new tick size: a divisor of the reference price, sometimes not
      qty_t tick;
      tick = qty_t'($urandom_range(7, 1));
      if (ie.ref_price % longint'(tick) != 0 && $urandom_range(3) != 0) tick = 1;
      return admin_msg(
          ADMIN_INSTR_TICK,
          bad_instr,
          0,
          0,
          ($urandom_range(
              30
          ) == 0) ? 0 : tick,
          ($urandom_range(
              30
          ) == 0) ? 0 : handle_t'($urandom_range(
              4, 1
          )),
          0
      );
    end else if (pick < 55) begin
      longint d;
      price_t r;
      case ($urandom_range(
          5
      ))
        0: d = -longint'($urandom_range(5000));
        1: d = LADDER_TICKS + longint'($urandom_range(5000));
        default: d = longint'($urandom_range(LADDER_TICKS - 1));
      endcase
      r = ie.ladder_base + price_t'(d * longint'(ie.tick_size));
      if ($urandom_range(9) == 0 && ie.tick_size > 1) r = r + 1;
      return admin_msg(ADMIN_INSTR_REF, bad_instr, 0, r, 0, 0, 0);
    end else if (pick < 63) begin
      return admin_msg(
          ADMIN_INSTR_LIMITS,
          bad_instr,
          0,
          0,
          ($urandom_range(
              2
          ) == 0) ? qty_t'($urandom_range(
              200, 10
          )) : 0,
          ($urandom_range(
              1
          ) == 0) ? handle_t'($urandom_range(
              40, 1
          )) : 0,
          0
      );
    end else if (pick < 68) begin
      return admin_msg(ADMIN_INSTR_PROTECT, bad_instr, 0, 0, $urandom_range(100),
                       $urandom_range(10), 0);
    end else if (pick < 78) begin
      return admin_msg(ADMIN_INSTR_ENABLE, bad_instr, 0, 0, 0, 0, 8'($urandom_range(9) != 0));
    end else if (pick < 88) begin
      return admin_msg(
          ADMIN_PART_CONFIG,
          0,
          ($urandom_range(
              19
          ) == 0) ? NUM_PARTICIPANTS + 3 : $urandom_range(
              NUM_PARTICIPANTS - 1
          ),
          0,
          0,
          0,
          {
            4'($urandom()), 1'b0, 2'($urandom_range(2)), 1'($urandom_range(9) != 0)
          }
      );
    end else if (pick < 92) begin
      return admin_msg(
          admin_op_e'($urandom_range(
              11, 8
          )),
          bad_instr,
          $urandom_range(
              NUM_PARTICIPANTS + 2
          ),
          0,
          0,
          0,
          8'($urandom_range(
              1))
      );
    end else begin
      return admin_msg(
          admin_op_e'(($urandom_range(
              1
          ) == 0) ? 0 : $urandom_range(
              255, 12
          )),
          instrument,
          0,
          0,
          0,
          0,
          0
      );
    end
  endfunction

  // driver
  logic ready_run = 1'b1;
  int ready_run_left = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!in_valid && stim_q.size() > 0 && $urandom_range(99) < valid_percent) begin
        in_msg   <= stim_q.pop_front();
        in_valid <= 1'b1;
      end
      if (stall_max > 0) begin
        if (ready_run_left == 0) begin
          ready_run = !ready_run;
          ready_run_left = ready_run ? $urandom_range(8, 1) : $urandom_range(stall_max, 20);
        end
        ready_run_left--;
        out_ready <= ready_run;
      end else begin
        out_ready <= $urandom_range(99) < ready_percent;
      end
      if (!tbl_rd_valid && init_done && $urandom_range(99) < tbl_percent) begin
        logic select;
        select = $urandom_range(1);
        tbl_rd_valid  <= 1'b1;
        tbl_rd_select <= select;
        if ($urandom_range(99) < young_read_percent) begin
          tbl_rd_index <= 16'(select ? young_part : young_instr);
        end else begin
          tbl_rd_index <= 16'($urandom_range(select ? NUM_PARTICIPANTS + 2 : NUM_INSTRUMENTS + 2));
        end
      end
    end
  end

  // checker
  int   last_take_cycle = -10;
  logic last_take_admin = 1'b0;
  int   last_take_instr = -1;

  always @(posedge clk) begin
    bit took;
    bit reread;
    bit maybe_reread;
    cycle++;
    took = 1'b0;
    if (rst_n) begin
      // promptness: the read waits only for the admin write of a command leaving stage 0
      if (tbl_rd_valid && !read_pending) begin
        read_pending = 1'b1;
        read_rise = cycle;
        read_may_wait = young_admin && place != PLACE_LATER && !(out_valid && !out_ready);
      end
      if (read_pending && !tbl_rd_done && cycle - read_rise == 2) begin
        fail($sformatf("table read of cycle %0d not done within two cycles", read_rise));
      end

      reread = 1'b0;
      maybe_reread = 1'b0;
      if (tbl_rd_done) begin
        logic [TBL_DATA_W-1:0] shown;
        logic [TBL_DATA_W-1:0] hidden;
        int delay;
        int index;
        bit wrote;
        bit stuck;
        place_e at_read;
        index = int'(tbl_rd_index);
        delay = cycle - read_rise;
        if (!tbl_rd_valid) fail("table read done without a request");
        if (delay == 2 && !read_may_wait) begin
          fail($sformatf("table read of cycle %0d waited with no admin command to write",
                         read_rise));
        end
        if (delay >= 1 && delay <= 2) read_delay[delay]++;
        if (delay > read_longest) read_longest = delay;

        // only the youngest taken command can be missing. it is judged exactly unless a cycle with
        // the output neither valid nor ready, or a read beside it that could not tell, hid its place
        shown = table_data(tbl_rd_select, index, 1'b0);
        hidden = table_data(tbl_rd_select, index, 1'b1);
        wrote = delay == 2;
        at_read = place_prev;
        if (young_admin && at_read == PLACE_UNKNOWN && !wrote && shown !== hidden) begin
          at_read = (tbl_rd_data === hidden) ? PLACE_STAGE0 : PLACE_LATER;
        end
        if (!young_admin || wrote || at_read == PLACE_LATER) begin
          if (tbl_rd_data !== shown) begin
            fail($sformatf("table read %0d/%0d: %h, expected %h", tbl_rd_select, index, tbl_rd_data,
                           shown));
          end
        end else if (at_read == PLACE_STAGE0) begin
          if (tbl_rd_data !== hidden) begin
            fail($sformatf("table read %0d/%0d ahead of held admin seq %0d: %h, expected %h",
                           tbl_rd_select, index, young_seq, tbl_rd_data, hidden));
          end
          if (ready_prev) begin
            fail($sformatf("table read went ahead of the write of admin seq %0d", young_seq));
          end
        end else if (tbl_rd_data !== shown && tbl_rd_data !== hidden) begin
          fail($sformatf("table read %0d/%0d beside admin seq %0d: %h, expected %h or %h",
                         tbl_rd_select, index, young_seq, tbl_rd_data, shown, hidden));
        end
        if (young_admin && place_prev != PLACE_LATER) begin
          if (at_read == PLACE_UNKNOWN && !wrote) reads_either++;
          else reads_exact++;
        end

        // a stage 0 that cannot advance under the read reads its entries again in the next cycle,
        // and an admin command there cannot advance, or the read would have waited for its write
        if (young_admin) begin
          stuck = !wrote && at_read == PLACE_STAGE0;
          maybe_reread = !wrote && at_read == PLACE_UNKNOWN;
          if (wrote || at_read == PLACE_LATER) place = PLACE_LATER;
        end else begin
          stuck = at_read == PLACE_STAGE0 && stall_prev;
          maybe_reread = at_read == PLACE_UNKNOWN
              || (at_read == PLACE_STAGE0 && !ready_prev && !stall_prev);
        end
        if (stuck) begin
          reread = 1'b1;
          place = PLACE_STAGE0;
        end

        // reads that went ahead of a message held in stage 0
        if (stuck && young_admin) begin
          held_admins++;
          if (shown !== hidden) held_admins_changed++;
        end else if (stuck && young_gateway) begin
          held_orders++;
          if (shown !== table_data(tbl_rd_select, tbl_rd_select ? young_part : young_instr, 1'b0))
            held_orders_other++;
        end

        tbl_rd_valid <= 1'b0;
        read_pending = 1'b0;
        tbl_reads++;
      end

      if (in_valid && in_ready) begin
        expect_t e;
        if (tbl_rd_valid && !tbl_rd_done) fail("message taken in a cycle of a table read");
        took = 1'b1;
        young_admin = in_msg.sm.msg.kind == KIND_ADMIN;
        young_gateway = in_msg.sm.msg.kind == KIND_GATEWAY;
        young_seq = in_msg.sm.seq;
        young_instr = int'(in_msg.sm.msg.instrument);
        young_part = int'(in_msg.sm.msg.participant);
        young_instr_before = instr_m[(young_instr < NUM_INSTRUMENTS) ? young_instr : 0];
        young_part_before = part_m[(young_part < NUM_PARTICIPANTS) ? young_part : 0];
        e = model(in_msg);
        e.take_cycle = cycle;
        expected_q.push_back(e);
        if (last_take_admin && cycle - last_take_cycle <= 2
            && int'(in_msg.sm.msg.instrument) == last_take_instr
            && in_msg.sm.msg.kind == KIND_GATEWAY) begin
          back_to_back++;
        end
        last_take_cycle = cycle;
        last_take_admin = in_msg.sm.msg.kind == KIND_ADMIN;
        last_take_instr = int'(in_msg.sm.msg.instrument);
        in_valid <= 1'b0;
      end
      if (reject) rejects_seen++;
      if (out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          fail("output without input");
        end else begin
          expect_t e;
          e = expected_q.pop_front();
          if (e.msg.seq == young_seq) place = PLACE_LATER;
          // latency counts only without output backpressure
          if (ready_percent == 100) begin
            if (cycle - e.take_cycle > max_latency) max_latency = cycle - e.take_cycle;
            if (cycle - e.take_cycle != 18) fail($sformatf("latency %0d", cycle - e.take_cycle));
          end
          if (out_msg.hash_delta !== e.msg.hash_delta) begin
            fail($sformatf("seq %0d op %0d: hash delta %h, expected %h", out_msg.seq, e.msg.admin_op,
                           out_msg.hash_delta, e.msg.hash_delta));
          end else if (out_msg !== e.msg) begin
            fail($sformatf(
                 "seq %0d kind %0d op %0d type %0d/%0d: reason %0d phase %0d pos %0d cidx %0d trigger pos %0d cidx %0d price %0d shift %h, expected %0d %0d %0d %0d %0d %0d %0d %h",
                 out_msg.seq,
                 e.msg.kind,
                 e.msg.admin_op,
                 e.msg.msg_type,
                 e.msg.ord_type,
                 out_msg.reason,
                 out_msg.phase,
                 out_msg.pos,
                 out_msg.cidx,
                 out_msg.trigger_pos,
                 out_msg.trigger_cidx,
                 out_msg.price,
                 out_msg.ref_shift,
                 e.msg.reason,
                 e.msg.phase,
                 e.msg.pos,
                 e.msg.cidx,
                 e.msg.trigger_pos,
                 e.msg.trigger_cidx,
                 e.msg.price,
                 e.msg.ref_shift
                 ));
          end
          if (admin_error !== e.admin_error) fail("admin error pulse mismatch");
          if (e.admin_error && (admin_error_reason !== e.admin_reason
                                || admin_error_seq !== e.msg.seq)) begin
            fail($sformatf(
                 "admin error reason %0d seq %0d, expected %0d %0d",
                 admin_error_reason,
                 admin_error_seq,
                 e.admin_reason,
                 e.msg.seq
                 ));
          end
          if (e.msg.kind == KIND_GATEWAY && e.msg.reason != RSN_NONE) rejects_expected++;
          delivered++;
        end
      end else if (admin_error) begin
        fail("admin error pulse without a transfer");
      end

      // place in the next cycle: a held output holds every stage, and a ready one moves every
      // stage but a stage 0 that reads its entries again
      place_prev = place;
      if (took) begin
        place = PLACE_STAGE0;
      end else if (place != PLACE_LATER && !reread && !(out_valid && !out_ready)) begin
        place = (out_ready && !maybe_reread) ? PLACE_LATER : PLACE_UNKNOWN;
      end
      ready_prev = out_ready;
      stall_prev = out_valid && !out_ready;
    end
  end

  task automatic drain();
    while (stim_q.size() > 0 || in_valid || expected_q.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // walk every instrument through every transition, allowed and refused
  task automatic transitions(int instrument);
    phase_e path[$];
    // a path that visits every phase: CLOSED, PRE_OPEN, CONTINUOUS, HALTED, PRE_OPEN, CLOSED,
    // CONTINUOUS, CLOSING, CLOSED, CONTINUOUS, HALTED, CONTINUOUS, CLOSED, PRE_OPEN, ...
    path = '{
        PHASE_PRE_OPEN,
        PHASE_CONTINUOUS,
        PHASE_HALTED,
        PHASE_PRE_OPEN,
        PHASE_CLOSED,
        PHASE_CONTINUOUS,
        PHASE_CLOSING,
        PHASE_CLOSED,
        PHASE_CONTINUOUS,
        PHASE_HALTED,
        PHASE_CONTINUOUS,
        PHASE_CLOSED,
        PHASE_PRE_OPEN,
        PHASE_CLOSED,
        PHASE_CONTINUOUS,
        PHASE_HALTED,
        PHASE_CLOSED
    };
    foreach (path[i]) begin
      // every refused target from here first
      for (int to = 0; to < 8; to++) begin
        if (!transition_allowed(instr_m[instrument].phase, 8'(to))) begin
          stim_q.push_back(admin_msg(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, 8'(to)));
        end
      end
      stim_q.push_back(admin_msg(ADMIN_INSTR_PHASE, instrument, 0, 0, 0, 0, 8'(path[i])));
      drain();
      // a disabled instrument and a disabled participant in this phase
      begin
        alloc_msg_t order;
        order = order_msg(instrument);
        order.sm.msg.msg_type = MSG_NEW;
        order.sm.msg.participant = 0;
        stim_q.push_back(admin_msg(ADMIN_INSTR_ENABLE, instrument, 0, 0, 0, 0, 8'd0));
        stim_q.push_back(order);
        stim_q.push_back(admin_msg(ADMIN_INSTR_ENABLE, instrument, 0, 0, 0, 0, 8'd1));
        stim_q.push_back(admin_msg(ADMIN_PART_CONFIG, 0, 0, 0, 0, 0, 8'd0));
        order.sm.seq = next_seq;
        next_seq++;
        stim_q.push_back(order);
        stim_q.push_back(admin_msg(ADMIN_PART_CONFIG, 0, 0, 0, 0, 0, 8'd1));
        drain();
      end
    end
  endtask

  // enable the instruments and participants and set each instrument in some phase
  task automatic setup_tables();
    for (int p = 0; p < NUM_PARTICIPANTS; p++) begin
      stim_q.push_back(admin_msg(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, {4'(p), 1'b0, 2'(p % 3), 1'b1}));
    end
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      stim_q.push_back(admin_msg(
                       ADMIN_INSTR_TICK, i, 0, 0, qty_t'(i % 4 + 1), handle_t'(i % 3 + 1), 0));
      stim_q.push_back(admin_msg(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 8'd1));
      stim_q.push_back(admin_msg(ADMIN_INSTR_LIMITS, i, 0, 0, 100, 20, 0));
      stim_q.push_back(admin_msg(ADMIN_INSTR_PROTECT, i, 0, 0, 5, 2, 0));
    end
  endtask

  task automatic random_traffic(int count, int admin_percent, int same_instr_percent);
    int last_instr;
    last_instr = 0;
    for (int n = 0; n < count; n++) begin
      int instrument;
      int pick;
      instrument = ($urandom_range(99) < same_instr_percent) ? last_instr :
          $urandom_range(NUM_INSTRUMENTS - 1);
      last_instr = instrument;
      pick = $urandom_range(99);
      // the stimulus is drawn from the model state when queued, so keep the queue short
      while (stim_q.size() > 2) @(posedge clk);
      if (pick < admin_percent) begin
        stim_q.push_back(random_admin(instrument));
      end else if (pick < admin_percent + 5) begin
        stim_q.push_back(passing_msg());
      end else begin
        stim_q.push_back(order_msg(instrument));
      end
    end
    drain();
  endtask

  function automatic int missing_coverage();
    int missing;
    reason_e every_phase[3] = '{RSN_INSTR_DISABLED, RSN_PART_DISABLED, RSN_NONE};
    reason_e open_only[6] = '{RSN_MAX_QTY, RSN_LOT, RSN_LADDER, RSN_TICK, RSN_BAND, RSN_STORE_FULL};
    missing = 0;
    for (int ph = 0; ph < NUM_PHASES; ph++) begin
      foreach (every_phase[i]) begin
        if (reason_phase[every_phase[i]][ph] == 0) begin
          $display("not covered: reason %0d in phase %0d", every_phase[i], ph);
          missing++;
        end
      end
      if (ph != PHASE_CONTINUOUS && reason_phase[RSN_PHASE][ph] == 0) begin
        $display("not covered: PHASE in phase %0d", ph);
        missing++;
      end
      if (ph inside {PHASE_PRE_OPEN, PHASE_CONTINUOUS, PHASE_CLOSING}) begin
        foreach (open_only[i]) begin
          if (reason_phase[open_only[i]][ph] == 0) begin
            $display("not covered: reason %0d in phase %0d", open_only[i], ph);
            missing++;
          end
        end
      end
      for (int to = 0; to < 8; to++) begin
        if (transition_seen[ph][to] == 0) begin
          $display("not covered: transition %0d to %0d", ph, to);
          missing++;
        end
      end
    end
    foreach (ref_moves[i]) begin
      if (ref_moves[i] == 0) begin
        $display("not covered: reference move of sign %0d", i - 1);
        missing++;
      end
    end
    foreach (admin_reason_seen[r]) begin
      if (r inside {RSN_FIELD, RSN_INSTRUMENT, RSN_PARTICIPANT, RSN_PHASE, RSN_TICK}
          && admin_reason_seen[r] == 0) begin
        $display("not covered: admin error %0d", r);
        missing++;
      end
    end
    if (back_to_back == 0) begin
      $display("not covered: admin then order for the same instrument back to back");
      missing++;
    end
    foreach (stop_reason[r]) begin
      if (r inside {RSN_LADDER, RSN_TICK}) begin
        for (int by = 0; by < 2; by++) begin
          if (stop_reason[r][by] == 0) begin
            $display("not covered: stop type reason %0d by its %s", r, by ? "trigger" : "limit");
            missing++;
          end
        end
      end
      if (r inside {RSN_BAND, RSN_MAX_QTY, RSN_LOT, RSN_INSTR_DISABLED, RSN_PART_DISABLED}
          && stop_reason[r][0] == 0) begin
        $display("not covered: stop type reason %0d", r);
        missing++;
      end
    end
    for (int ph = 0; ph < NUM_PHASES; ph++) begin
      for (int t = 0; t < 2; t++) begin
        if (ph inside {PHASE_PRE_OPEN, PHASE_CONTINUOUS, PHASE_CLOSING} && stop_passed[ph][t] == 0)
            begin
          $display("not covered: %s passed in phase %0d", t ? "stop limit" : "stop", ph);
          missing++;
        end
      end
      if (ph inside {PHASE_CLOSED, PHASE_HALTED} && stop_phase_reject[ph] == 0) begin
        $display("not covered: stop type refused in phase %0d", ph);
        missing++;
      end
    end
    foreach (stop_replaced[t]) begin
      if (stop_replaced[t] == 0) begin
        $display("not covered: replace of type %0d passed", (t == 0) ? 0 : t + 1);
        missing++;
      end
    end
    if (trigger_beyond_band == 0 || trigger_wrapped == 0 || admin_price_ref == 0) begin
      $display("not covered: trigger beyond the band (%0d), trigger index past the wrap (%0d), admin price and position (%0d)",
               trigger_beyond_band, trigger_wrapped, admin_price_ref);
      missing++;
    end
    if (display_lot == 0 || display_kept == 0) begin
      $display("not covered: display quantity off a lot (%0d) and passed (%0d)", display_lot,
               display_kept);
      missing++;
    end
    return missing;
  endfunction

  string scenario;
  int missing;

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_msg = '0;
    out_ready = 1'b1;
    tbl_rd_valid = 1'b0;
    tbl_rd_select = 1'b0;
    tbl_rd_index = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    void'($value$plusargs("stop_percent=%d", stop_percent));
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    case (scenario)
      "random": begin
        setup_tables();
        drain();
        transitions(0);
        random_traffic(MESSAGES, 12, 30);
      end
      "hazard": begin
        // every input cycle full, output always ready: admin then order back to back
        valid_percent = 100;
        ready_percent = 100;
        tbl_percent   = 0;
        setup_tables();
        drain();
        for (int i = 0; i < NUM_INSTRUMENTS; i++) transitions(i);
        random_traffic(MESSAGES, 30, 80);
      end
      "backpressure", "readout": begin
        int admin_percent;
        if (scenario == "readout") begin
          // long held outputs and a table read in most cycles, half of them of the youngest entries
          stall_max = 200;
          tbl_percent = 60;
          young_read_percent = 50;
          admin_percent = 25;
        end else begin
          ready_percent = 30;
          tbl_percent   = 10;
          admin_percent = 15;
        end
        setup_tables();
        drain();
        transitions(1 % NUM_INSTRUMENTS);
        random_traffic(MESSAGES, admin_percent, 50);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    missing = missing_coverage();
    $display(
        "%s: %0d delivered, %0d rejects, %0d table reads, %0d back-to-back, latency %0d, %0d cycles",
        scenario, delivered, rejects_seen, tbl_reads, back_to_back, max_latency, cycle);
    $display("market orders in a call phase: %0d", call_markets);
    $display("display quantity off a lot %0d, passed %0d", display_lot, display_kept);
    $display("stop types passed: %0d stops, %0d stop limits; triggers beyond the band %0d, wrapped %0d",
             stop_passed[PHASE_CONTINUOUS][0] + stop_passed[PHASE_PRE_OPEN][0]
             + stop_passed[PHASE_CLOSING][0], stop_passed[PHASE_CONTINUOUS][1]
             + stop_passed[PHASE_PRE_OPEN][1] + stop_passed[PHASE_CLOSING][1],
             trigger_beyond_band, trigger_wrapped);
    $display("table reads done after one cycle %0d, two cycles %0d, longest %0d", read_delay[1],
             read_delay[2], read_longest);
    $display("table reads beside an admin command in flight: %0d judged exactly, %0d either way",
             reads_exact, reads_either);
    $display("table reads ahead of a held order %0d (another entry %0d), of a held admin command %0d (entry changed %0d)",
             held_orders, held_orders_other, held_admins, held_admins_changed);
    if (scenario == "readout" && (held_orders_other == 0 || held_admins_changed == 0)) begin
      fail("no table read went ahead of a held order and of a held admin command");
    end
    if (rejects_seen != rejects_expected)
      fail($sformatf("%0d reject pulses, expected %0d", rejects_seen, rejects_expected));
    if (missing != 0) fail($sformatf("%0d coverage bins missing", missing));
    $display("%s: %0d nonzero instrument hash deltas", scenario, hash_deltas);
    finish_test(delivered > 0 && hash_deltas > 0 && call_markets > 0);
  end

endmodule
