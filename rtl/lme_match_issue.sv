module lme_match_issue
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_ORDERS      = 65536,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    localparam int ORDER_W         = $clog2(NUM_ORDERS)
) (
    // the issue reads only the fields that address the step
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t  i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  plan_t i_auction_plan,
    output plan_t o_plan
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORDS = LADDER_TICKS / WORD_TICKS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / 8);
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam logic [LADDER_W-1:0] LAST_POS = LADDER_W'(LADDER_TICKS - 1);

  logic up;
  side_e opposite;
  logic [WORD_W-1:0] base_word;
  logic [WORDS-1:0] summary_rel;
  scan_t scan;
  word_t remaining;
  logic got;
  logic [5:0] found_bit;
  logic [WORD_W-1:0] found_word;
  logic [LADDER_W-1:0] position;
  logic crossing;
  logic have_empty;
  logic [1:0] empty_slot;
  logic next_found;
  logic [WORD_W-1:0] next_word;
  logic [LADDER_W:0] limit_sum;
  logic [LADDER_W-1:0] limit;
  logic [LADDER_W-1:0] cidx;
  key_t key;

  function automatic bidx_t bucket_of(key_t k, logic [31:0] mul);
    logic [31:0] hash;
    hash = level_hash(k, mul);
    return bidx_t'(hash >> (32 - BUCKET_W));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bmp_addr_t bitmap_addr(instr_t instrument, side_e side,
                                            logic [WORD_W-1:0] word);
    return bmp_addr_t'({instrument[INSTR_IDX_W-1:0], side, word});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign up = (i_ctx.side == SIDE_BUY) ^ i_ctx.reverse;
  assign opposite = side_e'(~i_ctx.side);
  assign base_word = i_ctx.hdr.base_index[LADDER_W-1:6];

  // opposite summary in walk order
  always_comb begin
    logic [WORD_W-1:0] circular;
    for (int i = 0; i < WORDS; i++) begin
      circular = WORD_W'(i) + base_word;
      summary_rel[i] = i_ctx.hdr.summary[opposite][widx_t'(circular)];
    end
  end

  // first free slot of the walk queue
  always_comb begin
    have_empty = 1'b0;
    empty_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (i_ctx.q[i].state == SLOT_EMPTY) begin
        have_empty = 1'b1;
        empty_slot = 2'(i);
      end
    end
  end

  // next position of the scan
  always_comb begin
    scan = i_ctx.scan;
    got = 1'b0;
    found_bit = '0;
    found_word = '0;
    crossing = 1'b0;
    remaining = '0;
    if (scan.sw_valid) begin
      remaining = scan.sw_bits & (scan.cursor_valid ? beyond_mask(scan.cursor, up) : '1);
    end
    if (i_ctx.step == STEP_WALK && !scan.scan_end && have_empty) begin
      if (remaining != '0) begin
        got = 1'b1;
        found_bit = first_bit(remaining, up);
        found_word = scan.sw_rw[WORD_W-1:0];
      end else if (scan.pf_valid) begin
        got = 1'b1;
        found_bit = first_bit(scan.pf_bits, up);
        found_word = scan.pf_rw[WORD_W-1:0];
        scan.sw_valid = 1'b1;
        scan.sw_rw = scan.pf_rw;
        scan.sw_bits = scan.pf_bits;
        scan.pf_valid = 1'b0;
      end
    end
    position  = {found_word, found_bit};
    limit_sum = (LADDER_W + 1)'(position) + (LADDER_W + 1)'(i_ctx.msg.protect_ticks);
    if (i_ctx.msg.protect_ticks > TICKS_W'(LADDER_TICKS)) begin
      limit = up ? LAST_POS : '0;
    end else if (up) begin
      limit = (limit_sum > (LADDER_W + 1)'(LAST_POS)) ? LAST_POS : limit_sum[LADDER_W-1:0];
    end else begin
      limit = (TICKS_W'(position) < i_ctx.msg.protect_ticks) ? '0
          : position - LADDER_W'(i_ctx.msg.protect_ticks);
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
    if (up) begin
      for (int i = WORDS - 1; i >= 0; i--) begin
        if (summary_rel[i] && (!scan.sw_valid || (WORD_W'(i) > scan.sw_rw[WORD_W-1:0]))) begin
          next_found = 1'b1;
          next_word  = WORD_W'(i);
        end
      end
    end else begin
      for (int i = 0; i < WORDS; i++) begin
        if (summary_rel[i] && (!scan.sw_valid || (WORD_W'(i) < scan.sw_rw[WORD_W-1:0]))) begin
          next_found = 1'b1;
          next_word  = WORD_W'(i);
        end
      end
    end
  end

  assign cidx = position + {base_word, 6'd0};
  assign key  = {i_ctx.msg.instrument, opposite, pos_t'(cidx)};

  always_comb begin
    o_plan = '0;
    o_plan.scan = i_ctx.scan;
    case (i_ctx.step)
      STEP_HEAD: begin
        o_plan.hdr_rd = 1'b1;
        if (i_ctx.msg.kind == KIND_GATEWAY
            && (i_ctx.msg.msg_type == MSG_CANCEL || i_ctx.msg.msg_type == MSG_REPLACE)) begin
          o_plan.ord_rd = 1'b1;
          o_plan.next_rd = 1'b1;
          o_plan.prev_rd = 1'b1;
          o_plan.ord_addr = oidx_t'(i_ctx.msg.handle[ORDER_W-1:0]);
          o_plan.link_addr = oidx_t'(i_ctx.msg.handle[ORDER_W-1:0]);
        end else if (i_ctx.msg.kind == KIND_GATEWAY && i_ctx.msg.msg_type == MSG_NEW) begin
          // level lookup at the order's own price, so that an order that does not cross
          // rests without a walk
          o_plan.bkt_rd = 1'b1;
          o_plan.key = {i_ctx.msg.instrument, i_ctx.msg.side, i_ctx.msg.cidx};
          o_plan.bkt_addr[0] = bucket_of(o_plan.key, HASH_MUL_0);
          o_plan.bkt_addr[1] = bucket_of(o_plan.key, HASH_MUL_1);
        end
        // both sides' words at the new price, for the crossing test of a new order or replace
        if (i_ctx.msg.kind == KIND_GATEWAY
            && (i_ctx.msg.msg_type == MSG_NEW || i_ctx.msg.msg_type == MSG_REPLACE)) begin
          for (int s = 0; s < 2; s++) begin
            o_plan.bmp_rd[s] = 1'b1;
            o_plan.bmp_addr[s] =
                bitmap_addr(i_ctx.msg.instrument, side_e'(s), i_ctx.msg.cidx[LADDER_W-1:6]);
          end
        end
      end

      STEP_WALK: begin
        // resting order at the head of the current level
        if (i_ctx.q[0].state == SLOT_LOADED && (!i_ctx.dry || i_ctx.stp_group != '0)) begin
          o_plan.fill = 1'b1;
          o_plan.ord_rd = 1'b1;
          o_plan.next_rd = 1'b1;
          o_plan.ord_addr = i_ctx.order;
          o_plan.link_addr = i_ctx.order;
        end

        // level record of the oldest indexed level
        for (int i = SLOTS - 1; i >= 0; i--) begin
          if (i_ctx.q[i].state == SLOT_INDEXED) begin
            o_plan.lvl_rd   = 1'b1;
            o_plan.lvl_addr = i_ctx.q[i].idx;
            o_plan.lvl_slot = 2'(i);
          end
        end

        // bucket lookup of the next crossing level
        if (got && crossing) begin
          o_plan.found = 1'b1;
          o_plan.found_slot = empty_slot;
          o_plan.found_rel = pos_t'(position);
          o_plan.found_word = scan.sw_bits;
          o_plan.bkt_rd = 1'b1;
          o_plan.key = key;
          o_plan.bkt_addr[0] = bucket_of(key, HASH_MUL_0);
          o_plan.bkt_addr[1] = bucket_of(key, HASH_MUL_1);
        end

        // prefetch of the next occupied word, or the end of the scan
        o_plan.scan = scan;
        if (!scan.scan_end && !scan.pf_valid) begin
          if (next_found) begin
            o_plan.bmp_rd[opposite] = 1'b1;
            o_plan.pf_load = 1'b1;
            o_plan.bmp_addr[opposite] =
                bitmap_addr(i_ctx.msg.instrument, opposite, next_word + base_word);
            o_plan.scan.pf_rw = widx_t'(next_word);
          end else if (!got && remaining == '0) begin
            o_plan.scan.scan_end = 1'b1;
          end
        end
      end

      STEP_INSERT: begin
        o_plan.bkt_rd = 1'b1;
        o_plan.key = {i_ctx.msg.instrument, i_ctx.side, i_ctx.cidx};
        o_plan.bkt_addr[0] = bucket_of(o_plan.key, HASH_MUL_0);
        o_plan.bkt_addr[1] = bucket_of(o_plan.key, HASH_MUL_1);
        o_plan.bmp_rd[i_ctx.side] = 1'b1;
        o_plan.bmp_addr[i_ctx.side] =
            bitmap_addr(i_ctx.msg.instrument, i_ctx.side, i_ctx.cidx[LADDER_W-1:6]);
      end

      STEP_JOIN: begin
        o_plan.lvl_rd   = 1'b1;
        o_plan.lvl_addr = i_ctx.ins_idx;
      end

      STEP_REMOVE: begin
        o_plan.lvl_rd = 1'b1;
        o_plan.lvl_addr = i_ctx.orec.level;
        o_plan.bmp_rd[i_ctx.orec.side] = 1'b1;
        o_plan.bmp_addr[i_ctx.orec.side] =
            bitmap_addr(i_ctx.msg.instrument, i_ctx.orec.side, i_ctx.orec.cidx[LADDER_W-1:6]);
      end

      STEP_INPLACE: begin
        o_plan.lvl_rd   = 1'b1;
        o_plan.lvl_addr = i_ctx.orec.level;
      end

      STEP_AUCTION: begin
        o_plan = i_auction_plan;
      end

      default: begin
      end
    endcase
  end

endmodule
