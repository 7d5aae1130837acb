module lme_journal
  import lme_pkg::*;
#(
    parameter int DEPTH = 64
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_replay,
    input  logic                       i_valid,
    // the record takes only some fields of the message and the low bits of the cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_msg_t                  i_msg,
    input  cycle_t                     i_cycle,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_room,
    output logic                       o_tvalid,
    input  logic                       i_tready,
    output logic      [JNL_DATA_W-1:0] o_tdata,
    output logic                       o_tlast
);

  localparam int CHECKED_W = JNL_BITS - JNL_CHECK_W;
  localparam int LONG_CHECKED_W = CHECKED_W + JNL_DATA_W;
  // the sram buffer holds its ring and its input and output stages
  localparam int BUFFER_IN_DEPTH = 4;
  localparam int BUFFER_OUT_DEPTH = 2;
  localparam int BUFFER_CAPACITY = DEPTH + BUFFER_IN_DEPTH + BUFFER_OUT_DEPTH;
  localparam int COUNT_W = $clog2(BUFFER_CAPACITY + 1);
  localparam int FRONT_DEPTH = 8;
  localparam int FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);
  localparam int IN_FLIGHT = 2;

  // a record and the display quantity of its third beat, which is built at the output
  typedef struct packed {
    qty_t display_qty;
    jnl_record_t record;
  } entry_t;

  // A record with a display quantity is a gateway new order or replace, whose kind, reason,
  // scope, admin_op and reserved_b fields are all zero. It carries D in those 32 bits through
  // the queues, so that the buffer stays 512 bits wide and takes two macros.
  function automatic jnl_record_t fold(jnl_record_t record, qty_t display_qty);
    jnl_record_t folded;
    folded = record;
    if (record.display) begin
      {folded.reserved_b, folded.kind, folded.reason, folded.scope, folded.admin_op} = display_qty;
    end
    return folded;
  endfunction

  function automatic entry_t unfold(jnl_record_t folded);
    entry_t entry;
    entry.record = folded;
    entry.display_qty = '0;
    if (folded.display) begin
      entry.display_qty = {
        folded.reserved_b, folded.kind, folded.reason, folded.scope, folded.admin_op
      };
      {entry.record.reserved_b, entry.record.kind, entry.record.reason, entry.record.scope,
       entry.record.admin_op} = '0;
    end
    return entry;
  endfunction

  logic take;
  logic display;
  jnl_record_t record_nxt;
  logic signed [TIME_W-1:0] delta_full;
  logic signed [31:0] delta_sat;

  logic stage1_valid_r;
  jnl_record_t stage1_record_r;
  qty_t stage1_display_r;
  jnl_extra_t stage1_extra;
  logic [JNL_CHECK_W-1:0] stage1_check;
  // the record keeps the low bits of the crc as its check
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] stage1_short_crc;
  logic [63:0] stage1_long_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage2_valid_r;
  jnl_record_t stage2_record_r;

  logic front_ready;
  logic front_valid;
  jnl_record_t front_record;
  logic [FRONT_COUNT_W-1:0] front_count;
  // the credit works from the counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic front_empty;
  logic front_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  jnl_record_t fifo_out_record;
  // the room is taken from the front queue alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic beat_valid_r;
  logic [1:0] beat_index_r;
  logic beat_last;
  entry_t beat_entry_r;
  jnl_extra_t beat_extra;

  assign take = i_valid && !i_replay;

  // saturating release delta
  assign delta_full = $signed(i_msg.release_time - i_msg.timestamp);
  always_comb begin
    if (delta_full > 64'sh0000_0000_7FFF_FFFF) begin
      delta_sat = 32'sh7FFF_FFFF;
    end else if (delta_full < -64'sh0000_0000_8000_0000) begin
      delta_sat = -32'sh8000_0000;
    end else begin
      delta_sat = delta_full[31:0];
    end
  end

  // record image
  assign display = i_msg.kind == KIND_GATEWAY && i_msg.display != '0
      && (i_msg.msg_type == MSG_NEW || i_msg.msg_type == MSG_REPLACE);

  always_comb begin
    record_nxt               = '0;
    record_nxt.kind          = i_msg.kind;
    record_nxt.msg_type      = i_msg.msg_type[3:0];
    record_nxt.side          = i_msg.side;
    record_nxt.ord_type      = i_msg.ord_type;
    record_nxt.tif           = i_msg.tif;
    record_nxt.late          = i_msg.late;
    record_nxt.handle_valid  = i_msg.handle_valid;
    record_nxt.display       = display;
    record_nxt.port          = i_msg.port;
    record_nxt.reason        = (i_msg.kind == KIND_REJECT) ? i_msg.reason : RSN_NONE;
    record_nxt.participant   = i_msg.participant;
    record_nxt.instrument    = i_msg.instrument;
    record_nxt.seq           = i_msg.seq;
    record_nxt.timestamp     = i_msg.timestamp;
    record_nxt.price         = i_msg.price;
    record_nxt.clord_id      = i_msg.clord_id;
    record_nxt.qty           = i_msg.qty;
    record_nxt.handle        = i_msg.handle;
    record_nxt.release_delta = delta_sat;
    record_nxt.core_cycle    = i_cycle[JNL_CYCLE_W-1:0];
    record_nxt.stp_group     = i_msg.stp_group;
    record_nxt.scope         = i_msg.scope;
    record_nxt.admin_op      = i_msg.admin_op;
  end

  // stage 1: capture the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= take;
    end
  end

  // record registers are reset so their constant fields start known, which lets the
  // equivalence check match synthesis, where those bits become constants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_record_r  <= '0;
      stage1_display_r <= '0;
    end else if (take) begin
      stage1_record_r  <= record_nxt;
      stage1_display_r <= record_nxt.display ? i_msg.display : '0;
    end
  end

  // stage 2: check field, over the third beat too when the record has one
  assign stage1_extra = '{reserved: '0, display_qty: stage1_display_r};
  assign stage1_check = stage1_record_r.display ? stage1_long_crc[JNL_CHECK_W-1:0]
                                                : stage1_short_crc[JNL_CHECK_W-1:0];

  lme_crc64 #(
      .WIDTH(CHECKED_W)
  ) u_crc (
      .i_data(stage1_record_r[CHECKED_W-1:0]),
      .o_crc (stage1_short_crc)
  );

  lme_crc64 #(
      .WIDTH(LONG_CHECKED_W)
  ) u_long_crc (
      .i_data({stage1_extra, stage1_record_r[CHECKED_W-1:0]}),
      .o_crc (stage1_long_crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_record_r <= '0;
    end else if (stage1_valid_r) begin
      stage2_record_r       <= fold(stage1_record_r, stage1_display_r);
      stage2_record_r.check <= stage1_check;
    end
  end

  // the front stage takes one record a cycle, because the buffer's ram turns
  // between writes and output reads and so takes one every two cycles
  lme_fifo #(
      .WIDTH(JNL_BITS),
      .DEPTH(FRONT_DEPTH)
  ) u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(stage2_valid_r),
      .o_ready(front_ready),
      .i_data (stage2_record_r),
      .o_valid(front_valid),
      .i_ready(fifo_ready),
      .o_data (front_record),
      .o_count(front_count),
      .o_empty(front_empty),
      .o_full (front_full)
  );

  // record buffer
  lme_fifo_sram #(
      .WIDTH    (JNL_BITS),
      .DEPTH    (DEPTH),
      .IN_DEPTH (BUFFER_IN_DEPTH),
      .OUT_DEPTH(BUFFER_OUT_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(front_valid),
      .o_ready(fifo_ready),
      .i_data (front_record),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_record),
      .o_count(fifo_count),
      .o_empty(fifo_empty),
      .o_full (fifo_full)
  );

  // the two stages ahead of the front hold records already taken
  assign o_room = (32'(front_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r))
      < 32'(FRONT_DEPTH - IN_FLIGHT);

  // beat serializer
  assign beat_last = (beat_index_r == 2'd2)
      || (beat_index_r == 2'd1 && !beat_entry_r.record.display);
  assign fifo_out_ready = !beat_valid_r || (beat_last && i_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_index_r <= '0;
    end else if (fifo_out_valid && fifo_out_ready) begin
      beat_valid_r <= 1'b1;
      beat_index_r <= '0;
    end else if (beat_valid_r && i_tready) begin
      beat_valid_r <= !beat_last;
      beat_index_r <= beat_last ? '0 : beat_index_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_entry_r <= '0;
    end else if (fifo_out_valid && fifo_out_ready) begin
      beat_entry_r <= unfold(fifo_out_record);
    end
  end

  assign beat_extra = '{reserved: '0, display_qty: beat_entry_r.display_qty};

  always_comb begin
    case (beat_index_r)
      2'd0: o_tdata = beat_entry_r.record[JNL_DATA_W-1:0];
      2'd1: o_tdata = beat_entry_r.record[JNL_BITS-1:JNL_DATA_W];
      default: o_tdata = beat_extra;
    endcase
  end

  assign o_tvalid = beat_valid_r;
  assign o_tlast  = beat_last;

  // assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_valid_r |-> front_ready);

  a_take_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> o_room);

  a_display_fields_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && record_nxt.display |-> {record_nxt.reserved_b, record_nxt.kind, record_nxt.reason,
                                      record_nxt.scope, record_nxt.admin_op} == '0);

  a_third_beat_displays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && beat_index_r == 2'd2 |-> beat_entry_r.record.display);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ));

endmodule
