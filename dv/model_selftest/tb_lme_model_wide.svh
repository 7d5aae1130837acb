  // levels past 32 bits, each case on a model of its own as the iceberg cases are

  // market data of the last messages as "type side price a b c d e f beats", the reports dropped
  function automatic void expect_words(string name, string want);
    string seen;
    seen = "";
    foreach (model.out_reports[i])
      if (model.out_reports[i].image.rpt_type == RPT_ACK)
        handles[longint'(model.out_reports[i].image.clord_id)] = model.out_reports[i].image.handle;
    foreach (model.out_md[i]) begin
      md_wire_t image;
      image = model.out_md[i].image;
      seen = {seen, i == 0 ? "" : ", ", $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", image.md_type, image.side,
                                                 $signed(image.price), image.word_a, image.word_b, image.word_c,
                                                 image.word_d, image.word_e, image.word_f, model.out_md[i].beats)};
    end
    checks++;
    if (seen != want) begin
      failures++;
      $display("ERROR: %s:\n  seen     %s\n  expected %s", name, seen, want);
    end
    model.out_reports.delete();
    model.out_md.delete();
  endfunction

  function automatic void wide_cases();
    localparam int M = 32'hFFFF_FFFF;

    // a level of 2^32 - 1, 2^33 - 2 and 2^33 in the wide form, a snapshot, a trade that leaves 2^33 - 3, and
    // cancels back to the short form and a delete
    start_model(0, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 30, M, 0, 'h10));
    expect_words("wide level add", "1 1 30 4294967295 1 0 0 0 0 2");
    enter(0, new_order(0, 0, SIDE_SELL, 30, M, 0, 'h11));
    expect_words("wide level change", "10 1 30 4294967294 2 1 0 0 0 3");
    enter(0, new_order(0, 0, SIDE_SELL, 30, 2, 0, 'h12));
    expect_words("level change to 2^33", "10 1 30 0 3 2 0 0 0 3");
    admin(ADMIN_SNAPSHOT, 0, 0, 0, 0, 0, 0);
    expect_words("snapshot of a wide level", "7 0 0 0 0 0 0 0 0 2, 11 1 30 0 3 2 0 0 0 3, 9 0 0 0 0 0 0 0 0 2");
    enter(1, new_order(1, 0, SIDE_BUY, 30, 3, 0, 'h13, TIF_IOC));
    expect_words("trade that leaves a wide level", "4 0 30 3 1 4294967293 3 1 0 3");
    enter(0, cancel_order(0, 0, 'h12, 'h14));
    expect_words("cancel in a wide level", "10 1 30 4294967291 2 1 0 0 0 3");
    enter(0, cancel_order(0, 0, 'h10, 'h15));
    enter(0, cancel_order(0, 0, 'h11, 'h16));
    expect_words("cancels down to an empty level", "2 1 30 4294967295 1 0 0 0 0 2, 3 1 30 0 0 0 0 0 0 2");
    model.self_check();

    // The uncross of the top-level test: B(20) = 11,589,934,590 and S(20) = 6,294,967,295 give the price, the
    // volume 6,294,967,295 and the imbalance 5,294,967,295 in words a, b, e and f.
    start_model(0, STP_CANCEL_NEWEST, PHASE_PRE_OPEN);
    enter(1, new_order(1, 0, SIDE_BUY, 20, 32'd3_000_000_000, 0, 'h20));
    enter(1, new_order(1, 0, SIDE_BUY, 20, M, 0, 'h21));
    enter(1, new_order(1, 0, SIDE_BUY, 21, M, 0, 'h22));
    enter(0, new_order(0, 0, SIDE_SELL, 20, 32'd2_000_000_000, 0, 'h23));
    enter(0, new_order(0, 0, SIDE_SELL, 20, M, 0, 'h24));
    enter(0, new_order(0, 0, SIDE_SELL, 21, 32'd2_000_000_000, 0, 'h25));
    model.out_reports.delete();
    model.out_md.delete();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    expect_words("uncross decided by wide levels",
                 {"5 0 20 1999999999 999999999 0 0 1 1 3, 3 0 21 0 0 0 0 0 0 2, 10 0 20 999999999 2 1 0 0 0 3, ",
                  "3 1 20 0 0 0 0 0 0 2, 6 0 0 2 0 0 0 0 0 2"});
    model.self_check();

    // pro-rata: a top order of 1 and two orders of 2^32 - 1 divide Q' = 2^32 - 2 by products past 2^63
    start_model(1, STP_CANCEL_NEWEST, PHASE_CONTINUOUS);
    enter(0, new_order(0, 0, SIDE_SELL, 61, 1, 0, 'h30));
    enter(0, new_order(0, 0, SIDE_SELL, 61, M, 0, 'h31));
    enter(0, new_order(0, 0, SIDE_SELL, 61, M, 0, 'h32));
    model.out_reports.delete();
    model.out_md.delete();
    enter(1, new_order(1, 0, SIDE_BUY, 61, M, 0, 'h33, TIF_IOC));
    expect_trace("pro-rata level of 2^33 - 1",
                 {"51 ack 4294967295/4294967295, 51 afill 1/4294967294, 48 fill 1/0, ",
                  "51 afill 2147483647/2147483647, 49 fill 2147483647/2147483648, ",
                  "51 afill 2147483647/0, 50 fill 2147483647/2147483648 / trade 61 4294967295 3 0/2"});
    model.self_check();
  endfunction
