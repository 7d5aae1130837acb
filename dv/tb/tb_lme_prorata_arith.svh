  // edges of the pro-rata division at the top level, each round against hand-worked fills beside the model

  localparam longint unsigned ARITH_2_31 = 64'h8000_0000;
  localparam longint unsigned ARITH_MAX = 64'hFFFF_FFFF;

  // A sell level from port 0 in time order, with client IDs from `clord` and a display per order (0 for a plain
  // order). Without `top` the level is made behind a better guard, which is then cancelled.
  task automatic arith_level(longint price, longint unsigned qty[$], longint unsigned display[$], bit top,
                             longint clord, int stp[$] = '{});
    logic [31:0] guard;
    if (!top) rest_order(0, SIDE_SELL, price - 1, 1, 0, 0, clord + 'hF);
    foreach (qty[i]) begin
      msg_bits_t bits;
      bits = new_order(SIDE_SELL, maker(i % 4), 0, price, int'(32'(qty[i])), TIF_DAY, i < stp.size() ? stp[i] : 0,
                       clord + i);
      send(0, with_display(bits, i < display.size() ? display[i] : 0));
    end
    if (!top) begin
      handle_by_clord(clord + 'hF, guard);
      send(0, cancel_order(maker(0), 0, guard));
    end
    settle();
  endtask

  // an IOC buy from port 1, its resting fills against the worked figures, and the book cleared
  task automatic arith_take(string label, longint price, longint unsigned qty, longint clord, longint clords[$],
                            longint unsigned fills[$], int stp = 0, int k = 0);
    send(1 % NG, new_order(SIDE_BUY, taker(k), 0, price, int'(32'(qty)), TIF_IOC, stp, clord));
    settle();
    expect_fills(label, clord, clords, fills);
    clear_book(0);
  endtask

  task automatic arith_min_alloc(longint unsigned value);
    admin(ADMIN_INSTR_PROTECT, 0, 0, 0, 0, int'(32'(value)));
  endtask

  // shares of 70, 11, 10 and 9 with a rest of 1, against minimum allocations around them
  task automatic prorata_arith_min();
    longint unsigned minimum[4] = '{0, 9, 10, 11};
    longint unsigned fills[4][$] = '{'{71, 11, 10, 9}, '{71, 11, 10, 9}, '{80, 11, 10}, '{90, 11}};
    longint clords[$];
    iceberg_watch_start();
    foreach (minimum[round]) begin
      longint base;
      base = 'hC000 + 'h20 * round;
      arith_min_alloc(minimum[round]);
      arith_level(30, '{700, 110, 100, 90}, '{}, 0, base);
      clords = '{base, base + 1, base + 2, base + 3};
      clords = clords[0:fills[round].size() - 1];
      arith_take($sformatf("minimum allocation %0d", minimum[round]), 30, 101, base + 'h10, clords, fills[round]);
    end

    // every share below the largest minimum, so 999 of 1,000 go in time order and the last order is one short
    arith_min_alloc(ARITH_MAX);
    arith_level(30, '{700, 110, 100, 90}, '{}, 0, 'hC080);
    arith_take("minimum allocation 2^32 - 1", 30, 999, 'hC090, '{'hC080, 'hC081, 'hC082, 'hC083},
               '{700, 110, 100, 89});

    // a top order is filled ahead of the minimum
    arith_level(30, '{50, 700, 110, 100, 90}, '{}, 1, 'hC0A0);
    arith_take("minimum allocation 2^32 - 1 behind a top order", 30, 101, 'hC0B0, '{'hC0A0, 'hC0A1}, '{50, 51});
    arith_min_alloc(0);
    iceberg_watch_stop();
  endtask

  // The rest against the room of the first order, whose share is 40 of its 80. The two orders after it have
  // shares below the minimum of 25, so the rest is their shares.
  task automatic prorata_arith_rest();
    iceberg_watch_start();
    arith_min_alloc(25);
    // an iceberg filled out by the rest refreshes behind the tail
    arith_level(40, '{200, 40, 40, 840}, '{80}, 0, 'hC100);
    arith_take("rest equal to the room", 40, 500, 'hC110, '{'hC100, 'hC103}, '{80, 420});
    arith_level(40, '{80, 38, 40, 842}, '{}, 0, 'hC120);
    arith_take("rest below the room", 40, 500, 'hC130, '{'hC120, 'hC123}, '{79, 421});
    arith_level(40, '{80, 42, 40, 838}, '{}, 0, 'hC140);
    arith_take("rest above the room", 40, 500, 'hC150, '{'hC140, 'hC141, 'hC143}, '{80, 1, 419});
    // the top order takes its whole shown quantity and no part of the rest
    arith_level(40, '{50, 80, 40, 40, 840}, '{}, 1, 'hC160);
    arith_take("rest behind a top order filled whole", 40, 550, 'hC170, '{'hC160, 'hC161, 'hC164}, '{50, 80, 420});
    arith_min_alloc(0);
    // Q' = T - 1: every share is q - 1, so each order but the last has a room of 1 and takes 1 of the rest of 3
    arith_level(40, '{300, 300, 300, 100}, '{}, 0, 'hC180);
    arith_take("rooms of one lot", 40, 999, 'hC190, '{'hC180, 'hC181, 'hC182, 'hC183}, '{300, 300, 300, 99});
    iceberg_watch_stop();
  endtask

  // quantities at 2^31 and 2^32 - 1 as the maximum quantity allows, level totals above 2^32
  task automatic prorata_arith_range();
    iceberg_watch_start();
    set_mode(taker(1), STP_CANCEL_OLDEST);
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, int'(32'(ARITH_2_31)), 0);
    // one lot above the maximum is refused
    rest_order(0, SIDE_SELL, 50, int'(32'(ARITH_2_31 + 1)), 0, 0, 'hC2FF);
    arith_level(50, '{ARITH_2_31, ARITH_2_31, ARITH_2_31 - 1, ARITH_2_31}, '{}, 0, 'hC200);
    arith_take("2^31 against T = 2^33 - 1", 50, ARITH_2_31, 'hC210, '{'hC200, 'hC201, 'hC202, 'hC203},
               '{536_870_913, 536_870_912, 536_870_911, 536_870_912});

    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, int'(32'(ARITH_MAX)), 0);
    arith_level(50, '{ARITH_2_31, ARITH_2_31}, '{}, 0, 'hC220);
    arith_take("2^32 - 1 against T = 2^32", 50, ARITH_MAX, 'hC230, '{'hC220, 'hC221}, '{ARITH_2_31, ARITH_2_31 - 1});

    // a top iceberg showing 2^31 refreshes, and Q' = 2^31 - 1 is divided over T = 2^33 - 2
    arith_level(50, '{ARITH_MAX, ARITH_MAX, ARITH_MAX, ARITH_2_31}, '{ARITH_2_31, 0, ARITH_2_31 - 1}, 1, 'hC240);
    arith_take("top iceberg and icebergs of 2^32 - 1", 50, ARITH_MAX, 'hC250, '{'hC240, 'hC241, 'hC242, 'hC243},
               '{ARITH_2_31, 1_073_741_825, 536_870_911, 536_870_911});

    // cancel oldest takes two group orders out of T, which leaves 6,442,450,943
    arith_level(50, '{ARITH_MAX, ARITH_2_31, ARITH_MAX, ARITH_2_31 + 1}, '{}, 0, 'hC260, '{7, 0, 0, 7});
    arith_take("cancel oldest with 2^32 - 1", 50, ARITH_MAX, 'hC270, '{'hC261, 'hC262},
               '{1_431_655_766, 64'd2_863_311_529}, 7, 1);

    // every share below the minimum: a rest of 2^32 - 2 goes to the first order
    arith_min_alloc(ARITH_MAX);
    arith_level(50, '{ARITH_MAX, ARITH_MAX, ARITH_2_31}, '{}, 0, 'hC280);
    arith_take("rest of 2^32 - 2", 50, ARITH_MAX - 1, 'hC290, '{'hC280}, '{ARITH_MAX - 1});
    arith_min_alloc(0);
    iceberg_watch_stop();
  endtask

  // Q' of 65,535, 65,536 and 65,537 on either side of the narrow divider's range
  task automatic prorata_arith_div();
    longint unsigned quantity[3] = '{65_535, 65_536, 65_537};
    longint unsigned fills[3][$] = '{'{40_000, 19_999, 5_536}, '{40_000, 20_000, 5_536}, '{40_000, 20_000, 5_537}};
    iceberg_watch_start();
    // T = 65,538, so the shares come near their orders and the order of 1 leaves T - 1 at Q' = 65,537
    foreach (quantity[round]) begin
      longint base;
      base = 'hC300 + 'h20 * round;
      arith_level(60, '{40_000, 20_000, 5_537, 1}, '{}, 0, base);
      arith_take($sformatf("Q' = %0d against T = 65,538", quantity[round]), 60, quantity[round], base + 'h10,
                 '{base, base + 1, base + 2}, fills[round]);
    end

    // a top order of 1 ahead of an iceberg showing 2^31 and an order of 2^32 - 1, a dividend near 2^48
    arith_level(60, '{1, ARITH_MAX, 65_535, ARITH_MAX}, '{0, ARITH_2_31}, 1, 'hC360);
    arith_take("Q' = 65,535 behind a top order", 60, 65_536, 'hC370, '{'hC360, 'hC361, 'hC363}, '{1, 21_846, 43_689});
    arith_level(60, '{1, ARITH_MAX, 65_535, ARITH_MAX}, '{0, ARITH_2_31}, 1, 'hC380);
    arith_take("Q' = 65,536 behind a top order", 60, 65_537, 'hC390, '{'hC380, 'hC381, 'hC383}, '{1, 21_846, 43_690});

    // A level of 6,000 ahead, taken whole through both passes of its iceberg, leaves the divided level Q = 65,536
    // and 65,537. That level has a top order of 1 and an iceberg showing 40,000 that its fill refreshes.
    for (int round = 0; round < 2; round++) begin
      longint base;
      base = 'hC400 + 'h40 * round;
      arith_level(61, '{1, 100_000, 20_000, 5_537, 1}, '{0, 40_000}, 1, base);
      arith_level(60, '{1_000, 5_000}, '{0, 100}, 1, base + 'h20);
      arith_take($sformatf("full level ahead of Q' = %0d", 65_535 + round), 61, 6_000 + 65_536 + round, base + 'h30,
                 '{base + 'h20, base + 'h21, base + 'h21, base, base + 1, base + 2, base + 3},
                 '{1_000, 100, 4_900, 1, 40_000, 19_999 + round, 5_536});
    end
    iceberg_watch_stop();
  endtask
