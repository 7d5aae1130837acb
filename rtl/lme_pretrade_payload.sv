module lme_pretrade_payload
  import lme_pkg::*;
#(
    parameter  int DEPTH  = 32,
    localparam int RING_W = $clog2(DEPTH)
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_push,
    input  alloc_msg_t i_msg,
    output logic       o_room,
    output logic       o_valid,
    input  logic       i_pop,
    output alloc_msg_t o_msg
);

  // one write at the take and one read a cycle keep pace with the check pipeline, which a
  // single-port queue cannot; the read is issued only with room in the output queue
  localparam int OUT_DEPTH = 2;

  // A ring entry leaves out what pre-trade does not pass on (the ingress reason, which the checks
  // carry, the arrival time and the slot) and keeps one handle, the allocated one where there is
  // one. With the trigger the whole message would need more than 16 register file tiles.
  typedef struct packed {
    kind_e kind;
    port_t port;
    msg_type_e msg_type;
    side_e side;
    ord_type_e ord_type;
    tif_e tif;
    part_t participant;
    instr_t instrument;
    clord_t clord_id;
    price_t price;
    price_t trigger;
    qty_t qty;
    qty_t display;
    logic handle_valid;
    handle_t handle;
    stp_group_t stp_group;
    logic [7:0] scope;
    admin_op_e admin_op;
    time_ns_t timestamp;
    seq_t seq;
    logic late;
    time_ns_t release_time;
    cycle_t replay_cycle;
  } entry_t;

  // the reason, arrival and slot are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t to_entry(alloc_msg_t msg);
    entry_t entry;
    entry.kind = msg.sm.msg.kind;
    entry.port = msg.sm.msg.port;
    entry.msg_type = msg.sm.msg.msg_type;
    entry.side = msg.sm.msg.side;
    entry.ord_type = msg.sm.msg.ord_type;
    entry.tif = msg.sm.msg.tif;
    entry.participant = msg.sm.msg.participant;
    entry.instrument = msg.sm.msg.instrument;
    entry.clord_id = msg.sm.msg.clord_id;
    entry.price = msg.sm.msg.price;
    entry.trigger = msg.sm.msg.trigger;
    entry.qty = msg.sm.msg.qty;
    entry.display = msg.sm.msg.display;
    entry.handle_valid = msg.handle_valid;
    entry.handle = msg.handle_valid ? msg.handle : msg.sm.msg.handle;
    entry.stp_group = msg.sm.msg.stp_group;
    entry.scope = msg.sm.msg.scope;
    entry.admin_op = msg.sm.msg.admin_op;
    entry.timestamp = msg.sm.msg.timestamp;
    entry.seq = msg.sm.seq;
    entry.late = msg.sm.late;
    entry.release_time = msg.sm.release_time;
    entry.replay_cycle = msg.replay_cycle;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic alloc_msg_t from_entry(entry_t entry);
    alloc_msg_t msg;
    msg = '0;
    msg.sm.msg.kind = entry.kind;
    msg.sm.msg.reason = RSN_NONE;
    msg.sm.msg.port = entry.port;
    msg.sm.msg.msg_type = entry.msg_type;
    msg.sm.msg.side = entry.side;
    msg.sm.msg.ord_type = entry.ord_type;
    msg.sm.msg.tif = entry.tif;
    msg.sm.msg.participant = entry.participant;
    msg.sm.msg.instrument = entry.instrument;
    msg.sm.msg.clord_id = entry.clord_id;
    msg.sm.msg.price = entry.price;
    msg.sm.msg.trigger = entry.trigger;
    msg.sm.msg.qty = entry.qty;
    msg.sm.msg.display = entry.display;
    msg.sm.msg.handle = entry.handle;
    msg.sm.msg.stp_group = entry.stp_group;
    msg.sm.msg.scope = entry.scope;
    msg.sm.msg.admin_op = entry.admin_op;
    msg.sm.msg.timestamp = entry.timestamp;
    msg.sm.seq = entry.seq;
    msg.sm.late = entry.late;
    msg.sm.release_time = entry.release_time;
    msg.handle_valid = entry.handle_valid;
    msg.handle = entry.handle;
    msg.replay_cycle = entry.replay_cycle;
    return msg;
  endfunction

  logic [RING_W-1:0] ring_write_r;
  logic [RING_W-1:0] ring_read_r;
  logic [RING_W:0] ring_count_r;
  logic ring_read;
  logic ring_pending_r;
  entry_t ring_rdata;
  entry_t out_entry;
  logic out_queue_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_queue_count;

  // outputs left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_queue_empty;
  logic out_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_room = 32'(ring_count_r) < DEPTH;
  assign ring_read = ring_count_r != '0
      && (32'(out_queue_count) - 32'(i_pop) + 32'(ring_pending_r)) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_write_r <= '0;
      ring_read_r <= '0;
      ring_count_r <= '0;
      ring_pending_r <= 1'b0;
    end else begin
      if (i_push) begin
        ring_write_r <= ring_write_r + 1'b1;
      end
      if (ring_read) begin
        ring_read_r <= ring_read_r + 1'b1;
      end
      ring_count_r   <= ring_count_r + (RING_W + 1)'(i_push) - (RING_W + 1)'(ring_read);
      ring_pending_r <= ring_read;
    end
  end

  lme_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_payload_ring (
      .i_clk    (i_clk),
      .i_rd_en  (ring_read),
      .i_rd_addr(ring_read_r),
      .o_rd_data(ring_rdata),
      .i_wr_en  (i_push),
      .i_wr_addr(ring_write_r),
      .i_wr_data(to_entry(i_msg))
  );

  lme_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_payload_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(ring_pending_r),
      .o_ready(out_queue_ready),
      .i_data (ring_rdata),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (out_entry),
      .o_count(out_queue_count),
      .o_empty(out_queue_empty),
      .o_full (out_queue_full)
  );

  assign o_msg = from_entry(out_entry);

  // assertions
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_payload_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pending_r |-> out_queue_ready);

endmodule
