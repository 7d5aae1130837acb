    // call auctions on instrument 2 (tick 1, reference 0, empty), participant 1 on port 0 and 2 on port 1
    begin
      logic [31:0] h_s1, h_s2, h_s3, h_b1, h_b2, h_b3, h_m, h_b4, h_s4;
      int md2;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_PRE_OPEN);
      model.out_reports.delete();
      model.out_md.delete();

      // opening: buys 4@5, 7@4, 6@3 and sells 5@2, 6@4, 3@4 give V(4) = 11 alone, sells 3 in surplus
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 2, 'h201, 2, 5));
      h_s1 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      send(1, order(MSG_NEW, SIDE_SELL, 0, 0, 2, 2, 'h202, 4, 6));
      h_s2 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 1);
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 2, 'h203, 4, 3));
      h_s3 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 2, 'h204, 5, 4));
      h_b1 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 1);
      send(0, order(MSG_NEW, SIDE_BUY, 0, 0, 1, 2, 'h205, 4, 7));
      h_b2 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      model.out_reports.delete();
      model.out_md.delete();
      send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 2, 'h206, 3, 6));
      h_b3 = handle_of(next_index, seq);
      s = seq;
      journal_from(KIND_GATEWAY, 1);
      expect_report(1, RPT_ACK, 0, 0, 4'b0000, 2, 2, s, 'h206, h_b3, 0, 3, 6, 6);
      model.out_reports.delete();
      model.out_md.delete();

      // a limit IOC is refused in a call phase
      send(0, order(MSG_NEW, SIDE_BUY, 0, TIF_IOC, 1, 2, 'h207, 9, 1));
      s = seq;
      journal_from(KIND_GATEWAY, 0);
      expect_report(0, RPT_REJECT, RSN_PHASE, 0, 4'b1000, 1, 2, s, 'h207, handle_of(next_index - 1, s), 0, 9, 1, 0);
      expect_quiet("ioc in a call phase");

      md2 = int'(model.instr[2].md_seq);
      s = seq;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CONTINUOUS);
      expect_md(MD_AUCTION, 0, 2, md2 + 1, s, 4, 11, 3, 1, 0);
      expect_report(1, RPT_FILL, 0, 0, 4'b1000, 2, 2, s, 'h204, h_b1, 0, 4, 4, 0);
      expect_report(0, RPT_FILL, 0, 1, 4'b0000, 1, 2, s, 'h201, h_s1, 1, 4, 4, 1);
      expect_report(0, RPT_FILL, 0, 0, 4'b0000, 1, 2, s, 'h205, h_b2, 2, 4, 1, 6);
      expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 2, s, 'h201, h_s1, 3, 4, 1, 0);
      expect_report(0, RPT_FILL, 0, 0, 4'b1000, 1, 2, s, 'h205, h_b2, 4, 4, 6, 0);
      expect_report(1, RPT_FILL, 0, 1, 4'b1000, 2, 2, s, 'h202, h_s2, 5, 4, 6, 0);
      expect_md(MD_LEVEL_DELETE, SIDE_BUY, 2, md2 + 2, s, 5, 0, 0);
      expect_md(MD_LEVEL_DELETE, SIDE_SELL, 2, md2 + 3, s, 2, 0, 0);
      expect_md(MD_LEVEL_DELETE, SIDE_BUY, 2, md2 + 4, s, 4, 0, 0);
      expect_md(MD_LEVEL_CHANGE, SIDE_SELL, 2, md2 + 5, s, 4, 3, 1);
      expect_md(MD_PHASE, 0, 2, md2 + 6, s, 0, PHASE_CONTINUOUS, 0);
      expect_quiet("opening uncross");
      checks++;
      if (model.uncrosses.size() != 1 || model.uncrosses[0].levels != 5 || model.uncrosses[0].fills != 3)
        fail("opening uncross not logged with 5 levels and 3 fills");

      // closing: a market sell with protection 5 rests at -5; V(-5) = V(3) = 4 with imbalance 2, 3 is nearer 0
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CLOSING);
      admin(ADMIN_INSTR_PROTECT, 2, 0, 0, 5, 0, 0);
      model.out_reports.delete();
      model.out_md.delete();
      md2 = int'(model.instr[2].md_seq);
      send(0, order(MSG_NEW, SIDE_SELL, ORD_MARKET, TIF_FOK, 1, 2, 'h208, 0, 4));
      h_m = handle_of(next_index, seq);
      s = seq;
      journal_from(KIND_GATEWAY, 0);
      expect_report(0, RPT_ACK, 0, 1, 4'b0000, 1, 2, s, 'h208, h_m, 0, -5, 4, 4);
      expect_md(MD_LEVEL_ADD, SIDE_SELL, 2, md2 + 1, s, -5, 4, 1);
      expect_quiet("market order in a call phase");
      s = seq;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CLOSED);
      checks++;
      if (model.out_md.size() != 6 || model.out_reports.size() != 4 || model.out_md[3].unordered ||
          !model.out_md[4].unordered || model.out_reports[1].unordered || !model.out_reports[2].unordered)
        fail("closing uncross: records or order flags not as expected");
      expect_md(MD_AUCTION, 0, 2, md2 + 2, s, 3, 4, 2, 0, 0);
      expect_report(1, RPT_FILL, 0, 0, 4'b0000, 2, 2, s, 'h206, h_b3, 0, 3, 4, 2);
      expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 2, s, 'h208, h_m, 1, 3, 4, 0);
      expect_md(MD_LEVEL_CHANGE, SIDE_BUY, 2, md2 + 3, s, 3, 2, 1);
      expect_md(MD_LEVEL_DELETE, SIDE_SELL, 2, md2 + 4, s, -5, 0, 0);
      expect_md(MD_PHASE, 0, 2, md2 + 5, s, 0, PHASE_CLOSED, 0);
      expect_report(1, RPT_UNSOLICITED, RSN_EXPIRY, 0, 4'b1000, 2, 2, s, 'h206, h_b3, 2, 3, 2, 0);
      expect_report(0, RPT_UNSOLICITED, RSN_EXPIRY, 1, 4'b1000, 1, 2, s, 'h203, h_s3, 3, 4, 3, 0);
      model.out_reports.delete();
      model.out_md.delete();

      // an empty book gives volume 0 at the reference price
      admin(ADMIN_INSTR_REF, 2, 0, 64, 0, 0, 0);
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_PRE_OPEN);
      model.out_md.delete();
      md2 = int'(model.instr[2].md_seq);
      s = seq;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CONTINUOUS);
      expect_md(MD_AUCTION, 0, 2, md2 + 1, s, 64, 0, 0, 0, 0);
      expect_md(MD_PHASE, 0, 2, md2 + 2, s, 0, PHASE_CONTINUOUS, 0);
      expect_quiet("empty uncross");

      // 62 and 66 tie on volume, imbalance and distance to 64: the lower price wins
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_PRE_OPEN);
      send(1, order(MSG_NEW, SIDE_BUY, 0, 0, 2, 2, 'h209, 66, 5));
      h_b4 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 1);
      send(0, order(MSG_NEW, SIDE_SELL, 0, 0, 1, 2, 'h20A, 62, 5));
      h_s4 = handle_of(next_index, seq);
      journal_from(KIND_GATEWAY, 0);
      model.out_reports.delete();
      model.out_md.delete();
      md2 = int'(model.instr[2].md_seq);
      s = seq;
      admin(ADMIN_INSTR_PHASE, 2, 0, 0, 0, 0, PHASE_CONTINUOUS);
      expect_md(MD_AUCTION, 0, 2, md2 + 1, s, 62, 5, 0, 0, 0);
      expect_report(1, RPT_FILL, 0, 0, 4'b1000, 2, 2, s, 'h209, h_b4, 0, 62, 5, 0);
      expect_report(0, RPT_FILL, 0, 1, 4'b1000, 1, 2, s, 'h20A, h_s4, 1, 62, 5, 0);
      expect_md(MD_LEVEL_DELETE, SIDE_BUY, 2, md2 + 2, s, 66, 0, 0);
      expect_md(MD_LEVEL_DELETE, SIDE_SELL, 2, md2 + 3, s, 62, 0, 0);
      expect_md(MD_PHASE, 0, 2, md2 + 4, s, 0, PHASE_CONTINUOUS, 0);
      expect_quiet("lower of two equally near prices");
      checks++;
      if (model.live_orders() != 0) fail($sformatf("%0d orders live after the auctions", model.live_orders()));
    end

