  // table readout of the register file under crossing traffic

  localparam int TABLE_ROUNDS = 120;
  localparam int TABLE_BURST = 24;
  localparam int TABLE_GROUP = 8;
  localparam int TABLE_INSTRUMENTS = 4;
  localparam int TABLE_TRADED = 3;
  localparam int TABLE_ENTRIES = 3;
  localparam int TABLE_REFERENCE = 5000;
  localparam int TABLE_REFERENCE_STEP = 1000;
  // register map bound: bvalid of a TBL_INDEX write at most this many cycles after its later handshake
  localparam int TABLE_ANSWER_CYCLES = 5;
  localparam int TABLE_DELAY_MIN = 20;
  localparam int TABLE_DELAY_MAX = 80;
  localparam int TABLE_LOAD_CYCLES = 2000;

  int table_worst_answer;
  int table_stale;
  int table_lost;

  function automatic logic [31:0] table_reference(int instrument);
    return 32'(TABLE_REFERENCE + TABLE_REFERENCE_STEP * instrument);
  endfunction

  // TBL_INDEX write with both channels raised together; the answer is timed from the later handshake
  task automatic table_index_write(int index, string where);
    logic [1:0] resp;
    int taken_at;
    int answered_at;
    bus_write(REG_TBL_INDEX, 32'(index), resp, taken_at, answered_at);
    if (resp != 2'b00) fail($sformatf("%s: TBL_INDEX write of %0d answered %0d", where, index, resp));
    if (answered_at - taken_at > table_worst_answer) table_worst_answer = answered_at - taken_at;
    if (answered_at - taken_at > TABLE_ANSWER_CYCLES)
      fail($sformatf("%s: TBL_INDEX write of %0d answered %0d cycles after the later handshake, bound %0d", where,
                     index, answered_at - taken_at, TABLE_ANSWER_CYCLES));
  endtask

  task automatic table_expect(int index, string where, output bit matched);
    logic [31:0] value;
    bus_read(REG_TBL_DATA0 + 16'd12, value);
    matched = value == table_reference(index);
    if (!matched)
      fail($sformatf("%s: TBL_DATA3 reads %08h, expected %08h of instrument %0d", where, value,
                     table_reference(index), index));
  endtask

  // After a wrong read, TBL_DATA3 is read until it holds the entry, and once more with the engine idle and
  // every output taken. Only a TBL_INDEX write starts a load, so a load missing by then never comes.
  task automatic table_settle(int index, string where, output bit loaded);
    logic [31:0] value;
    longint unsigned start;
    start = cycle;
    do bus_read(REG_TBL_DATA0 + 16'd12, value);
    while (value != table_reference(index) && cycle - start < TABLE_LOAD_CYCLES);
    if (value != table_reference(index)) begin
      drain();
      bus_read(REG_TBL_DATA0 + 16'd12, value);
    end
    loaded = value == table_reference(index);
    if (loaded) $display("note: %s: TBL_DATA3 held the entry %0d cycles later", where, cycle - start);
    else fail($sformatf("%s: TBL_DATA3 still reads %08h %0d cycles later with the engine idle, entry never loaded",
                        where, value, cycle - start));
  endtask

  // participant p on gateway p; groups of eight alternate sides, and the first side alternates by round
  function automatic void table_burst(int round);
    for (int k = 0; k < TABLE_BURST; k++) begin
      int group;
      int step;
      int side;
      longint price;
      group = k / TABLE_GROUP;
      step = k % TABLE_GROUP;
      side = (round + group) % 2 == 0 ? SIDE_BUY : SIDE_SELL;
      if (group < 2) price = side == SIDE_BUY ? 8006 - step : 7994 + step;
      else price = side == SIDE_BUY ? 8010 : 7990;
      send(k % NG, new_order(side, k % NG, TABLE_TRADED, price, $urandom_range(1, 3), TIF_DAY, 0,
                             64'h7A00_0000 + TABLE_BURST * round + k));
    end
  endfunction

  task automatic test_tbl_index_pair();
    bit matched;
    int last;
    int taken_at;
    table_worst_answer = 0;
    table_stale = 0;
    table_lost = 0;

    for (int p = 0; p < NG; p++) admin(ADMIN_PART_CONFIG, 0, p, 0, 0, 0, (p << 4) | (STP_CANCEL_NEWEST << 1) | 1);
    for (int i = 0; i < TABLE_INSTRUMENTS; i++) begin
      admin(ADMIN_INSTR_REF, i, 0, TABLE_REFERENCE + TABLE_REFERENCE_STEP * i);
      admin(ADMIN_INSTR_ENABLE, i, 0, 0, 0, 0, 1);
      admin(ADMIN_INSTR_PHASE, i, 0, 0, 0, 0, PHASE_CONTINUOUS);
    end
    drain();
    bus_write_okay(REG_TBL_SELECT, 0, taken_at);
    table_index_write(0, "idle engine");
    table_expect(0, "idle engine", matched);
    if (!matched) table_settle(0, "idle engine", matched);
    last = 0;

    for (int round = 0; round < TABLE_ROUNDS; round++) begin
      int first;
      int second;
      string where;
      first = $urandom_range(TABLE_ENTRIES - 1);
      second = (first + $urandom_range(1, TABLE_ENTRIES - 1)) % TABLE_ENTRIES;
      where = $sformatf("round %0d, TBL_INDEX %0d then %0d", round, first, second);
      table_burst(round);
      repeat ($urandom_range(TABLE_DELAY_MIN, TABLE_DELAY_MAX)) @(posedge clk);
      table_index_write(first, where);
      table_index_write(second, where);
      table_expect(second, {where, ", right after the answer"}, matched);
      if (!matched) begin
        table_stale++;
        table_settle(second, where, matched);
        if (!matched) table_lost++;
      end
      last = second;
      wait_sent();
    end

    drain();
    table_expect(last, "end of the run, engine idle", matched);
    $display("note: %0d of %0d pairs read another entry right after the answer, %0d entries never loaded, cycle %0d",
             table_stale, TABLE_ROUNDS, table_lost, cycle);
    $display("note: largest TBL_INDEX answer %0d cycles after the later handshake, bound %0d", table_worst_answer,
             TABLE_ANSWER_CYCLES);
  endtask
