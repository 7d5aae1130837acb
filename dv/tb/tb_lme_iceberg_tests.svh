  function automatic msg_bits_t with_display(msg_bits_t bits, longint unsigned display);
    bits[8*DISPLAY_BYTE+:32] = 32'(display);
    return bits;
  endfunction

  function automatic msg_bits_t iceberg(int side, int participant, int instrument, longint price, longint unsigned qty,
                                        longint unsigned display, int stp = 0, longint clord = 0, int tif = TIF_DAY);
    return with_display(new_order(side, participant, instrument, price, int'(qty), tif, stp, clord), display);
  endfunction

  function automatic msg_bits_t replace_display(int participant, int instrument, logic [31:0] handle, longint price,
                                                int qty, longint unsigned display, longint clord);
    msg_bits_t bits;
    bits = replace_order(participant, instrument, handle, price, qty);
    bits[8*8+:64] = 64'(clord);
    return with_display(bits, display);
  endfunction

  function automatic void iceberg_check(bit condition, string text);
    if (!condition) begin
      failures++;
      $error("%s", text);
    end
  endfunction

  // outputs seen at the ports

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int port;
    report_wire_t image;
  } iceberg_report_t;

  typedef struct {
    longint unsigned at;
    md_wire_t image;
  } iceberg_md_t;

  typedef iceberg_report_t iceberg_report_q[$];

  iceberg_report_t iceberg_reports[$];
  iceberg_md_t iceberg_md[$];
  longint unsigned iceberg_ingress_end[NG][$];
  bit iceberg_watching = 0;

  task automatic iceberg_watch_run();
    rpt_bits_t bits[NG];
    md_bits_t md_bits;
    int beat[NG];
    int md_beat;
    longint unsigned start[NG];
    foreach (beat[p]) beat[p] = 0;
    md_beat = 0;
    while (iceberg_watching) begin
      @(posedge clk);
      foreach (gw_vif[p]) begin
        if (gw_vif[p].rx_valid && gw_vif[p].rx_ready && gw_vif[p].rx_last) iceberg_ingress_end[p].push_back(cycle);
        if (!gw_vif[p].link_up) beat[p] = 0;
        else if (gw_vif[p].tx_valid && gw_vif[p].tx_ready) begin
          if (beat[p] == 0) start[p] = cycle;
          bits[p][64*beat[p]+:64] = gw_vif[p].tx_data;
          beat[p]++;
          if (gw_vif[p].tx_last || beat[p] == RPT_BEATS) begin
            iceberg_reports.push_back('{start[p], cycle, p, report_wire_t'(bits[p])});
            beat[p] = 0;
          end
        end
      end
      if (md.valid && md.ready) begin
        if (md_beat == 0) md_bits = '0;
        md_bits[MD_DATA_W*md_beat+:MD_DATA_W] = md.data;
        md_beat++;
        if (md.last) begin
          iceberg_md.push_back('{cycle, md_wire_t'(md_bits)});
          md_beat = 0;
        end
      end
    end
  endtask

  task automatic iceberg_watch_start();
    iceberg_reports.delete();
    iceberg_md.delete();
    foreach (iceberg_ingress_end[p]) iceberg_ingress_end[p].delete();
    iceberg_watching = 1;
    fork
      iceberg_watch_run();
    join_none
    @(posedge clk);
  endtask

  task automatic iceberg_watch_stop();
    settle();
    iceberg_watching = 0;
    @(posedge clk);
  endtask

  // sequence number of the order with this client ID, from its ack, replaced report or reject
  function automatic longint unsigned cause_of(longint clord);
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.clord_id == 64'(clord) &&
          iceberg_reports[i].image.rpt_type inside {RPT_ACK, RPT_REPLACED, RPT_REJECT})
        return iceberg_reports[i].image.seq;
    return 0;
  endfunction

  // the reports of one cause and type in event order, or only its resting fills
  function automatic iceberg_report_q reports_of(longint unsigned seq, int rpt_type, bit resting = 0);
    iceberg_report_q found;
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.seq == seq && iceberg_reports[i].image.rpt_type == rpt_type &&
          (!resting || !iceberg_reports[i].image.aggressor))
        found.push_back(iceberg_reports[i]);
    found.sort(x) with (x.image.event_index);
    return found;
  endfunction

  function automatic iceberg_report_q reports_for(longint clord, int rpt_type);
    iceberg_report_q found;
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.clord_id == 64'(clord) && iceberg_reports[i].image.rpt_type == rpt_type)
        found.push_back(iceberg_reports[i]);
    return found;
  endfunction

  // the resting fills of an aggressor, by client ID and quantity, against the list worked out by hand
  function automatic void expect_fills(string label, longint aggressor, longint clords[$], longint unsigned qtys[$]);
    iceberg_report_q fills;
    iceberg_report_q own;
    longint unsigned seq;
    longint unsigned sum;
    string seen;
    seq = cause_of(aggressor);
    if (seq == 0) begin
      iceberg_check(0, $sformatf("%s: no ack of the aggressor %0h", label, aggressor));
      return;
    end
    fills = reports_of(seq, RPT_FILL, 1);
    seen = "";
    foreach (fills[k]) seen = {seen, $sformatf(" %0h:%0d", fills[k].image.clord_id, fills[k].image.qty)};
    $display("%s: %0d resting fills:%s", label, fills.size(), seen);
    iceberg_check(fills.size() == clords.size(),
              $sformatf("%s: %0d resting fills, worked out %0d", label, fills.size(), clords.size()));
    foreach (fills[k])
      if (k < clords.size())
        iceberg_check(fills[k].image.clord_id == 64'(clords[k]) && fills[k].image.qty == 32'(qtys[k]),
                  $sformatf("%s: fill %0d went to %0h for %0d, worked out %0h for %0d", label, k,
                            fills[k].image.clord_id, fills[k].image.qty, clords[k], qtys[k]));
    own.delete();
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.seq == seq && iceberg_reports[i].image.rpt_type == RPT_FILL &&
          iceberg_reports[i].image.aggressor)
        own.push_back(iceberg_reports[i]);
    sum = 0;
    foreach (qtys[k]) sum += qtys[k];
    iceberg_check(own.size() == clords.size(),
              $sformatf("%s: %0d aggressor fills, worked out %0d", label, own.size(), clords.size()));
    foreach (own[k]) sum -= own[k].image.qty;
    iceberg_check(sum == 0, $sformatf("%s: the aggressor's fills do not add up to the resting fills", label));
  endfunction

  function automatic void expect_reject(string label, longint clord, int reason);
    iceberg_report_q found;
    found = reports_for(clord, RPT_REJECT);
    iceberg_check(found.size() == 1 && found[0].image.reason == 8'(reason),
              $sformatf("%s: %0d rejects of %0h, reason %0d, expected one with reason %0d", label, found.size(), clord,
                        found.size() == 0 ? 0 : found[0].image.reason, reason));
  endfunction

  // an unsolicited cancel of the whole remaining quantity
  function automatic void expect_cancel(string label, longint clord, int reason, longint unsigned qty);
    iceberg_report_q found;
    found = reports_for(clord, RPT_UNSOLICITED);
    iceberg_check(found.size() == 1 && found[0].image.reason == 8'(reason) && found[0].image.qty == 32'(qty) &&
              found[0].image.leaves == 0,
              $sformatf("%s: %0d unsolicited cancels of %0h, reason %0d qty %0d, expected one with reason %0d qty %0d",
                        label, found.size(), clord, found.size() == 0 ? 0 : found[0].image.reason,
                        found.size() == 0 ? 0 : found[0].image.qty, reason, qty));
  endfunction

  // the orders given by client ID in time priority, the sequence order of their acks, which the merge of the
  // ports decides
  function automatic void by_sequence(ref longint clords[$]);
    longint unsigned seq_of[longint];
    foreach (clords[k]) begin
      seq_of[clords[k]] = cause_of(clords[k]);
      iceberg_check(seq_of[clords[k]] != 0, $sformatf("no ack of %0h", clords[k]));
    end
    clords.sort(x) with (seq_of[x]);
  endfunction

  // spacing of an aggressor's resting fill reports at the ports other than its own, as the sweeps measure it
  function automatic void fill_cost(string label, longint aggressor, int aggressor_port);
    iceberg_report_q fills;
    longint unsigned seq;
    longint unsigned at[$];
    longint unsigned widest;
    real spacing;
    seq = cause_of(aggressor);
    fills = reports_of(seq, RPT_FILL, 1);
    foreach (fills[k]) if (fills[k].port != aggressor_port) at.push_back(fills[k].last);
    if (at.size() < 2) begin
      iceberg_check(0, $sformatf("%s: %0d resting fill reports", label, at.size()));
      return;
    end
    at.sort();
    widest = 0;
    for (int k = 1; k < at.size(); k++) if (at[k] - at[k-1] > widest) widest = at[k] - at[k-1];
    spacing = real'(at[at.size()-1] - at[0]) / (at.size() - 1);
    $display("%s: %0d resting fill reports over %0d cycles, %0.2f cycles a fill beyond the first, widest gap %0d (target 2)",
             label, at.size(), at[at.size()-1] - at[0], spacing, widest);
    if ((NG - 1) * 2 < RPT_BEATS)
      $display("note: %s: fill cost not judged, as the %0d resting ports carry one report every %0.2f cycles at most",
               label, NG - 1, real'(RPT_BEATS) / (NG - 1));
    else iceberg_check(spacing <= 2.0, $sformatf("%s: fill cost %0.2f cycles a fill, above 2", label, spacing));
  endfunction


  // a FOK ends filled exactly or rejected with nothing changed
  function automatic void expect_fok_whole(string label, longint clord, longint unsigned qty);
    iceberg_report_q rejects;
    iceberg_report_q fills;
    longint unsigned sum;
    rejects = reports_for(clord, RPT_REJECT);
    fills.delete();
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.clord_id == 64'(clord) && iceberg_reports[i].image.rpt_type == RPT_FILL)
        fills.push_back(iceberg_reports[i]);
    sum = 0;
    foreach (fills[k]) sum += fills[k].image.qty;
    if (rejects.size() == 1) begin
      iceberg_check(rejects[0].image.reason == RSN_FOK_UNFILLABLE && fills.size() == 0,
                $sformatf("%s: FOK rejected with reason %0d after %0d fills", label, rejects[0].image.reason,
                          fills.size()));
      $display("%s: FOK of %0d rejected", label, qty);
    end else begin
      iceberg_check(rejects.size() == 0 && sum == qty,
                $sformatf("%s: FOK of %0d filled %0d with %0d rejects", label, qty, sum, rejects.size()));
      $display("%s: FOK of %0d filled in %0d fills", label, qty, fills.size());
    end
  endfunction

  // the closing mass cancel ack of a participant, with the orders it counted
  function automatic void expect_mass_done(string label, int participant, longint unsigned qty);
    iceberg_report_q found;
    foreach (iceberg_reports[i])
      if (iceberg_reports[i].image.rpt_type == RPT_MASS_ACK && iceberg_reports[i].image.participant == 16'(participant) &&
          iceberg_reports[i].image.done)
        found.push_back(iceberg_reports[i]);
    iceberg_check(found.size() == 1 && found[0].image.qty == 32'(qty),
              $sformatf("%s: %0d closing acks, qty %0d, expected one with qty %0d", label, found.size(),
                        found.size() == 0 ? 0 : found[0].image.qty, qty));
  endfunction

  // level qty and order count after the aggressor, from its last trade record at a price
  function automatic void expect_trade(string label, longint aggressor, longint price, longint unsigned level_qty,
                                       int orders);
    longint unsigned seq;
    int found;
    seq = cause_of(aggressor);
    found = -1;
    foreach (iceberg_md[i])
      if (iceberg_md[i].image.md_type == MD_TRADE && iceberg_md[i].image.seq == seq && iceberg_md[i].image.price == 64'(price))
        found = i;
    if (found < 0) begin
      iceberg_check(0, $sformatf("%s: no trade record at %0d", label, price));
      return;
    end
    iceberg_check({iceberg_md[found].image.word_e, iceberg_md[found].image.word_c} == level_qty &&
                  iceberg_md[found].image.word_d == 32'(orders),
              $sformatf("%s: trade record at %0d leaves %0d in %0d orders, worked out %0d in %0d", label, price,
                        {iceberg_md[found].image.word_e, iceberg_md[found].image.word_c},
                        iceberg_md[found].image.word_d, level_qty, orders));
  endfunction

  function automatic msg_bits_t buy_id(int participant, longint price, int qty, longint clord, int tif = TIF_DAY,
                                       int stp = 0);
    return new_order(SIDE_BUY, participant, 0, price, qty, tif, stp, clord);
  endfunction

  // refresh in mid-sweep and the hidden pass

  // Six icebergs of 20 shown 4. An aggressor of 10 stops in the shown pass after two refreshes, and one of 30
  // starts at the order left part filled, meets the refreshed orders behind the rest and ends in the hidden pass.
  task automatic iceberg_refresh_order();
    longint id[6];
    foreach (id[k]) begin
      id[k] = 'hA100 + k;
      send(0, iceberg(SIDE_SELL, maker(k % 4), 0, 10, 20, 4, 0, id[k]));
    end
    settle();
    send(1 % NG, buy_id(taker(0), 10, 10, 'hA1F0));
    settle();
    send(1 % NG, buy_id(taker(0), 10, 30, 'hA1F1));
    settle();
    expect_fills("refresh order, aggressor of 10", 'hA1F0, '{id[0], id[1], id[2]}, '{4, 4, 2});
    expect_fills("refresh order, aggressor of 30", 'hA1F1, '{id[2], id[3], id[4], id[5], id[0], id[1], id[2]},
                 '{2, 4, 4, 4, 4, 4, 8});
    expect_trade("refresh order, aggressor of 30", 'hA1F1, 10, 24, 6);
    clear_book(0);
  endtask

  // Every fifth order plain and the rest icebergs of 50 shown 5, over `levels` prices and rotated over the ports
  // other than the aggressor's. The aggressor takes each level through both passes and stops in the hidden pass
  // of the last, so that its last iceberg keeps 20.
  task automatic iceberg_sweep();
    int count;
    int levels;
    int port;
    int aggressor_port;
    int last_iceberg;
    longint unsigned total;
    longint clords[$];
    longint unsigned qtys[$];
    iceberg_report_q last_fills;
    count = 500;
    levels = 2;
    void'($value$plusargs("orders=%d", count));
    void'($value$plusargs("levels=%d", levels));
    aggressor_port = 1 % NG;
    port = 0;
    total = 0;
    for (int k = 0; k < count; k++) begin
      if (port == aggressor_port) port = (port + 1) % NG;
      if (k % 5 == 4) begin
        send(port, new_order(SIDE_SELL, port, 0, 20 + k * levels / count, 5, TIF_DAY, 0, 'hB0000 + k));
        total += 5;
      end else begin
        send(port, iceberg(SIDE_SELL, port, 0, 20 + k * levels / count, 50, 5, 0, 'hB0000 + k));
        total += 50;
      end
      port = (port + 1) % NG;
    end
    settle();

    // shown pass of each level in time order, then its hidden pass
    for (int level = 0; level < levels; level++) begin
      longint members[$];
      for (int k = 0; k < count; k++)
        if (k * levels / count == level) members.push_back('hB0000 + k);
      by_sequence(members);
      foreach (members[n]) begin
        clords.push_back(members[n]);
        qtys.push_back(5);
      end
      foreach (members[n])
        if ((members[n] - 'hB0000) % 5 != 4) begin
          clords.push_back(members[n]);
          qtys.push_back(45);
          last_iceberg = int'(members[n] - 'hB0000);
        end
    end
    qtys[$] = 25;

    send(aggressor_port, buy_id(aggressor_port, 20 + levels - 1, int'(total - 20), 'hB1000));
    settle();
    expect_fills("iceberg sweep", 'hB1000, clords, qtys);
    fill_cost("iceberg sweep", 'hB1000, aggressor_port);
    last_fills = reports_for('hB0000 + last_iceberg, RPT_FILL);
    iceberg_check(last_fills.size() == 2 && last_fills[1].image.leaves == 20 && !last_fills[1].image.done,
              "iceberg sweep: the last iceberg does not keep 20 after its hidden fill");
    expect_trade("iceberg sweep, last level", 'hB1000, 20 + levels - 1, 5, 1);
    clear_book(0);
  endtask

  // a lone iceberg shown 1 (row L1)

  // A sell of 1,000,000 against a buy of 1,000,000 while instrument 1 takes `orders` orders back to back from its
  // own port, at W = 0. Gives the ack latency of each instrument-1 order, from its last ingress beat to the first
  // beat of its ack, and the largest of them.
  task automatic lone_round(string label, longint unsigned display, longint base, int orders,
                            output longint unsigned worst, output longint unsigned latencies[$]);
    int traffic_port;
    int first;
    int taken;
    longint unsigned fill_end;
    int during;
    iceberg_report_q fills;
    traffic_port = 2 % NG;
    worst = 0;
    latencies.delete();
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 1_000_000, display, 0, base));
    settle();
    first = iceberg_ingress_end[traffic_port].size();
    taken = iceberg_ingress_end[1 % NG].size();
    send(1 % NG, buy_id(taker(0), 10, 1_000_000, base + 1));
    while (iceberg_ingress_end[1 % NG].size() == taken) @(posedge clk);
    for (int k = 0; k < orders; k++)
      send(traffic_port, new_order(SIDE_BUY, traffic_port, 1, -10 - k, 1, TIF_DAY, 0, base + 16 + k));
    settle();

    if (display == 0) expect_fills(label, base + 1, '{base}, '{1_000_000});
    else expect_fills(label, base + 1, '{base, base}, '{1, 999_999});
    fills = reports_for(base, RPT_FILL);
    fill_end = fills.size() == 0 ? 0 : fills[$].last;
    iceberg_check(fills.size() != 0 && fills[$].image.done, $sformatf("%s: the resting order did not end", label));

    // one instrument-1 order on its port at a time, so the k-th last beat is the k-th order's
    during = 0;
    for (int k = 0; k < orders; k++) begin
      iceberg_report_q acks;
      longint unsigned latency;
      acks = reports_for(base + 16 + k, RPT_ACK);
      if (acks.size() != 1 || first + k >= iceberg_ingress_end[traffic_port].size()) begin
        iceberg_check(0, $sformatf("%s: order %0d of instrument 1 has %0d acks", label, k, acks.size()));
        latencies.push_back(0);
        continue;
      end
      latency = acks[0].first - iceberg_ingress_end[traffic_port][first+k];
      latencies.push_back(latency);
      if (latency > worst) worst = latency;
      if (iceberg_ingress_end[traffic_port][first+k] <= fill_end) during++;
      iceberg_check(latency <= 64, $sformatf("%s: ack latency %0d cycles of instrument 1, above 64", label, latency));
    end
    $display("%s: instrument 1 ack latency at most %0d cycles over %0d orders, %0d of them entered before the last fill",
             label, worst, orders, during);
    iceberg_check(orders == 0 || during > 0,
                  $sformatf("%s: no order of instrument 1 entered before the last fill, so none was timed beside it", label));
    if (orders > 0) begin
      admin(ADMIN_INSTR_CANCEL, 1);
      drain(200);
    end
  endtask

  // Other instruments' acks must be unchanged by the iceberg's extra fill, so both the slowest ack and every
  // single ack beside the iceberg sweep may come no later than beside the plain sell.
  task automatic iceberg_lone();
    int orders;
    int later;
    int earlier;
    longint unsigned plain_worst;
    longint unsigned iceberg_worst;
    longint unsigned plain_latency[$];
    longint unsigned iceberg_latency[$];
    string seen;
    orders = 40;
    void'($value$plusargs("orders=%d", orders));
    if (NUM_INSTRUMENTS < 2 || NG < 3) begin
      $display("note: lone iceberg: no second instrument or no third port at this point, so only the fills are checked");
      orders = 0;
    end
    set_hold_w(0);
    foreach (reports[p]) reports[p].ready_percent = 100;
    lone_round("lone plain sell", 0, 'hC000, orders, plain_worst, plain_latency);
    lone_round("lone iceberg shown 1", 1, 'hC100, orders, iceberg_worst, iceberg_latency);
    if (orders > 0) begin
      $display("lone iceberg: instrument 1 ack latency at most %0d cycles beside the iceberg and %0d beside the plain sell",
               iceberg_worst, plain_worst);
      iceberg_check(iceberg_worst <= plain_worst,
                    $sformatf("lone iceberg: instrument 1 ack latency at most %0d cycles, %0d beside a plain sell",
                              iceberg_worst, plain_worst));
      later = 0;
      earlier = 0;
      seen = "";
      foreach (iceberg_latency[k]) begin
        if (iceberg_latency[k] < plain_latency[k]) earlier++;
        if (iceberg_latency[k] > plain_latency[k]) begin
          later++;
          seen = {seen, $sformatf(" %0d:%0d/%0d", k, iceberg_latency[k], plain_latency[k])};
        end
      end
      $display("lone iceberg: of %0d instrument 1 acks, %0d later and %0d earlier beside the iceberg than beside the plain sell%s",
               orders, later, earlier, later == 0 ? "" : {" (order:iceberg/plain)", seen});
      iceberg_check(later == 0, $sformatf("lone iceberg: %0d instrument 1 acks later beside the iceberg than beside a plain sell",
                                          later));
    end
  endtask

  // FOK on shown plus hidden, and row L2

  // 29 over three levels: A (10 shown 2) and P (3) at 20, B (7 shown 3) and C (5 shown 1) at 21, D (4) at 22
  task automatic fok_book(longint base);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 20, 10, 2, 0, base));
    send(0, new_order(SIDE_SELL, maker(1), 0, 20, 3, TIF_DAY, 0, base + 1));
    send(0, iceberg(SIDE_SELL, maker(2), 0, 21, 7, 3, 0, base + 2));
    send(0, iceberg(SIDE_SELL, maker(3), 0, 21, 5, 1, 0, base + 3));
    send(0, new_order(SIDE_SELL, maker(0), 0, 22, 4, TIF_DAY, 0, base + 4));
    settle();
  endtask

  // iceberg A (10 shown 2) ahead of S (5) of group 9 at 30
  task automatic group_book(longint base);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 30, 10, 2, 0, base));
    send(0, new_order(SIDE_SELL, maker(1), 0, 30, 5, TIF_DAY, 9, base + 1));
    settle();
  endtask

  function automatic void fok(int k, longint price, int qty, longint clord, int stp = 0);
    send(1 % NG, buy_id(taker(k), price, qty, clord, TIF_FOK, stp));
  endfunction

  // row L2 under cancel newest (k = 0) or cancel both (k = 1), where only A's shown quantity counts ahead of S
  task automatic fok_group(string label, int k, longint base);
    int quantity[5] = '{6, 2, 1, 11, 10};
    group_book(base);
    fok(k, 30, 6, base + 16, 9);
    fok(k, 30, 2, base + 17, 9);
    fok(k, 30, 1, base + 18, 9);
    settle();
    send(0, iceberg(SIDE_SELL, maker(2), 0, 29, 10, 2, 0, base + 2));
    settle();
    fok(k, 30, 11, base + 19, 9);
    fok(k, 30, 10, base + 20, 9);
    settle();
    expect_reject({label, ", 6 against A shown 2 ahead of S"}, base + 16, RSN_FOK_UNFILLABLE);
    expect_fills({label, ", 2"}, base + 17, '{base}, '{2});
    expect_reject({label, ", 1 with S at the head"}, base + 18, RSN_FOK_UNFILLABLE);
    expect_reject({label, ", 11 over two levels"}, base + 19, RSN_FOK_UNFILLABLE);
    expect_fills({label, ", 10 over two levels"}, base + 20, '{base + 2, base + 2}, '{2, 8});
    iceberg_check(reports_for(base + 1, RPT_FILL).size() == 0 && reports_for(base + 1, RPT_UNSOLICITED).size() == 0,
              {label, ": S of the aggressor's group was touched"});
    foreach (quantity[n]) expect_fok_whole(label, base + 16 + n, quantity[n]);
    clear_book(0);
  endtask

  task automatic iceberg_fok();
    int modes[3] = '{STP_CANCEL_NEWEST, STP_CANCEL_BOTH, STP_CANCEL_OLDEST};
    foreach (modes[k]) set_mode(taker(k), modes[k]);
    drain(100);

    // exactly shown plus hidden over three levels, one more, and one less
    fok_book('hD000);
    fok(0, 22, 30, 'hD010);
    fok(0, 22, 29, 'hD011);
    settle();
    expect_reject("FOK one above shown plus hidden", 'hD010, RSN_FOK_UNFILLABLE);
    expect_fills("FOK equal to shown plus hidden", 'hD011, '{'hD000, 'hD001, 'hD000, 'hD002, 'hD003, 'hD002, 'hD003, 'hD004},
                 '{2, 3, 8, 3, 1, 4, 4, 4});
    fok_book('hD020);
    fok(0, 22, 28, 'hD031);
    settle();
    expect_fills("FOK one below shown plus hidden", 'hD031, '{'hD020, 'hD021, 'hD020, 'hD022, 'hD023, 'hD022, 'hD023, 'hD024},
                 '{2, 3, 8, 3, 1, 4, 4, 3});
    clear_book(0);

    fok_group("FOK, cancel newest", 0, 'hD100);
    fok_group("FOK, cancel both", 1, 'hD200);

    // Cancel oldest counts A's total and skips S, which the walk cancels between A's two fills. In the pro-rata
    // build the shown aggregate of 7 is above 6 while the top order A covers the rest, so the pass is not divided.
    group_book('hD300);
    fok(2, 30, 11, 'hD310, 9);
    fok(2, 30, 6, 'hD311, 9);
    settle();
    expect_reject("FOK, cancel oldest, 11 against A's total", 'hD310, RSN_FOK_UNFILLABLE);
    expect_fok_whole("FOK, cancel oldest, 6", 'hD311, 6);
    expect_fills("FOK, cancel oldest, 6", 'hD311, '{'hD300, 'hD300}, '{2, 4});
    expect_cancel("FOK, cancel oldest, S", 'hD301, RSN_SELF_TRADE, 5);
    expect_fok_whole("FOK one above shown plus hidden", 'hD010, 30);
    expect_fok_whole("FOK equal to shown plus hidden", 'hD011, 29);
    expect_fok_whole("FOK one below shown plus hidden", 'hD031, 28);
    foreach (modes[k]) set_mode(taker(k), STP_CANCEL_NEWEST);
    clear_book(0);
  endtask

  // pro-rata passes (row L3)

  // `count` sell icebergs of `total` shown `display` at `price`, behind a better guard order that is then
  // cancelled, so that the level has no top order
  task automatic icebergs_without_top(longint price, int count, int total, int display, longint base);
    logic [31:0] guard;
    send(0, new_order(SIDE_SELL, maker(0), 0, price - 1, 1, TIF_DAY, 0, base + 'hFF));
    settle();
    for (int k = 0; k < count; k++) send(0, iceberg(SIDE_SELL, maker(k % 4), 0, price, total, display, 0, base + k));
    settle();
    handle_by_clord(base + 'hFF, guard);
    send(0, cancel_order(maker(0), 0, guard));
    settle();
  endtask

  task automatic iceberg_prorata();
    int count;
    int port;
    longint clords[$];
    longint unsigned qtys[$];
    if (ALLOC_MODE != ALLOC_PRO_RATA) begin
      iceberg_check(0, "the pro-rata iceberg case needs the pro-rata build");
      return;
    end

    // fill cost of a sweep through both passes, icebergs rotated over the ports other than the aggressor's
    count = 500;
    void'($value$plusargs("orders=%d", count));
    send(0, new_order(SIDE_SELL, maker(0), 0, 69, 1, TIF_DAY, 0, 'hE4FF));
    settle();
    port = 0;
    for (int k = 0; k < count; k++) begin
      if (port == 1 % NG) port = (port + 1) % NG;
      send(port, iceberg(SIDE_SELL, port, 0, 70, 50, 5, 0, 'hE5000 + k));
      port = (port + 1) % NG;
    end
    settle();
    begin
      logic [31:0] guard;
      handle_by_clord('hE4FF, guard);
      send(0, cancel_order(maker(0), 0, guard));
      settle();
    end
    begin
      longint members[$];
      for (int k = 0; k < count; k++) members.push_back('hE5000 + k);
      by_sequence(members);
      for (int pass = 0; pass < 2; pass++)
        foreach (members[n]) begin
          clords.push_back(members[n]);
          qtys.push_back(pass == 0 ? 5 : 45);
        end
    end
    send(1 % NG, buy_id(1 % NG, 70, 50 * count, 'hE4F0));
    settle();
    expect_fills("pro-rata iceberg sweep", 'hE4F0, clords, qtys);
    fill_cost("pro-rata iceberg sweep", 'hE4F0, 1 % NG);
    clear_book(0);

    // divided: 20 against a shown aggregate of 40 gives shares of 2 and a rest of 4 in time order, which fills
    // the first order's shown 5, so that it refreshes
    icebergs_without_top(50, 8, 50, 5, 'hE100);
    send(1 % NG, buy_id(taker(0), 50, 20, 'hE1F0));
    settle();
    expect_fills("pro-rata, shown pass divided", 'hE1F0,
                 '{'hE100, 'hE101, 'hE102, 'hE103, 'hE104, 'hE105, 'hE106, 'hE107}, '{5, 3, 2, 2, 2, 2, 2, 2});
    expect_trade("pro-rata, shown pass divided", 'hE1F0, 50, 25, 8);

    // taken whole: 100 against a shown aggregate of 25, in time order with the refreshed order last, then the
    // hidden pass in refresh order
    send(1 % NG, buy_id(taker(0), 50, 100, 'hE1F1));
    settle();
    expect_fills("pro-rata, shown pass taken whole, then the hidden pass", 'hE1F1,
                 '{'hE101, 'hE102, 'hE103, 'hE104, 'hE105, 'hE106, 'hE107, 'hE100, 'hE101, 'hE102},
                 '{2, 3, 3, 3, 3, 3, 3, 5, 45, 30});
    clear_book(0);

    // the case of row L3: 8 icebergs of 50 shown 5 and a buy of 60
    icebergs_without_top(50, 8, 50, 5, 'hE200);
    send(1 % NG, buy_id(taker(0), 50, 60, 'hE2F0));
    settle();
    expect_fills("pro-rata, row L3", 'hE2F0,
                 '{'hE200, 'hE201, 'hE202, 'hE203, 'hE204, 'hE205, 'hE206, 'hE207, 'hE200},
                 '{5, 5, 5, 5, 5, 5, 5, 5, 20});
    clear_book(0);

    // a top order that refreshes in a divided pass loses its place and its top
    send(0, iceberg(SIDE_SELL, maker(0), 0, 60, 50, 5, 0, 'hE300));
    send(0, new_order(SIDE_SELL, maker(1), 0, 60, 10, TIF_DAY, 0, 'hE301));
    send(0, new_order(SIDE_SELL, maker(2), 0, 60, 10, TIF_DAY, 0, 'hE302));
    settle();
    send(1 % NG, buy_id(taker(0), 60, 12, 'hE3F0));
    settle();
    send(1 % NG, buy_id(taker(0), 60, 8, 'hE3F1));
    settle();
    expect_fills("pro-rata, top order refreshed", 'hE3F0, '{'hE300, 'hE301, 'hE302}, '{5, 4, 3});
    expect_fills("pro-rata, after the top order's refresh", 'hE3F1, '{'hE301, 'hE302, 'hE300}, '{3, 3, 2});
    clear_book(0);

  endtask

  // opening uncross (row L4)

  // fills of one order at the uncross, in order
  function automatic void expect_uncross(string label, longint clord, longint unsigned qtys[$], longint unsigned leaves);
    iceberg_report_q fills;
    string seen;
    fills = reports_for(clord, RPT_FILL);
    seen = "";
    foreach (fills[k]) seen = {seen, $sformatf(" %0d", fills[k].image.qty)};
    iceberg_check(fills.size() == qtys.size(), $sformatf("%s: %0h has %0d fills (%s ), worked out %0d", label, clord,
                                                     fills.size(), seen, qtys.size()));
    foreach (fills[k])
      if (k < qtys.size())
        iceberg_check(fills[k].image.qty == 32'(qtys[k]) && fills[k].image.price == 64'(model.uncrosses[$].price),
                  $sformatf("%s: fill %0d of %0h is %0d at %0d, worked out %0d at the auction price", label, k, clord,
                            fills[k].image.qty, $signed(fills[k].image.price), qtys[k]));
    if (fills.size() > 0)
      iceberg_check(fills[$].image.leaves == 32'(leaves),
                $sformatf("%s: %0h keeps %0d, worked out %0d", label, clord, fills[$].image.leaves, leaves));
  endfunction

  task automatic iceberg_auction();
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    drain(100);

    // With shown quantities alone the most volume is 50 at 9 and 10, and 9 is nearer the reference. With hidden
    // quantity V is 100 at 11 and 12, both with imbalance 50, and 11 is nearer. The buys are full, so the iceberg
    // at 12 fills whole, and the sells are cut at 11, where the iceberg fills 5 in the shown pass and 45 hidden.
    send(1 % NG, buy_id(taker(0), 10, 50, 'hF100));
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, 12, 100, 5, 0, 'hF101));
    send(0, new_order(SIDE_SELL, maker(0), 0, 9, 50, TIF_DAY, 0, 'hF102));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 11, 100, 5, 0, 'hF103));
    settle();
    uncross_timed(0, PHASE_CONTINUOUS);
    settle();
    expect_auction(11, 100, 50, 1);
    expect_uncross("uncross, hidden quantity sets the price", 'hF101, '{50, 5, 45}, 0);
    expect_uncross("uncross, hidden quantity sets the price", 'hF102, '{50}, 0);
    expect_uncross("uncross, hidden quantity sets the price", 'hF103, '{5, 45}, 50);
    iceberg_check(reports_for('hF100, RPT_FILL).size() == 0, "uncross: the buy at 10 filled");

    // the cut iceberg keeps 50 shown 5, so a buy of 20 takes it in both passes
    send(1 % NG, buy_id(taker(0), 11, 20, 'hF110));
    settle();
    expect_fills("after the uncross", 'hF110, '{'hF103, 'hF103}, '{5, 15});

    // Row L4: icebergs of equal display on both sides at one price. The sell side is full and fills whole, and
    // the buys are cut in their two passes, so the two buy icebergs refresh in turn and the first fills again.
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    settle();
    expect_cancel("close after the uncross", 'hF103, RSN_EXPIRY, 30);
    expect_cancel("close after the uncross", 'hF100, RSN_EXPIRY, 50);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 10, 60, 5, 0, 'hF120));
    send(1 % NG, iceberg(SIDE_BUY, taker(1), 0, 10, 30, 5, 0, 'hF121));
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 40, 5, 0, 'hF122));
    settle();
    uncross_timed(0, PHASE_CONTINUOUS);
    settle();
    expect_auction(10, 40, 50, 0);
    expect_uncross("uncross, equal display on both sides", 'hF120, '{5, 30}, 25);
    expect_uncross("uncross, equal display on both sides", 'hF121, '{5}, 25);
    expect_uncross("uncross, equal display on both sides", 'hF122, '{5, 5, 30}, 0);

    // the refreshed buys rest in refresh order, the first one ahead
    send(0, new_order(SIDE_SELL, maker(0), 0, 10, 30, TIF_DAY, 0, 'hF130));
    settle();
    expect_fills("after the second uncross", 'hF130, '{'hF120, 'hF121, 'hF120}, '{5, 5, 20});
    clear_book(0);
  endtask

  // uncross time with icebergs

  // One side of the book for the uncross, at auction price 0 whichever side is cut, so that prices and sides of
  // the buy-cut book are mirrored for the sell-cut book. The rest of the book rotates over participants and ports.
  function automatic void uncross_rest(int side_cut, bit cut_side, longint price, longint unsigned qty,
                                       longint unsigned display, int n, longint clord = 0);
    int participant;
    int side;
    participant = n % (4 * NG);
    side = (cut_side ? side_cut : 1 - side_cut);
    if (side_cut == SIDE_SELL) price = -price;
    if (display == 0) send(participant % NG, new_order(side, participant, 0, price, int'(qty), TIF_DAY, 0, clord));
    else send(participant % NG, iceberg(side, participant, 0, price, qty, display, 0, clord));
  endfunction

  // An opening book of `levels` occupied levels, half on each side, crossed about price 0, with icebergs at
  // every third level unless `plain` is set. The cut side holds `count` orders of `total` shown `display` at 0,
  // sent in time order from one port, and the levels better than 0, filled whole. The full side's levels at and
  // better than 0 hold exactly the volume, which leaves `cut_qty` for the cut level. Both sides' worse levels do
  // not trade.
  task automatic uncross_round(string label, int side_cut, int levels, int count, longint unsigned total,
                               longint unsigned display, longint unsigned cut_qty, bit plain, longint base);
    int better;
    int worse;
    int n;
    int shown_filled;
    longint unsigned ahead;
    longint unsigned full;
    longint unsigned last_qty;
    longint unsigned left;
    longint unsigned refreshes;
    longint unsigned worked[$];
    lme_model::ref_uncross u;
    iceberg_report_q last_fills;
    iceberg_md_t auction_md;
    iceberg_md_t phase_md;
    better = levels / 4;
    worse = levels / 2 - better - 1;
    n = 0;
    ahead = 0;
    full = 0;

    // cut side: better levels, the cut level, then the worse levels
    for (int k = 0; k < better; k++) begin
      longint unsigned qty;
      qty = k % 3 == 0 ? 12 : 1 + k % 3;
      uncross_rest(side_cut, 1, better - k, qty, k % 3 == 0 && !plain ? 3 : 0, n++);
      ahead += qty;
    end
    for (int k = 0; k < count; k++)
      if (display == 0)
        send(side_cut == SIDE_BUY ? 1 % NG : 0, new_order(side_cut, side_cut == SIDE_BUY ? taker(0) : maker(0), 0, 0,
                                                        int'(total), TIF_DAY, 0, base + k));
      else
        send(side_cut == SIDE_BUY ? 1 % NG : 0, iceberg(side_cut, side_cut == SIDE_BUY ? taker(0) : maker(0), 0, 0,
                                                      total, display, 0, base + k));
    for (int k = 0; k < worse; k++)
      uncross_rest(side_cut, 1, -1 - k, k % 3 == 0 ? 20 : 1 + k % 4, k % 3 == 0 && !plain ? 2 : 0, n++);

    // full side: better levels, the level at 0 that makes up the volume, then the worse levels
    for (int k = 0; k < better; k++) begin
      longint unsigned qty;
      qty = k % 3 == 1 ? 9 : 1 + k % 4;
      uncross_rest(side_cut, 0, -1 - k, qty, k % 3 == 1 && !plain ? 2 : 0, n++);
      full += qty;
    end
    if (ahead + cut_qty <= full || cut_qty >= count * total) begin
      iceberg_check(0, $sformatf("%s: no room for the full side's level at 0", label));
      return;
    end
    last_qty = ahead + cut_qty - full;
    uncross_rest(side_cut, 0, 0, last_qty, last_qty > 3 && !plain ? 3 : 0, n++, base + 'hFF);
    for (int k = 0; k < worse; k++)
      uncross_rest(side_cut, 0, 1 + k, k % 3 == 2 ? 20 : 1 + k % 3, k % 3 == 2 && !plain ? 5 : 0, n++);
    settle();
    $display("%s: %0d bid and %0d ask levels, %0d orders of %0d shown %0d at the cut level, %0d left for it", label,
             model.instr[0].bids.num(), model.instr[0].asks.num(), count, total, display == 0 ? total : display,
             cut_qty);

    // the cut level's fills worked out: the shown pass in time order, then the hidden pass in refresh order
    left = cut_qty;
    shown_filled = 0;
    for (int k = 0; k < count; k++) begin
      longint unsigned shown;
      shown = display == 0 ? total : display;
      worked.push_back(left < shown ? left : shown);
      left -= worked[k];
      if (display != 0 && worked[k] == display) shown_filled++;
    end
    for (int k = 0; k < count && display != 0; k++) begin
      longint unsigned hidden;
      hidden = left < total - worked[k] ? left : total - worked[k];
      worked[k] += hidden;
      left -= hidden;
    end

    refreshes = model.uncross_refreshes;
    uncross_timed(0, PHASE_CONTINUOUS);
    settle();
    expect_auction(0, ahead + cut_qty, count * total - cut_qty, side_cut == SIDE_BUY ? 0 : 1);
    u = model.uncrosses[$];
    iceberg_check(u.levels == levels, $sformatf("%s: %0d occupied levels at the uncross, built %0d", label, u.levels,
                                                levels));
    iceberg_check(u.has_cut && u.cut_side == side_cut && u.cut_price == 0,
                  $sformatf("%s: the model cut side %0d at %0d", label, u.cut_side, u.cut_price));
    iceberg_check(model.uncross_refreshes - refreshes == shown_filled,
                  $sformatf("%s: %0d refreshes at the uncross, worked out %0d", label,
                            model.uncross_refreshes - refreshes, shown_filled));
    for (int k = 0; k < count; k++) begin
      iceberg_report_q fills;
      longint unsigned filled;
      fills = reports_for(base + k, RPT_FILL);
      filled = 0;
      foreach (fills[f]) filled += fills[f].image.qty;
      iceberg_check(filled == worked[k] && (worked[k] == 0 ? fills.size() == 0 :
                                            fills.size() > 0 && fills[$].image.leaves == 32'(total - worked[k])),
                    $sformatf("%s: cut order %0d filled %0d in %0d fills, worked out %0d", label, k, filled,
                              fills.size(), worked[k]));
    end
    last_fills = reports_for(base + 'hFF, RPT_FILL);
    iceberg_check(last_fills.size() > 0 && last_fills[$].image.done,
                  $sformatf("%s: the full side's order at 0 was not filled whole", label));

    // the fills leave after the auction record, so the end of the uncross is printed beside the timed figure
    auction_md.at = 0;
    phase_md.at = 0;
    foreach (iceberg_md[i])
      if (iceberg_md[i].image.seq == u.seq) begin
        if (iceberg_md[i].image.md_type == MD_AUCTION) auction_md = iceberg_md[i];
        if (iceberg_md[i].image.md_type == MD_PHASE) phase_md = iceberg_md[i];
      end
    iceberg_check(auction_md.at != 0 && phase_md.at > auction_md.at,
                  $sformatf("%s: no auction record or phase record after it", label));
    $display("%s: %0d fills, %0d refreshes, the phase record's last beat %0d cycles after the auction record's", label,
             u.fills, model.uncross_refreshes - refreshes, phase_md.at - auction_md.at);
    clear_book(0);
  endtask

  // The uncross target on books with icebergs, the buys cut and then the sells, each cut level taking every
  // shown quantity, then 10 icebergs whole and half of the next in its hidden pass. The same book of plain
  // orders with the buys cut is timed last, for comparison.
  task automatic iceberg_uncross();
    int levels;
    int count;
    longint unsigned total;
    longint unsigned display[2];
    longint unsigned cut_qty[2];
    levels = 100;
    count = 32;
    total = 100;
    display = '{4, 1};
    void'($value$plusargs("levels=%d", levels));
    void'($value$plusargs("cut=%d", count));
    levels -= levels % 2;
    if (levels < 2 || count < 12 || levels / 4 >= LADDER_TICKS / 2 || levels + count > NUM_ORDERS / 2) begin
      iceberg_check(0, $sformatf("iceberg uncross: %0d levels and %0d icebergs do not fit this point", levels, count));
      return;
    end
    foreach (display[r]) cut_qty[r] = count * display[r] + 10 * (total - display[r]) + (total - display[r]) / 2;
    for (int round = 0; round < 3; round++) begin
      admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_PRE_OPEN);
      drain(100);
      case (round)
        0: uncross_round("uncross, buys cut", SIDE_BUY, levels, count, total, display[0], cut_qty[0], 0, 'h7_0000);
        1: uncross_round("uncross, sells cut", SIDE_SELL, levels, count, total, display[1], cut_qty[1], 0, 'h7_1000);
        default: uncross_round("uncross, plain book", SIDE_BUY, levels, count, total, 0, cut_qty[0], 1, 'h7_2000);
      endcase
    end
  endtask

  // replace and the display checks

  function automatic void expect_replaced(string label, longint clord, bit kept, longint unsigned leaves);
    iceberg_report_q found;
    found = reports_for(clord, RPT_REPLACED);
    iceberg_check(found.size() == 1 && found[0].image.priority_kept == kept && found[0].image.leaves == 32'(leaves),
              $sformatf("%s: %0d replaced reports, priority kept %0d, leaves %0d, expected kept %0d, leaves %0d", label,
                        found.size(), found.size() == 0 ? 0 : found[0].image.priority_kept,
                        found.size() == 0 ? 0 : found[0].image.leaves, kept, leaves));
  endfunction

  // A rests first and P second, both selling at 10. A is replaced, and a buy of 15 then fills the orders given
  // by offset from base (1 for P, 2 for A).
  task automatic replace_round(string label, longint base, int qty, int display, int new_qty, int new_display,
                               bit kept, int order[$], longint unsigned fills[$]);
    logic [31:0] handle;
    longint clords[$];
    if (display == 0) send(0, new_order(SIDE_SELL, maker(0), 0, 10, qty, TIF_DAY, 0, base));
    else send(0, iceberg(SIDE_SELL, maker(0), 0, 10, qty, display, 0, base));
    send(0, new_order(SIDE_SELL, maker(1), 0, 10, 10, TIF_DAY, 0, base + 1));
    settle();
    handle_by_clord(base, handle);
    send(0, replace_display(maker(0), 0, handle, 10, new_qty, new_display, base + 2));
    settle();
    expect_replaced(label, base + 2, kept, new_qty);
    send(1 % NG, buy_id(taker(0), 10, 15, base + 3));
    settle();
    foreach (order[k]) clords.push_back(base + order[k]);
    expect_fills(label, base + 3, clords, fills);
  endtask

  // the buy of 15 is divided in the pro-rata build wherever the level shows more than 15
  task automatic iceberg_replace();
    logic [31:0] handle;
    bit divided;
    divided = ALLOC_MODE == ALLOC_PRO_RATA;

    // kept at the same price and display with a lower total, then below the shown quantity
    replace_round("replace keeping priority", 'hE000, 50, 10, 30, 10, 1, '{2, 1}, '{10, 5});
    handle_by_clord('hE002, handle);
    send(0, replace_display(maker(0), 0, handle, 10, 14, 10, 'hE004));
    settle();
    expect_replaced("replace below the shown quantity", 'hE004, 1, 4);
    send(1 % NG, buy_id(taker(0), 10, 9, 'hE005));
    settle();
    expect_fills("replace below the shown quantity", 'hE005, '{'hE001, 'hE004}, '{5, 4});

    // lost on a higher total, a new display, a display of 0 and a display from 0
    replace_round("replace raising the total", 'hE010, 50, 10, 60, 10, 0, '{1, 2}, divided ? '{8, 7} : '{10, 5});
    clear_book(0);
    replace_round("replace changing the display", 'hE020, 50, 10, 40, 5, 0, '{1, 2}, '{10, 5});
    clear_book(0);
    replace_round("replace to a plain order", 'hE030, 50, 10, 40, 0, 0, '{1, 2}, divided ? '{3, 12} : '{10, 5});
    send(1 % NG, buy_id(taker(0), 10, 35, 'hE034));
    settle();
    if (divided) expect_fills("replace to a plain order, no refresh", 'hE034, '{'hE031, 'hE032}, '{7, 28});
    else expect_fills("replace to a plain order, no refresh", 'hE034, '{'hE032}, '{35});
    replace_round("replace of a plain order to an iceberg", 'hE040, 30, 0, 20, 10, 0, '{1, 2},
                  divided ? '{8, 7} : '{10, 5});
    send(1 % NG, buy_id(taker(0), 10, 15, 'hE044));
    settle();
    if (divided)
      expect_fills("replace of a plain order to an iceberg, both passes", 'hE044, '{'hE041, 'hE042, 'hE042},
                   '{2, 3, 10});
    else expect_fills("replace of a plain order to an iceberg, both passes", 'hE044, '{'hE042, 'hE042}, '{5, 10});

    // FIELD at ingress
    send(1 % NG, with_display(order_image(MSG_NEW, SIDE_BUY, ORD_MARKET, TIF_IOC, 16'(taker(0)), 0, 'hE100, 0, 10, 0, 0,
                                          0, 0), 5));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 5, 10, 5, 0, 'hE101, TIF_IOC));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 5, 10, 5, 0, 'hE102, TIF_FOK));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 5, 10, 10, 0, 'hE103));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 5, 10, 11, 0, 'hE104));
    send(1 % NG, iceberg(SIDE_BUY, taker(0), 0, 5, 20, 5, 0, 'hE105));
    settle();
    handle_by_clord('hE105, handle);
    send(1 % NG, replace_display(taker(0), 0, handle, 5, 20, 20, 'hE106));
    send(1 % NG, with_display(order_image(MSG_CANCEL, 0, 0, 0, 16'(taker(0)), 0, 'hE107, 0, 0, handle, 0, 0, 0), 5));
    send(1 % NG, with_display(order_image(MSG_MASS_CANCEL, 0, 0, 0, 16'(taker(0)), 0, 'hE108, 0, 0, 0, 0, 0, 0), 5));
    settle();
    expect_reject("display on a market order", 'hE100, RSN_FIELD);
    expect_reject("display on an IOC", 'hE101, RSN_FIELD);
    expect_reject("display on a FOK", 'hE102, RSN_FIELD);
    expect_reject("display equal to qty", 'hE103, RSN_FIELD);
    expect_reject("display above qty", 'hE104, RSN_FIELD);
    expect_reject("replace with display equal to qty", 'hE106, RSN_FIELD);
    expect_reject("display on a cancel", 'hE107, RSN_FIELD);
    expect_reject("display on a mass cancel", 'hE108, RSN_FIELD);
    iceberg_check(reports_for('hE105, RPT_ACK).size() == 1 && reports_for('hE105, RPT_CANCELED).size() == 0,
              "the iceberg named by the rejected replace and cancel changed");
    clear_book(0);

    // LOT in pre-trade, with a lot of 10
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 1, 10, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 100, 15, 0, 'hE200));
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 100, 20, 0, 'hE201));
    settle();
    handle_by_clord('hE201, handle);
    send(0, replace_display(maker(0), 0, handle, 10, 90, 25, 'hE202));
    send(0, replace_display(maker(0), 0, handle, 10, 90, 30, 'hE203));
    settle();
    expect_reject("display off the lot", 'hE200, RSN_LOT);
    expect_reject("replace with display off the lot", 'hE202, RSN_LOT);
    expect_replaced("replace with display on the lot", 'hE203, 0, 90);
    send(1 % NG, buy_id(taker(0), 10, 40, 'hE204));
    settle();
    expect_fills("display of 30 on a lot of 10", 'hE204, '{'hE203, 'hE203}, '{30, 10});
    clear_book(0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
    admin(ADMIN_INSTR_TICK, 0, 0, 0, 1, 1, 0);
    admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
    drain(100);
  endtask

  // cancels of every kind

  // A (20 shown 5) of no group ahead of S (30 shown 5) of group 7, and a buy of 12 of group 7
  task automatic self_trade_round(string label, int k, longint base);
    send(0, iceberg(SIDE_SELL, maker(0), 0, 20, 20, 5, 0, base));
    send(0, iceberg(SIDE_SELL, maker(1), 0, 20, 30, 5, 7, base + 1));
    settle();
    send(1 % NG, buy_id(taker(k), 20, 12, base + 2, TIF_DAY, 7));
    settle();
    case (k)
      0: begin
        expect_fills(label, base + 2, '{base}, '{5});
        expect_cancel(label, base + 2, RSN_SELF_TRADE, 7);
        iceberg_check(reports_for(base + 1, RPT_UNSOLICITED).size() == 0, {label, ": S was cancelled"});
      end
      1: begin
        expect_fills(label, base + 2, '{base}, '{5});
        expect_cancel(label, base + 1, RSN_SELF_TRADE, 30);
        expect_cancel(label, base + 2, RSN_SELF_TRADE, 7);
      end
      default: begin
        expect_fills(label, base + 2, '{base, base}, '{5, 7});
        expect_cancel(label, base + 1, RSN_SELF_TRADE, 30);
      end
    endcase
    clear_book(0);
  endtask

  task automatic iceberg_cancels();
    int modes[3] = '{STP_CANCEL_NEWEST, STP_CANCEL_BOTH, STP_CANCEL_OLDEST};
    int down;
    logic [31:0] handle;
    longint unsigned held[4];

    // a cancel message, after fills in both passes
    send(0, iceberg(SIDE_SELL, maker(0), 0, 10, 50, 10, 0, 'hA000));
    settle();
    send(1 % NG, buy_id(taker(0), 10, 15, 'hA001));
    settle();
    expect_fills("cancel message", 'hA001, '{'hA000, 'hA000}, '{10, 5});
    handle_by_clord('hA000, handle);
    send(0, cancel_order(maker(0), 0, handle));
    settle();
    begin
      iceberg_report_q found;
      found = reports_for('hA000, RPT_CANCELED);
      iceberg_check(found.size() == 1 && found[0].image.qty == 35,
                $sformatf("cancel message: %0d cancelled reports, qty %0d, expected one of 35", found.size(),
                          found.size() == 0 ? 0 : found[0].image.qty));
    end

    // self-trade cancels under each mode, the iceberg of the group cancelled whole
    foreach (modes[k]) set_mode(taker(k), modes[k]);
    drain(100);
    self_trade_round("self-trade, cancel newest", 0, 'hA100);
    self_trade_round("self-trade, cancel both", 1, 'hA200);
    self_trade_round("self-trade, cancel oldest", 2, 'hA300);
    foreach (modes[k]) set_mode(taker(k), STP_CANCEL_NEWEST);
    drain(100);

    // four icebergs, the first filled in both passes, for each cause that ends the book
    for (int round = 0; round < 4; round++) begin
      longint base;
      base = 'hA400 + 'h10 * round;
      for (int k = 0; k < 4; k++)
        send(0, iceberg(SIDE_SELL, maker(1), 0, 30 + k, 40 + 10 * k, 4, 0, base + k));
      settle();
      send(1 % NG, buy_id(taker(0), 30, 10, base + 8));
      settle();
      expect_fills("before the cancels", base + 8, '{base, base}, '{4, 6});
      foreach (held[k]) held[k] = k == 0 ? 30 : 40 + 10 * k;
      case (round)
        0: begin
          admin(ADMIN_INSTR_CANCEL, 0);
          settle();
          foreach (held[k]) expect_cancel("instrument mass cancel", base + k, RSN_INSTR_CANCEL, held[k]);
        end
        1: begin
          send(0, mass_cancel(maker(1)));
          settle();
          expect_mass_done("participant mass cancel", maker(1), 4);
        end
        2: begin
          admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CLOSED);
          settle();
          foreach (held[k]) expect_cancel("expiry", base + k, RSN_EXPIRY, held[k]);
          admin(ADMIN_INSTR_PHASE, 0, 0, 0, 0, 0, PHASE_CONTINUOUS);
          drain(100);
        end
        default: begin
          admin(ADMIN_INSTR_REF, 0, 0, 10 * LADDER_TICKS, 0, 0, 0);
          settle();
          foreach (held[k]) expect_cancel("purge", base + k, RSN_PURGE, held[k]);
          admin(ADMIN_INSTR_REF, 0, 0, 0, 0, 0, 0);
          drain(100);
        end
      endcase
    end

    // a disconnect of the taker's port with its icebergs resting, then a sell that finds nothing left of them
    down = 1 % NG;
    for (int k = 0; k < 3; k++) send(down, iceberg(SIDE_BUY, taker(k), 0, -30 - k, 30, 3, 0, 'hA500 + k));
    settle();
    scoreboard.lossy_port[down] = 1;
    link_ctl[down] <= 1'b0;
    repeat (2000) @(posedge clk);
    link_ctl[down] <= 1'b1;
    repeat (100) @(posedge clk);
    settle();
    send(0, new_order(SIDE_SELL, maker(0), 0, -32, 5, TIF_IOC, 0, 'hA510));
    settle();
    expect_cancel("after the disconnect", 'hA510, RSN_IOC_REMAINDER, 5);
    iceberg_check(reports_for('hA510, RPT_FILL).size() == 0, "after the disconnect: a disconnected iceberg filled");
  endtask

  // random traffic and replay with icebergs

  // the random test with the model's iceberg option, which must put display quantities on the ports
  task automatic iceberg_random();
    test_random();
    $display("note: %0d messages with a display quantity sent", display_sent);
    iceberg_check(display_sent != 0, "random traffic with icebergs sent no display quantity");
  endtask

  // A live run of random traffic with icebergs in rounds, the last instrument with a lot of 2 so that some
  // display quantities fail pre-trade, and its journal replayed from reset. A sweep of icebergs through both
  // passes opens the run.
  task automatic iceberg_replay();
    int percent;
    int per_round;
    int last;
    longint mids[];
    percent = 20;
    void'($value$plusargs("iceberg_pct=%d", percent));
    replay_options();
    replay_live_start(1);
    if (ALLOC_MODE == ALLOC_PRO_RATA)
      for (int i = 0; i < replay_instruments; i++) admin(ADMIN_INSTR_PROTECT, i, 0, 0, 5, 2);
    last = replay_instruments - 1;
    if (last > 0) begin
      admin(ADMIN_INSTR_PHASE, last, 0, 0, 0, 0, PHASE_CLOSED);
      admin(ADMIN_INSTR_TICK, last, 0, 0, 1, 2, 0);
      admin(ADMIN_INSTR_PHASE, last, 0, 0, 0, 0, PHASE_CONTINUOUS);
    end
    set_hold_w(1000);
    live_checkpoint();

    for (int k = 0; k < 12; k++) send(k % NG, iceberg(SIDE_SELL, k % NG, 0, 30 + k % 3, 20 + k, 3 + k % 4));
    replay_drain();
    live_checkpoint();
    send(1 % NG, new_order(SIDE_BUY, 1 % NG, 0, 31, 250));
    replay_drain();
    live_checkpoint();

    per_round = int'(replay_messages / replay_rounds);
    mids = new[replay_instruments];
    foreach (mids[i]) mids[i] = 0;
    for (int round = 0; round < replay_rounds; round++) begin
      run_random(per_round, replay_instruments, 20, 70);
      traffic.mid = mids;
      traffic.bad_percent = 3;
      traffic.mass_percent = 0;
      traffic.iceberg_percent = percent;
      if (last > 0) traffic.lot[last] = 2;
      repeat (per_round / 4) @(posedge clk);
      live_checkpoint();
      wait_sent();
      replay_drain();
      if (round % 2 == 1) live_ref_move(0);
      live_checkpoint();
      mids = traffic.mid;
    end
    replay_drain();
    live_checkpoint();
    admin(ADMIN_INSTR_LIMITS, 0, 0, 0, 0, 0);
    replay_drain();
    $display("note: %0d messages with a display quantity sent in the live run", display_sent);
    iceberg_check(display_sent != 0, "the live run sent no display quantity");
    replay_live_end();
    replayer.display_beats = journal_tap_out.extra;

    replay_begin(25, 2);
    replay_feed();
    replay_close();
  endtask

  // journal bandwidth with icebergs

  // The throughput mix with every new day limit order and every replace made an iceberg. Quantities are
  // `scale` times the mix's, so that even an order of one lot can show less than its total, and D is a whole
  // number of lots no more than a fifth of qty, so that the icebergs refresh. With `plain` set the quantities
  // are scaled alike and no D is given, which is the baseline of the same mix.
  class iceberg_mix extends lme_traffic;
    int scale;
    bit plain;
    longint unsigned icebergs;

    function new(lme_model model, int num_gateways, int instruments, int participants_per_port, int scale);
      super.new(model, num_gateways, instruments, participants_per_port);
      this.scale = scale;
      plain = 0;
      icebergs = 0;
    endfunction

    virtual function gw_item next(int port);
      gw_item item;
      order_wire_t image;
      longint unsigned qty;
      int lots;
      item = super.next(port);
      image = order_wire_t'(item.bits);
      if (image.msg_type == MSG_NEW) begin
        qty = image.qty * scale;
        item.bits[8*24+:32] = 32'(qty);
      end else if (image.msg_type == MSG_REPLACE) begin
        qty = image.qty;
      end else begin
        return item;
      end
      if (plain || (image.msg_type == MSG_NEW && (image.ord_type != ORD_LIMIT || image.tif != TIF_DAY)) ||
          qty < 2 * lot[image.instrument])
        return item;
      lots = int'(qty / lot[image.instrument]);
      item.bits[8*DISPLAY_BYTE+:32] = 32'(lot[image.instrument] * $urandom_range(1, lots / 5 > 1 ? lots / 5 : 1));
      icebergs++;
      return item;
    endfunction
  endclass

  // journal beats, records of gateway messages and ingress rejects, and records with the display bit
  longint unsigned mix_beats;
  longint unsigned mix_records;
  longint unsigned mix_port_records;
  longint unsigned mix_display_records;
  longint unsigned mix_held_saturated;
  bit mix_counting = 0;

  task automatic mix_count_run();
    int beat;
    bit display;
    bit from_port;
    int streak;
    beat = 0;
    display = 0;
    from_port = 0;
    streak = 0;
    while (mix_counting) begin
      @(posedge clk);

      // a port held off while the journal has carried a beat in each of the last 8 cycles
      if (measuring && (rx_tvalid & ~rx_tready & link_up) != '0 && streak >= 8) mix_held_saturated++;
      streak = jnl.valid && jnl.ready ? streak + 1 : 0;
      if (jnl.valid && jnl.ready) begin
        mix_beats++;
        if (beat == 0) begin
          display = jnl.data[JNL_DISPLAY_BIT];
          from_port = jnl.data[3:0] inside {4'd0, 4'd1};
        end
        beat++;
        if (jnl.last) begin
          mix_records++;
          if (display) mix_display_records++;
          if (from_port) mix_port_records++;
          beat = 0;
        end
      end
    end
  endtask

  // The throughput run on the iceberg mix, measured as the throughput test measures it. The requirements' target
  // is for their own mix, so the figure is printed and the run is judged only by the model and by the count of
  // journal records and beats.
  task automatic iceberg_throughput();
    longint unsigned messages;
    longint unsigned start;
    longint unsigned displays_before;
    longint unsigned sent_before;
    longint unsigned sent;
    int instruments;
    int scale;
    real per_message;
    iceberg_mix mix;
    messages = 100_000;
    scale = 10;
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("scale=%d", scale));
    instruments = 64 <= NUM_INSTRUMENTS ? 64 : NUM_INSTRUMENTS;
    if ($test$plusargs("skip_invariants")) invariants.enabled = 0;
    setup(instruments, 4);
    set_hold_w(500);
    drain(100);
    run_random(messages, instruments, 0, 100);
    mix = new(model, NG, instruments, NUM_PARTICIPANTS / NG > 4 ? 4 : NUM_PARTICIPANTS / NG, scale);
    void'($value$plusargs("cross=%d", mix.cross_percent));
    mix.cancel_percent = 20;
    mix.replace_percent = 10;
    mix.mass_percent = 0;
    mix.live_cap = NUM_ORDERS / 4;
    mix.plain = $test$plusargs("plain");
    traffic = mix;
    foreach (drivers[p]) drivers[p].source = mix;

    displays_before = display_sent;
    sent_before = 0;
    foreach (drivers[p]) sent_before += drivers[p].sent;
    mix_beats = 0;
    mix_records = 0;
    mix_port_records = 0;
    mix_display_records = 0;
    mix_held_saturated = 0;
    mix_counting = 1;
    fork
      mix_count_run();
    join_none
    start = cycle;
    measuring = 1;
    wait_sent();
    measuring = 0;
    drain(200);
    mix_counting = 0;
    @(posedge clk);

    per_message = real'(jnl_out.last_record_cycle - start) / real'(messages);
    sent = 0;
    foreach (drivers[p]) sent += drivers[p].sent;
    sent -= sent_before;
    $display("iceberg throughput%s: %0d messages in %0d cycles, %0.3f cycles a message, %0d of them icebergs (%0.1f%%), printed and not judged",
             mix.plain ? ", plain baseline" : "", messages, jnl_out.last_record_cycle - start, per_message, mix.icebergs,
             100.0 * real'(mix.icebergs) / real'(messages));
    $display("iceberg throughput: while sending, %0d cycles, %0d with a port held off, %0d journal beats (%0.3f a cycle), %0d md beats",
             busy_cycles, held_off_cycles, journal_beats, real'(journal_beats) / real'(busy_cycles), md_beats);
    $display("iceberg throughput: %0d journal records, %0d with a display beat, %0d beats, %0d cycles with a port held off and the journal busy for the 8 cycles before",
             mix_records, mix_display_records, mix_beats, mix_held_saturated);

    // every message sent is journaled once, and every display quantity sent costs exactly one third beat
    iceberg_check(sent == messages, $sformatf("iceberg throughput: %0d messages sent, %0d planned", sent, messages));
    iceberg_check(mix_port_records == sent,
                  $sformatf("iceberg throughput: %0d journal records of the ports for %0d messages", mix_port_records,
                            sent));
    iceberg_check(mix_display_records == display_sent - displays_before && mix_display_records == mix.icebergs,
                  $sformatf("iceberg throughput: %0d records with a display beat, %0d display quantities sent, %0d icebergs made",
                            mix_display_records, display_sent - displays_before, mix.icebergs));
    iceberg_check(mix_beats == JNL_RECORD_BEATS * mix_records + mix_display_records,
                  $sformatf("iceberg throughput: %0d journal beats for %0d records, %0d of them with a display beat",
                            mix_beats, mix_records, mix_display_records));
  endtask

  // cases

  task automatic test_iceberg();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "sweep";
    if (name == "random") begin
      iceberg_random();
      return;
    end
    if (name == "replay") begin
      iceberg_replay();
      return;
    end
    if (name == "throughput") begin
      iceberg_throughput();
      return;
    end
    setup(NUM_INSTRUMENTS >= 4 ? 4 : NUM_INSTRUMENTS, 4);
    set_hold_w(200);
    iceberg_watch_start();
    case (name)
      "sweep": begin
        if (ALLOC_MODE == ALLOC_PRICE_TIME) iceberg_refresh_order();
        iceberg_sweep();
      end
      "lone": `LME_TEST_PROCESS(iceberg_lone())
      "fok": `LME_TEST_PROCESS(iceberg_fok())
      "prorata": `LME_TEST_PROCESS(iceberg_prorata())
      "auction": `LME_TEST_PROCESS(iceberg_auction())
      "uncross": `LME_TEST_PROCESS(iceberg_uncross())
      "replace": `LME_TEST_PROCESS(iceberg_replace())
      "cancels": `LME_TEST_PROCESS(iceberg_cancels())
      default: fail($sformatf("unknown iceberg case %s", name));
    endcase
    iceberg_watch_stop();
  endtask

  // The throughput runs keep the requirements' mix, so none of their messages may carry a display quantity.
  // This block stays last in the module, so that the processes above keep their random seeds.
  int display_beat[NG];
  longint unsigned display_sent = 0;
  always @(posedge clk)
    if (!sys.rst_n) begin
      foreach (display_beat[p]) display_beat[p] = 0;
    end else begin
      foreach (gw_vif[p])
        if (gw_vif[p].rx_valid && gw_vif[p].rx_ready) begin
          if (display_beat[p] == DISPLAY_BYTE / 8 && gw_vif[p].rx_data[8*(DISPLAY_BYTE%8)+:32] != 0) begin
            display_sent++;
            if (test_name inside {"throughput", "mass_rate", "mass_walk", "mass_instr"})
              iceberg_check(0, $sformatf("%s: port %0d sent a display quantity in the throughput mix", test_name, p));
          end
          display_beat[p] = gw_vif[p].rx_last ? 0 : display_beat[p] + 1;
        end
    end
