module tb_lme_out
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS     = 4,
    parameter int NUM_PARTICIPANTS = 16,
    parameter int NUM_INSTRUMENTS  = 6,
    parameter int REPORT_DEPTH     = 64,
    parameter int CYCLES           = 20000
);

  localparam int WATCHDOG = 4 * CYCLES + 40000;
  localparam int RPT_BYTES = 48;
  localparam int MD_BYTES = 48;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic gap;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = !clk;

  `include "tb_common.svh"

  // dut inputs
  logic disp_valid;
  report_t disp_rpt;
  logic [1:0] match_valid;
  report_t [1:0] match_rpt;
  logic md_in_valid;
  md_event_t md_in;
  logic home_wr_valid;
  part_t home_wr_part;
  port_t home_wr_port;
  logic [NUM_GATEWAYS-1:0] link_up;
  logic [NUM_GATEWAYS-1:0] tx_tready;
  logic md_tready;

  // between the units
  logic [NUM_GATEWAYS-1:0] gw_valid;
  report_t [NUM_GATEWAYS-1:0] gw_rpt;
  logic [NUM_GATEWAYS-1:0] gw_room;
  logic md_valid;
  md_event_t md;
  logic md_room;
  logic evgen_room;
  logic evgen_init_done;
  logic mdtx_init_done;
  logic init_done;

  // outputs
  logic [NUM_GATEWAYS-1:0] tx_tvalid;
  logic [NUM_GATEWAYS-1:0][63:0] tx_tdata;
  logic [NUM_GATEWAYS-1:0] tx_tlast;
  logic [NUM_GATEWAYS-1:0] discard;
  logic md_tvalid;
  logic [127:0] md_tdata;
  logic md_tlast;

  lme_evgen #(
      .NUM_GATEWAYS    (NUM_GATEWAYS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS)
  ) u_evgen (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_core_en        (core_en),
      .i_disp_rpt_valid (disp_valid),
      .i_disp_rpt       (disp_rpt),
      .i_match_rpt_valid(match_valid),
      .i_match_rpt      (match_rpt),
      .i_md_valid       (md_in_valid),
      .i_md             (md_in),
      .i_home_wr_valid  (home_wr_valid),
      .i_home_wr_part   (home_wr_part),
      .i_home_wr_port   (home_wr_port),
      .o_gw_valid       (gw_valid),
      .o_gw_rpt         (gw_rpt),
      .i_gw_room        (gw_room),
      .o_md_valid       (md_valid),
      .o_md             (md),
      .i_md_room        (md_room),
      .o_room           (evgen_room),
      .o_init_done      (evgen_init_done)
  );

  for (genvar g = 0; g < NUM_GATEWAYS; g++) begin : g_egress
    lme_egress #(
        .REPORT_DEPTH(REPORT_DEPTH)
    ) u_egress (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_valid    (gw_valid[g]),
        .i_rpt      (gw_rpt[g]),
        .o_room     (gw_room[g]),
        .i_link_up  (link_up[g]),
        .o_tx_tvalid(tx_tvalid[g]),
        .i_tx_tready(tx_tready[g]),
        .o_tx_tdata (tx_tdata[g]),
        .o_tx_tlast (tx_tlast[g]),
        .o_discard  (discard[g])
    );
  end

  lme_mdtx #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_mdtx (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_core_en  (core_en),
      .i_valid    (md_valid),
      .i_md       (md),
      .o_room     (md_room),
      .o_tvalid   (md_tvalid),
      .i_tready   (md_tready),
      .o_tdata    (md_tdata),
      .o_tlast    (md_tlast),
      .o_init_done(mdtx_init_done)
  );

  assign init_done = evgen_init_done && mdtx_init_done;

  // core enable, registered as in the core controller, with random holds
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) core_en <= 1'b0;
    else core_en <= evgen_room && md_room && !gap;
  end

  // scenario knobs
  string scenario;
  int report_percent = 40;
  int md_percent = 40;
  int home_percent = 5;
  int gap_percent = 15;
  int ready_percent = 70;
  int hot_percent = 0;
  int link_flap_per_mille = 0;
  int reset_every = 0;
  bit worst = 1'b0;
  bit traffic_on = 1'b1;
  bit manual = 1'b0;

  // reference state
  int home_model[NUM_PARTICIPANTS];
  int md_seq_model[NUM_INSTRUMENTS];
  logic [8*RPT_BYTES-1:0] expected_rpt_q[NUM_GATEWAYS][$];
  logic [8*MD_BYTES-1:0] expected_md_q[$];
  int md_beats_q[$];
  int sent[NUM_GATEWAYS];
  int delivered[NUM_GATEWAYS];
  int skipped[NUM_GATEWAYS];
  int discards[NUM_GATEWAYS];
  int md_sent = 0;
  int md_delivered = 0;
  int take_cycle = -1;
  int first_beat_latency = -1;
  int md_take_cycle = -1;
  int md_first_beat_latency = -1;
  int resets = 0;
  int link_downs = 0;
  int last_tlast_cycle = -1;
  int tlast_gaps_bad = 0;
  int tlast_gaps = 0;
  bit check_rate = 1'b0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // report image, field by field from the byte table
  function automatic logic [8*RPT_BYTES-1:0] report_image(report_t r);
    logic [8*RPT_BYTES-1:0] b;
    b = '0;
    b[8*0+:8] = 8'(r.rpt_type);
    b[8*1+:8] = 8'(r.reason);
    b[8*2+:8] = 8'(r.side);
    b[8*3+:8] = {4'b0, r.done, r.priority_kept, r.aggressor, r.late};
    b[8*4+:16] = r.participant;
    b[8*6+:16] = r.instrument;
    b[8*8+:64] = r.seq;
    b[8*16+:64] = r.clord_id;
    b[8*24+:32] = r.handle;
    b[8*28+:32] = r.event_index;
    b[8*32+:64] = r.price;
    b[8*40+:32] = r.qty;
    b[8*44+:32] = r.leaves;
    return b;
  endfunction

  function automatic int beats_of(int md_type);
    return (md_type == 4 || md_type == 5 || md_type == 10 || md_type == 11) ? 3 : 2;
  endfunction

  function automatic logic [8*MD_BYTES-1:0] md_image(md_event_t e, int md_seq);
    logic [8*MD_BYTES-1:0] b;
    b = '0;
    b[8*0+:8] = 8'(e.md_type);
    b[8*1+:8] = 8'(e.side);
    b[8*2+:16] = e.instrument;
    b[8*4+:32] = 32'(md_seq);
    b[8*8+:64] = e.seq;
    b[8*16+:64] = e.price;
    b[8*24+:32] = e.qty_a;
    b[8*28+:32] = e.qty_b;
    if (beats_of(int'(e.md_type)) == 3) begin
      b[8*32+:32] = e.qty_c;
      b[8*36+:32] = e.qty_d;
      b[8*40+:32] = e.qty_e;
      b[8*44+:32] = e.qty_f;
    end
    return b;
  endfunction

  function automatic report_t random_report();
    report_t r;
    logic [1023:0] bits;
    bits = random_wide();
    r = report_t'(bits[$bits(report_t)-1:0]);
    r.participant = part_t'($urandom_range(NUM_PARTICIPANTS - 1));
    r.route_by_port = $urandom_range(9) == 0;
    r.port = port_t'($urandom_range(NUM_GATEWAYS - 1));
    if ($urandom_range(99) < hot_percent) begin
      r.route_by_port = 1'b1;
      r.port = '0;
    end else if ($urandom_range(7) == 0) begin
      // a TRIGGERED report goes to its owner's home gateway like any other
      r.rpt_type = RPT_TRIGGERED;
      r.route_by_port = 1'b0;
    end
    return r;
  endfunction

  function automatic md_event_t random_md();
    md_event_t e;
    logic [1023:0] bits;
    bits = random_wide();
    e = md_event_t'(bits[$bits(md_event_t)-1:0]);
    e.md_type = md_type_e'($urandom_range(11, 1));
    e.instrument = instr_t'($urandom_range(NUM_INSTRUMENTS - 1));
    return e;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < NUM_PARTICIPANTS; p++) home_model[p] = 0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) md_seq_model[i] = 0;
    for (int g = 0; g < NUM_GATEWAYS; g++) begin
      expected_rpt_q[g].delete();
      sent[g] = 0;
      delivered[g] = 0;
      skipped[g] = 0;
      discards[g] = 0;
    end
    expected_md_q.delete();
    md_beats_q.delete();
    md_sent = 0;
    md_delivered = 0;
  endtask

  function automatic int route(report_t r);
    return r.route_by_port ? int'(r.port) : home_model[r.participant];
  endfunction

  task automatic idle_inputs();
    disp_valid = 1'b0;
    match_valid = '0;
    md_in_valid = 1'b0;
    home_wr_valid = 1'b0;
  endtask

  // one core cycle of stimulus, taken at the next edge because core_en is high
  task automatic drive_cycle(bit force_all);
    report_t r;
    int g;
    idle_inputs();
    disp_valid = force_all || worst || ($urandom_range(99) < report_percent);
    match_valid[0] = force_all || worst || ($urandom_range(99) < report_percent);
    match_valid[1] = force_all || worst || ($urandom_range(99) < report_percent);
    md_in_valid = force_all || worst || ($urandom_range(99) < md_percent);
    home_wr_valid = force_all || ($urandom_range(99) < home_percent);
    disp_rpt = random_report();
    match_rpt[0] = random_report();
    match_rpt[1] = random_report();
    md_in = random_md();
    home_wr_part = part_t'($urandom_range(NUM_PARTICIPANTS - 1));
    home_wr_port = port_t'($urandom_range(NUM_GATEWAYS - 1));

    // reports of this cycle see the home table before this cycle's write
    if (disp_valid) begin
      g = route(disp_rpt);
      expected_rpt_q[g].push_back(report_image(disp_rpt));
      sent[g]++;
    end
    for (int k = 0; k < 2; k++) begin
      if (match_valid[k]) begin
        g = route(match_rpt[k]);
        expected_rpt_q[g].push_back(report_image(match_rpt[k]));
        sent[g]++;
      end
    end
    if (home_wr_valid) home_model[home_wr_part] = int'(home_wr_port);
    if (md_in_valid) begin
      md_seq_model[md_in.instrument]++;
      expected_md_q.push_back(md_image(md_in, md_seq_model[md_in.instrument]));
      md_beats_q.push_back(beats_of(int'(md_in.md_type)));
      md_sent++;
    end
  endtask

  // stimulus on the falling edge
  int since_init = 0;
  always @(negedge clk) begin
    if (!rst_n || !init_done) begin
      idle_inputs();
      since_init = 0;
    end else begin
      since_init++;
      if (core_en && traffic_on) drive_cycle(since_init == 1 && scenario == "reset");
      else if (!manual) idle_inputs();
    end
    gap = $urandom_range(99) < gap_percent;
    if (reset_every != 0 && since_init <= 2) gap = 1'b0;
    for (int g = 0; g < NUM_GATEWAYS; g++) tx_tready[g] = $urandom_range(99) < ready_percent;
    md_tready = $urandom_range(99) < ready_percent;
  end

  // report monitors; the link input takes effect one cycle later
  logic [NUM_GATEWAYS-1:0] link_seen;
  logic [8*RPT_BYTES-1:0] assembly[NUM_GATEWAYS];
  int assembly_beats[NUM_GATEWAYS];

  always @(posedge clk) begin
    if (!rst_n) begin
      link_seen <= '0;
      for (int g = 0; g < NUM_GATEWAYS; g++) assembly_beats[g] = 0;
    end else begin
      link_seen <= link_up;
      for (int g = 0; g < NUM_GATEWAYS; g++) begin
        if (discard[g]) discards[g]++;
        if (!link_seen[g]) begin
          if (tx_tvalid[g]) fail($sformatf("gateway %0d sends on a down link", g));
          assembly_beats[g] = 0;
        end
        if (tx_tvalid[g] && first_beat_latency < 0 && take_cycle >= 0 && g == 0) begin
          first_beat_latency = cycle - take_cycle;
        end
        if (tx_tvalid[g] && tx_tready[g]) begin
          if (assembly_beats[g] >= RPT_BEATS) begin
            fail($sformatf("gateway %0d: report longer than six beats", g));
            assembly_beats[g] = 0;
          end
          assembly[g][64*assembly_beats[g]+:64] = tx_tdata[g];
          assembly_beats[g]++;
          if (tx_tlast[g] != (assembly_beats[g] == RPT_BEATS)) begin
            fail($sformatf("gateway %0d: tlast on beat %0d", g, assembly_beats[g]));
          end
          if (tx_tlast[g]) begin
            if (g == 0 && check_rate) begin
              if (last_tlast_cycle >= 0) begin
                tlast_gaps++;
                if (cycle - last_tlast_cycle != RPT_BEATS) tlast_gaps_bad++;
              end
              last_tlast_cycle = cycle;
            end
            match_report(g, assembly[g]);
            assembly_beats[g] = 0;
          end
        end
      end
    end
  end

  int triggered_delivered = 0;

  task automatic match_report(int g, logic [8*RPT_BYTES-1:0] image);
    while (expected_rpt_q[g].size() > 0 && expected_rpt_q[g][0] != image) begin
      void'(expected_rpt_q[g].pop_front());
      skipped[g]++;
    end
    if (expected_rpt_q[g].size() == 0) begin
      fail($sformatf("gateway %0d: report not expected: %h", g, image));
    end else begin
      void'(expected_rpt_q[g].pop_front());
      delivered[g]++;
      if (image[7:0] == 8'(RPT_TRIGGERED)) triggered_delivered++;
    end
  endtask

  // market data monitor
  logic [8*MD_BYTES-1:0] md_assembly;
  int md_assembly_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      md_assembly_beats = 0;
    end else begin
      if (md_tvalid && md_first_beat_latency < 0 && md_take_cycle >= 0) begin
        md_first_beat_latency = cycle - md_take_cycle;
      end
      if (md_tvalid && md_tready) begin
        md_assembly[128*md_assembly_beats+:128] = md_tdata;
        md_assembly_beats++;
        if (md_assembly_beats == 1) md_assembly[8*MD_BYTES-1:128] = '0;
        if (md_tlast) begin
          if (expected_md_q.size() == 0) begin
            fail($sformatf("market data record not expected: %h", md_assembly));
          end else begin
            if (md_assembly_beats != md_beats_q[0]) begin
              fail($sformatf(
                   "market data record of %0d beats, expected %0d", md_assembly_beats, md_beats_q[0]
                   ));
            end
            if (md_assembly != expected_md_q[0]) begin
              fail($sformatf("market data record %h, expected %h", md_assembly, expected_md_q[0]));
            end
            void'(expected_md_q.pop_front());
            void'(md_beats_q.pop_front());
            md_delivered++;
          end
          md_assembly_beats = 0;
        end else if (md_assembly_beats >= MD_MAX_BEATS) begin
          fail("market data record without tlast");
          md_assembly_beats = 0;
        end
      end
    end
  end

  // link flaps
  int link_down_left[NUM_GATEWAYS];
  always @(negedge clk) begin
    for (int g = 0; g < NUM_GATEWAYS; g++) begin
      if (link_down_left[g] > 0) begin
        link_down_left[g]--;
        link_up[g] = link_down_left[g] == 0;
      end else if (traffic_on && link_flap_per_mille > 0 && $urandom_range(
              999
          ) < link_flap_per_mille) begin
        link_down_left[g] = $urandom_range(400, 1);
        link_up[g] = 1'b0;
        link_downs++;
      end
    end
  end

  task automatic wait_init();
    do @(posedge clk); while (!init_done);
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic drain_and_check(bit allow_discard);
    int waited;
    traffic_on = 1'b0;
    link_flap_per_mille = 0;
    repeat (2) @(negedge clk);
    for (int g = 0; g < NUM_GATEWAYS; g++) begin
      link_down_left[g] = 0;
      link_up[g] = 1'b1;
    end
    ready_percent = 100;
    waited = 0;
    while (waited < 20 * REPORT_DEPTH + 4000) begin
      bit busy;
      @(negedge clk);
      waited++;
      busy = expected_md_q.size() != 0;
      for (int g = 0; g < NUM_GATEWAYS; g++) begin
        if (expected_rpt_q[g].size() != 0 && (delivered[g] + discards[g] < sent[g])) busy = 1'b1;
      end
      if (!busy) break;
    end
    repeat (20) @(negedge clk);
    for (int g = 0; g < NUM_GATEWAYS; g++) begin
      $display("gateway %0d: %0d sent, %0d delivered, %0d discarded", g, sent[g], delivered[g],
               discards[g]);
      if (skipped[g] + expected_rpt_q[g].size() != discards[g]) begin
        fail($sformatf(
             "gateway %0d: %0d skipped and %0d left, but %0d discards",
             g,
             skipped[g],
             expected_rpt_q[g].size(),
             discards[g]
             ));
      end
      if (!allow_discard && discards[g] != 0) begin
        fail($sformatf("gateway %0d: %0d discards on a live link", g, discards[g]));
      end
      if (tx_tvalid[g]) fail($sformatf("gateway %0d still sending", g));
    end
    $display("market data: %0d sent, %0d delivered", md_sent, md_delivered);
    if (expected_md_q.size() != 0)
      fail($sformatf("%0d market data records lost", expected_md_q.size()));
  endtask

  // latency of one report and one record on an idle path, then a burst to one gateway
  task automatic run_rate();
    report_t r;
    gap_percent = 0;
    ready_percent = 100;
    traffic_on = 1'b0;
    repeat (10) @(negedge clk);
    while (!core_en) @(negedge clk);
    r = random_report();
    r.route_by_port = 1'b1;
    r.port = '0;
    disp_rpt = r;
    disp_valid = 1'b1;
    expected_rpt_q[0].push_back(report_image(r));
    sent[0]++;
    md_in = random_md();
    md_in_valid = 1'b1;
    md_seq_model[md_in.instrument]++;
    expected_md_q.push_back(md_image(md_in, md_seq_model[md_in.instrument]));
    md_beats_q.push_back(beats_of(int'(md_in.md_type)));
    md_sent++;
    take_cycle = cycle;
    md_take_cycle = cycle;
    @(negedge clk);
    idle_inputs();
    repeat (40) @(negedge clk);
    $display("latency, take to first beat: report %0d cycles, market data %0d cycles",
             first_beat_latency, md_first_beat_latency);
    if (first_beat_latency < 1 || first_beat_latency > 6) begin
      fail($sformatf("report latency %0d cycles, budget 6", first_beat_latency));
    end
    check_rate  = 1'b1;
    hot_percent = 100;
    for (int n = 0; n < 20; n++) begin
      while (!core_en) @(negedge clk);
      drive_cycle(1'b1);
      home_wr_valid = 1'b0;
      @(negedge clk);
      idle_inputs();
    end
    repeat (400) @(negedge clk);
    manual = 1'b0;
    $display("back to back: %0d report gaps, %0d not six cycles", tlast_gaps, tlast_gaps_bad);
    if (tlast_gaps < 50 || tlast_gaps_bad != 0) fail("reports not sent back to back");
    check_rate = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    rst_n = 1'b0;
    gap   = 1'b0;
    idle_inputs();
    link_up   = '1;
    tx_tready = '1;
    md_tready = 1'b1;
    for (int g = 0; g < NUM_GATEWAYS; g++) link_down_left[g] = 0;
    model_reset();
    case (scenario)
      "random": ;
      "worst": begin
        worst = 1'b1;
        hot_percent = 60;
        ready_percent = 40;
        gap_percent = 5;
      end
      "link": begin
        link_flap_per_mille = 2;
        report_percent = 60;
      end
      "reset":  reset_every = CYCLES / 5;
      "rate": begin
        traffic_on = 1'b0;
        manual = 1'b1;
      end
      default:  fail($sformatf("unknown scenario %s", scenario));
    endcase
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    if (scenario == "rate") begin
      run_rate();
    end else if (reset_every != 0) begin
      for (int n = 0; n < 4; n++) begin
        repeat (reset_every - 50 + $urandom_range(100)) @(negedge clk);
        do_reset($urandom_range(4, 1));
        wait_init();
      end
      repeat (reset_every) @(negedge clk);
    end else begin
      repeat (CYCLES) @(negedge clk);
    end
    drain_and_check(scenario == "link");
    if (scenario == "link" && link_downs == 0) fail("no link went down");
    $display("%0d cycles, %0d resets, %0d link drops", cycle, resets, link_downs);
    $display("%0d TRIGGERED reports delivered", triggered_delivered);
    finish_test(md_delivered > 0 && (scenario == "rate" || triggered_delivered > 0));
  end

endmodule
