module lme_match_enter
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int ALLOC_MODE      = ALLOC_PRICE_TIME,
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int ORDER_W         = $clog2(NUM_ORDERS)
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  logic      i_enter,
    // records are sized for the largest build and an entry reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t      i_ctx,
    input  ctx_t      i_entering,
    input  plan_t     i_plan,
    input  book_rd_t  i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_hit,
    output lidx_t     o_hit_index,
    output ctx_t      o_ctx,
    output writes_t   o_writes,
    output logic      o_rpt_valid,
    output report_t   o_rpt,
    output logic      o_md_valid,
    output md_event_t o_md,
    output logic      o_unlink_valid,
    output oidx_t     o_unlink_index,
    output logic      o_done
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS));
  localparam int HIT_W = $clog2(BUCKET_RAMS * WAYS + 1);
  localparam int USED_W = $clog2(WAYS + 1);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  ctx_t current;
  ctx_t next_context;
  core_msg_t message;
  oidx_t self_index;

  // bucket lookup
  logic bucket_hit;
  lidx_t hit_index;
  logic [HIT_W-1:0] hit_count;
  logic [USED_W-1:0] used[BUCKET_RAMS];
  logic [WAY_W-1:0] free_way[BUCKET_RAMS];
  logic [BUCKET_RAM_W-1:0] new_ram;
  logic entering_top;
  summary_t own_summary;

  // record of the order being entered
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ord_rec_t entry_record(ctx_t from);
    ord_rec_t record;
    record = '0;
    record.live = 1'b1;
    record.handle = from.handle;
    record.participant = from.msg.participant;
    record.instrument = from.msg.instrument;
    record.side = from.side;
    record.stp_group = from.stp_group;
    record.clord_id = from.clord_id;
    record.price = from.price;
    record.qty = from.qty;
    record.leaves = from.remaining;
    record.shown = shown_at_rest(from.msg.display, from.remaining);
    record.display = from.msg.display;
    record.cidx = from.cidx;
    // a stop keeps its type, trigger, the limit's offset from the trigger and what its run needs
    if (from.stop_book) begin
      record.ord_type = from.msg.ord_type;
      record.trigger = from.msg.trigger;
      if (from.msg.ord_type == ORD_STOP_LIMIT) begin
        record.limit_offset =
            offset_t'(relative_pos(from.msg.cidx, from.hdr.base_index, LADDER_W))
            - offset_t'(relative_pos(from.msg.trigger_cidx, from.hdr.base_index, LADDER_W));
      end
      record.protect = (from.msg.protect_ticks > TICKS_W'(LADDER_TICKS)) ? ticks_t'(LADDER_TICKS)
          : ticks_t'(from.msg.protect_ticks);
      record.stp_mode = from.msg.stp_mode;
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign current = i_entering;
  assign self_index = oidx_t'(i_entering.handle[ORDER_W-1:0]);
  assign message = i_ctx.msg;
  assign own_summary = i_entering.stop_book ? i_entering.hdr.stop_summary[i_entering.side]
      : i_entering.hdr.summary[i_entering.side];

  // bucket lookup: hit, used ways, chosen way
  always_comb begin
    bucket_hit = 1'b0;
    hit_index  = '0;
    hit_count  = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      used[r] = '0;
      free_way[r] = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (i_rd.way[r][w].valid) begin
          used[r] = used[r] + USED_W'(1);
          if (i_rd.way[r][w].key == i_plan.key) begin
            bucket_hit = 1'b1;
            hit_count  = hit_count + HIT_W'(1);
            hit_index  = lidx_t'({BUCKET_RAM_W'(r), i_plan.bkt_addr[r][BUCKET_W-1:0], WAY_W'(w)});
          end
        end else begin
          free_way[r] = WAY_W'(w);
        end
      end
    end
    new_ram = BUCKET_RAM_W'(used[1] < used[0]);
  end

  // a new level is the top level of its side when nothing on that side is better
  if (ALLOC_MODE == ALLOC_PRO_RATA) begin : g_top
    lme_match_top_order #(
        .LADDER_TICKS(LADDER_TICKS)
    ) u_top_order (
        .i_ctx     (i_ctx),
        .i_hdr_data(i_rd.hdr),
        .i_bmp_data(i_rd.bmp),
        .o_top     (entering_top)
    );
  end else begin : g_no_top
    assign entering_top = 1'b0;
  end

  // join at the tail of a level, or look the level up and create it on a miss
  always_comb begin
    ord_rec_t record;
    lvl_rec_t level;
    logic [WORD_W-1:0] word;
    word_t bits;
    lidx_t index;

    next_context = current;
    o_writes = '0;
    o_rpt_valid = 1'b0;
    o_rpt = '0;
    o_md_valid = 1'b0;
    o_md = '0;
    o_unlink_valid = 1'b0;
    o_unlink_index = '0;
    o_done = 1'b0;
    record = '0;
    level = '0;
    word = '0;
    bits = '0;
    index = '0;

    if (current.step == STEP_JOIN) begin
      record = entry_record(current);
      record.level = current.insert_level;
      level = i_rd.lvl;
      level.tail = self_index;
      level.qty = level_plus(i_rd.lvl.qty, current.remaining);
      level.shown = level_plus(i_rd.lvl.shown, record.shown);
      level.count = i_rd.lvl.count + 1;
      o_writes.lvl_wr = 1'b1;
      o_writes.lvl_addr = current.insert_level;
      o_writes.lvl_data = level;
      o_writes.next_wr = 1'b1;
      o_writes.next_addr = i_rd.lvl.tail;
      o_writes.next_data = self_index;
      o_writes.prev_wr = 1'b1;
      o_writes.prev_addr = self_index;
      o_writes.prev_data = i_rd.lvl.tail;
      o_writes.ord_wr = 1'b1;
      o_writes.ord_addr = self_index;
      o_writes.ord_data = record;
      if (!current.acked) begin
        o_rpt_valid = 1'b1;
        o_rpt = own_report(current, RPT_ACK, RSN_NONE, 1'b0, current.qty, current.remaining);
      end
      // nothing publishes the stop book
      o_md_valid = !current.stop_book;
      o_md = make_level_md(message, MD_LEVEL_CHANGE, current.side, level.price, level.shown, level.count);
      o_done = 1'b1;
    end else begin
      record = entry_record(current);
      if (bucket_hit) begin
        next_context.insert_level = hit_index;
        next_context.step = STEP_JOIN;
      end else if (used[0] == USED_W'(WAYS) && used[1] == USED_W'(WAYS)) begin
        o_rpt_valid = 1'b1;
        o_rpt = own_report(
          current,
          current.acked ? RPT_UNSOLICITED : RPT_REJECT,
          RSN_LEVELS_FULL,
          1'b1,
          current.acked ? current.remaining : current.qty,
          '0
        );
        o_unlink_valid = 1'b1;
        o_unlink_index = self_index;
        o_done = 1'b1;
      end else begin
        index = lidx_t'({new_ram, i_plan.bkt_addr[new_ram][BUCKET_W-1:0], free_way[new_ram]});
        record.level = index;
        o_writes.way_wr = 1'b1;
        o_writes.way_sel = {new_ram, free_way[new_ram]};
        o_writes.way_addr = i_plan.bkt_addr[new_ram];
        o_writes.way_data = '{valid: 1'b1, key: i_plan.key};
        o_writes.lvl_wr = 1'b1;
        o_writes.lvl_addr = index;
        o_writes.lvl_data = '{
            price: current.price,
            qty: level_qty_t'(current.remaining),
            shown: level_qty_t'(record.shown),
            count: qty_t'(1),
            head: self_index,
            tail: self_index,
            top: entering_top && !current.stop_book
        };
        o_writes.ord_wr = 1'b1;
        o_writes.ord_addr = self_index;
        o_writes.ord_data = record;
        word = current.cidx[LADDER_W-1:WORD_BITS];
        bits = (own_summary[widx_t'(word)] ? i_rd.bmp[current.side] : '0)
            | (word_t'(1) << current.cidx[WORD_BITS-1:0]);
        o_writes.bmp_wr = 1'b1;
        o_writes.bmp_addr = book_bitmap_addr(current.stop_book, message.instrument, current.side, widx_t'(word),
                                             INSTR_IDX_W, WORD_W);
        o_writes.bmp_data = bits;
        if (current.stop_book) begin
          next_context.hdr = stop_level_added(current.hdr, current.side, current.cidx, LADDER_W);
          next_context.hdr.stop_summary[current.side][widx_t'(word)] = 1'b1;
          o_writes.hdr_wr = 1'b1;
        end else if (!current.hdr.summary[current.side][widx_t'(word)]) begin
          next_context.hdr.summary[current.side][widx_t'(word)] = 1'b1;
          o_writes.hdr_wr = 1'b1;
        end
        if (!current.acked) begin
          o_rpt_valid = 1'b1;
          o_rpt = own_report(current, RPT_ACK, RSN_NONE, 1'b0, current.qty, current.remaining);
        end
        o_md_valid = !current.stop_book;
        o_md = make_level_md(message, MD_LEVEL_ADD, current.side, current.price, level_qty_t'(record.shown),
                             qty_t'(1));
        o_done = 1'b1;
      end
    end

    o_ctx = next_context;
  end

  assign o_hit = bucket_hit;
  assign o_hit_index = hit_index;

  // assertions
  a_new_level_way_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_enter && !bucket_hit && o_writes.way_wr
      |-> !i_rd.way[new_ram][free_way[new_ram]].valid);

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_plan.bkt_rd |-> hit_count <= HIT_W'(1));

endmodule
