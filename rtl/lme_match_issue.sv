module lme_match_issue
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    parameter  int NUM_CONTEXTS    = 8,
    // read address copies of each RAM, one per group of macros
    parameter  int HDR_COPIES      = 1,
    parameter  int ORD_COPIES      = 1,
    parameter  int LINK_COPIES     = 1,
    parameter  int LVL_COPIES      = 1,
    parameter  int BKT_COPIES      = 1,
    parameter  int BMP_COPIES      = 1,
    localparam int ORDER_W         = $clog2(NUM_ORDERS),
    localparam int LEVEL_W         = $clog2(NUM_LEVELS),
    localparam int BUCKET_W        = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS)),
    localparam int INSTR_IDX_W     = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1,
    localparam int BMP_W           = 1 + INSTR_IDX_W + $clog2(LADDER_TICKS / WORD_TICKS),
    localparam int CTX_W           = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1
) (
    // the issue reads only the fields that address the step
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t  [NUM_CONTEXTS-1:0]                                i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [       CTX_W-1:0]                                i_grant_index,
    input  logic  [NUM_CONTEXTS-1:0]                                i_grant,
    input  plan_t                                                   i_auction_plan,
    output plan_t                                                   o_plan,
    output logic  [  HDR_COPIES-1:0][INSTR_IDX_W-1:0]               o_hdr_addr,
    output logic  [  ORD_COPIES-1:0][    ORDER_W-1:0]               o_ord_addr,
    output logic  [ LINK_COPIES-1:0][    ORDER_W-1:0]               o_link_addr,
    output logic  [  LVL_COPIES-1:0][    LEVEL_W-1:0]               o_lvl_addr,
    output logic  [ BUCKET_RAMS-1:0][ BKT_COPIES-1:0][BUCKET_W-1:0] o_bkt_addr,
    output logic  [             1:0][ BMP_COPIES-1:0][   BMP_W-1:0] o_bmp_addr
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  // widest read address, the width of the copies' select
  localparam int FIELD_W = (ORDER_W > LEVEL_W) ? ((ORDER_W > BMP_W) ? ORDER_W : BMP_W)
      : ((LEVEL_W > BMP_W) ? LEVEL_W : BMP_W);
  localparam logic [LADDER_W-1:0] LAST_POS = LADDER_W'(LADDER_TICKS - 1);

  // read address ports
  localparam int PORT_HDR = 0;
  localparam int PORT_ORD = 1;
  localparam int PORT_LINK = 2;
  localparam int PORT_LVL = 3;
  localparam int PORT_BKT = 4;
  localparam int PORT_BMP = PORT_BKT + BUCKET_RAMS;
  localparam int PORTS = PORT_BMP + 2;

  // width and copy count of a read address port
  typedef struct packed {
    int width;
    int copies;
  } port_shape_t;

  function automatic port_shape_t port_shape(int port);
    if (port == PORT_HDR) begin
      return '{INSTR_IDX_W, HDR_COPIES};
    end else if (port == PORT_ORD) begin
      return '{ORDER_W, ORD_COPIES};
    end else if (port == PORT_LINK) begin
      return '{ORDER_W, LINK_COPIES};
    end else if (port == PORT_LVL) begin
      return '{LEVEL_W, LVL_COPIES};
    end else if (port < PORT_BMP) begin
      return '{BUCKET_W, BKT_COPIES};
    end
    return '{BMP_W, BMP_COPIES};
  endfunction

  // the read address of the granted context; the grant is one-hot
  function automatic logic [FIELD_W-1:0] granted(logic [NUM_CONTEXTS-1:0] select,
                                                 logic [NUM_CONTEXTS-1:0][FIELD_W-1:0] fields);
    logic [FIELD_W-1:0] pick;
    pick = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      pick = pick | ({FIELD_W{select[c]}} & fields[c]);
    end
    return pick;
  endfunction

  // one plan per context from its own registers, so that the grant selects a finished plan
  // and the bucket hash stays off the arbiter's path
  plan_t [NUM_CONTEXTS-1:0] plans;

  // read addresses of each context, where the copies of the select begin
  (* keep *) logic [PORTS-1:0][NUM_CONTEXTS-1:0][FIELD_W-1:0] port_field;
  (* keep *) logic [NUM_CONTEXTS-1:0] grant;

  assign grant = i_grant;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
    // a plan reads only the fields of the walk and the message it needs
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t ctx;
    /* verilator lint_on UNUSEDSIGNAL */
    logic up;
    side_e opposite;
    logic [WORD_W-1:0] base_word;
    // the ladder whose summary the walk or the seek scans
    logic seeking;
    side_e scan_side;
    logic scan_up;
    logic [WORDS-1:0] summary_rel;
    scan_t scan;
    word_t remaining;
    logic got;
    logic [WORD_BITS-1:0] found_bit;
    logic [WORD_W-1:0] found_word;
    logic [LADDER_W-1:0] position;
    logic crossing;
    logic have_empty;
    logic [1:0] empty_slot;
    logic next_found;
    logic [WORD_W-1:0] next_word;
    logic [WORD_W-1:0] next_circular;
    logic [LADDER_W:0] limit_sum;
    logic [LADDER_W-1:0] limit;
    logic [LADDER_W-1:0] cidx;
    key_t key;
    // the key whose buckets the step reads, and their addresses from the hash unit
    key_t hash_key;
    bidx_t [BUCKET_RAMS-1:0] hashed;

    plan_t plan;

    assign ctx = i_ctx[c];
    assign up = (ctx.side == SIDE_BUY) ^ ctx.reverse;
    assign opposite = side_e'(~ctx.side);
    assign base_word = ctx.hdr.base_index[LADDER_W-1:WORD_BITS];

    // opposite summary in walk order, or the seek's stop ladder in order from its best end
    assign seeking = ctx.step == STEP_SEEK;
    assign scan_side = seeking ? ctx.seek_side : opposite;
    assign scan_up = seeking ? (ctx.seek_side == SIDE_BUY) : up;
    assign summary_rel = WORDS'(relative_summary(
        (ctx.stop_book || seeking) ? ctx.hdr.stop_summary[scan_side] : ctx.hdr.summary[scan_side],
        ctx.hdr.base_index,
        WORD_W
    ));

    // first free slot of the walk queue
    always_comb begin
      have_empty = 1'b0;
      empty_slot = '0;
      for (int i = SLOTS - 1; i >= 0; i--) begin
        if (ctx.walk_queue[i].state == SLOT_EMPTY) begin
          have_empty = 1'b1;
          empty_slot = 2'(i);
        end
      end
    end

    // next position of the scan
    always_comb begin
      scan = ctx.scan;
      got = 1'b0;
      found_bit = '0;
      found_word = '0;
      crossing = 1'b0;
      remaining = '0;
      if (scan.current_valid) begin
        remaining = scan.current_bits & (scan.cursor_valid ? beyond_mask(scan.cursor, up) : '1);
      end
      if (ctx.step == STEP_WALK && !scan.scan_end && have_empty) begin
        if (remaining != '0) begin
          got = 1'b1;
          found_bit = first_bit(remaining, up);
          found_word = scan.current_word[WORD_W-1:0];
        end else if (scan.prefetch_valid) begin
          got = 1'b1;
          found_bit = first_bit(scan.prefetch_bits, up);
          found_word = scan.prefetch_word[WORD_W-1:0];
          scan.current_valid = 1'b1;
          scan.current_word = scan.prefetch_word;
          scan.current_bits = scan.prefetch_bits;
          scan.prefetch_valid = 1'b0;
        end
      end
      position  = {found_word, found_bit};
      limit_sum = (LADDER_W + 1)'(position) + (LADDER_W + 1)'(ctx.msg.protect_ticks);
      if (ctx.msg.protect_ticks > TICKS_W'(LADDER_TICKS)) begin
        limit = up ? LAST_POS : '0;
      end else if (up) begin
        limit = (limit_sum > (LADDER_W + 1)'(LAST_POS)) ? LAST_POS : limit_sum[LADDER_W-1:0];
      end else begin
        limit = (TICKS_W'(position) < ctx.msg.protect_ticks) ? '0
            : position - LADDER_W'(ctx.msg.protect_ticks);
      end
      if (got) begin
        if (!scan.limit_set) begin
          scan.limit_set = 1'b1;
          scan.limit_rel = pos_t'(limit);
        end
        crossing = up ? (position <= scan.limit_rel[LADDER_W-1:0])
            : (position >= scan.limit_rel[LADDER_W-1:0]);
        if (crossing) begin
          scan.cursor_valid = 1'b1;
          scan.cursor = found_bit;
        end else begin
          scan.scan_end = 1'b1;
        end
      end
    end

    // next word to prefetch
    always_comb begin
      next_found = 1'b0;
      next_word  = '0;
      if (scan_up) begin
        for (int i = WORDS - 1; i >= 0; i--) begin
          if (summary_rel[i] && (!scan.current_valid || seeking || (WORD_W'(i) > scan.current_word[WORD_W-1:0]))) begin
            next_found = 1'b1;
            next_word  = WORD_W'(i);
          end
        end
      end else begin
        for (int i = 0; i < WORDS; i++) begin
          if (summary_rel[i] && (!scan.current_valid || seeking || (WORD_W'(i) < scan.current_word[WORD_W-1:0]))) begin
            next_found = 1'b1;
            next_word  = WORD_W'(i);
          end
        end
      end
    end

    assign next_circular = next_word + base_word;
    assign cidx = position + {base_word, WORD_BITS'(0)};
    assign key  = {ctx.stop_book, ctx.msg.instrument, opposite, pos_t'(cidx)};

    // The walk looks up the next crossing level. The head step looks up the new order's own
    // level, the insert step the level that the order joins and the lookup step the best trigger's
    // level, all from the context's side and position, which the start sets for the head step.
    always_comb begin
      if (ctx.step == STEP_WALK) begin
        hash_key = key;
      end else begin
        hash_key = {ctx.stop_book, ctx.msg.instrument, ctx.side, ctx.cidx};
      end
    end

    lme_match_bucket_hash #(
        .BUCKET_W(BUCKET_W)
    ) u_bucket_hash (
        .i_key   (hash_key),
        .o_bucket(hashed)
    );

    always_comb begin
      plan = '0;
      plan.scan = ctx.scan;
      case (ctx.step)
        STEP_HEAD: begin
          plan.hdr_rd = 1'b1;
          if (ctx.msg.kind == KIND_GATEWAY
              && (ctx.msg.msg_type == MSG_CANCEL || ctx.msg.msg_type == MSG_REPLACE)) begin
            plan.ord_rd = 1'b1;
            plan.next_rd = 1'b1;
            plan.prev_rd = 1'b1;
            plan.ord_addr = oidx_t'(ctx.msg.handle[ORDER_W-1:0]);
            plan.link_addr = oidx_t'(ctx.msg.handle[ORDER_W-1:0]);
          end else if (ctx.msg.kind == KIND_GATEWAY && ctx.msg.msg_type == MSG_NEW) begin
            // level lookup at the order's own price, so that an order that does not cross
            // rests without a walk
            plan.bkt_rd = 1'b1;
            plan.key = hash_key;
            plan.bkt_addr = hashed;
          end
          // both sides' words at the new price, for the crossing test of a new order or replace,
          // or at a new stop's trigger in the stop book
          if (ctx.msg.kind == KIND_GATEWAY
              && (ctx.msg.msg_type == MSG_NEW || ctx.msg.msg_type == MSG_REPLACE)) begin
            for (int s = 0; s < 2; s++) begin
              plan.bmp_rd[s] = 1'b1;
              plan.bmp_addr[s] =
                  book_bitmap_addr(ctx.stop_book, ctx.msg.instrument, side_e'(s),
                                   widx_t'(ctx.cidx[LADDER_W-1:WORD_BITS]), INSTR_IDX_W, WORD_W);
            end
          end
        end

        STEP_WALK: begin
          // resting order at the head of the current level
          if (ctx.walk_queue[0].state == SLOT_LOADED && (!ctx.dry || ctx.stp_group != '0)) begin
            plan.fill = 1'b1;
            plan.ord_rd = 1'b1;
            plan.next_rd = 1'b1;
            plan.ord_addr = ctx.order;
            plan.link_addr = ctx.order;
          end

          // level record of the oldest indexed level
          for (int i = SLOTS - 1; i >= 0; i--) begin
            if (ctx.walk_queue[i].state == SLOT_INDEXED) begin
              plan.lvl_rd   = 1'b1;
              plan.lvl_addr = ctx.walk_queue[i].idx;
              plan.lvl_slot = 2'(i);
            end
          end

          // bucket lookup of the next crossing level
          if (got && crossing) begin
            plan.found = 1'b1;
            plan.found_slot = empty_slot;
            plan.found_rel = pos_t'(position);
            plan.found_word = scan.current_bits;
            plan.bkt_rd = 1'b1;
            plan.key = hash_key;
            plan.bkt_addr = hashed;
          end

          // prefetch of the next occupied word, or the end of the scan
          plan.scan = scan;
          if (!scan.scan_end && !scan.prefetch_valid) begin
            if (next_found) begin
              plan.bmp_rd[opposite] = 1'b1;
              plan.pf_load = 1'b1;
              plan.bmp_addr[opposite] =
                  book_bitmap_addr(ctx.stop_book, ctx.msg.instrument, opposite, widx_t'(next_circular),
                                   INSTR_IDX_W, WORD_W);
              plan.scan.prefetch_word = widx_t'(next_word);
            end else if (!got && remaining == '0) begin
              plan.scan.scan_end = 1'b1;
            end
          end
        end

        STEP_INSERT: begin
          plan.bkt_rd = 1'b1;
          plan.key = hash_key;
          plan.bkt_addr = hashed;
          plan.bmp_rd[ctx.side] = 1'b1;
          plan.bmp_addr[ctx.side] =
              book_bitmap_addr(ctx.stop_book, ctx.msg.instrument, ctx.side,
                               widx_t'(ctx.cidx[LADDER_W-1:WORD_BITS]), INSTR_IDX_W, WORD_W);
        end

        STEP_JOIN: begin
          plan.lvl_rd   = 1'b1;
          plan.lvl_addr = ctx.insert_level;
        end

        STEP_REMOVE: begin
          plan.lvl_rd = 1'b1;
          plan.lvl_addr = ctx.named_record.level;
          plan.bmp_rd[ctx.named_record.side] = 1'b1;
          plan.bmp_addr[ctx.named_record.side] =
              book_bitmap_addr(is_stop(ctx.named_record.ord_type), ctx.msg.instrument,
                               ctx.named_record.side,
                               widx_t'(ctx.named_record.cidx[LADDER_W-1:WORD_BITS]), INSTR_IDX_W, WORD_W);
        end

        STEP_INPLACE: begin
          plan.lvl_rd   = 1'b1;
          plan.lvl_addr = ctx.named_record.level;
        end

        STEP_AUCTION: begin
          plan = i_auction_plan;
        end

        // level of the best trigger
        STEP_LOOKUP: begin
          plan.bkt_rd = 1'b1;
          plan.key = hash_key;
          plan.bkt_addr = hashed;
        end

        STEP_LEVEL: begin
          plan.lvl_rd   = 1'b1;
          plan.lvl_addr = ctx.insert_level;
        end

        // the oldest stop of the level, with the level and its word for the removal
        STEP_TRIGGER: begin
          plan.ord_rd = 1'b1;
          plan.next_rd = 1'b1;
          plan.ord_addr = ctx.order;
          plan.link_addr = ctx.order;
          plan.lvl_rd = 1'b1;
          plan.lvl_addr = ctx.insert_level;
          plan.bmp_rd[ctx.side] = 1'b1;
          plan.bmp_addr[ctx.side] =
              book_bitmap_addr(1'b1, ctx.msg.instrument, ctx.side,
                               widx_t'(ctx.cidx[LADDER_W-1:WORD_BITS]), INSTR_IDX_W, WORD_W);
        end

        // the best occupied word of a stop ladder
        STEP_SEEK: begin
          plan.found_rel = pos_t'({next_word, WORD_BITS'(0)});
          plan.found = next_found;
          if (next_found) begin
            plan.bmp_rd[ctx.seek_side] = 1'b1;
            plan.bmp_addr[ctx.seek_side] =
                book_bitmap_addr(1'b1, ctx.msg.instrument, ctx.seek_side, widx_t'(next_circular),
                                 INSTR_IDX_W, WORD_W);
          end
        end

        default: begin
        end
      endcase
    end

    assign plans[c] = plan;
    assign port_field[PORT_HDR][c] = FIELD_W'(ctx.msg.instrument[INSTR_IDX_W-1:0]);
    assign port_field[PORT_ORD][c] = FIELD_W'(plan.ord_addr[ORDER_W-1:0]);
    assign port_field[PORT_LINK][c] = FIELD_W'(plan.link_addr[ORDER_W-1:0]);
    assign port_field[PORT_LVL][c] = FIELD_W'(plan.lvl_addr[LEVEL_W-1:0]);
    for (genvar r = 0; r < BUCKET_RAMS; r++) begin : g_bkt_field
      assign port_field[PORT_BKT+r][c] = FIELD_W'(plan.bkt_addr[r][BUCKET_W-1:0]);
    end
    for (genvar s = 0; s < 2; s++) begin : g_bmp_field
      assign port_field[PORT_BMP+s][c] = FIELD_W'({
        plan.bmp_addr[s][WORD_W+1+:INSTR_IDX_W], plan.bmp_addr[s][BMP_BOOK], plan.bmp_addr[s][WORD_W-1:0]
      });
    end
  end

  always_comb begin
    o_plan = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (i_grant_index == CTX_W'(c)) begin
        o_plan = o_plan | plans[c];
      end
    end
  end

  // read address copies
  // each copy is the select again, kept apart from its equals, so that every group of
  // macros has its own gates from the context registers and the grant
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam port_shape_t SHAPE = port_shape(p);
    localparam int WIDTH = SHAPE.width;
    localparam int COPIES = SHAPE.copies;

    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      logic [WIDTH-1:0] address;

      if (COPIES > 1) begin : g_apart
        (* dont_touch = "true" *) logic [WIDTH-1:0] copy;
        assign copy = WIDTH'(granted(grant, port_field[p]));
        assign address = copy;
      end else begin : g_one
        assign address = WIDTH'(granted(grant, port_field[p]));
      end

      if (p == PORT_HDR) begin : g_hdr
        assign o_hdr_addr[k] = address;
      end else if (p == PORT_ORD) begin : g_ord
        assign o_ord_addr[k] = address;
      end else if (p == PORT_LINK) begin : g_link
        assign o_link_addr[k] = address;
      end else if (p == PORT_LVL) begin : g_lvl
        assign o_lvl_addr[k] = address;
      end else if (p < PORT_BMP) begin : g_bkt
        assign o_bkt_addr[p-PORT_BKT][k] = address;
      end else begin : g_bmp
        assign o_bmp_addr[p-PORT_BMP][k] = address;
      end
    end
  end

endmodule
