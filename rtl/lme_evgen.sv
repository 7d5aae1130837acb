module lme_evgen
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS     = 8,
    parameter int NUM_PARTICIPANTS = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_core_en,
    input  logic                         i_disp_rpt_valid,
    input  report_t                      i_disp_rpt,
    input  logic      [             1:0] i_match_rpt_valid,
    input  report_t   [             1:0] i_match_rpt,
    input  logic                         i_md_valid,
    input  md_event_t                    i_md,
    input  logic                         i_home_wr_valid,
    // the home table is indexed by the low bits, which cover every participant of the build
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_t                        i_home_wr_part,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_t                        i_home_wr_port,
    output logic      [NUM_GATEWAYS-1:0] o_gw_valid,
    output report_t   [NUM_GATEWAYS-1:0] o_gw_rpt,
    input  logic      [NUM_GATEWAYS-1:0] i_gw_room,
    output logic                         o_md_valid,
    output md_event_t                    o_md,
    input  logic                         i_md_room,
    output logic                         o_room,
    output logic                         o_init_done
);

  localparam int PART_IDX_W = $clog2(NUM_PARTICIPANTS);
  localparam int BANK_DEPTH = NUM_PARTICIPANTS / 2;
  localparam int BANK_ADDR_W = PART_IDX_W - 1;
  localparam int SLOTS = 3;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);

  // report slots in gateway order: dispatcher, match 0, match 1
  logic [SLOTS-1:0] in_valid;
  report_t [SLOTS-1:0] in_rpt;
  logic [SLOTS-1:0][PART_IDX_W-1:0] in_part;

  logic init_done;
  logic [BANK_ADDR_W-1:0] init_address;
  logic home_write;
  logic [BANK_ADDR_W-1:0] table_wr_address;
  logic [1:0] table_wr_bank;
  port_t table_wr_data;
  port_t [SLOTS-1:0][1:0] table_rd_data;

  logic [SLOTS-1:0] stage_valid_r;
  report_t [SLOTS-1:0] stage_rpt_r;
  logic [SLOTS-1:0] stage_bank_r;
  port_t [SLOTS-1:0] stage_gateway;
  logic [SLOT_COUNT_W-1:0] stage_count;
  logic [SLOTS-1:0] stage_misrouted;

  logic [NUM_GATEWAYS-1:0][SLOTS-1:0] queue_push;
  logic [NUM_GATEWAYS-1:0] queue_valid;
  logic [NUM_GATEWAYS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [NUM_GATEWAYS-1:0] queue_room;

  logic md_valid_r;
  md_event_t md_r;

  assign in_valid = {i_match_rpt_valid[1], i_match_rpt_valid[0], i_disp_rpt_valid};
  assign in_rpt   = {i_match_rpt[1], i_match_rpt[0], i_disp_rpt};

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      in_part[k] = in_rpt[k].participant[PART_IDX_W-1:0];
    end
  end

  // home table sweep
  lme_sweep #(
      .LENGTH (BANK_DEPTH),
      .INDEX_W(BANK_ADDR_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .o_index(init_address),
      .o_done (init_done)
  );

  // home table, one copy per slot, even and odd participants in separate banks
  // so that the sweep clears two entries per cycle
  assign home_write = i_core_en && init_done && i_home_wr_valid;
  assign table_wr_address = init_done ? i_home_wr_part[PART_IDX_W-1:1] : init_address;
  assign table_wr_data = init_done ? i_home_wr_port : '0;

  // no table access while reset is asserted, because the sweep address is not yet reset in the
  // first cycle of reset and can lie past the end of the table
  always_comb begin
    table_wr_bank = '0;
    if (!i_rst_n) begin
      table_wr_bank = '0;
    end else if (!init_done) begin
      table_wr_bank = 2'b11;
    end else if (home_write) begin
      table_wr_bank[i_home_wr_part[0]] = 1'b1;
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_copy
    for (genvar b = 0; b < 2; b++) begin : g_bank
      lme_ram_1r1w #(
          .WIDTH(PORT_W),
          .DEPTH(BANK_DEPTH)
      ) u_home (
          .i_clk    (i_clk),
          .i_rd_en  (i_rst_n && i_core_en && in_valid[k]),
          .i_rd_addr(in_part[k][PART_IDX_W-1:1]),
          .o_rd_data(table_rd_data[k][b]),
          .i_wr_en  (table_wr_bank[b]),
          .i_wr_addr(table_wr_address),
          .i_wr_data(table_wr_data)
      );
    end
  end

  // lookup stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else if (i_core_en) begin
      stage_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en) begin
      stage_rpt_r <= in_rpt;
      for (int k = 0; k < SLOTS; k++) begin
        stage_bank_r[k] <= in_part[k][0];
      end
    end
  end

  always_comb begin
    stage_count = '0;
    for (int k = 0; k < SLOTS; k++) begin
      stage_gateway[k] = stage_rpt_r[k].route_by_port ? stage_rpt_r[k].port
                                                     : table_rd_data[k][stage_bank_r[k]];
      stage_count = stage_count + SLOT_COUNT_W'(stage_valid_r[k]);
      stage_misrouted[k] = stage_valid_r[k] && (32'(stage_gateway[k]) >= NUM_GATEWAYS);
    end
  end

  // gateway queues
  always_comb begin
    for (int g = 0; g < NUM_GATEWAYS; g++) begin
      for (int k = 0; k < SLOTS; k++) begin
        queue_push[g][k] = stage_valid_r[k] && (32'(stage_gateway[k]) == g);
      end
    end
  end

  for (genvar g = 0; g < NUM_GATEWAYS; g++) begin : g_gateway
    lme_evgen_queue #(
        .DEPTH (QUEUE_DEPTH),
        .PUSHES(SLOTS)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_core_en),
        .i_push (queue_push[g]),
        .i_data (stage_rpt_r),
        .o_valid(queue_valid[g]),
        .i_pop  (o_gw_valid[g]),
        .o_data (o_gw_rpt[g]),
        .o_count(queue_count[g])
    );

    assign o_gw_valid[g] = queue_valid[g] && i_gw_room[g];

    // the lookup stage and the next cycle's three reports may all land here
    assign queue_room[g] = 32'(queue_count[g]) + 32'(stage_count) + SLOTS <= QUEUE_DEPTH;
  end

  // market data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      md_valid_r <= 1'b0;
    end else if (i_core_en) begin
      md_valid_r <= i_md_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en && i_md_valid) begin
      md_r <= i_md;
    end
  end

  assign o_md_valid = md_valid_r;
  assign o_md = md_r;
  assign o_room = (&queue_room) && i_md_room;
  assign o_init_done = init_done;

  // assertions
  if (NUM_PARTICIPANTS < 4 || (NUM_PARTICIPANTS & (NUM_PARTICIPANTS - 1)) != 0) begin : g_bad_parts
    $error("lme_evgen: NUM_PARTICIPANTS must be a power of two");
  end

  if (NUM_GATEWAYS < 1 || NUM_GATEWAYS > MAX_GATEWAYS) begin : g_bad_gateways
    $error("lme_evgen: NUM_GATEWAYS out of range");
  end

  a_no_input_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done && i_core_en |-> !(|in_valid) && !i_md_valid && !i_home_wr_valid);

  a_gateway_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_core_en |-> !(|stage_misrouted));

  // a report waits at the head of its queue until the egress has room
  for (genvar g = 0; g < NUM_GATEWAYS; g++) begin : g_held
    a_report_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_valid[g] && !o_gw_valid[g] |=> queue_valid[g] && $stable(
        o_gw_rpt[g]
    ));
  end

endmodule
