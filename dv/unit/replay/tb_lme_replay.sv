module tb_lme_replay
  import lme_pkg::*;
#(
    parameter int RECORDS  = 3000,
    parameter int EPISODES = 80
);

  localparam int WATCHDOG = 60 * RECORDS + 600 * EPISODES + 20000;
  localparam logic [63:0] CRC_POLY_REFLECTED = 64'hC96C_5795_D787_0F42;
  localparam logic [63:0] CRC_CHECK_VALUE = 64'h995D_C9BB_DF19_39FA;

  typedef enum int {
    FAULT_FRAME_FIRST,
    FAULT_FRAME_LAST,
    FAULT_CHECK,
    FAULT_GAP,
    FAULT_PAST_ORDER,
    FAULT_PAST_CORE,
    FAULT_FRAME_SECOND
  } fault_e;

  // journal record fields, as laid out in the record table
  typedef struct {
    logic [3:0]  kind;
    logic [3:0]  msg_type;
    logic        side;
    logic [1:0]  ord_type;
    logic [1:0]  tif;
    logic        late;
    logic        handle_valid;
    logic [3:0]  port;
    logic [7:0]  reason;
    logic [15:0] participant;
    logic [15:0] instrument;
    logic [63:0] seq;
    logic [63:0] timestamp;
    logic [63:0] price;
    logic [63:0] clord_id;
    logic [31:0] qty;
    logic [31:0] handle;
    logic [31:0] release_delta;
    logic [47:0] core_cycle;
    logic [15:0] stp_group;
    logic [7:0]  scope;
    logic [7:0]  admin_op;
    logic        extended;
    logic [31:0] display_qty;
    logic [63:0] trigger;
  } fields_t;

  typedef struct {
    logic [255:0] data;
    logic         last;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n;
  logic replay;
  logic rpl_tvalid;
  logic rpl_tready;
  logic [255:0] rpl_tdata;
  logic rpl_tlast;
  logic out_valid;
  logic out_ready;
  alloc_msg_t out_msg;
  cycle_t core_cycle;
  logic error;
  logic [7:0] error_code;
  logic active;
  logic taken_valid;
  cycle_t taken_cycle;
  logic due_valid;
  logic [JNL_CYCLE_W-1:0] due_cycle;

  logic drv_tvalid;
  logic [255:0] drv_tdata;
  logic drv_tlast;

  logic jnl_valid;
  core_msg_t jnl_msg;
  cycle_t jnl_cycle;
  logic jnl_room;
  logic jnl_tvalid;
  logic [255:0] jnl_tdata;
  logic jnl_tlast;

  bit roundtrip = 1'b0;

  always #5 clk = !clk;

  assign rpl_tvalid = roundtrip ? jnl_tvalid : drv_tvalid;
  assign rpl_tdata  = roundtrip ? jnl_tdata : drv_tdata;
  assign rpl_tlast  = roundtrip ? jnl_tlast : drv_tlast;

  lme_replay u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_replay     (replay),
      .i_rpl_tvalid (rpl_tvalid),
      .o_rpl_tready (rpl_tready),
      .i_rpl_tdata  (rpl_tdata),
      .i_rpl_tlast  (rpl_tlast),
      .o_valid      (out_valid),
      .i_ready      (out_ready),
      .o_msg        (out_msg),
      .i_core_cycle (core_cycle),
      .i_taken_valid(taken_valid),
      .i_taken_cycle(taken_cycle),
      .o_due_valid  (due_valid),
      .o_due_cycle  (due_cycle),
      .o_error      (error),
      .o_error_code (error_code),
      .o_active     (active)
  );

  lme_journal u_journal (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_replay(1'b0),
      .i_valid (jnl_valid),
      .i_msg   (jnl_msg),
      .i_cycle (jnl_cycle),
      .o_room  (jnl_room),
      .o_tvalid(jnl_tvalid),
      .i_tready(roundtrip && rpl_tready),
      .o_tdata (jnl_tdata),
      .o_tlast (jnl_tlast)
  );

  int errors = 0;
  int cycle = 0;
  int delivered = 0;
  int dues_taken = 0;
  // core cycles of the records delivered and not yet taken, as the dispatcher would take them
  logic [JNL_CYCLE_W-1:0] due_q[$];
  int beats_taken = 0;
  int fault_count[7];
  int stop_three_beat = 0;
  int iceberg_three_beat = 0;
  int jnl_records_checked = 0;
  int jnl_stop_records = 0;
  int jnl_iceberg_records = 0;
  // journal records expected on the stream in the round trips, and the beats of the one arriving
  logic [767:0] jnl_expected_q[$];
  logic [767:0] jnl_assembly;
  int jnl_beat = 0;
  string scenario;

  // stream driver and output knobs
  beat_t beat_q[$];
  bit drv_offer = 1'b0;
  bit force_offer = 1'b0;
  int gap_percent = 20;
  int ready_percent = 80;
  int core_percent = 50;

  // continuation of the stream while replay stays up
  bit stream_open = 1'b0;
  seq_t stream_seq;
  logic [47:0] stream_cycle;

  // expected outputs, oldest first
  alloc_msg_t expected_q[$];

  // core cycle jump that makes the next record late
  bit jump_armed = 1'b0;
  seq_t jump_seq;
  cycle_t jump_value;

  // output timing
  int first_out_cycle = -1;
  int last_out_cycle = -1;
  int first_accept_cycle = -1;

  // journal source
  int jnl_total = 0;
  int jnl_sent = 0;
  int jnl_percent = 60;
  int jnl_spacing = 2;
  int jnl_take_cycle = 0;
  seq_t jnl_seq;
  cycle_t jnl_counter;

  `include "tb_common.svh"

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // reference check field: bit-serial CRC-64/XZ, data bit 0 first
  function automatic logic [63:0] crc64_xz(logic [767:0] data, int bits);
    logic [63:0] state;
    logic feedback;
    state = '1;
    for (int i = 0; i < bits; i++) begin
      feedback = state[0] ^ data[i];
      state = state >> 1;
      if (feedback) state = state ^ CRC_POLY_REFLECTED;
    end
    return ~state;
  endfunction

  // the check covers bits [495:0], then the third beat when there is one
  function automatic logic [767:0] checked_bits(logic [767:0] r);
    return {r[767:512], r[495:0]};
  endfunction

  function automatic int checked_width(logic [767:0] r);
    return r[14] ? 752 : 496;
  endfunction

  function automatic logic [767:0] pack_record(fields_t f);
    logic [767:0] r;
    r          = '0;
    r[3:0]     = f.kind;
    r[7:4]     = f.msg_type;
    r[8]       = f.side;
    r[9]       = f.ord_type[0];
    r[11:10]   = f.tif;
    r[12]      = f.late;
    r[13]      = f.handle_valid;
    r[14]      = f.extended;
    r[15]      = f.ord_type[1];
    r[19:16]   = f.port;
    r[31:24]   = f.reason;
    r[47:32]   = f.participant;
    r[63:48]   = f.instrument;
    r[127:64]  = f.seq;
    r[191:128] = f.timestamp;
    r[255:192] = f.price;
    r[319:256] = f.clord_id;
    r[351:320] = f.qty;
    r[383:352] = f.handle;
    r[415:384] = f.release_delta;
    r[463:416] = f.core_cycle;
    r[479:464] = f.stp_group;
    r[487:480] = f.scope;
    r[495:488] = f.admin_op;
    if (f.extended) begin
      r[543:512] = f.display_qty;
      r[607:544] = f.trigger;
    end
    r[511:496] = 16'(crc64_xz(checked_bits(r), checked_width(r)));
    return r;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic fields_t random_fields(seq_t seq, logic [47:0] core);
    fields_t f;
    f.kind = 4'($urandom_range(3));
    f.msg_type = 4'($urandom_range(4));
    f.side = 1'($urandom());
    f.ord_type = 2'($urandom());
    f.tif = 2'($urandom_range(2));
    f.late = 1'($urandom());
    f.handle_valid = f.kind == 4'(KIND_GATEWAY) && f.msg_type == 4'(MSG_NEW) &&
        $urandom_range(3) != 0;
    f.port = 4'($urandom());
    f.reason = f.kind == 4'(KIND_REJECT) ? 8'($urandom_range(1, 9)) : 8'd0;
    // a reason on another kind is not journaled and must not be rebuilt
    if ($urandom_range(9) == 0) f.reason = 8'($urandom());
    f.participant = 16'($urandom());
    f.instrument = 16'($urandom());
    f.seq = seq;
    f.timestamp = random64();
    f.price = random64();
    f.clord_id = random64();
    f.qty = $urandom();
    f.handle = $urandom();
    f.release_delta = $urandom_range(1) ? 32'($urandom_range(20_000)) : $urandom();
    f.core_cycle = core;
    f.stp_group = 16'($urandom());
    f.scope = 8'($urandom());
    f.admin_op = f.kind == 4'(KIND_ADMIN) ? 8'($urandom_range(11)) : 8'd0;
    // a gateway new order or replace has a third beat with D, or with the trigger of a stop
    // type, which may be zero
    f.extended = 1'b0;
    f.display_qty = '0;
    f.trigger = '0;
    if (f.kind == 4'(KIND_GATEWAY) && f.msg_type inside {4'(MSG_NEW), 4'(MSG_REPLACE)}) begin
      if (f.ord_type[1]) begin
        f.extended = 1'b1;
        f.trigger = $urandom_range(4) == 0 ? '0 : random64();
      end else if ($urandom_range(2) == 0) begin
        f.extended = 1'b1;
        f.display_qty = $urandom() | 32'h1;
      end
    end
    return f;
  endfunction

  function automatic alloc_msg_t expect_from_fields(fields_t f);
    alloc_msg_t m;
    m                    = '0;
    m.sm.msg.kind        = kind_e'(f.kind);
    m.sm.msg.reason      = f.kind == 4'(KIND_REJECT) ? reason_e'(f.reason) : RSN_NONE;
    m.sm.msg.port        = f.port;
    m.sm.msg.msg_type    = msg_type_e'(8'(f.msg_type));
    m.sm.msg.side        = side_e'(f.side);
    m.sm.msg.ord_type    = ord_type_e'(f.ord_type);
    m.sm.msg.tif         = tif_e'(f.tif);
    m.sm.msg.participant = f.participant;
    m.sm.msg.instrument  = f.instrument;
    m.sm.msg.clord_id    = f.clord_id;
    m.sm.msg.price       = f.price;
    m.sm.msg.trigger     = f.extended ? f.trigger : '0;
    m.sm.msg.qty         = f.qty;
    m.sm.msg.display     = f.extended ? f.display_qty : '0;
    m.sm.msg.handle      = f.handle_valid ? '0 : f.handle;
    m.sm.msg.stp_group   = f.stp_group;
    m.sm.msg.scope       = f.scope;
    m.sm.msg.admin_op    = admin_op_e'(f.admin_op);
    m.sm.msg.timestamp   = f.timestamp;
    m.sm.seq             = f.seq;
    m.sm.late            = f.late;
    m.sm.release_time    = f.timestamp + 64'(signed'(f.release_delta));
    m.handle_valid       = f.handle_valid;
    m.handle             = f.handle_valid ? f.handle : '0;
    m.replay_cycle       = 64'(f.core_cycle);
    return m;
  endfunction

  // the extended bit of the record table
  function automatic bit journal_extended(core_msg_t c);
    return c.kind == KIND_GATEWAY && c.msg_type inside {MSG_NEW, MSG_REPLACE}
        && (c.display != '0 || c.ord_type inside {ORD_STOP, ORD_STOP_LIMIT});
  endfunction

  // the journal record of a core message taken at a core cycle, from the record table
  function automatic logic [767:0] journal_record(core_msg_t c, cycle_t taken);
    fields_t f;
    longint delta;
    delta = longint'(c.release_time - c.timestamp);
    f.kind = c.kind;
    f.msg_type = c.msg_type[3:0];
    f.side = c.side;
    f.ord_type = c.ord_type;
    f.tif = c.tif;
    f.late = c.late;
    f.handle_valid = c.handle_valid;
    f.port = c.port;
    f.reason = c.kind == KIND_REJECT ? c.reason : 8'd0;
    f.participant = c.participant;
    f.instrument = c.instrument;
    f.seq = c.seq;
    f.timestamp = c.timestamp;
    f.price = c.price;
    f.clord_id = c.clord_id;
    f.qty = c.qty;
    f.handle = c.handle;
    if (delta > 64'sh7FFF_FFFF) f.release_delta = 32'h7FFF_FFFF;
    else if (delta < -64'sh8000_0000) f.release_delta = 32'h8000_0000;
    else f.release_delta = delta[31:0];
    f.core_cycle = taken[JNL_CYCLE_W-1:0];
    f.stp_group = c.stp_group;
    f.scope = c.scope;
    f.admin_op = c.admin_op;
    f.extended = journal_extended(c);
    f.display_qty = f.extended ? c.display : '0;
    f.trigger = f.extended ? c.trigger : '0;
    return pack_record(f);
  endfunction

  // the rebuilt message for a core message that went through the journal
  function automatic alloc_msg_t expect_from_core(core_msg_t c, cycle_t taken);
    alloc_msg_t m;
    longint delta;
    logic [31:0] delta_sat;
    delta = longint'(c.release_time - c.timestamp);
    if (delta > 64'sh7FFF_FFFF) delta_sat = 32'h7FFF_FFFF;
    else if (delta < -64'sh8000_0000) delta_sat = 32'h8000_0000;
    else delta_sat = delta[31:0];
    m                    = '0;
    m.sm.msg.kind        = c.kind;
    m.sm.msg.reason      = c.kind == KIND_REJECT ? c.reason : RSN_NONE;
    m.sm.msg.port        = c.port;
    m.sm.msg.msg_type    = msg_type_e'(8'(c.msg_type[3:0]));
    m.sm.msg.side        = c.side;
    m.sm.msg.ord_type    = c.ord_type;
    m.sm.msg.tif         = c.tif;
    m.sm.msg.participant = c.participant;
    m.sm.msg.instrument  = c.instrument;
    m.sm.msg.clord_id    = c.clord_id;
    m.sm.msg.price       = c.price;
    m.sm.msg.qty         = c.qty;
    m.sm.msg.handle      = c.handle_valid ? '0 : c.handle;
    if (journal_extended(c)) begin
      m.sm.msg.display = c.display;
      m.sm.msg.trigger = c.trigger;
    end
    m.sm.msg.stp_group   = c.stp_group;
    m.sm.msg.scope       = c.scope;
    m.sm.msg.admin_op    = c.admin_op;
    m.sm.msg.timestamp   = c.timestamp;
    m.sm.seq             = c.seq;
    m.sm.late            = c.late;
    m.sm.release_time    = c.timestamp + 64'(signed'(delta_sat));
    m.handle_valid       = c.handle_valid;
    m.handle             = c.handle_valid ? c.handle : '0;
    m.replay_cycle       = 64'(taken[JNL_CYCLE_W-1:0]);
    return m;
  endfunction

  function automatic core_msg_t random_core(seq_t seq);
    core_msg_t c;
    logic [1023:0] bits;
    bits = random_wide();
    c = bits[$bits(core_msg_t)-1:0];
    c.kind = kind_e'($urandom_range(3));
    c.msg_type = msg_type_e'($urandom_range(4));
    c.tif = tif_e'($urandom_range(2));
    if ($urandom_range(1)) c.display = '0;
    if ($urandom_range(1)) c.trigger = '0;
    c.seq = seq;
    c.timestamp = random64();
    case ($urandom_range(
        9
    ))
      0: c.release_time = c.timestamp + 64'h0000_0001_0000_0000 + 64'($urandom());
      1: c.release_time = c.timestamp - 64'h0000_0001_0000_0000 - 64'($urandom());
      2: c.release_time = c.timestamp - 64'($urandom_range(5000));
      default: c.release_time = c.timestamp + 64'($urandom_range(20_000));
    endcase
    return c;
  endfunction

  function automatic string describe(alloc_msg_t m);
    return $sformatf(
        "kind %0d rsn %0d port %0d type %0d side %0d ord %0d tif %0d part %h instr %h clord %h px %h trig %h qty %h disp %h mh %h stp %h scope %h op %0d ts %h seq %h late %0d rel %h hv %0d h %h cyc %h",
        m.sm.msg.kind,
        m.sm.msg.reason,
        m.sm.msg.port,
        m.sm.msg.msg_type,
        m.sm.msg.side,
        m.sm.msg.ord_type,
        m.sm.msg.tif,
        m.sm.msg.participant,
        m.sm.msg.instrument,
        m.sm.msg.clord_id,
        m.sm.msg.price,
        m.sm.msg.trigger,
        m.sm.msg.qty,
        m.sm.msg.display,
        m.sm.msg.handle,
        m.sm.msg.stp_group,
        m.sm.msg.scope,
        m.sm.msg.admin_op,
        m.sm.msg.timestamp,
        m.sm.seq,
        m.sm.late,
        m.sm.release_time,
        m.handle_valid,
        m.handle,
        m.replay_cycle
    );
  endfunction

  // monitor: handshakes at the clock edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) due_q.delete();
    if (rst_n) begin
      if (!roundtrip && drv_offer && rpl_tvalid && rpl_tready) begin
        void'(beat_q.pop_front());
        drv_offer = 1'b0;
        beats_taken++;
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
      end
      // the journal stream against the record table, beat by beat
      if (roundtrip && jnl_tvalid && rpl_tready) begin
        jnl_assembly[256*jnl_beat+:256] = jnl_tdata;
        if (jnl_beat == 0) jnl_assembly[767:256] = '0;
        if (jnl_expected_q.size() == 0) begin
          fail("journal beat without a record taken");
        end else if (jnl_tlast != (jnl_beat == (jnl_expected_q[0][14] ? 2 : 1))) begin
          fail($sformatf("journal tlast %0d on beat %0d", jnl_tlast, jnl_beat));
        end
        jnl_beat++;
        if (jnl_tlast || jnl_beat == 3) begin
          if (jnl_expected_q.size() != 0) begin
            if (jnl_assembly !== jnl_expected_q[0]) begin
              fail($sformatf("journal record\n  got  %h\n  want %h", jnl_assembly,
                             jnl_expected_q[0]));
            end
            if (jnl_expected_q[0][14] && jnl_expected_q[0][15]) jnl_stop_records++;
            if (jnl_expected_q[0][14] && !jnl_expected_q[0][15]) jnl_iceberg_records++;
            jnl_records_checked++;
            void'(jnl_expected_q.pop_front());
          end
          jnl_beat = 0;
        end
      end
      if (roundtrip && jnl_valid) begin
        jnl_expected_q.push_back(journal_record(jnl_msg, jnl_cycle));
        expected_q.push_back(expect_from_core(jnl_msg, jnl_cycle));
        jnl_sent++;
        jnl_take_cycle = cycle;
        jnl_seq++;
      end
      if (out_valid && out_ready) begin
        if (out_msg.sm.msg.display != '0) iceberg_three_beat++;
        if (out_msg.sm.msg.kind == KIND_GATEWAY && out_msg.sm.msg.msg_type inside {MSG_NEW, MSG_REPLACE}
            && out_msg.sm.msg.ord_type inside {ORD_STOP, ORD_STOP_LIMIT}) begin
          stop_three_beat++;
        end
        if (expected_q.size() == 0) begin
          fail($sformatf("unexpected output: %s", describe(out_msg)));
        end else begin
          if (out_msg !== expected_q[0]) begin
            fail($sformatf(
                 "output mismatch\n  got  %s\n  want %s", describe(out_msg), describe(expected_q[0])
                 ));
          end
          void'(expected_q.pop_front());
        end
        delivered++;
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
      end
      // the oldest record noted is the oldest delivered and not taken, else the one offered
      if (replay && due_q.size() != 0 && (!due_valid || due_cycle !== due_q[0])) begin
        fail($sformatf("due %0d cycle %0d, expected %0d of %0d delivered", due_valid, due_cycle,
                       due_q[0], due_q.size()));
      end else if (replay && due_q.size() == 0 && out_valid
                   && (!due_valid || due_cycle !== out_msg.replay_cycle[JNL_CYCLE_W-1:0])) begin
        fail($sformatf("due %0d cycle %0d, expected the offered record's %0d", due_valid,
                       due_cycle, out_msg.replay_cycle));
      end
      if (replay && taken_valid) begin
        if (!due_valid || due_q.size() == 0 || due_cycle !== due_q[0]) begin
          fail($sformatf("take of core cycle %0d: due valid %0d, cycle %0d", taken_cycle, due_valid,
                         due_cycle));
        end
        if (due_q.size() != 0) void'(due_q.pop_front());
        dues_taken++;
      end
      if (replay && out_valid && out_ready) due_q.push_back(out_msg.replay_cycle[JNL_CYCLE_W-1:0]);
      if (!replay) due_q.delete();
      if (!replay && (rpl_tready || out_valid || active)) begin
        fail("tready, valid or active outside replay");
      end
      if (error && (rpl_tready || active)) fail("tready or active with an error");
      if (active !== (replay && !error)) fail("active does not follow replay and error");
    end
  end

  // driver: inputs change at the falling edge
  always @(negedge clk) begin
    if (jump_armed && out_valid && out_msg.sm.seq == jump_seq) begin
      if (core_cycle < jump_value) core_cycle = jump_value;
      jump_armed = 1'b0;
    end else if (expected_q.size() != 0 && core_cycle < expected_q[0].replay_cycle) begin
      if ($urandom_range(99) < 2) core_cycle = expected_q[0].replay_cycle;
      else if ($urandom_range(99) < core_percent) core_cycle++;
    end

    if (!drv_offer && beat_q.size() != 0 && (force_offer || $urandom_range(
            99
        ) >= gap_percent)) begin
      drv_offer = 1'b1;
    end
    force_offer = 1'b0;
    drv_tvalid  = drv_offer;
    drv_tdata   = drv_offer ? beat_q[0].data : random_wide();
    drv_tlast   = drv_offer ? beat_q[0].last : 1'($urandom());
    out_ready   = $urandom_range(99) < ready_percent;
    taken_valid = replay && rst_n && due_valid && due_q.size() != 0
        && $urandom_range(99) < ready_percent;
    taken_cycle = taken_valid ? cycle_t'(due_cycle) : {$urandom(), $urandom()};

    jnl_valid   = 1'b0;
    jnl_msg     = random_core(jnl_seq);
    jnl_cycle   = jnl_counter;
    if (roundtrip && rst_n && jnl_sent < jnl_total && jnl_room && $urandom_range(
            99
        ) < jnl_percent && cycle + 1 - jnl_take_cycle >= jnl_spacing) begin
      jnl_valid = 1'b1;
    end
    jnl_counter = jnl_counter + 1 + (($urandom_range(99) < 3) ? 64'($urandom_range(1 << 20)) : 0);
  end

  // main sequence steps just after the rising edge
  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic flush();
    stream_open = 1'b0;
    beat_q.delete();
    drv_offer = 1'b0;
    expected_q.delete();
    jump_armed = 1'b0;
  endtask

  // a three-beat record carries its tlast on the third beat, and second_last then marks the
  // second beat
  task automatic queue_record(logic [767:0] r, bit first_last = 1'b0, bit last = 1'b1,
                              bit second_last = 1'b0);
    beat_q.push_back('{data: r[255:0], last: first_last});
    if (r[14]) begin
      beat_q.push_back('{data: r[511:256], last: second_last});
      beat_q.push_back('{data: r[767:512], last: last});
    end else begin
      beat_q.push_back('{data: r[511:256], last: last});
    end
  endtask

  function automatic int beats_of(fields_t f);
    return f.extended ? 3 : 2;
  endfunction

  // records of one stream: consecutive seq from a random start, rising core cycles
  task automatic make_stream(int count, output fields_t f[$]);
    seq_t seq;
    logic [47:0] next_cycle;
    if (stream_open) begin
      seq = stream_seq;
      next_cycle = stream_cycle + 48'($urandom_range(1, 6));
    end else begin
      seq = $urandom_range(3) == 0 ? random64() : seq_t'($urandom());
      next_cycle = 48'(core_cycle) + 48'($urandom_range(20));
      if ($urandom_range(4) == 0) next_cycle = next_cycle + 48'($urandom());
    end
    f.delete();
    for (int i = 0; i < count; i++) begin
      f.push_back(random_fields(seq, next_cycle));
      stream_seq   = seq + 1;
      stream_cycle = next_cycle;
      seq++;
      next_cycle = next_cycle + 48'($urandom_range(1, 6));
    end
    stream_open = 1'b1;
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while ((expected_q.size() != 0 || beat_q.size() != 0) && waited < limit) begin
      step();
      waited++;
    end
    if (expected_q.size() != 0 || beat_q.size() != 0) begin
      fail($sformatf(
           "stream not drained: %0d records and %0d beats left", expected_q.size(), beat_q.size()));
    end
  endtask

  task automatic drop_replay(int cycles);
    replay = 1'b0;
    flush();
    step();
    if (error || error_code != 0) fail("error not cleared by leaving replay");
    step(cycles - 1);
    replay = 1'b1;
  endtask

  task automatic pick_knobs();
    gap_percent   = $urandom_range(3) == 0 ? 0 : $urandom_range(70);
    ready_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(10, 100);
    core_percent  = $urandom_range(90);
  endtask

  // beats of the records queued after the first, the span of their outputs at full rate
  int span_beats = 0;

  task automatic queue_good(int count);
    fields_t f[$];
    make_stream(count, f);
    span_beats = 0;
    foreach (f[i]) begin
      queue_record(pack_record(f[i]));
      expected_q.push_back(expect_from_fields(f[i]));
      if (i > 0) span_beats += beats_of(f[i]);
    end
  endtask

  // good records only
  task automatic run_stream(int count);
    queue_good(count);
    wait_drained(40 * count + 200);
    if (error) fail($sformatf("unexpected error %0d", error_code));
  endtask

  task automatic run_fault(fault_e fault);
    fields_t f[$];
    logic [767:0] r;
    int count;
    int k;
    int waited;
    logic [7:0] want;
    int bit_index;

    count = $urandom_range(1, 24);
    if (fault inside {FAULT_GAP, FAULT_PAST_ORDER} && count < 2) count = 2;
    k = (fault inside {FAULT_GAP, FAULT_PAST_ORDER}) ? $urandom_range(1, count - 1) :
        $urandom_range(0, count - 1);
    make_stream(count, f);

    case (fault)
      FAULT_GAP: begin
        f[k].seq = f[k-1].seq + 2 + seq_t'($urandom_range(3) == 0 ? $urandom() : 0);
        if ($urandom_range(3) == 0) f[k].seq = f[k-1].seq;
      end
      FAULT_PAST_ORDER: begin
        f[k].core_cycle = f[k-1].core_cycle - 48'($urandom_range(2));
      end
      FAULT_PAST_CORE: begin
        if (k == 0) begin
          f[0].core_cycle = 48'(core_cycle) - 48'($urandom_range(1, 5));
        end else begin
          jump_seq   = f[k-1].seq;
          jump_value = 64'(f[k].core_cycle) + 64'($urandom_range(1, 4));
          jump_armed = 1'b1;
        end
      end
      FAULT_FRAME_SECOND: begin
        f[k].kind = 4'(KIND_GATEWAY);
        f[k].msg_type = $urandom_range(1) ? 4'(MSG_NEW) : 4'(MSG_REPLACE);
        f[k].extended = 1'b1;
        // an iceberg's third beat or a stop type's
        if ($urandom_range(1)) begin
          f[k].ord_type = 2'($urandom_range(3, 2));
          f[k].display_qty = '0;
          f[k].trigger = random64();
        end else begin
          f[k].ord_type = 2'(ORD_LIMIT);
          f[k].display_qty = $urandom() | 32'h1;
          f[k].trigger = '0;
        end
      end
      default: ;
    endcase

    foreach (f[i]) begin
      r = pack_record(f[i]);
      // any checked bit but the extended bit, which would make a framing fault instead
      if (i == k && fault == FAULT_CHECK) begin
        do begin
          bit_index = $urandom_range(r[14] ? 767 : 511);
          if (bit_index != 14) r[bit_index] = !r[bit_index];
        end while (r[511:496] == 16'(crc64_xz(
            checked_bits(r), checked_width(r)
        )));
      end
      queue_record(r, i == k && fault == FAULT_FRAME_FIRST, !(i == k && fault == FAULT_FRAME_LAST),
                   i == k && fault == FAULT_FRAME_SECOND);
      if (i < k) expected_q.push_back(expect_from_fields(f[i]));
    end

    case (fault)
      FAULT_FRAME_FIRST, FAULT_FRAME_LAST, FAULT_FRAME_SECOND: want = RPL_ERR_FRAMING;
      FAULT_CHECK: want = RPL_ERR_CHECK;
      FAULT_GAP: want = RPL_ERR_GAP;
      default: want = RPL_ERR_PAST;
    endcase

    waited = 0;
    while ((expected_q.size() != 0 || !error) && waited < 60 * count + 200) begin
      step();
      waited++;
    end
    if (expected_q.size() != 0)
      fail($sformatf("%0d good records ahead of the fault lost", expected_q.size()));
    if (!error) fail($sformatf("fault %s not reported", fault.name()));
    else if (error_code != want) begin
      fail($sformatf("fault %s reported as %0d, want %0d", fault.name(), error_code, want));
    end
    fault_count[fault]++;

    // stopped: the monitor flags any further output or tready
    ready_percent = 100;
    step($urandom_range(5, 30));
    if (!error || error_code != want) fail("error not sticky");
    drop_replay($urandom_range(1, 3));
  endtask

  task automatic run_drop(int count);
    int wait_cycles;
    queue_good(count);
    wait_cycles = $urandom_range(0, 2 * count + 10);
    for (int i = 0; i < wait_cycles && (expected_q.size() != 0 || beat_q.size() != 0); i++) step();
    if (error) fail($sformatf("unexpected error %0d", error_code));
    drop_replay($urandom_range(1, 3));
  endtask

  task automatic run_reset(int count);
    int release_cycle;
    queue_good(count);
    step($urandom_range(0, 2 * count + 10));
    rst_n = 1'b0;
    flush();
    if ($urandom_range(1)) replay = 1'b0;
    step($urandom_range(1, 3));

    // a new stream whose first beat is offered in the first cycle after reset
    queue_good(count);
    force_offer = 1'b1;
    first_accept_cycle = -1;
    rst_n = 1'b1;
    replay = 1'b1;
    release_cycle = cycle;
    step();
    if (first_accept_cycle != release_cycle + 1) begin
      fail($sformatf(
           "first beat after reset not taken at once (cycle %0d, reset left at %0d)",
           first_accept_cycle,
           release_cycle
           ));
    end
    wait_drained(40 * count + 200);
    if (error) fail($sformatf("unexpected error %0d", error_code));
  endtask

  task automatic run_rate(int count);
    gap_percent = 0;
    ready_percent = 100;
    first_out_cycle = -1;
    queue_good(count);
    wait_drained(4 * count + 20);
    if (last_out_cycle - first_out_cycle != span_beats) begin
      fail($sformatf(
           "%0d records took %0d cycles, want %0d",
           count,
           last_out_cycle - first_out_cycle,
           span_beats
           ));
    end else begin
      $display("rate: %0d records of %0d beats after the first in %0d cycles", count, span_beats,
               last_out_cycle - first_out_cycle + 2);
    end
  endtask

  task automatic run_roundtrip(int count);
    int waited = 0;
    roundtrip = 1'b1;
    jnl_total = count;
    while ((jnl_sent < jnl_total || expected_q.size() != 0) && waited < 40 * count + 500) begin
      if (waited % 500 == 0) begin
        ready_percent = $urandom_range(10, 100);
        jnl_percent   = $urandom_range(10, 100);
      end
      step();
      waited++;
    end
    if (jnl_sent != jnl_total || expected_q.size() != 0) begin
      fail($sformatf(
           "round trip: %0d of %0d journaled, %0d not rebuilt",
           jnl_sent,
           jnl_total,
           expected_q.size()
           ));
    end
    if (error) fail($sformatf("unexpected error %0d", error_code));
  endtask

  initial begin
    logic [511:0] text;
    fault_e fault;
    bit fixed_fault;

    rst_n = 1'b0;
    replay = 1'b0;
    core_cycle = 64'd100;
    out_ready = 1'b0;
    drv_tvalid = 1'b0;
    drv_tdata = '0;
    drv_tlast = 1'b0;
    jnl_valid = 1'b0;
    jnl_msg = '0;
    jnl_cycle = '0;
    jnl_seq = seq_t'($urandom());
    jnl_counter = 64'($urandom_range(1 << 30));
    foreach (fault_count[i]) fault_count[i] = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";

    // reference check field on the standard check string
    text = '0;
    for (int i = 0; i < 9; i++) text[8*i+:8] = 8'h31 + 8'(i);
    if (crc64_xz(text, 72) != CRC_CHECK_VALUE) fail("reference CRC-64/XZ model is wrong");

    step(4);
    rst_n  = 1'b1;
    replay = 1'b1;
    step(2);

    case (scenario)
      "random": begin
        for (int done = 0; done < RECORDS;) begin
          int count;
          count = $urandom_range(20, 300);
          pick_knobs();
          run_stream(count);
          done += count;
          if ($urandom_range(3) == 0) drop_replay($urandom_range(1, 3));
        end
      end
      "rate": begin
        run_rate(RECORDS);
      end
      "errors": begin
        string name;
        fixed_fault = 1'b0;
        if ($value$plusargs("fault=%s", name)) begin
          fixed_fault = 1'b1;
          fault = fault.first();
          while (fault.name() != name && fault != fault.last()) fault = fault.next();
          if (fault.name() != name) fail($sformatf("unknown fault %s", name));
        end
        for (int e = 0; e < EPISODES; e++) begin
          pick_knobs();
          if ($urandom_range(2) == 0) run_stream($urandom_range(1, 30));
          if (!fixed_fault) fault = fault_e'($urandom_range(fault.num() - 1));
          run_fault(fault);
        end
      end
      "drop": begin
        for (int e = 0; e < EPISODES; e++) begin
          pick_knobs();
          run_drop($urandom_range(1, 40));
          if ($urandom_range(1)) run_stream($urandom_range(1, 20));
        end
      end
      "reset": begin
        for (int e = 0; e < EPISODES; e++) begin
          pick_knobs();
          run_reset($urandom_range(1, 30));
        end
      end
      "roundtrip": begin
        run_roundtrip(RECORDS);
      end
      "roundtrip_burst": begin
        jnl_spacing = 1;
        run_roundtrip(RECORDS);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    step(10);
    $display("%s: %0d records taken from the due list", scenario, dues_taken);
    $display("%s: %0d records delivered, %0d beats taken, faults %p", scenario, delivered,
             beats_taken, fault_count);
    $display("%s: %0d records with a display quantity, %0d stop types", scenario,
             iceberg_three_beat, stop_three_beat);
    if (roundtrip) begin
      $display("%s: %0d journal records checked, %0d of a stop type and %0d icebergs", scenario,
               jnl_records_checked, jnl_stop_records, jnl_iceberg_records);
    end
    finish_test(delivered > 0 && ((iceberg_three_beat > 0 && stop_three_beat > 0)
        || scenario inside {"errors", "drop"})
        && (!roundtrip || (jnl_records_checked == jnl_total && jnl_stop_records > 0
        && jnl_iceberg_records > 0)));
  end

endmodule
