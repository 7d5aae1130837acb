module lme_match_stop
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter int NUM_INSTRUMENTS = 512,
    parameter int NUM_LEVELS      = 16384,
    parameter int LADDER_TICKS    = 2048
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    // records are sized for the largest build and a step reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t           i_ctx,
    input  plan_t          i_plan,
    input  book_rd_t       i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_hit,
    input  lidx_t          i_hit_index,
    output ctx_t           o_ctx,
    output writes_t        o_writes,
    output logic     [1:0] o_rpt_valid,
    output report_t  [1:0] o_rpt,
    output logic           o_unlink_valid,
    output oidx_t          o_unlink_index,
    output logic           o_done
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int LEVEL_W = $clog2(NUM_LEVELS);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int WIDE_W = OFFSET_W + 1;

  ctx_t current;
  ctx_t next_context;
  core_msg_t message;
  ord_rec_t stop;
  oidx_t stop_index;

  // limit of a triggered stop limit, relative to the base, and whether it left the ladder
  logic signed [WIDE_W-1:0] trigger_rel;
  logic signed [WIDE_W-1:0] limit_rel;
  logic limit_outside;
  pos_t limit_cidx;

  // best trigger found by a seek
  logic [WORD_W-1:0] seek_word;

  assign current = i_ctx;
  assign message = i_ctx.msg;
  assign stop = i_rd.ord;
  assign stop_index = i_ctx.order;

  assign trigger_rel = WIDE_W'(relative_pos(i_rd.ord.cidx, i_ctx.hdr.base_index, LADDER_W));
  assign limit_rel = trigger_rel + WIDE_W'(i_rd.ord.limit_offset);
  assign limit_outside = i_rd.ord.ord_type == ORD_STOP_LIMIT
      && (limit_rel < 0 || limit_rel >= WIDE_W'(LADDER_TICKS));
  assign limit_cidx = (i_rd.ord.ord_type == ORD_STOP_LIMIT)
      ? circular_pos(pos_t'(limit_rel), i_ctx.hdr.base_index, LADDER_W) : '0;

  assign seek_word = WORD_W'(circular_word(widx_t'(i_plan.found_rel >> WORD_BITS), i_ctx.hdr.base_index, WORD_W));

  // the triggered stop as a new order of its own: a stop as a market IOC order, a stop limit as
  // a day limit order, with the protection and self-trade mode kept in its record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic core_msg_t run_message(core_msg_t from, ord_rec_t record, pos_t cidx);
    core_msg_t to;
    to = from;
    to.kind = KIND_GATEWAY;
    to.reason = RSN_NONE;
    to.msg_type = MSG_NEW;
    to.side = record.side;
    to.ord_type = (record.ord_type == ORD_STOP) ? ORD_MARKET : ORD_LIMIT;
    to.tif = (record.ord_type == ORD_STOP) ? TIF_IOC : TIF_DAY;
    to.participant = record.participant;
    to.clord_id = record.clord_id;
    to.price = record.price;
    to.trigger = '0;
    to.qty = record.leaves;
    to.display = '0;
    to.handle_valid = 1'b1;
    to.handle = record.handle;
    to.stp_group = record.stp_group;
    to.scope = '0;
    to.admin_op = ADMIN_NONE;
    to.phase = PHASE_CONTINUOUS;
    to.cidx = cidx;
    to.trigger_pos = '0;
    to.trigger_cidx = '0;
    to.protect_ticks = TICKS_W'(record.protect);
    to.stp_mode = record.stp_mode;
    to.ref_shift = '0;
    return to;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    word_t bits;
    stop_left_t left;
    logic seek;

    next_context = current;
    o_writes = '0;
    o_rpt_valid = '0;
    o_rpt = '0;
    o_unlink_valid = 1'b0;
    o_unlink_index = '0;
    o_done = 1'b0;
    record = '0;
    level = '0;
    bits = '0;
    left = '0;
    seek = 1'b0;

    case (current.step)
      STEP_LOOKUP: begin
        next_context.insert_level = i_hit_index;
        next_context.step = STEP_LEVEL;
      end

      STEP_LEVEL: begin
        next_context.order = i_rd.lvl.head;
        next_context.step  = STEP_TRIGGER;
      end

      // the oldest stop at the best trigger leaves the stop book
      STEP_TRIGGER: begin
        level = i_rd.lvl;
        level.count = i_rd.lvl.count - 1;
        level.qty = level_less(i_rd.lvl.qty, stop.leaves);
        level.shown = level_less(i_rd.lvl.shown, stop.shown);
        level.head = i_rd.next;
        record = stop;
        record.live = 1'b0;
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = stop_index;
        o_writes.ord_data = record;
        if (level.count == '0) begin
          o_writes.way_wr = 1'b1;
          o_writes.way_sel = way_select(current.insert_level, LEVEL_W);
          o_writes.way_addr = way_bucket(current.insert_level, LEVEL_W);
          o_writes.way_data = '0;
          bits = i_rd.bmp[current.side] & ~(word_t'(1) << current.cidx[WORD_BITS-1:0]);
          o_writes.bmp_wr = 1'b1;
          o_writes.bmp_addr = book_bitmap_addr(1'b1, message.instrument, current.side,
                                               widx_t'(current.cidx[LADDER_W-1:WORD_BITS]), INSTR_IDX_W,
                                               WORD_W);
          o_writes.bmp_data = bits;
          left = stop_level_left(current.hdr, current.side, current.cidx, bits, LADDER_W);
          next_context.hdr = left.hdr;
          seek = left.seek;
          o_writes.hdr_wr = 1'b1;
        end else begin
          o_writes.lvl_wr   = 1'b1;
          o_writes.lvl_addr = current.insert_level;
          o_writes.lvl_data = level;
        end

        o_rpt_valid[0] = 1'b1;
        o_rpt[0] = rest_report(stop, message, RPT_TRIGGERED, RSN_NONE, 1'b0, 1'b0, stop.trigger, stop.qty,
                               stop.leaves);

        next_context.seek_side = current.side;
        next_context.seek_more = 1'b0;
        if (limit_outside) begin
          // its limit has left the ladder since it was entered
          o_rpt_valid[1] = 1'b1;
          o_rpt[1] = rest_report(stop, message, RPT_UNSOLICITED, RSN_PURGE, 1'b0, 1'b1, stop.price, stop.leaves,
                                 '0);
          o_unlink_valid = 1'b1;
          o_unlink_index = stop_index;
          next_context.resume_end = 1'b1;
          if (seek) begin
            next_context.step = STEP_SEEK;
          end else begin
            o_done = 1'b1;
          end
        end else begin
          next_context.msg = run_message(message, stop, limit_cidx);
          next_context.side = stop.side;
          next_context.cidx = limit_cidx;
          next_context.stop_book = 1'b0;
          next_context.triggered = 1'b1;
          next_context.clear = 1'b0;
          next_context.clear_second = 1'b0;
          next_context.clear_stops = 1'b0;
          next_context.reverse = 1'b0;
          next_context.dry = 1'b0;
          next_context.resume = STEP_HEAD;
          next_context.resume_end = 1'b0;
          next_context.step = seek ? STEP_SEEK : STEP_HEAD;
        end
      end

      // best trigger of a side from the best occupied word of its stop ladder
      STEP_SEEK: begin
        next_context.hdr.best_valid[current.seek_side] = i_plan.found;
        next_context.hdr.best_trigger[current.seek_side] =
            pos_t'({seek_word, first_bit(i_rd.bmp[current.seek_side], current.seek_side == SIDE_BUY)});
        o_writes.hdr_wr = 1'b1;
        if (current.seek_more) begin
          next_context.seek_side = SIDE_SELL;
          next_context.seek_more = 1'b0;
        end else if (current.resume_end) begin
          o_done = 1'b1;
        end else begin
          next_context.step = current.resume;
        end
      end

      default: begin
      end
    endcase

    o_ctx = next_context;
  end

  // assertions
  a_lookup_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_LOOKUP |-> i_hit);

  a_level_holds_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_LEVEL |-> i_rd.lvl.count != '0);

  a_triggered_is_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_TRIGGER |-> i_rd.ord.live && is_stop(i_rd.ord.ord_type)
      && i_rd.ord.cidx == i_ctx.cidx && i_rd.ord.side == i_ctx.side);

  // the trigger step takes the best trigger, which its summary word holds
  a_best_in_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_TRIGGER
      |-> i_ctx.hdr.stop_summary[i_ctx.side][widx_t'(i_ctx.cidx[LADDER_W-1:WORD_BITS])]
      && i_ctx.hdr.best_valid[i_ctx.side] && i_ctx.hdr.best_trigger[i_ctx.side] == i_ctx.cidx);

  a_seek_finds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.step == STEP_SEEK |-> i_plan.found && i_rd.bmp[i_ctx.seek_side] != '0);

  a_trigger_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_ctx.step == STEP_LOOKUP || i_ctx.step == STEP_LEVEL || i_ctx.step == STEP_TRIGGER)
      |-> i_ctx.msg.phase == PHASE_CONTINUOUS);

endmodule
