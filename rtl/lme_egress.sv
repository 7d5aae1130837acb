module lme_egress
  import lme_pkg::*;
#(
    parameter int REPORT_DEPTH = 1024
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  report_t                 i_rpt,
    output logic                    o_room,
    input  logic                    i_link_up,
    output logic                    o_tx_tvalid,
    input  logic                    i_tx_tready,
    output logic    [GW_DATA_W-1:0] o_tx_tdata,
    output logic                    o_tx_tlast,
    output logic                    o_discard
);

  localparam int RPT_W = $bits(report_t);
  localparam int FRONT_DEPTH = 4;
  localparam int FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);
  // the sram buffer holds its ring and its input and output stages
  localparam int BUFFER_IN_DEPTH = 4;
  localparam int BUFFER_OUT_DEPTH = 2;
  localparam int BUFFER_CAPACITY = REPORT_DEPTH + BUFFER_IN_DEPTH + BUFFER_OUT_DEPTH;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_CAPACITY + 1);
  localparam int TOTAL_CAPACITY = BUFFER_CAPACITY + FRONT_DEPTH;
  localparam int TOTAL_COUNT_W = $clog2(TOTAL_CAPACITY + 1);
  localparam int ROOM_FREE = 8;
  localparam int BEAT_W = $clog2(RPT_BEATS);
  localparam int OWED_W = 2;

  logic link_r;
  logic take;
  logic push;
  logic write_discard;

  logic front_ready;
  logic front_valid;
  report_t front_rpt;
  logic [FRONT_COUNT_W-1:0] front_count;
  // the credit works from the counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic front_empty;
  logic front_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic buffer_ready;
  logic head_valid;
  logic head_ready;
  // the route fields chose this port before the queue
  /* verilator lint_off UNUSEDSIGNAL */
  report_t head_rpt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic buffer_empty;
  logic buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TOTAL_COUNT_W-1:0] total_count;

  logic discarding;
  logic [TOTAL_COUNT_W-1:0] stale_r;
  logic [TOTAL_COUNT_W-1:0] stale_nxt;
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_nxt;
  logic cut;
  logic drain;
  logic load;

  logic beat_valid_r;
  logic [BEAT_W-1:0] beat_r;
  report_wire_t wire_r;
  logic beat_last;
  logic beat_done;

  report_wire_t head_image;

  // wire image
  always_comb begin
    head_image               = '0;
    head_image.rpt_type      = head_rpt.rpt_type;
    head_image.reason        = head_rpt.reason;
    head_image.side          = 8'(head_rpt.side);
    head_image.late          = head_rpt.late;
    head_image.aggressor     = head_rpt.aggressor;
    head_image.priority_kept = head_rpt.priority_kept;
    head_image.done          = head_rpt.done;
    head_image.participant   = head_rpt.participant;
    head_image.instrument    = head_rpt.instrument;
    head_image.seq           = head_rpt.seq;
    head_image.clord_id      = head_rpt.clord_id;
    head_image.handle        = head_rpt.handle;
    head_image.event_index   = head_rpt.event_index;
    head_image.price         = head_rpt.price;
    head_image.qty           = head_rpt.qty;
    head_image.leaves        = head_rpt.leaves;
  end

  // link state, registered once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= i_link_up;
    end
  end

  // write side
  assign take = i_valid;
  assign push = take && link_r;
  assign write_discard = take && !link_r;

  lme_fifo #(
      .WIDTH(RPT_W),
      .DEPTH(FRONT_DEPTH)
  ) u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(push),
      .o_ready(front_ready),
      .i_data (i_rpt),
      .o_valid(front_valid),
      .i_ready(buffer_ready),
      .o_data (front_rpt),
      .o_count(front_count),
      .o_empty(front_empty),
      .o_full (front_full)
  );

  // report buffer
  lme_fifo_sram #(
      .WIDTH    (RPT_W),
      .DEPTH    (REPORT_DEPTH),
      .IN_DEPTH (BUFFER_IN_DEPTH),
      .OUT_DEPTH(BUFFER_OUT_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(front_valid),
      .o_ready(buffer_ready),
      .i_data (front_rpt),
      .o_valid(head_valid),
      .i_ready(head_ready),
      .o_data (head_rpt),
      .o_count(buffer_count),
      .o_empty(buffer_empty),
      .o_full (buffer_full)
  );

  assign total_count = TOTAL_COUNT_W'(front_count) + TOTAL_COUNT_W'(buffer_count);

  // the buffer's single-port ram can fall behind a push every cycle, so the
  // front fifo absorbs that and its own fill also lowers room
  assign o_room = (32'(front_count) <= FRONT_DEPTH - 2)
      && (32'(total_count) + ROOM_FREE <= TOTAL_CAPACITY);

  // discard on a down link; reports still buffered when the link returns are stale
  assign discarding = !link_r || (stale_r != '0);
  assign cut = !link_r && beat_valid_r;
  assign drain = discarding && head_valid && !beat_valid_r && !write_discard && (owed_r == '0);
  assign load = !discarding && (owed_r == '0) && head_valid && (!beat_valid_r || beat_done);
  assign head_ready = load || drain;

  // one pulse per cycle, so a cut that meets a write discard is owed for later
  assign o_discard = write_discard || cut || drain || (owed_r != '0);
  assign owed_nxt = owed_r + OWED_W'(write_discard) + OWED_W'(cut) - OWED_W'(write_discard || cut
      || (owed_r != '0));

  always_comb begin
    if (!link_r) begin
      stale_nxt = total_count - TOTAL_COUNT_W'(drain);
    end else begin
      stale_nxt = stale_r - TOTAL_COUNT_W'(drain);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
      owed_r  <= '0;
    end else begin
      stale_r <= stale_nxt;
      owed_r  <= owed_nxt;
    end
  end

  // beat serializer
  assign beat_last = 32'(beat_r) == RPT_BEATS - 1;
  assign beat_done = o_tx_tvalid && i_tx_tready && beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_r <= '0;
    end else if (load) begin
      beat_valid_r <= 1'b1;
      beat_r <= '0;
    end else if (cut) begin
      beat_valid_r <= 1'b0;
      beat_r <= '0;
    end else if (o_tx_tvalid && i_tx_tready) begin
      beat_valid_r <= !beat_last;
      beat_r <= beat_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      wire_r <= head_image;
    end
  end

  assign o_tx_tvalid = beat_valid_r && link_r;
  assign o_tx_tlast  = beat_last;
  assign o_tx_tdata  = wire_r[GW_DATA_W*beat_r+:GW_DATA_W];

  // assertions
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> front_ready);

  a_take_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> o_room);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready |=> !link_r || o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tlast
  ));

  // a report cut by a down link is never resumed in its middle
  a_report_starts_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_tvalid && (beat_r != '0) |-> $past(
      o_tx_tvalid
  ));

  a_no_send_while_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discarding && link_r |-> !beat_valid_r);

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(owed_r) + 32'(write_discard) + 32'(cut) <= 3);

  a_stale_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= total_count);

endmodule
