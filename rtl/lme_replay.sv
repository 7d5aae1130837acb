module lme_replay
  import lme_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_replay,
    input  logic                            i_rpl_tvalid,
    output logic                            o_rpl_tready,
    input  logic          [ JNL_DATA_W-1:0] i_rpl_tdata,
    input  logic                            i_rpl_tlast,
    output logic                            o_valid,
    input  logic                            i_ready,
    output alloc_msg_t                      o_msg,
    input  cycle_t                          i_core_cycle,
    input  logic                            i_taken_valid,
    // a record holds the low bits of the cycle, which only the assertions compare
    /* verilator lint_off UNUSEDSIGNAL */
    input  cycle_t                          i_taken_cycle,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_due_valid,
    output logic          [JNL_CYCLE_W-1:0] o_due_cycle,
    output logic                            o_error,
    output replay_error_e                   o_error_code,
    output logic                            o_active
);

  localparam int CHECKED_W = JNL_BITS - JNL_CHECK_W;
  localparam int RELEASE_LOW_W = 32;
  localparam int DUE_DEPTH = 32;
  localparam int DUE_COUNT_W = $clog2(DUE_DEPTH + 1);

  logic input_open;
  logic beat_take;
  logic record_done;
  logic frame_fault;
  logic frame_fault_r;

  logic [1:0] beat_index_r;
  logic first_extended;
  logic last_beat;
  logic [JNL_DATA_W-1:0] first_data_r;
  logic [JNL_DATA_W-1:0] second_data_r;
  jnl_record_t record_in;

  logic rec_valid_r;
  jnl_record_t rec_r;
  jnl_extra_t rec_extra_r;
  // the check is the low bits of the crc
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] rec_short_crc;
  logic [63:0] rec_short_moved;
  logic [63:0] rec_extra_crc;
  logic [63:0] rec_long_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JNL_CHECK_W-1:0] rec_check;
  logic check_bad;
  logic seq_bad;
  logic past_bad;
  logic rec_fault;
  replay_error_e rec_code;
  logic rec_leave;
  logic rec_move;

  logic started_r;
  seq_t next_seq_r;
  logic [JNL_CYCLE_W-1:0] last_cycle_r;

  logic out_free;
  logic out_valid_r;
  logic [RELEASE_LOW_W:0] release_low;
  logic [TIME_W-RELEASE_LOW_W-1:0] release_high;
  time_ns_t release_time;
  alloc_msg_t msg_nxt;
  alloc_msg_t out_msg_r;

  logic error_r;
  replay_error_e error_code_r;

  // core cycles of the records delivered and not yet taken, oldest first
  logic due_push;
  logic due_room;
  // the queue's fill level is not needed, because due_room alone holds a record back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DUE_COUNT_W-1:0] due_count;
  logic due_empty;
  logic due_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // beat intake
  // every beat after the first waits for an empty record stage, which keeps tready free of
  // the output handshake and still takes one two-beat record every two cycles
  assign input_open = i_replay && !error_r && !frame_fault_r;
  assign o_rpl_tready = input_open && !(beat_index_r != '0 && rec_valid_r);
  assign beat_take = i_rpl_tvalid && o_rpl_tready;
  assign first_extended = record_in.extended;
  assign last_beat = beat_index_r == 2'd2 || (beat_index_r == 2'd1 && !first_extended);
  assign record_done = beat_take && last_beat && i_rpl_tlast;
  assign frame_fault = beat_take && (last_beat ? !i_rpl_tlast : i_rpl_tlast);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_replay) begin
      beat_index_r <= '0;
    end else if (beat_take) begin
      beat_index_r <= (last_beat || i_rpl_tlast) ? '0 : beat_index_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && beat_index_r == 2'd0) begin
      first_data_r <= i_rpl_tdata;
    end
    if (beat_take && beat_index_r == 2'd1) begin
      second_data_r <= i_rpl_tdata;
    end
  end

  // record stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_replay) begin
      rec_valid_r <= 1'b0;
    end else if (record_done) begin
      rec_valid_r <= 1'b1;
    end else if (rec_leave) begin
      rec_valid_r <= 1'b0;
    end
  end

  assign record_in = (beat_index_r == 2'd2) ? {second_data_r, first_data_r}
                                            : {i_rpl_tdata, first_data_r};

  always_ff @(posedge i_clk) begin
    if (record_done) begin
      rec_r <= record_in;
      rec_extra_r <= (beat_index_r == 2'd2) ? jnl_extra_t'(i_rpl_tdata) : '0;
    end
  end

  // record checks, over the third beat too when the record has one
  // as in the journal tap, the three-beat crc is the two-beat one moved over the third beat's
  // zero bits, xor the third beat's own crc
  lme_crc64 #(
      .WIDTH(CHECKED_W)
  ) u_crc (
      .i_data(rec_r[CHECKED_W-1:0]),
      .o_crc (rec_short_crc)
  );

  lme_crc64_zeros #(
      .ZEROS(JNL_DATA_W)
  ) u_crc_move (
      .i_crc(rec_short_crc),
      .o_crc(rec_short_moved)
  );

  lme_crc64 #(
      .WIDTH(JNL_DATA_W)
  ) u_extra_crc (
      .i_data(rec_extra_r),
      .o_crc (rec_extra_crc)
  );

  assign rec_long_crc = rec_short_moved ^ rec_extra_crc;
  assign rec_check = rec_r.extended ? rec_long_crc[JNL_CHECK_W-1:0]
                                    : rec_short_crc[JNL_CHECK_W-1:0];
  assign check_bad = rec_check != rec_r.check;
  assign seq_bad = started_r && rec_r.seq != next_seq_r;

  // a record at or below its predecessor's cycle cannot be taken at its cycle either
  assign past_bad = cycle_t'(rec_r.core_cycle) < i_core_cycle
      || (started_r && rec_r.core_cycle <= last_cycle_r);

  always_comb begin
    if (check_bad) begin
      rec_code = RPL_ERR_CHECK;
    end else if (seq_bad) begin
      rec_code = RPL_ERR_GAP;
    end else if (past_bad) begin
      rec_code = RPL_ERR_PAST;
    end else begin
      rec_code = RPL_ERR_NONE;
    end
  end

  assign rec_fault = check_bad || seq_bad || past_bad;
  assign out_free  = !out_valid_r || i_ready;
  assign rec_leave = rec_valid_r && out_free && due_room;
  assign rec_move  = rec_leave && !rec_fault;

  // sequence and cycle continuity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_replay) begin
      started_r <= 1'b0;
    end else if (rec_move) begin
      started_r <= 1'b1;
    end
  end

  // data registers load on every hand-off, faulty or not, to keep the check tree off their
  // enables; after a fault nothing reads them until replay restarts
  always_ff @(posedge i_clk) begin
    if (rec_leave) begin
      next_seq_r   <= rec_r.seq + seq_t'(1);
      last_cycle_r <= rec_r.core_cycle;
    end
  end

  // message rebuild
  // The release time adds the 32-bit delta to the low half and picks the high half, one up,
  // one down or unchanged, from its carry and the delta's sign. A plain 64-bit adder here
  // was the reader's longest path.
  assign release_low = {1'b0, rec_r.timestamp[RELEASE_LOW_W-1:0]} + {1'b0, rec_r.release_delta};

  always_comb begin
    release_high = rec_r.timestamp[TIME_W-1:RELEASE_LOW_W];
    if (release_low[RELEASE_LOW_W] && !rec_r.release_delta[RELEASE_LOW_W-1]) begin
      release_high = rec_r.timestamp[TIME_W-1:RELEASE_LOW_W] + 1'b1;
    end else if (!release_low[RELEASE_LOW_W] && rec_r.release_delta[RELEASE_LOW_W-1]) begin
      release_high = rec_r.timestamp[TIME_W-1:RELEASE_LOW_W] - 1'b1;
    end
  end

  assign release_time = {release_high, release_low[RELEASE_LOW_W-1:0]};

  always_comb begin
    msg_nxt = '0;
    msg_nxt.sm.msg.kind = kind_e'(rec_r.kind);
    msg_nxt.sm.msg.reason = (rec_r.kind == KIND_REJECT) ? reason_e'(rec_r.reason) : RSN_NONE;
    msg_nxt.sm.msg.port = rec_r.port;
    msg_nxt.sm.msg.msg_type = msg_type_e'({4'b0, rec_r.msg_type});
    msg_nxt.sm.msg.side = side_e'(rec_r.side);
    msg_nxt.sm.msg.ord_type = ord_type_e'({rec_r.ord_type_hi, rec_r.ord_type_lo});
    msg_nxt.sm.msg.tif = tif_e'(rec_r.tif);
    msg_nxt.sm.msg.participant = rec_r.participant;
    msg_nxt.sm.msg.instrument = rec_r.instrument;
    msg_nxt.sm.msg.clord_id = rec_r.clord_id;
    msg_nxt.sm.msg.price = rec_r.price;
    msg_nxt.sm.msg.trigger = rec_r.extended ? rec_extra_r.trigger : '0;
    msg_nxt.sm.msg.qty = rec_r.qty;
    msg_nxt.sm.msg.display = rec_r.extended ? rec_extra_r.display_qty : '0;
    msg_nxt.sm.msg.handle = rec_r.handle_valid ? '0 : rec_r.handle;
    msg_nxt.sm.msg.stp_group = rec_r.stp_group;
    msg_nxt.sm.msg.scope = rec_r.scope;
    msg_nxt.sm.msg.admin_op = admin_op_e'(rec_r.admin_op);
    msg_nxt.sm.msg.timestamp = rec_r.timestamp;
    msg_nxt.sm.seq = rec_r.seq;
    msg_nxt.sm.late = rec_r.late;
    msg_nxt.sm.release_time = release_time;
    msg_nxt.handle_valid = rec_r.handle_valid;
    msg_nxt.handle = rec_r.handle_valid ? rec_r.handle : '0;
    msg_nxt.replay_cycle = cycle_t'(rec_r.core_cycle);
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_replay) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= rec_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_leave) begin
      out_msg_r <= msg_nxt;
    end
  end

  assign o_valid = out_valid_r && i_replay;
  assign o_msg = out_msg_r;

  // the dispatcher lets the core run up to the cycle of the oldest record on its way, so
  // that work which frees a handle the allocator waits for still gets done; a record is
  // noted when it enters the output register, since the allocator may refuse it there
  assign due_push = rec_move;

  lme_fifo #(
      .WIDTH(JNL_CYCLE_W),
      .DEPTH(DUE_DEPTH)
  ) u_due (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(!i_replay),
      .i_valid(due_push),
      .o_ready(due_room),
      .i_data (rec_r.core_cycle),
      .o_valid(o_due_valid),
      .i_ready(i_taken_valid && i_replay),
      .o_data (o_due_cycle),
      .o_count(due_count),
      .o_empty(due_empty),
      .o_full (due_full)
  );

  // error status
  // a framing fault waits for the record ahead of it, so that record's own fault is the
  // one reported and every good record before the fault is still delivered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_replay) begin
      frame_fault_r <= 1'b0;
      error_r       <= 1'b0;
      error_code_r  <= RPL_ERR_NONE;
    end else begin
      if (frame_fault) begin
        frame_fault_r <= 1'b1;
      end
      if (rec_leave && rec_fault) begin
        error_r      <= 1'b1;
        error_code_r <= rec_code;
      end else if (frame_fault_r && !rec_valid_r && !error_r) begin
        error_r      <= 1'b1;
        error_code_r <= RPL_ERR_FRAMING;
      end
    end
  end

  assign o_error      = error_r;
  assign o_error_code = error_code_r;
  assign o_active     = i_replay && !error_r;

  // assertions
  a_tready_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_replay |-> !o_rpl_tready);

  a_no_record_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_done |-> !rec_valid_r);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> !i_replay || (o_valid && $stable(
      o_msg
  )));

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error && i_replay |=> o_error);

  a_error_closes_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |-> !o_rpl_tready);

  a_error_stops_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error && !o_valid |=> !o_valid);

  a_error_empties_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |-> !rec_valid_r);

  a_taken_is_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay && i_taken_valid |-> o_due_valid && o_due_cycle == i_taken_cycle[JNL_CYCLE_W-1:0]);

  a_error_code_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |-> o_error_code != RPL_ERR_NONE);

endmodule
