  // register bus with random channel timing, in live operation and in replay

  // The specification bounds no register response, so every access must be offered its response within 2,000
  // cycles of its first valid. A miss ends the test at once, because the bus is then stuck.
  localparam int REGBUS_BOUND = 2000;
  localparam int REGBUS_QUEUE = 4;
  localparam logic [1:0] REGBUS_OKAY = 2'b00;
  localparam logic [1:0] REGBUS_SLVERR = 2'b10;
  localparam logic [15:0] REGBUS_ARG5 = REG_CMD_ARG0 + 16'd20;
  localparam int REGBUS_COUNTERS = 8;
  localparam int REGBUS_TABLE_WORDS = 9;

  typedef enum int {
    REGBUS_LIVE,
    REGBUS_REPLAY,
    REGBUS_REPLAY_FAULT,
    REGBUS_REPLAY_ERROR
  } regbus_mode_e;

  typedef enum int {
    REGBUS_RW,
    REGBUS_RO,
    REGBUS_W1C,
    REGBUS_CMD,
    REGBUS_UNMAPPED
  } regbus_kind_e;

  typedef struct {
    logic [15:0] key;
    logic [31:0] value;
    longint unsigned launched;
    longint unsigned done;
  } regbus_write_t;

  typedef struct {
    logic [7:0] op;
    logic [31:0] args[6];
  } regbus_command_t;

  // state of the bus and of what the registers must hold
  regbus_mode_e regbus_mode = REGBUS_LIVE;
  bit regbus_watch = 0;
  bit regbus_write_busy = 0;
  bit regbus_read_busy = 0;
  int regbus_spell_percent = 15;
  logic [31:0] regbus_value[logic [15:0]];
  logic [3:0] regbus_known[logic [15:0]];
  regbus_write_t regbus_log[int];
  int regbus_next_write = 0;
  logic [31:0] regbus_last_data;

  // table readout loaded while no command could change it, and the hash readout since reset
  bit regbus_table_fresh = 0;
  bit regbus_table_pending = 0;
  int regbus_table_load_count = 0;
  logic [31:0] regbus_table[REGBUS_TABLE_WORDS];
  bit regbus_hash_loaded = 0;

  // counters: the last value read since reset, and the engine's count less the model's after a replay
  longint unsigned regbus_counter_seen[REGBUS_COUNTERS];
  longint regbus_counter_offset[REGBUS_COUNTERS];
  longint unsigned regbus_admin_errors_base = 0;
  bit regbus_error_since_reset = 0;

  // commands of the replay under way
  int regbus_replay_commands = 0;
  regbus_command_t regbus_queued[$];

  // journal since the last reset: records fed or journaled before the tap's mark, and the feed of a replay
  jnl_bits_t regbus_history[$];
  jnl_beat_t regbus_history_thirds[$];
  int regbus_tap_mark = 0;
  jnl_bits_t regbus_feed_records[$];
  jnl_beat_t regbus_feed_thirds[$];
  bit regbus_feed_done = 0;

  // tallies for the cover lines
  longint unsigned regbus_ops = 0;
  longint unsigned regbus_reads = 0;
  longint unsigned regbus_writes = 0;
  longint unsigned regbus_slverr_writes = 0;
  longint unsigned regbus_slverr_reads = 0;
  longint unsigned regbus_order_count[3] = '{0, 0, 0};
  longint unsigned regbus_overlap_cycles = 0;
  longint unsigned regbus_b_stalls = 0;
  longint unsigned regbus_table_judged[2] = '{0, 0};
  longint unsigned regbus_r_stalls = 0;
  longint unsigned regbus_live_commands = 0;
  longint unsigned regbus_queued_total = 0;
  longint unsigned regbus_refused_total = 0;
  longint unsigned regbus_replays[3] = '{0, 0, 0};
  longint unsigned regbus_worst[4] = '{0, 0, 0, 0};
  int regbus_commands_seen[int];

  // ---------------------------------------------------------------- bus rules on the engine's side

  longint unsigned regbus_aw_count = 0;
  longint unsigned regbus_w_count = 0;
  longint unsigned regbus_b_count = 0;
  longint unsigned regbus_ar_count = 0;
  longint unsigned regbus_r_count = 0;
  bit regbus_b_held = 0;
  logic [1:0] regbus_b_held_resp;
  bit regbus_r_held = 0;
  logic [33:0] regbus_r_held_beat;

  always @(posedge clk)
    if (!sys.rst_n || !regbus_watch) begin
      regbus_aw_count = 0;
      regbus_w_count = 0;
      regbus_b_count = 0;
      regbus_ar_count = 0;
      regbus_r_count = 0;
      regbus_b_held = 0;
      regbus_r_held = 0;
    end else begin
      if ($isunknown({axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid}))
        fail("register bus handshake output unknown");
      if (regbus_b_held && (!axil.bvalid || axil.bresp != regbus_b_held_resp))
        fail("write response withdrawn or changed while bready was low");
      if (regbus_r_held && (!axil.rvalid || {axil.rresp, axil.rdata} != regbus_r_held_beat))
        fail("read data withdrawn or changed while rready was low");
      if (axil.bvalid && regbus_b_count >= (regbus_aw_count < regbus_w_count ? regbus_aw_count : regbus_w_count))
        fail("write response with no write address and data taken before it");
      if (axil.rvalid && regbus_r_count >= regbus_ar_count) fail("read data with no read address taken before it");
      if (axil.awvalid && axil.awready) regbus_aw_count++;
      if (axil.wvalid && axil.wready) regbus_w_count++;
      if (axil.bvalid && axil.bready) regbus_b_count++;
      if (axil.arvalid && axil.arready) regbus_ar_count++;
      if (axil.rvalid && axil.rready) regbus_r_count++;
      regbus_b_held = axil.bvalid && !axil.bready;
      regbus_b_held_resp = axil.bresp;
      regbus_r_held = axil.rvalid && !axil.rready;
      regbus_r_held_beat = {axil.rresp, axil.rdata};
      if (regbus_write_busy && regbus_read_busy) regbus_overlap_cycles++;
    end

  // ---------------------------------------------------------------- register map

  function automatic regbus_kind_e regbus_kind_of(logic [15:0] key);
    if (key inside {REG_ID, REG_BUILD, REG_STATUS, REG_ADMIN_ERROR}) return REGBUS_RO;
    if (key inside {REG_CTRL, REG_HOLD_W, REG_IRQ_ENABLE, REG_TBL_INDEX, REG_TBL_SELECT, REG_HASH_INSTR})
      return REGBUS_RW;
    if (key == REG_IRQ_STATUS) return REGBUS_W1C;
    if (key >= REG_RATE_WINDOW && key < REG_RATE_WINDOW + 16'(8 * NG)) return REGBUS_RW;
    if (key >= REG_CMD_ARG0 && key <= REGBUS_ARG5) return REGBUS_RW;
    if (key == REG_CMD) return REGBUS_CMD;
    if (key >= REG_TBL_DATA0 && key < REG_TBL_DATA0 + 16'(4 * REGBUS_TABLE_WORDS)) return REGBUS_RO;
    if (key inside {REG_HASH_LO, REG_HASH_HI, REG_HASH_EPOCH}) return REGBUS_RO;
    if (key >= REG_COUNTER && key < REG_COUNTER + 16'(8 * REGBUS_COUNTERS)) return REGBUS_RO;
    return REGBUS_UNMAPPED;
  endfunction

  // fields of a read-write register; the rest reads as 0
  function automatic logic [31:0] regbus_mask_of(logic [15:0] key);
    if (key == REG_CTRL || key == REG_TBL_SELECT) return 32'h1;
    if (key == REG_HOLD_W) return 32'h3FFF;
    if (key == REG_IRQ_ENABLE) return 32'h3;
    if (key == REG_TBL_INDEX || key == REG_HASH_INSTR) return 32'hFFFF;
    if (key >= REG_RATE_WINDOW && key < REG_CMD_ARG0) return key[2] ? 32'hFFFF : 32'hFFFF_FFFF;
    return 32'hFFFF_FFFF;
  endfunction

  // what a read-write register holds after a write with these strobes
  function automatic logic [31:0] regbus_stored(logic [15:0] key, logic [31:0] old, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    if (key == REG_HOLD_W && merged > HOLD_W_MAX_NS) merged = 32'(HOLD_W_MAX_NS);
    return merged & regbus_mask_of(key);
  endfunction

  function automatic logic [31:0] regbus_byte_mask(logic [3:0] bytes);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{bytes[b]}};
    return mask;
  endfunction

  // bits [1:0] of an address are ignored, so they are drawn at random now and then
  function automatic logic [15:0] regbus_address(logic [15:0] key);
    return $urandom_range(99) < 30 ? key | 16'($urandom_range(3)) : key;
  endfunction

  // addresses that no reading of the register map can take for mapped
  function automatic logic [15:0] regbus_unmapped();
    case ($urandom_range(5))
      0: return 16'h0A0 + 16'(4 * $urandom_range(23));
      1: return 16'h11C + 16'(4 * $urandom_range(8));
      2: return 16'h16C + 16'(4 * $urandom_range(4));
      3: return 16'h190 + 16'(4 * $urandom_range(27));
      4: return 16'h240 + 16'(4 * $urandom_range(100));
      default: return 16'h1000 + 16'(4 * $urandom_range(14000));
    endcase
  endfunction

  // the values a read of `key` launched at `launched` may return, besides what the register held then
  function automatic void regbus_values_during(logic [15:0] key, longint unsigned launched,
                                               ref logic [31:0] values[$]);
    foreach (regbus_log[id])
      if (regbus_log[id].key == key && (regbus_log[id].done == 0 || regbus_log[id].done >= launched))
        values.push_back(regbus_log[id].value);
  endfunction

  function automatic bit regbus_written_during(logic [15:0] key, longint unsigned launched);
    logic [31:0] values[$];
    regbus_values_during(key, launched, values);
    return values.size() != 0;
  endfunction

  function automatic void regbus_prune();
    int old[$];
    foreach (regbus_log[id])
      if (regbus_log[id].done != 0 && regbus_log[id].done + 64 < cycle) old.push_back(id);
    foreach (old[k]) regbus_log.delete(old[k]);
  endfunction

  // registers after reset: CTRL, HOLD_W and the rate settings are 0, the others unknown until written
  function automatic void regbus_after_reset();
    regbus_value.delete();
    regbus_known.delete();
    regbus_log.delete();
    regbus_value[REG_CTRL] = 0;
    regbus_known[REG_CTRL] = 4'hF;
    regbus_value[REG_HOLD_W] = 0;
    regbus_known[REG_HOLD_W] = 4'hF;
    for (int p = 0; p < NG; p++) begin
      regbus_value[REG_RATE_WINDOW+16'(8*p)] = 0;
      regbus_known[REG_RATE_WINDOW+16'(8*p)] = 4'hF;
      regbus_value[REG_RATE_LIMIT+16'(8*p)] = 0;
      regbus_known[REG_RATE_LIMIT+16'(8*p)] = 4'hF;
    end
    regbus_table_stale();
    regbus_hash_loaded = 0;
    regbus_error_since_reset = 0;
    foreach (regbus_counter_seen[c]) regbus_counter_seen[c] = 0;
    regbus_mode = REGBUS_LIVE;
  endfunction

  function automatic logic [31:0] regbus_shadow(logic [15:0] key);
    return regbus_value.exists(key) ? regbus_value[key] : 32'h0;
  endfunction

  function automatic logic [3:0] regbus_bytes_known(logic [15:0] key);
    return regbus_known.exists(key) ? regbus_known[key] : 4'h0;
  endfunction

  // ---------------------------------------------------------------- channel drivers

  function automatic bit regbus_ready(ref int spell);
    if (spell > 0) begin
      spell--;
      return 1'b0;
    end
    if ($urandom_range(99) < regbus_spell_percent) begin
      spell = $urandom_range(11);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic regbus_stuck(string what);
    $display("ERROR: %s not answered within %0d cycles, mode %s, at cycle %0d", what, REGBUS_BOUND,
             regbus_mode.name(), cycle);
    $display("note: %0d register accesses done before it, %0d commands queued and %0d refused in replays",
             regbus_ops, regbus_queued_total, regbus_refused_total);
    $display("TEST FAILED");
    $finish;
  endtask

  // One write. The address and data are offered in either order or together, up to four cycles apart, and
  // bready is held low for random spells. A HOLD_W value reaches the model in the cycle the write is taken,
  // not at the response, which the host may hold off, because the sequencer applies it from then on.
  task automatic regbus_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, string what,
                              output logic [1:0] resp, output longint unsigned latency, input bit hold = 0,
                              input logic [31:0] hold_value = 0);
    int aw_at;
    int w_at;
    int step;
    int spell;
    int order;
    bit aw_done;
    bit w_done;
    bit offered;
    longint unsigned start;
    order = $urandom_range(2);
    case (order)
      0: begin
        aw_at = $urandom_range(2);
        w_at = aw_at + $urandom_range(1, 4);
      end
      1: begin
        w_at = $urandom_range(2);
        aw_at = w_at + $urandom_range(1, 4);
      end
      default: begin
        aw_at = $urandom_range(2);
        w_at = aw_at;
      end
    endcase
    regbus_order_count[order]++;
    spell = 0;
    aw_done = 0;
    w_done = 0;
    offered = 0;
    latency = 0;
    start = cycle + longint'(aw_at < w_at ? aw_at : w_at);
    host.set_write(addr, data, strb);
    step = 0;
    forever begin
      host.set_pin(PIN_AWVALID, !aw_done && step >= aw_at);
      host.set_pin(PIN_WVALID, !w_done && step >= w_at);
      host.set_pin(PIN_BREADY, regbus_ready(spell));
      @(posedge clk);
      if (axil.bvalid && !offered) begin
        offered = 1;
        latency = cycle - start;
      end
      if (axil.awvalid && axil.awready) aw_done = 1;
      if (axil.wvalid && axil.wready) w_done = 1;
      if (hold && aw_done && w_done) begin
        hold = 0;
        model.set_hold_w(hold_value, cycle);
        hold_w = hold_value;
      end
      if (axil.bvalid && !axil.bready) regbus_b_stalls++;
      if (axil.bvalid && axil.bready) begin
        resp = axil.bresp;
        break;
      end
      if (!offered && cycle > start + REGBUS_BOUND)
        regbus_stuck($sformatf("%s (write of %08h to %03h, strobes %b, address %s, data %s)", what, data, addr, strb,
                               aw_done ? "taken" : "not taken", w_done ? "taken" : "not taken"));
      step++;
    end
    host.set_pin(PIN_AWVALID, 1'b0);
    host.set_pin(PIN_WVALID, 1'b0);
    host.set_pin(PIN_BREADY, 1'b0);
  endtask

  // one read, with rready low for random spells, also before the data comes
  task automatic regbus_read(logic [15:0] addr, string what, output logic [31:0] data, output logic [1:0] resp,
                             output longint unsigned latency);
    int ar_at;
    int step;
    int spell;
    bit ar_done;
    bit offered;
    longint unsigned start;
    ar_at = $urandom_range(3);
    spell = 0;
    ar_done = 0;
    offered = 0;
    latency = 0;
    start = cycle + longint'(ar_at);
    host.set_read(addr);
    step = 0;
    forever begin
      host.set_pin(PIN_ARVALID, !ar_done && step >= ar_at);
      host.set_pin(PIN_RREADY, regbus_ready(spell));
      @(posedge clk);
      if (axil.rvalid && !offered) begin
        offered = 1;
        latency = cycle - start;
      end
      if (axil.arvalid && axil.arready) ar_done = 1;
      if (axil.rvalid && !axil.rready) regbus_r_stalls++;
      if (axil.rvalid && axil.rready) begin
        data = axil.rdata;
        resp = axil.rresp;
        break;
      end
      if (!offered && cycle > start + REGBUS_BOUND)
        regbus_stuck($sformatf("%s (read of %03h, address %s)", what, addr, ar_done ? "taken" : "not taken"));
      step++;
    end
    host.set_pin(PIN_ARVALID, 1'b0);
    host.set_pin(PIN_RREADY, 1'b0);
  endtask

  // ---------------------------------------------------------------- write operations

  function automatic void regbus_worst_of(int which, longint unsigned latency);
    if (latency > regbus_worst[which]) regbus_worst[which] = latency;
  endfunction

  // the table readout that a TBL_INDEX write now loads, when no command can change the table meanwhile
  function automatic void regbus_table_load(logic [31:0] index_word);
    int index;
    bit participant;
    regbus_table_stale();
    if (regbus_mode != REGBUS_LIVE || model.admin.size() != 0 || regbus_bytes_known(REG_TBL_SELECT) == 0)
      return;
    index = int'(index_word[15:0]);
    participant = regbus_shadow(REG_TBL_SELECT) & 32'h1;
    foreach (regbus_table[w]) regbus_table[w] = 0;
    if (participant) begin
      ref_part p;
      if (index >= NUM_PARTICIPANTS) index = 0;
      p = model.part[index];
      regbus_table[0] = {24'h0, 4'(p.home), 1'b0, 2'(p.mode), p.enable};
    end else begin
      ref_instr in;
      if (index >= NUM_INSTRUMENTS) index = 0;
      in = model.instr[index];
      regbus_table[0] = {28'h0, 3'(in.phase), in.enable};
      regbus_table[1] = 32'(in.tick);
      regbus_table[2] = 32'(in.lot);
      regbus_table[3] = in.ref_price[31:0];
      regbus_table[4] = in.ref_price[63:32];
      regbus_table[5] = 32'(in.band);
      regbus_table[6] = 32'(in.max_qty);
      regbus_table[7] = 32'(in.protect);
      regbus_table[8] = 32'(in.min_alloc);
    end
    regbus_table_pending = 1;
  endfunction

  function automatic void regbus_table_stale();
    regbus_table_fresh = 0;
    regbus_table_pending = 0;
    regbus_table_load_count++;
  endfunction

  task automatic regbus_write_op(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, regbus_command_t command);
    logic [15:0] key;
    regbus_kind_e kind;
    logic [1:0] want;
    logic [1:0] resp;
    logic [31:0] after;
    longint unsigned latency;
    int id;
    int count;
    string what;
    key = {addr[15:2], 2'b00};
    kind = regbus_kind_of(key);
    want = kind == REGBUS_UNMAPPED ? REGBUS_SLVERR : REGBUS_OKAY;
    id = -1;
    count = 0;
    what = $sformatf("write to %03h", key);

    if (kind == REGBUS_RW) begin
      logic [3:0] known;
      known = regbus_bytes_known(key) | strb;
      id = regbus_next_write++;
      after = regbus_stored(key, regbus_shadow(key), data, strb);
      regbus_log[id] = '{key: key, value: after, launched: cycle, done: 0};
      if (key == REG_TBL_SELECT) regbus_table_stale();
      if (key == REG_TBL_INDEX && known[1:0] == 2'b11) regbus_table_load(after);
      else if (key == REG_TBL_INDEX) regbus_table_stale();
      if (key == REG_HASH_INSTR) regbus_hash_loaded = 1;
    end
    if (kind == REGBUS_CMD) begin
      regbus_table_stale();
      regbus_commands_seen[int'(command.op)]++;
      if (regbus_mode == REGBUS_LIVE) begin
        what = $sformatf("live CMD write of op %0d", command.op);
        model.admin_write(command.op, command.args[0], command.args[1], command.args[2], command.args[3],
                          command.args[4], command.args[5]);
        regbus_live_commands++;
      end else begin
        count = ++regbus_replay_commands;
        if (count > REGBUS_QUEUE) want = REGBUS_SLVERR;
        what = $sformatf("CMD write %0d of the replay (op %0d)", count, command.op);
      end
    end

    regbus_write(addr, data, strb, what, resp, latency, key == REG_HOLD_W, after);
    regbus_writes++;
    regbus_ops++;
    if (resp == REGBUS_SLVERR) regbus_slverr_writes++;
    regbus_worst_of(kind == REGBUS_CMD ? (regbus_mode == REGBUS_LIVE ? 0 : 1) : 2, latency);
    if (resp != want)
      fail($sformatf("%s (data %08h, strobes %b) answered %0d, expected %0d", what, data, strb, resp, want));

    if (id >= 0) begin
      regbus_value[key] = after;
      regbus_known[key] = regbus_bytes_known(key) | strb;
      regbus_log[id].done = cycle;
      if (key == REG_TBL_INDEX && regbus_table_pending) begin
        regbus_table_pending = 0;
        regbus_table_fresh = 1;
      end
    end
    // the model hears of a command in replay only once it is queued
    if (kind == REGBUS_CMD && regbus_mode != REGBUS_LIVE) begin
      if (resp == REGBUS_OKAY) begin
        model.admin_write(command.op, command.args[0], command.args[1], command.args[2], command.args[3],
                          command.args[4], command.args[5]);
        if (count <= REGBUS_QUEUE) regbus_queued.push_back(command);
      end
      if (count <= REGBUS_QUEUE) regbus_queued_total++;
      else regbus_refused_total++;
    end
    regbus_prune();
    regbus_write_busy = 0;
  endtask

  task automatic regbus_launch_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                                     regbus_command_t command = '{op: 0, args: '{0, 0, 0, 0, 0, 0}});
    while (regbus_write_busy) @(posedge clk);
    regbus_write_busy = 1;
    fork
      regbus_write_op(addr, data, strb, command);
    join_none
  endtask

  task automatic regbus_write_now(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    regbus_launch_write(addr, data, strb);
    while (regbus_write_busy) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- read operations

  function automatic void regbus_check_status(logic [31:0] data, regbus_mode_e mode_at, longint unsigned launched);
    if (!data[0]) fail($sformatf("STATUS %08h: INIT_DONE low", data));
    if ((data & ~32'h0001_FF0F) != 0) fail($sformatf("STATUS %08h: bits outside its fields set", data));
    if (mode_at != regbus_mode || regbus_written_during(REG_CTRL, launched)) return;
    case (regbus_mode)
      REGBUS_LIVE: begin
        if (data[2]) fail($sformatf("STATUS %08h: REPLAY_ACTIVE set in live operation", data));
        if (data[3] && !regbus_error_since_reset)
          fail($sformatf("STATUS %08h: REPLAY_ERROR set with no replay error since reset", data));
      end
      REGBUS_REPLAY:
        if (!data[2] || data[3]) fail($sformatf("STATUS %08h in replay, expected REPLAY_ACTIVE and no error", data));
      REGBUS_REPLAY_ERROR:
        if (data[2] || !data[3] || data[15:8] != 8'(RPL_ERR_CHECK))
          fail($sformatf("STATUS %08h after a check fault, expected REPLAY_ERROR with code %0d and REPLAY_ACTIVE clear",
                         data, RPL_ERR_CHECK));
      default: ;
    endcase
  endfunction

  function automatic void regbus_check_rw(logic [15:0] key, logic [31:0] data, logic [31:0] held,
                                          logic [3:0] known, longint unsigned launched);
    logic [31:0] values[$];
    logic [31:0] mask;
    bit match;
    if ((data & ~regbus_mask_of(key)) != 0)
      fail($sformatf("read of %03h gave %08h, bits outside its fields set", key, data));
    mask = regbus_byte_mask(known) & regbus_mask_of(key);
    values.push_back(held);
    regbus_values_during(key, launched, values);
    match = 0;
    foreach (values[k]) if ((values[k] & mask) == (data & mask)) match = 1;
    if (!match)
      fail($sformatf("read of %03h gave %08h, last written %08h (known bytes %b, %0d writes meeting the read)", key,
                     data, regbus_shadow(key), known, values.size() - 1));
  endfunction

  task automatic regbus_read_op(logic [15:0] addr);
    logic [15:0] key;
    regbus_kind_e kind;
    logic [31:0] data;
    logic [31:0] high;
    logic [1:0] resp;
    logic [31:0] held;
    logic [3:0] known;
    longint unsigned latency;
    longint unsigned launched;
    regbus_mode_e mode_at;
    bit table_fresh;
    int table_load;
    key = {addr[15:2], 2'b00};
    kind = regbus_kind_of(key);
    launched = cycle;
    mode_at = regbus_mode;
    held = regbus_shadow(key);
    known = regbus_bytes_known(key);
    table_fresh = regbus_table_fresh;
    table_load = regbus_table_load_count;

    regbus_read(addr, $sformatf("read of %03h", key), data, resp, latency);
    regbus_reads++;
    regbus_ops++;
    regbus_worst_of(3, latency);
    if (resp == REGBUS_SLVERR) regbus_slverr_reads++;
    if (resp != (kind == REGBUS_UNMAPPED ? REGBUS_SLVERR : REGBUS_OKAY))
      fail($sformatf("read of %03h answered %0d", addr, resp));
    regbus_last_data = data;

    if (kind == REGBUS_RW) regbus_check_rw(key, data, held, known, launched);
    else if (key == REG_ID && data != ID_VALUE) fail($sformatf("ID reads %08h", data));
    else if (key == REG_BUILD &&
             data != {16'(NUM_INSTRUMENTS - 1), 8'h0, 4'(NUM_GATEWAYS - 1), 3'b0, 1'(ALLOC_MODE)})
      fail($sformatf("BUILD reads %08h", data));
    else if (key == REG_STATUS) regbus_check_status(data, mode_at, launched);
    else if (key == REG_IRQ_STATUS && data[31:2] != 0) fail($sformatf("IRQ_STATUS reads %08h", data));
    else if (key >= REG_TBL_DATA0 && key < REG_TBL_DATA0 + 16'(4 * REGBUS_TABLE_WORDS)) begin
      int word;
      word = int'(key - REG_TBL_DATA0) / 4;
      if (table_fresh && table_load == regbus_table_load_count) begin
        regbus_table_judged[regbus_shadow(REG_TBL_SELECT) & 32'h1]++;
        if (data != regbus_table[word])
          fail($sformatf("TBL_DATA%0d reads %08h, the model's table holds %08h", word, data, regbus_table[word]));
      end
    end else if (key inside {REG_HASH_LO, REG_HASH_HI, REG_HASH_EPOCH} && !regbus_hash_loaded && data != 0)
      fail($sformatf("read of %03h gave %08h before any HASH_INSTR write since reset", key, data));

    // a counter's high word follows its low word, which latches it
    if (kind == REGBUS_RO && key >= REG_COUNTER && !key[2]) begin
      int index;
      longint unsigned value;
      index = int'(key - REG_COUNTER) / 8;
      regbus_read(regbus_address(key + 16'd4), $sformatf("read of counter %0d high word", index), high, resp, latency);
      regbus_reads++;
      regbus_ops++;
      regbus_worst_of(3, latency);
      if (resp != REGBUS_OKAY) fail($sformatf("read of counter %0d high word answered %0d", index, resp));
      value = {high, data};
      if (value < regbus_counter_seen[index])
        fail($sformatf("counter %0d reads %0d after %0d", index, value, regbus_counter_seen[index]));
      regbus_counter_seen[index] = value;
      regbus_last_data = data;
    end
    regbus_read_busy = 0;
  endtask

  task automatic regbus_launch_read(logic [15:0] addr);
    while (regbus_read_busy) @(posedge clk);
    regbus_read_busy = 1;
    fork
      regbus_read_op(addr);
    join_none
  endtask

  task automatic regbus_read_now(logic [15:0] addr, output logic [31:0] data);
    regbus_launch_read(addr);
    while (regbus_read_busy) @(posedge clk);
    data = regbus_last_data;
  endtask

  task automatic regbus_counter_now(int index, output longint unsigned value);
    logic [31:0] low;
    regbus_read_now(regbus_address(REG_COUNTER + 16'(8 * index)), low);
    value = regbus_counter_seen[index];
  endtask

  task automatic regbus_channels_idle();
    while (regbus_write_busy || regbus_read_busy) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- commands

  // commands whose effect the model follows; the last two are admin errors
  function automatic regbus_command_t regbus_draw_command();
    regbus_command_t c;
    int instrument;
    int participant;
    longint price;
    instrument = $urandom_range(99) < 5 ? NUM_INSTRUMENTS + $urandom_range(3) : $urandom_range(1 % NUM_INSTRUMENTS);
    participant = $urandom_range(NUM_PARTICIPANTS - 1);
    price = longint'($urandom_range(600)) - 300;
    foreach (c.args[a]) c.args[a] = regbus_shadow(REG_CMD_ARG0 + 16'(4 * a));
    // arguments a command does not use keep what they held, or take a random value
    if ($urandom_range(99) < 30) c.args[$urandom_range(5)] = $urandom();
    case ($urandom_range(10))
      0: begin
        c.op = ADMIN_INSTR_LIMITS;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[3] = $urandom_range(1) ? 0 : $urandom_range(50, 1000);
        c.args[4] = $urandom_range(1) ? 0 : $urandom_range(100, 1000);
      end
      1: begin
        c.op = ADMIN_INSTR_PROTECT;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[3] = $urandom_range(10);
        c.args[4] = $urandom_range(3);
      end
      2: begin
        c.op = ADMIN_INSTR_REF;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[1] = price[31:0];
        c.args[2] = price[63:32];
      end
      3, 4: begin
        c.op = ADMIN_INSTR_PHASE;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[5] = {c.args[5][31:8], 8'($urandom_range(1) ? PHASE_CONTINUOUS : $urandom_range(PHASE_CLOSING))};
      end
      5: begin
        c.op = ADMIN_INSTR_ENABLE;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[5] = {c.args[5][31:8], 7'h0, 1'($urandom_range(99) < 85)};
      end
      6: begin
        c.op = ADMIN_INSTR_TICK;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
        c.args[3] = $urandom_range(1, 4);
        c.args[4] = $urandom_range(1, 3);
      end
      7: begin
        // the home stays where the set-up put it, so no report moves
        c.op = ADMIN_PART_CONFIG;
        c.args[0] = {16'(participant), c.args[0][15:0]};
        c.args[5] = {c.args[5][31:8], 4'(participant % NG), 1'b0, 2'($urandom_range(2)), 1'($urandom_range(99) < 85)};
      end
      8: begin
        c.op = $urandom_range(1) ? ADMIN_SNAPSHOT : ADMIN_CHECKPOINT;
        c.args[0] = {c.args[0][31:16], 16'(instrument)};
      end
      9: begin
        c.op = 8'($urandom_range(1) ? 0 : $urandom_range(12, 255));
      end
      default: begin
        c.op = ADMIN_INSTR_LIMITS;
        c.args[0] = {c.args[0][31:16], 16'(NUM_INSTRUMENTS + $urandom_range(100))};
      end
    endcase
    return c;
  endfunction

  // the arguments that differ from what the registers hold, written with the strobes of the changed bytes and
  // a few more, then CMD with random strobes, which it ignores
  task automatic regbus_command(regbus_command_t c);
    for (int a = 0; a < 6; a++) begin
      logic [15:0] key;
      logic [3:0] strb;
      logic [31:0] held;
      key = REG_CMD_ARG0 + 16'(4 * a);
      held = regbus_shadow(key);
      strb = ~regbus_bytes_known(key);
      for (int b = 0; b < 4; b++)
        if (held[8*b+:8] != c.args[a][8*b+:8]) strb[b] = 1'b1;
      if (strb != 0 && $urandom_range(99) < 30) strb = 4'hF;
      if (strb != 0) begin
        regbus_launch_write(regbus_address(key), c.args[a], strb);
        regbus_random_gap();
        if ($urandom_range(99) < 30) regbus_random_read();
      end
    end
    regbus_launch_write(regbus_address(REG_CMD), {24'($urandom()), c.op}, 4'($urandom()), c);
  endtask

  // ---------------------------------------------------------------- random accesses

  task automatic regbus_random_gap();
    if ($urandom_range(99) < 40) repeat ($urandom_range(1, 3)) @(posedge clk);
  endtask

  task automatic regbus_random_read();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) regbus_launch_read(regbus_address(REG_STATUS));
    else if (pick < 32) regbus_launch_read(regbus_address(REG_COUNTER + 16'(8 * $urandom_range(REGBUS_COUNTERS - 1))));
    else if (pick < 55) begin
      logic [15:0] keys[$];
      keys = '{REG_CTRL, REG_HOLD_W, REG_IRQ_ENABLE, REG_TBL_INDEX, REG_TBL_SELECT, REG_HASH_INSTR,
               REG_RATE_WINDOW + 16'(8 * $urandom_range(NG - 1)), REG_RATE_LIMIT + 16'(8 * $urandom_range(NG - 1)),
               REG_CMD_ARG0 + 16'(4 * $urandom_range(5))};
      regbus_launch_read(regbus_address(keys[$urandom_range(keys.size() - 1)]));
    end else if (pick < 62) regbus_launch_read(regbus_address($urandom_range(1) ? REG_ID : REG_BUILD));
    else if (pick < 72) regbus_launch_read(regbus_address(REG_TBL_DATA0 + 16'(4 * $urandom_range(REGBUS_TABLE_WORDS - 1))));
    else if (pick < 80) regbus_launch_read(regbus_address(REG_HASH_LO + 16'(4 * $urandom_range(2))));
    else if (pick < 90) regbus_launch_read(regbus_unmapped());
    else begin
      logic [15:0] keys[$];
      keys = '{REG_ADMIN_ERROR, REG_IRQ_STATUS, REG_CMD};
      regbus_launch_read(regbus_address(keys[$urandom_range(2)]));
    end
  endtask

  function automatic logic [3:0] regbus_strobes();
    return $urandom_range(99) < 70 ? 4'hF : 4'($urandom());
  endfunction

  // HOLD_W values mostly small, some above the largest window
  function automatic logic [31:0] regbus_hold_w_value();
    case ($urandom_range(9))
      0: return $urandom();
      1: return 32'($urandom_range(9000, 20000));
      default: return 32'($urandom_range(600));
    endcase
  endfunction

  // a write other than a command; CTRL only where it changes nothing
  task automatic regbus_random_write();
    int pick;
    pick = $urandom_range(99);
    if (pick < 18) regbus_launch_write(regbus_address(REG_HOLD_W), regbus_hold_w_value(), regbus_strobes());
    else if (pick < 28) regbus_launch_write(regbus_address(REG_IRQ_ENABLE), $urandom(), regbus_strobes());
    else if (pick < 40) begin
      logic [31:0] index;
      index = $urandom_range(99) < 80 ? $urandom_range(3) : $urandom_range(99) < 50 ? NUM_INSTRUMENTS : $urandom();
      regbus_launch_write(regbus_address(REG_TBL_INDEX), index, regbus_strobes());
    end else if (pick < 46) regbus_launch_write(regbus_address(REG_TBL_SELECT), $urandom(), regbus_strobes());
    else if (pick < 54) regbus_launch_write(regbus_address(REG_HASH_INSTR), $urandom_range(99) < 80 ?
                                            $urandom_range(3) : $urandom(), regbus_strobes());
    // port 0 carries the orders, so its rate settings stay 0
    else if (pick < 60 && NG > 1)
      regbus_launch_write(regbus_address((pick % 2 ? REG_RATE_WINDOW : REG_RATE_LIMIT) +
                                         16'(8 * $urandom_range(1, NG - 1))), $urandom(), regbus_strobes());
    else if (pick < 64) regbus_launch_write(regbus_address(REG_IRQ_STATUS), $urandom(), regbus_strobes());
    else if (pick < 78) begin
      logic [15:0] keys[$];
      keys = '{REG_ID, REG_BUILD, REG_STATUS, REG_ADMIN_ERROR, REG_HASH_LO, REG_HASH_HI, REG_HASH_EPOCH,
               REG_TBL_DATA0 + 16'(4 * $urandom_range(REGBUS_TABLE_WORDS - 1)),
               REG_COUNTER + 16'(4 * $urandom_range(2 * REGBUS_COUNTERS - 1))};
      regbus_launch_write(regbus_address(keys[$urandom_range(keys.size() - 1)]), $urandom(), regbus_strobes());
    end else if (pick < 92) regbus_launch_write(regbus_unmapped(), $urandom(), regbus_strobes());
    else if (regbus_mode == REGBUS_LIVE) regbus_launch_write(regbus_address(REG_CTRL), $urandom() & ~32'h1, regbus_strobes());
    // in replay CTRL.REPLAY written with 1, or with its byte's strobe low
    else if (pick % 2) regbus_launch_write(regbus_address(REG_CTRL), $urandom() | 32'h1, 4'hF);
    else regbus_launch_write(regbus_address(REG_CTRL), $urandom(), 4'($urandom()) & 4'hE);
  endtask

  // one to three orders on port 0, which the model follows, or a cancel of a resting one
  task automatic regbus_orders();
    int count;
    count = $urandom_range(1, 3);
    for (int k = 0; k < count; k++) begin
      int participant;
      int instrument;
      ref_instr in;
      longint price;
      participant = $urandom_range(1) ? 0 : NG;
      instrument = $urandom_range(1 % NUM_INSTRUMENTS);
      in = model.instr[instrument];
      if ($urandom_range(99) < 25 && model.orders.size() != 0) begin
        int keys[$];
        ref_order o;
        foreach (model.orders[i]) keys.push_back(i);
        o = model.orders[keys[$urandom_range(keys.size() - 1)]];
        if (o.participant == 0 || o.participant == NG) send(0, cancel_order(o.participant, o.instrument, o.handle));
      end else begin
        if ($urandom_range(1)) price = in.ref_price - longint'(in.tick) * longint'($urandom_range(1, 40));
        else price = in.ref_price + longint'(in.tick) * longint'($urandom_range(1, 40));
        send(0, new_order(price < in.ref_price ? SIDE_BUY : SIDE_SELL, participant, instrument, price,
                          int'(in.lot) * $urandom_range(1, 5)));
      end
    end
  endtask

  task automatic regbus_random_op(bit commands);
    int pick;
    pick = $urandom_range(99);
    if (commands && pick < 14) regbus_command(regbus_draw_command());
    else if (commands && pick < 17) regbus_orders();
    else if (pick < 55) regbus_random_write();
    else regbus_random_read();
    regbus_random_gap();
  endtask

  // ---------------------------------------------------------------- quiet points

  // the engine drained: STATUS idle, counters and ADMIN_ERROR against the model, a table entry, and the
  // interrupt level against IRQ_STATUS and IRQ_ENABLE
  task automatic regbus_quiet();
    logic [31:0] value;
    logic [31:0] enable;
    int judged[6] = '{0, 1, 2, 3, 4, 7};
    regbus_channels_idle();
    drain();
    regbus_read_now(regbus_address(REG_STATUS), value);
    if (!value[1] || value[16]) fail($sformatf("STATUS %08h on a drained engine, expected IDLE and no CMD_BUSY", value));
    foreach (judged[k]) begin
      longint unsigned count;
      regbus_counter_now(judged[k], count);
      if (longint'(count) != longint'(model.counter[judged[k]]) + regbus_counter_offset[judged[k]])
        fail($sformatf("counter %0d reads %0d, model %0d%s", judged[k], count, model.counter[judged[k]],
                       regbus_counter_offset[judged[k]] != 0 ?
                       $sformatf(" and %0d counted in replay", regbus_counter_offset[judged[k]]) : ""));
    end
    if (model.counter[7] > regbus_admin_errors_base) begin
      regbus_read_now(regbus_address(REG_ADMIN_ERROR), value);
      if (value != model.admin_error_reg) fail($sformatf("ADMIN_ERROR %08h, model %08h", value, model.admin_error_reg));
    end

    regbus_write_now(regbus_address(REG_TBL_SELECT), $urandom_range(99) < 70 ? 0 : 1);
    regbus_write_now(regbus_address(REG_TBL_INDEX), $urandom_range(99) < 90 ? $urandom_range(3) : $urandom());
    if (!regbus_table_fresh) fail("a TBL_INDEX write on a drained engine left no table readout to judge");
    for (int w = 0; w < REGBUS_TABLE_WORDS; w++) begin
      regbus_launch_read(regbus_address(REG_TBL_DATA0 + 16'(4 * w)));
      if ($urandom_range(1)) regbus_random_write();
    end

    regbus_channels_idle();
    if (regbus_bytes_known(REG_IRQ_ENABLE) == 4'hF) begin
      enable = regbus_shadow(REG_IRQ_ENABLE);
      regbus_read_now(regbus_address(REG_IRQ_STATUS), value);
      if (irq != ((value[1:0] & enable[1:0]) != 0))
        fail($sformatf("o_irq %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq, value, enable));
      if (value != 0) begin
        regbus_write_now(regbus_address(REG_IRQ_STATUS), value);
        regbus_read_now(regbus_address(REG_IRQ_STATUS), value);
        if (value != 0) fail($sformatf("IRQ_STATUS %08h after its set bits were written with 1", value));
        repeat (2) @(posedge clk);
        if (irq) fail("o_irq high after IRQ_STATUS was cleared");
      end
    end
    regbus_channels_idle();
  endtask

  // ---------------------------------------------------------------- phases

  task automatic regbus_live(int count);
    for (int k = 0; k < count; k++) regbus_random_op(1);
    if ($urandom_range(99) < 40) regbus_quiet();
    regbus_channels_idle();
  endtask

  // The journal since reset up to now. Records the tap took before its mark are already in the history.
  function automatic void regbus_history_update();
    for (int i = regbus_tap_mark; i < journal_tap_out.records.size(); i++) begin
      regbus_history.push_back(journal_tap_out.records[i]);
      regbus_history_thirds.push_back(journal_tap_out.extra[i]);
    end
    regbus_tap_mark = journal_tap_out.records.size();
  endfunction

  // feeds the replay input and lets the model run every record ahead of `limit` once the reader has it
  task automatic regbus_feed(int limit, bit fault);
    int taken;
    replayer.gap_percent = $urandom_range(30);
    replayer.stall_percent = $urandom_range(1);
    replayer.pause_after.delete();
    replayer.fault = FAULT_NONE;
    replayer.fault_index = fault ? limit : -1;
    replayer.start(regbus_feed_records);
    replayer.display_beats = regbus_feed_thirds;
    replay_take_records(regbus_feed_records, regbus_feed_thirds, limit, fault, 100_000, taken);
    if (taken != limit) fail($sformatf("replay input took %0d of the %0d records fed ahead of the end or the fault", taken, limit));
    regbus_feed_done = 1;
  endtask

  // a batch of replay accesses with `commands` CMD writes among them
  task automatic regbus_replay_batch(int commands, int others, bit feed, int feed_at, int limit, bit fault);
    int total;
    total = commands + others;
    for (int k = 0; k < total; k++) begin
      if (feed && k == feed_at)
        fork
          regbus_feed(limit, fault);
        join_none
      if ($urandom_range(total - k - 1) < commands) begin
        regbus_command(regbus_draw_command());
        commands--;
      end else begin
        if ($urandom_range(99) < 50) regbus_random_write();
        else regbus_random_read();
      end
      regbus_random_gap();
    end
    if (feed && feed_at >= total)
      fork
        regbus_feed(limit, fault);
      join_none
  endtask

  // STATUS read until IDLE is set
  task automatic regbus_wait_idle();
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    regbus_read_now(regbus_address(REG_STATUS), status);
    while (!status[1] && cycle - start < 20_000) regbus_read_now(regbus_address(REG_STATUS), status);
    if (!status[1]) fail($sformatf("STATUS %08h: IDLE still clear %0d cycles later", status, cycle - start));
  endtask

  // Replay: IDLE waited for, CTRL=1, up to ten CMD writes among other accesses, with or without a journal fed
  // after a reset, then CTRL=0. The first four CMD writes are queued and journaled next after the records the
  // allocator took, in order, and the rest are refused.
  task automatic regbus_replay(bit feed);
    int commands;
    int limit;
    int feed_at;
    bit fault;
    longint unsigned base;
    longint unsigned start;
    longint unsigned last_core;
    jnl_record_t last_fed;
    logic [31:0] value;
    int mark;
    regbus_channels_idle();
    drain();
    limit = 0;
    fault = 0;
    last_core = 0;
    commands = $urandom_range(10);
    regbus_queued.delete();
    regbus_replay_commands = 0;

    if (feed) begin
      // a prefix of the journal since reset, which keeps its first record, so that CTRL.REPLAY is set before
      // the core-cycle counter reaches that record's cycle; with a fault, a wrong check in the record after it
      regbus_history_update();
      limit = $urandom_range(1, regbus_history.size());
      fault = limit < regbus_history.size() && $urandom_range(99) < 25;
      regbus_feed_records.delete();
      regbus_feed_thirds.delete();
      for (int i = 0; i < limit; i++) begin
        regbus_feed_records.push_back(regbus_history[i]);
        regbus_feed_thirds.push_back(regbus_history_thirds[i]);
      end
      if (fault) begin
        jnl_bits_t bits;
        bits = regbus_history[limit];
        bits[JNL_BITS-1-$urandom_range(15)] ^= 1'b1;
        regbus_feed_records.push_back(bits);
        regbus_feed_thirds.push_back(regbus_history_thirds[limit]);
      end
      last_fed = jnl_record_t'(regbus_history[limit-1]);
      last_core = last_fed.core_cycle;
      base = last_fed.seq + 1;
      $display("note: replay %0d with %0d of %0d records fed%s, %0d CMD writes, at cycle %0d", regbus_replays[1] +
               regbus_replays[2] + 1, limit, regbus_history.size(), fault ? " and a check fault after them" : "",
               commands, cycle);
      regbus_history = regbus_feed_records[0:limit-1];
      regbus_history_thirds = regbus_feed_thirds[0:limit-1];
      replay_reset();
      regbus_tap_mark = 0;
      regbus_after_reset();
      if (fault) regbus_replays[2]++;
      else regbus_replays[1]++;
    end else begin
      base = model.next_seq;
      regbus_replays[0]++;
    end

    regbus_wait_idle();
    regbus_write_now(regbus_address(REG_CTRL), 32'h1);
    regbus_mode = fault ? REGBUS_REPLAY_FAULT : REGBUS_REPLAY;
    regbus_read_now(regbus_address(REG_STATUS), value);
    if (!value[2] || value[3]) fail($sformatf("STATUS %08h after CTRL.REPLAY was set", value));
    replay_mode = 1;
    journal_tap_out.idle_expected = 1;
    journal_tap_out.beats_while_idle = 0;
    mark = journal_tap_out.records.size();
    regbus_feed_done = !feed;

    // accesses while the feed runs, then more once the engine has every record
    begin
      int early;
      int others;
      early = $urandom_range(commands);
      others = $urandom_range(5, 30);
      feed_at = $urandom_range(others + early);
      regbus_replay_batch(early, others, feed, feed_at, limit, fault);
      commands -= early;
    end
    while (!regbus_feed_done) @(posedge clk);
    regbus_channels_idle();
    // the core stops in the cycle after it takes the last record it has
    if (feed) begin
      longint unsigned core;
      start = cycle;
      regbus_counter_now(6, core);
      while (core <= last_core && cycle - start < 20_000) regbus_counter_now(6, core);
      if (core <= last_core)
        fail($sformatf("core-cycle counter at %0d, below the last record's core cycle %0d", core, last_core));
      repeat (200) @(posedge clk);
    end
    // the faulty record reaches the check once the records ahead of it are delivered
    if (fault) begin
      start = cycle;
      regbus_read_now(regbus_address(REG_STATUS), value);
      while (!value[3] && cycle - start < 5000) regbus_read_now(regbus_address(REG_STATUS), value);
      if (!value[3]) fail($sformatf("STATUS %08h: no REPLAY_ERROR after a record with a wrong check", value));
      replayer.active = 0;
      regbus_error_since_reset = 1;
      regbus_mode = REGBUS_REPLAY_ERROR;
    end
    regbus_replay_batch(commands, $urandom_range(0, 10), 0, 0, 0, 0);
    regbus_channels_idle();

    // CTRL=0 is always taken, beside a read now and then; the ports may take beats from the write's take on,
    // ahead of the response that the host holds off
    if ($urandom_range(1)) regbus_random_read();
    replay_mode = 0;
    if (journal_tap_out.beats_while_idle != 0)
      fail($sformatf("journal valid in %0d cycles of replay", journal_tap_out.beats_while_idle));
    journal_tap_out.idle_expected = 0;
    regbus_write_now(regbus_address(REG_CTRL), 32'h0, $urandom_range(99) < 80 ? 4'hF : 4'h1);
    regbus_mode = REGBUS_LIVE;
    regbus_read_now(regbus_address(REG_STATUS), value);
    if (value[2]) fail($sformatf("STATUS %08h: REPLAY_ACTIVE still set after CTRL.REPLAY was cleared", value));
    regbus_read_now(regbus_address(REG_CTRL), value);
    if (value != 0) fail($sformatf("CTRL reads %08h after CTRL.REPLAY was cleared", value));

    // the queued commands come next in the journal, numbered on from the last record the allocator took
    drain();
    if (journal_tap_out.records.size() - mark != regbus_queued.size())
      fail($sformatf("%0d records journaled after the replay, %0d CMD writes queued of %0d", journal_tap_out.records.size() -
                     mark, regbus_queued.size(), regbus_replay_commands));
    for (int i = 0; i < regbus_queued.size() && mark + i < journal_tap_out.records.size(); i++) begin
      jnl_record_t r;
      regbus_command_t c;
      r = jnl_record_t'(journal_tap_out.records[mark+i]);
      c = regbus_queued[i];
      if (r.kind != KIND_ADMIN || r.seq != base + i || r.admin_op != c.op || r.instrument != c.args[0][15:0] ||
          r.participant != c.args[0][31:16] || r.price != {c.args[2], c.args[1]} || r.qty != c.args[3] ||
          r.handle != c.args[4] || r.scope != c.args[5][7:0])
        fail($sformatf("record %0d after the replay: kind %0d op %0d seq %0d, expected queued command %0d (op %0d) with seq %0d",
                       i, r.kind, r.admin_op, r.seq, i, c.op, base + i));
    end

    // counts of the replay are the engine's own; from here the counters follow the model
    if (feed) begin
      foreach (regbus_counter_offset[c]) begin
        longint unsigned count;
        regbus_counter_now(c, count);
        regbus_counter_offset[c] = longint'(count) - longint'(model.counter[c]);
      end
      regbus_admin_errors_base = model.counter[7];
    end
    regbus_channels_idle();
  endtask

  // ---------------------------------------------------------------- test

  task automatic regbus_finish();
    logic [31:0] value;
    string text;
    regbus_quiet();
    regbus_read_now(regbus_address(REG_ID), value);
    regbus_read_now(regbus_address(REG_BUILD), value);
    regbus_channels_idle();
    scoreboard.final_check();
    model.self_check();
    $display("cover: %0d register accesses, %0d writes (%0d SLVERR) and %0d reads (%0d SLVERR), %0d cycles with a read and a write in flight",
             regbus_ops, regbus_writes, regbus_slverr_writes, regbus_reads, regbus_slverr_reads, regbus_overlap_cycles);
    $display("cover: writes with the address first %0d, the data first %0d, both together %0d; %0d cycles of a write response and %0d of read data held by the host",
             regbus_order_count[0], regbus_order_count[1], regbus_order_count[2], regbus_b_stalls, regbus_r_stalls);
    $display("cover: %0d replays without a feed, %0d with a journal fed, %0d with a check fault; %0d CMD writes queued and %0d refused in replay, %0d live",
             regbus_replays[0], regbus_replays[1], regbus_replays[2], regbus_queued_total, regbus_refused_total,
             regbus_live_commands);
    $display("cover: %0d TBL_DATA reads judged against the model's instrument table and %0d against its participant table",
             regbus_table_judged[0], regbus_table_judged[1]);
    text = "cover: command ops";
    foreach (regbus_commands_seen[op]) text = {text, $sformatf(" %0d:%0d", op, regbus_commands_seen[op])};
    $display("%s", text);
    $display("latency: cycles from the first valid to the response offered, worst: live CMD %0d, CMD in replay %0d, other writes %0d, reads %0d (bound %0d)",
             regbus_worst[0], regbus_worst[1], regbus_worst[2], regbus_worst[3], REGBUS_BOUND);
    $display("note: ended at cycle %0d", cycle);
    if (regbus_refused_total == 0) fail("no CMD write was refused: no replay had more than four");
    if (regbus_replays[1] + regbus_replays[2] == 0) fail("no replay was fed a journal");
    $display("summary: %0d journal records, %0d reports, %0d md records, %0d model errors, %0d testbench errors",
             jnl_out.records, scoreboard.reports_seen, scoreboard.md_seen, ref_log::errors, failures);
    if (ref_log::errors == 0 && failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // +ops=N register accesses (default 3,000), +feeds=N replays fed a journal at most (default 3)
  task automatic test_regbus_random();
    longint unsigned total;
    int feeds;
    int fed;
    int phase;
    total = 3000;
    feeds = 3;
    void'($value$plusargs("ops=%d", total));
    void'($value$plusargs("feeds=%d", feeds));
    invariants.enabled = 0;
    journal_tap_out.keep = 1;
    foreach (report_taps[p]) report_taps[p].keep = 0;
    foreach (reports[p]) reports[p].ready_percent = 70 + $urandom_range(30);
    md_out.ready_percent = 70 + $urandom_range(30);
    jnl_out.ready_percent = 80 + $urandom_range(20);

    // the first record must come well after reset, so that a replay sets CTRL.REPLAY ahead of its core cycle
    repeat (300) @(posedge clk);
    setup(NUM_INSTRUMENTS >= 2 ? 2 : 1, 2);
    regbus_after_reset();
    foreach (regbus_counter_offset[c]) regbus_counter_offset[c] = 0;
    regbus_watch = 1;

    fed = 0;
    phase = 0;
    while (regbus_ops < total) begin
      int pick;
      pick = phase < 4 ? (phase % 2 == 0 ? 0 : phase == 1 ? 60 : 90) : $urandom_range(99);
      if (pick < 50) regbus_live($urandom_range(20, 120));
      else if (pick < 80 || fed >= feeds) regbus_replay(0);
      else begin
        regbus_replay(1);
        fed++;
      end
      phase++;
    end
    regbus_finish();
  endtask
