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
  // the sram buffer holds its ring and its input and output stages
  localparam int BUFFER_IN_DEPTH = 4;
  localparam int BUFFER_OUT_DEPTH = 2;
  localparam int BUFFER_CAPACITY = DEPTH + BUFFER_IN_DEPTH + BUFFER_OUT_DEPTH;
  localparam int COUNT_W = $clog2(BUFFER_CAPACITY + 1);
  localparam int FRONT_DEPTH = 8;
  localparam int FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);
  localparam int IN_FLIGHT = 2;

  // D and the trigger of a record's third beat, kept beside the record until the output
  typedef struct packed {
    price_t trigger;
    qty_t   display_qty;
  } extension_t;

  localparam int EXTENSION_W = $bits(extension_t);

  logic take;
  logic extended;
  jnl_record_t record_nxt;
  logic signed [TIME_W-1:0] delta_full;
  logic signed [31:0] delta_sat;

  logic stage1_valid_r;
  jnl_record_t stage1_record_r;
  extension_t stage1_extension_r;
  jnl_extra_t stage1_extra;
  logic [JNL_CHECK_W-1:0] stage1_check;
  // the record keeps the low bits of the crc as its check
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] stage1_short_crc;
  logic [63:0] stage1_short_moved;
  logic [63:0] stage1_extra_crc;
  logic [63:0] stage1_long_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage2_valid_r;
  jnl_record_t stage2_record_r;
  extension_t stage2_extension_r;

  logic front_ready;
  logic front_valid;
  jnl_record_t front_record;
  extension_t front_extension;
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
  extension_t extension_out;
  // the extension queues run in step with the record's, and only the assertions read their
  // handshakes; the room is taken from the front queue alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic front_extension_ready;
  logic front_extension_valid;
  logic [FRONT_COUNT_W-1:0] front_extension_count;
  logic front_extension_empty;
  logic front_extension_full;
  logic extension_ready;
  logic extension_out_valid;
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_full;
  logic [COUNT_W-1:0] extension_count;
  logic extension_empty;
  logic extension_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic beat_valid_r;
  logic [1:0] beat_index_r;
  logic beat_last;
  jnl_record_t beat_record_r;
  extension_t beat_extension_r;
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
  assign extended = i_msg.kind == KIND_GATEWAY
      && (i_msg.msg_type == MSG_NEW || i_msg.msg_type == MSG_REPLACE)
      && (i_msg.display != '0 || i_msg.ord_type == ORD_STOP || i_msg.ord_type == ORD_STOP_LIMIT);

  always_comb begin
    record_nxt               = '0;
    record_nxt.kind          = i_msg.kind;
    record_nxt.msg_type      = i_msg.msg_type[3:0];
    record_nxt.side          = i_msg.side;
    record_nxt.ord_type_lo   = i_msg.ord_type[0];
    record_nxt.ord_type_hi   = i_msg.ord_type[1];
    record_nxt.tif           = i_msg.tif;
    record_nxt.late          = i_msg.late;
    record_nxt.handle_valid  = i_msg.handle_valid;
    record_nxt.extended      = extended;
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
      stage1_record_r    <= '0;
      stage1_extension_r <= '0;
    end else if (take) begin
      stage1_record_r <= record_nxt;
      stage1_extension_r <= extended ? '{trigger: i_msg.trigger, display_qty: i_msg.display} : '0;
    end
  end

  // stage 2: check field, over the third beat too when the record has one
  // The crc of three beats is that of the first two moved over 256 zero bits, xor that of the
  // third beat alone, so the long check reuses the short one's network instead of a second
  // network over all 752 bits.
  assign stage1_extra = '{
          reserved: '0,
          trigger: stage1_extension_r.trigger,
          display_qty: stage1_extension_r.display_qty
      };

  lme_crc64 #(
      .WIDTH(CHECKED_W)
  ) u_crc (
      .i_data(stage1_record_r[CHECKED_W-1:0]),
      .o_crc (stage1_short_crc)
  );

  lme_crc64_zeros #(
      .ZEROS(JNL_DATA_W)
  ) u_crc_move (
      .i_crc(stage1_short_crc),
      .o_crc(stage1_short_moved)
  );

  lme_crc64 #(
      .WIDTH(JNL_DATA_W)
  ) u_extra_crc (
      .i_data(stage1_extra),
      .o_crc (stage1_extra_crc)
  );

  assign stage1_long_crc = stage1_short_moved ^ stage1_extra_crc;
  assign stage1_check = stage1_record_r.extended ? stage1_long_crc[JNL_CHECK_W-1:0]
                                                 : stage1_short_crc[JNL_CHECK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_record_r    <= '0;
      stage2_extension_r <= '0;
    end else if (stage1_valid_r) begin
      stage2_record_r       <= stage1_record_r;
      stage2_record_r.check <= stage1_check;
      stage2_extension_r    <= stage1_extension_r;
    end
  end

  // the front stage takes one record a cycle, because the buffer's ram turns
  // between writes and output reads and so takes one every two cycles
  // D and the trigger take a queue and a buffer of their own beside the record's, so that the
  // record's buffer stays two 64 x 256 macros wide; each pair sees the same handshakes and
  // moves in step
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

  lme_fifo #(
      .WIDTH(EXTENSION_W),
      .DEPTH(FRONT_DEPTH)
  ) u_front_extension (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(stage2_valid_r),
      .o_ready(front_extension_ready),
      .i_data (stage2_extension_r),
      .o_valid(front_extension_valid),
      .i_ready(fifo_ready),
      .o_data (front_extension),
      .o_count(front_extension_count),
      .o_empty(front_extension_empty),
      .o_full (front_extension_full)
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

  lme_fifo_sram #(
      .WIDTH    (EXTENSION_W),
      .DEPTH    (DEPTH),
      .IN_DEPTH (BUFFER_IN_DEPTH),
      .OUT_DEPTH(BUFFER_OUT_DEPTH)
  ) u_extension_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(front_valid),
      .o_ready(extension_ready),
      .i_data (front_extension),
      .o_valid(extension_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (extension_out),
      .o_count(extension_count),
      .o_empty(extension_empty),
      .o_full (extension_full)
  );

  // the two stages ahead of the front hold records already taken
  assign o_room = (32'(front_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r))
      < 32'(FRONT_DEPTH - IN_FLIGHT);

  // beat serializer
  assign beat_last = (beat_index_r == 2'd2) || (beat_index_r == 2'd1 && !beat_record_r.extended);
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
      beat_record_r    <= '0;
      beat_extension_r <= '0;
    end else if (fifo_out_valid && fifo_out_ready) begin
      beat_record_r    <= fifo_out_record;
      beat_extension_r <= extension_out;
    end
  end

  assign beat_extra = '{
          reserved: '0,
          trigger: beat_extension_r.trigger,
          display_qty: beat_extension_r.display_qty
      };

  always_comb begin
    case (beat_index_r)
      2'd0: o_tdata = beat_record_r[JNL_DATA_W-1:0];
      2'd1: o_tdata = beat_record_r[JNL_BITS-1:JNL_DATA_W];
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

  a_buffers_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_extension_ready == front_ready && front_extension_valid == front_valid
      && front_extension_count == front_count && extension_ready == fifo_ready
      && extension_out_valid == fifo_out_valid && extension_count == fifo_count);

  a_third_beat_extended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && beat_index_r == 2'd2 |-> beat_record_r.extended);

  a_extension_only_extended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage1_valid_r && !stage1_record_r.extended |-> stage1_extension_r == '0);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ));

endmodule
