module lme_seq
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS = 8,
    parameter int HOLD_DEPTH   = 512
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  time_ns_t                    i_time,
    input  logic     [ HOLD_W_BITS-1:0] i_hold_w,
    input  logic                        i_replay,
    input  logic                        i_rpl_take,
    input  seq_t                        i_rpl_seq,
    input  logic     [NUM_GATEWAYS-1:0] i_hold_valid,
    output logic     [NUM_GATEWAYS-1:0] o_hold_ready,
    input  msg_t     [NUM_GATEWAYS-1:0] i_hold_msg,
    input  logic     [NUM_GATEWAYS-1:0] i_rej_valid,
    output logic     [NUM_GATEWAYS-1:0] o_rej_ready,
    input  msg_t     [NUM_GATEWAYS-1:0] i_rej_msg,
    input  logic                        i_admin_valid,
    output logic                        o_admin_ready,
    output logic                        o_admin_room,
    input  msg_t                        i_admin_msg,
    output logic                        o_valid,
    input  logic                        i_ready,
    output seq_msg_t                    o_msg,
    output logic                        o_late,
    output logic                        o_idle,
    output logic                        o_init_done
);

  localparam int PORT_INDEX_W = (NUM_GATEWAYS > 1) ? $clog2(NUM_GATEWAYS) : 1;
  localparam int KEY_W = TIME_W + PORT_W;
  localparam int LIMIT_W = TIME_W + 1;
  localparam int FALL_COUNT_W = $clog2(SEQ_W_FALL_CYCLES + 1);
  localparam int IMMEDIATE_DEPTH = 4;
  localparam int SOURCES = NUM_GATEWAYS + 1;
  localparam int SOURCE_INDEX_W = $clog2(SOURCES);
  localparam int QUEUE_IN_DEPTH = 4;
  localparam int QUEUE_OUT_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(HOLD_DEPTH + QUEUE_IN_DEPTH + QUEUE_OUT_DEPTH + 1);

  // The time input arrives late in the cycle, so it is registered before any arithmetic, and
  // the wide compares on times are made in two halves side by side instead of one carry chain
  // over all the bits.
  localparam int TIME_LOW_W = TIME_W / 2;

  // time_a is at most time_b
  function automatic logic time_not_above(time_ns_t time_a, time_ns_t time_b);
    return (time_a[TIME_W-1:TIME_LOW_W] < time_b[TIME_W-1:TIME_LOW_W])
        || ((time_a[TIME_W-1:TIME_LOW_W] == time_b[TIME_W-1:TIME_LOW_W])
            && (time_a[TIME_LOW_W-1:0] <= time_b[TIME_LOW_W-1:0]));
  endfunction

  // A queue entry leaves out the reason and admin_op of a held message, which are zero for a
  // gateway message and a marker alike, and its port, which is the queue's own. It keeps the
  // window W of its push, the late window W_L of that cycle, from which the late rule's bound
  // timestamp + W (65 bits) is added again behind the head. That keeps an entry within two
  // 256-bit macro columns, where the whole message would take three.
  typedef struct packed {
    kind_e kind;
    msg_type_e msg_type;
    side_e side;
    ord_type_e ord_type;
    tif_e tif;
    part_t participant;
    instr_t instrument;
    clord_t clord_id;
    price_t price;
    price_t trigger;
    qty_t qty;
    qty_t display;
    handle_t handle;
    stp_group_t stp_group;
    logic [7:0] scope;
    time_ns_t timestamp;
    time_ns_t arrival;
    port_t slot;
    logic [HOLD_W_BITS-1:0] w;
  } entry_t;

  // the reason, admin_op and port are dropped, and the assertions check them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t to_entry(msg_t msg, logic [HOLD_W_BITS-1:0] w);
    entry_t entry;
    entry.kind = msg.kind;
    entry.msg_type = msg.msg_type;
    entry.side = msg.side;
    entry.ord_type = msg.ord_type;
    entry.tif = msg.tif;
    entry.participant = msg.participant;
    entry.instrument = msg.instrument;
    entry.clord_id = msg.clord_id;
    entry.price = msg.price;
    entry.trigger = msg.trigger;
    entry.qty = msg.qty;
    entry.display = msg.display;
    entry.handle = msg.handle;
    entry.stp_group = msg.stp_group;
    entry.scope = msg.scope;
    entry.timestamp = msg.timestamp;
    entry.arrival = msg.arrival;
    entry.slot = msg.slot;
    entry.w = w;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the window is read beside the message, by the late rule
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic msg_t from_entry(entry_t entry, port_t port);
    msg_t msg;
    msg.kind = entry.kind;
    msg.reason = RSN_NONE;
    msg.port = port;
    msg.msg_type = entry.msg_type;
    msg.side = entry.side;
    msg.ord_type = entry.ord_type;
    msg.tif = entry.tif;
    msg.participant = entry.participant;
    msg.instrument = entry.instrument;
    msg.clord_id = entry.clord_id;
    msg.price = entry.price;
    msg.trigger = entry.trigger;
    msg.qty = entry.qty;
    msg.display = entry.display;
    msg.handle = entry.handle;
    msg.stp_group = entry.stp_group;
    msg.scope = entry.scope;
    msg.admin_op = ADMIN_NONE;
    msg.timestamp = entry.timestamp;
    msg.arrival = entry.arrival;
    msg.slot = entry.slot;
    return msg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // hold-back queues
  entry_t [NUM_GATEWAYS-1:0] head_entry;
  msg_t [NUM_GATEWAYS-1:0] head;
  logic [NUM_GATEWAYS-1:0][LIMIT_W-1:0] late_limit_r;
  logic [NUM_GATEWAYS-1:0] head_valid;
  logic [NUM_GATEWAYS-1:0] pop;
  logic [NUM_GATEWAYS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [NUM_GATEWAYS-1:0] queue_empty;
  logic [NUM_GATEWAYS-1:0] queue_full;
  logic [NUM_GATEWAYS-1:0] queue_busy;
  logic [NUM_GATEWAYS-1:0][KEY_W-1:0] head_key;

  // settling of the compare tree
  logic [NUM_GATEWAYS-1:0] head_valid_prev_r;
  logic [NUM_GATEWAYS-1:0] pop_prev_r;
  logic [NUM_GATEWAYS-1:0] head_new;
  logic [NUM_GATEWAYS-1:0] head_new_prev_r;
  logic [NUM_GATEWAYS-1:0] port_settled;
  logic settled;
  logic [NUM_GATEWAYS-1:0] ripe_r;
  logic [NUM_GATEWAYS-1:0] late_r;

  // windows and release horizon
  time_ns_t time_r;
  time_ns_t time_prev_r;
  logic [TIME_W:0] time_step;
  logic [HOLD_W_BITS-1:0] advance;
  logic [HOLD_W_BITS-1:0] wl_r;
  logic [HOLD_W_BITS-1:0] wl_room;
  logic [HOLD_W_BITS-1:0] wl_nxt;
  logic wl_fall;
  logic [FALL_COUNT_W-1:0] fall_count_r;
  logic [FALL_COUNT_W-1:0] fall_count_nxt;
  logic [HOLD_W_BITS-1:0] wr_r;
  logic [HOLD_W_BITS-1:0] wr_nxt;
  logic [TIME_W:0] reach;
  time_ns_t reach_floor;
  time_ns_t horizon_r;

  // merge
  logic tree_valid;
  logic [PORT_INDEX_W-1:0] tree_index;
  logic [NUM_GATEWAYS-1:0] late_head;
  logic [NUM_GATEWAYS-1:0] late_grant;
  logic [PORT_INDEX_W-1:0] late_index;
  logic late_any;
  logic held_ready;
  logic [PORT_INDEX_W-1:0] held_index;
  msg_t held_pick;
  logic held_late;

  // immediate queue
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_grant;
  logic [SOURCE_INDEX_W-1:0] source_index;
  msg_t source_msg;
  logic immediate_push;
  logic immediate_room;
  logic immediate_valid;
  logic immediate_pop;
  msg_t immediate_msg;
  logic [$clog2(IMMEDIATE_DEPTH+1)-1:0] immediate_count;
  logic immediate_empty;
  logic immediate_full;

  // release
  logic out_open;
  logic load;
  logic take_immediate;
  logic last_immediate_r;
  seq_t seq_r;
  logic out_valid_r;
  seq_msg_t out_msg_r;
  logic late_pulse_r;
  logic init_done_r;

  function automatic port_t rank_of(port_t port, port_t slot);
    logic [PORT_W:0] wide_port;
    wide_port = {1'b0, port};
    if (wide_port >= {1'b0, slot}) begin
      return port_t'(wide_port - {1'b0, slot});
    end
    return port_t'(wide_port + (PORT_W + 1)'(NUM_GATEWAYS) - {1'b0, slot});
  endfunction

  // per port queue
  for (genvar p = 0; p < NUM_GATEWAYS; p++) begin : g_port
    lme_fifo_sram #(
        .WIDTH    ($bits(entry_t)),
        .DEPTH    (HOLD_DEPTH),
        .IN_DEPTH (QUEUE_IN_DEPTH),
        .OUT_DEPTH(QUEUE_OUT_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_hold_valid[p]),
        .o_ready(o_hold_ready[p]),
        .i_data (to_entry(i_hold_msg[p], wl_r)),
        .o_valid(head_valid[p]),
        .i_ready(pop[p]),
        .o_data (head_entry[p]),
        .o_count(queue_count[p]),
        .o_empty(queue_empty[p]),
        .o_full (queue_full[p])
    );

    assign head[p] = from_entry(head_entry[p], port_t'(p));
    assign queue_busy[p] = queue_count[p] != '0;
    assign head_key[p] = {head[p].timestamp, rank_of(port_t'(p), head[p].slot)};
    assign late_head[p] = head_valid[p] && late_r[p];

    // the tree output is two cycles old, so a head that changed in either of
    // the last two cycles is not yet visible and holds every release
    assign head_new[p] = (head_valid[p] != head_valid_prev_r[p]) || pop_prev_r[p];
    assign port_settled[p] = !head_new[p] && !head_new_prev_r[p] && !(queue_busy[p] && !head_valid[p]);

    // late limit timestamp + W one cycle after the head, the late flag one cycle after that, and
    // the ripe flag (timestamp at most the release horizon) one cycle after the head
    // The flags are worked out here rather than at the push, to keep the adder and the compares
    // off the input path. They are held low while the head is new, so that the late limit of the
    // head before it is never used, and a head is settled for two cycles before it is released,
    // so both describe it by then.
    always_ff @(posedge i_clk) begin
      late_limit_r[p] <= {1'b0, head[p].timestamp} + LIMIT_W'(head_entry[p].w);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ripe_r[p] <= 1'b0;
        late_r[p] <= 1'b0;
      end else begin
        ripe_r[p] <= head_valid[p] && !head_new[p] && time_not_above(head[p].timestamp, horizon_r);
        late_r[p] <= head_valid[p] && !head_new[p]
            && (({1'b0, head[p].arrival} + LIMIT_W'(SEQ_D_NS)) > late_limit_r[p]);
      end
    end
  end

  assign settled = &port_settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_prev_r <= '0;
      pop_prev_r <= '0;
      head_new_prev_r <= '0;
    end else begin
      head_valid_prev_r <= head_valid;
      pop_prev_r <= pop;
      head_new_prev_r <= head_new;
    end
  end

  // Windows. time_r is i_time of the previous cycle and time_prev_r that of the cycle before.
  // The late window W_L grows by the advance time_r - time_prev_r, which is the step that
  // time_prev_r takes into the next cycle, and the horizon is built from time_prev_r - W_R, so
  // the horizon stands still while a raise lifts W_R. W_L follows a HOLD_W that is not
  // above it in the next cycle, and the release window W_R keeps its value (or W_L's, if that
  // grows past it) for SEQ_W_FALL_CYCLES cycles after each fall of W_L.
  assign time_step = {1'b0, time_r} - {1'b0, time_prev_r};

  always_comb begin
    if (!init_done_r || time_step[TIME_W]) begin
      advance = '0;
    end else if (time_step[TIME_W-1:HOLD_W_BITS] != '0) begin
      advance = '1;
    end else begin
      advance = time_step[HOLD_W_BITS-1:0];
    end
  end

  assign wl_room = i_hold_w - wl_r;
  assign wl_fall = i_hold_w < wl_r;
  assign wl_nxt = ((i_hold_w <= wl_r) || (advance >= wl_room)) ? i_hold_w : wl_r + advance;
  assign fall_count_nxt = wl_fall ? FALL_COUNT_W'(SEQ_W_FALL_CYCLES)
      : (fall_count_r != '0) ? fall_count_r - 1'b1 : '0;
  assign wr_nxt = ((fall_count_nxt != '0) && (wr_r > wl_nxt)) ? wr_r : wl_nxt;

  assign reach = {1'b0, time_prev_r} - LIMIT_W'(wr_r);
  assign reach_floor = reach[TIME_W] ? '0 : reach[TIME_W-1:0];

  always_ff @(posedge i_clk) begin
    time_r <= i_time;
    time_prev_r <= time_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wl_r <= '0;
      wr_r <= '0;
      fall_count_r <= '0;
      horizon_r <= '0;
    end else begin
      wl_r <= wl_nxt;
      wr_r <= wr_nxt;
      fall_count_r <= fall_count_nxt;
      if (!time_not_above(reach_floor, horizon_r)) begin
        horizon_r <= reach_floor;
      end
    end
  end

  // smallest (timestamp, rank) among the heads
  lme_seq_merge #(
      .N    (NUM_GATEWAYS),
      .KEY_W(KEY_W)
  ) u_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_valid),
      .i_key  (head_key),
      .o_valid(tree_valid),
      .o_index(tree_index)
  );

  // late heads go first, in turn
  lme_rr_arb #(
      .N(NUM_GATEWAYS)
  ) u_late_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (late_head),
      .i_advance    (load && !take_immediate && late_any),
      .o_grant      (late_grant),
      .o_grant_index(late_index)
  );

  assign late_any = |late_grant;
  assign held_ready = settled && (late_any || (tree_valid && ripe_r[tree_index]));
  assign held_index = late_any ? late_index : tree_index;
  assign held_pick = head[held_index];
  assign held_late = late_r[held_index];

  // immediate queue, fed in turn by the ingress rejects and the register file
  assign source_valid = {i_admin_valid, i_rej_valid};

  lme_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (source_valid),
      .i_advance    (immediate_push),
      .o_grant      (source_grant),
      .o_grant_index(source_index)
  );

  assign source_msg = (32'(source_index) == NUM_GATEWAYS) ? i_admin_msg : i_rej_msg[source_index[PORT_INDEX_W-1:0]];
  assign immediate_push = (|source_valid) && immediate_room;
  assign o_rej_ready = source_grant[NUM_GATEWAYS-1:0] & {NUM_GATEWAYS{immediate_room}};
  assign o_admin_ready = source_grant[NUM_GATEWAYS] && immediate_room;
  assign o_admin_room = immediate_room;

  lme_fifo #(
      .WIDTH($bits(msg_t)),
      .DEPTH(IMMEDIATE_DEPTH)
  ) u_immediate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(immediate_push),
      .o_ready(immediate_room),
      .i_data (source_msg),
      .o_valid(immediate_valid),
      .i_ready(immediate_pop),
      .o_data (immediate_msg),
      .o_count(immediate_count),
      .o_empty(immediate_empty),
      .o_full (immediate_full)
  );

  // release into an empty output register only, so transfers are at least two
  // cycles apart, and the two sources go in turn when both wait; nothing is released while
  // CTRL.REPLAY is set, so that an admin command that waits takes the number after the last
  // replayed record
  assign out_open = !out_valid_r && !i_replay;
  assign take_immediate = immediate_valid && (!held_ready || !last_immediate_r);
  assign load = out_open && (immediate_valid || held_ready);
  assign immediate_pop = load && take_immediate;

  always_comb begin
    pop = '0;
    if (load && !take_immediate) begin
      pop[held_index] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      last_immediate_r <= 1'b0;
      seq_r <= seq_t'(1);
      late_pulse_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      if (load) begin
        out_valid_r <= 1'b1;
        last_immediate_r <= take_immediate;
      end else if (i_ready) begin
        out_valid_r <= 1'b0;
      end
      // live numbers follow each replayed record that the allocator takes
      if (i_rpl_take) begin
        seq_r <= i_rpl_seq + seq_t'(1);
      end else if (load) begin
        seq_r <= seq_r + seq_t'(1);
      end
      late_pulse_r <= load && !take_immediate && held_late;
      init_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_msg_r.msg <= take_immediate ? immediate_msg : held_pick;
      out_msg_r.late <= !take_immediate && held_late;
      out_msg_r.seq <= seq_r;
      out_msg_r.release_time <= i_time;
    end
  end

  assign o_valid = out_valid_r;
  assign o_msg = out_msg_r;
  assign o_late = late_pulse_r;
  // nothing in a queue, the output register or at an input, in the same cycle
  assign o_idle = !(|queue_busy) && immediate_empty && !out_valid_r && !(|i_hold_valid)
      && !(|i_rej_valid) && !i_admin_valid;
  assign o_init_done = init_done_r;

  // merge order: a held message leaves from a head, and one that is not late only
  // with the smallest key of every head, with a timestamp at most the release horizon,
  // and while no queue holds a key the tree has not seen
  logic [NUM_GATEWAYS-1:0] key_not_above;
  logic merge_release;
  logic merge_order_ok;

  always_comb begin
    for (int p = 0; p < NUM_GATEWAYS; p++) begin
      key_not_above[p] = !head_valid[p] || (head_key[held_index] <= head_key[p]);
    end
  end

  assign merge_release = load && !take_immediate;
  assign merge_order_ok = !merge_release || (head_valid[held_index] && (held_late
      || ((&key_not_above) && !(|(queue_busy & ~head_valid))
          && (held_pick.timestamp <= horizon_r))));

  if ($bits(entry_t) > 2 * 256) begin : g_entry_width
    $error("lme_seq: a queue entry of %0d bits takes a third macro column", $bits(entry_t));
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (merge_order_ok);
    end
  end
`else
  // assertions
  a_merge_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_order_ok);

  a_pop_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pop
  ) && ((pop & ~head_valid) == '0));

  a_held_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && !take_immediate |-> head_valid[held_index] && settled);

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> !load);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_msg
  ));

  a_seq_gap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> o_msg.seq + seq_t'(1) == seq_r);

  a_seq_replay_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpl_take |=> seq_r == $past(i_rpl_seq) + seq_t'(1));

  a_no_load_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay |-> !load);

  a_replay_take_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rpl_take |-> i_replay);

  a_release_window_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_r >= wl_r);

  a_horizon_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> horizon_r >= $past(horizon_r));

  a_late_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> wl_r <= $past(i_hold_w));

  a_immediate_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rej_ready & i_rej_valid, o_admin_ready && i_admin_valid}
  ));

  a_immediate_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      immediate_full == (32'(immediate_count) == IMMEDIATE_DEPTH));

  for (genvar p = 0; p < NUM_GATEWAYS; p++) begin : g_port_check
    a_slot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hold_valid[p] && o_hold_ready[p] |-> 32'(i_hold_msg[p].slot) < NUM_GATEWAYS);

    a_queue_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_full[p] |-> !queue_empty[p]);

    a_held_fields_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hold_valid[p] && o_hold_ready[p]
        |-> i_hold_msg[p].reason == RSN_NONE && i_hold_msg[p].admin_op == ADMIN_NONE);

    a_held_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hold_valid[p] && o_hold_ready[p] |-> i_hold_msg[p].port == port_t'(p));
  end
`endif

endmodule
