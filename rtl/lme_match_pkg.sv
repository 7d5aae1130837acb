package lme_match_pkg;

  import lme_pkg::*;

  // largest sizes of the parameter ranges
  localparam int MAX_INSTRUMENTS = 4096;
  localparam int MAX_ORDERS = 262144;
  localparam int MAX_LEVELS = 65536;
  localparam int MAX_WORDS = MAX_LADDER_TICKS / WORD_TICKS;

  // level buckets; a level index is {bucket RAM, bucket, way}
  localparam int WAYS = 4;
  localparam int BUCKET_RAMS = 2;
  localparam int WAY_W = $clog2(WAYS);
  localparam int BUCKET_RAM_W = $clog2(BUCKET_RAMS);
  localparam int WAY_SEL_W = BUCKET_RAM_W + WAY_W;

  // record fields are sized for the largest build, a unit uses the low bits
  localparam int OIDX_W = $clog2(MAX_ORDERS);
  localparam int LIDX_W = $clog2(MAX_LEVELS);
  localparam int BIDX_W = $clog2(MAX_LEVELS / (WAYS * BUCKET_RAMS));
  localparam int WIDX_W = $clog2(MAX_WORDS);
  // a level key holds the book bit (1 for the stop book) above the instrument, and a bitmap
  // address above its instrument
  localparam int KEY_W = 1 + INSTR_W + 1 + POS_W;
  localparam int BMP_ADDR_W = 1 + $clog2(MAX_INSTRUMENTS) + 1 + WIDX_W;
  localparam int BMP_BOOK = BMP_ADDR_W - 1;
  localparam int OFFSET_W = POS_W + 1;
  localparam int SLOTS = 4;

  localparam logic [31:0] HASH_MUL_0 = 32'h9E3779B1;
  localparam logic [31:0] HASH_MUL_1 = 32'h85EBCA6B;

  typedef logic [OIDX_W-1:0] oidx_t;
  typedef logic [LIDX_W-1:0] lidx_t;
  typedef logic [BIDX_W-1:0] bidx_t;
  typedef logic [WIDX_W-1:0] widx_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [WORD_TICKS-1:0] word_t;
  typedef logic [MAX_WORDS-1:0] summary_t;
  typedef logic [BMP_ADDR_W-1:0] bmp_addr_t;
  typedef logic [WAY_SEL_W-1:0] way_sel_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [OFFSET_W-1:0] ticks_t;

  // order record, where leaves is the total remaining quantity and shown the part on display
  // (all of it for a plain order, whose display is 0). A resting stop keeps its trigger's
  // circular index in cidx, its limit as an offset in ticks from the trigger, and what its run
  // needs when it triggers.
  typedef struct packed {
    ord_type_e ord_type;
    price_t trigger;
    offset_t limit_offset;
    ticks_t protect;
    stp_mode_e stp_mode;
    logic live;
    handle_t handle;
    part_t participant;
    instr_t instrument;
    side_e side;
    stp_group_t stp_group;
    clord_t clord_id;
    price_t price;
    qty_t qty;
    qty_t leaves;
    qty_t shown;
    qty_t display;
    lidx_t level;
    pos_t cidx;
  } ord_rec_t;

  // level record, where qty sums the orders' total remaining quantities and shown their shown
  // quantities, both exact. top is set while the head is the level's top order (pro-rata build).
  typedef struct packed {
    price_t     price;
    level_qty_t qty;
    level_qty_t shown;
    qty_t       count;
    oidx_t      head;
    oidx_t      tail;
    logic       top;
  } lvl_rec_t;

  // pro-rata allocation of one resting order, or the aggressor's self-trade cancel
  typedef lme_alloc_prorata_pkg::alloc_entry_t alloc_t;

  // one way of a level bucket
  typedef struct packed {
    logic valid;
    key_t key;
  } way_t;

  // book header, summaries indexed by side and circular word. The best trigger of each stop
  // ladder is a circular index: the lowest buy trigger and the highest sell trigger.
  typedef struct packed {
    summary_t [1:0] summary;
    pos_t base_index;
    summary_t [1:0] stop_summary;
    logic [1:0] best_valid;
    pos_t [1:0] best_trigger;
    price_t last_price;
    pos_t last_cidx;
  } hdr_t;

  // read data of one step, from every book RAM
  typedef struct packed {
    hdr_t hdr;
    ord_rec_t ord;
    oidx_t next;
    oidx_t prev;
    lvl_rec_t lvl;
    way_t [BUCKET_RAMS-1:0][WAYS-1:0] way;
    word_t [1:0] bmp;
  } book_rd_t;

  typedef enum logic [3:0] {
    STEP_HEAD,
    STEP_WALK,
    STEP_INSERT,
    STEP_JOIN,
    STEP_REMOVE,
    STEP_INPLACE,
    STEP_FINISH,
    STEP_AUCTION,
    STEP_LOOKUP,
    STEP_LEVEL,
    STEP_TRIGGER,
    STEP_SEEK
  } step_e;

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_INDEXED,
    SLOT_LOADED
  } slot_state_e;

  // crossing level in the walk queue
  typedef struct packed {
    slot_state_e state;
    lidx_t idx;
    pos_t rel;
    word_t word;
    lvl_rec_t rec;
  } slot_t;

  // bitmap scan of the opposite side, positions relative to the base
  typedef struct packed {
    logic current_valid;
    widx_t current_word;
    word_t current_bits;
    logic cursor_valid;
    logic [WORD_BITS-1:0] cursor;
    logic prefetch_valid;
    widx_t prefetch_word;
    word_t prefetch_bits;
    logic scan_end;
    logic limit_set;
    pos_t limit_rel;
  } scan_t;

  typedef struct packed {
    logic busy;
    step_e step;
    core_msg_t msg;
    hdr_t hdr;
    // order being entered
    side_e side;
    stp_group_t stp_group;
    handle_t handle;
    clord_t clord_id;
    price_t price;
    pos_t cidx;
    pos_t rel;
    qty_t qty;
    qty_t remaining;
    logic market;
    tif_e tif;
    logic acked;
    evidx_t evidx;
    // walk
    logic dry;
    level_qty_t dry_sum;
    level_qty_t dry_whole;
    slot_t [SLOTS-1:0] walk_queue;
    oidx_t order;
    // two passes at the current level: its tail on arrival ends the shown pass
    oidx_t last;
    logic hidden;
    qty_t traded;
    qty_t orders;
    logic changed;
    scan_t scan;
    // removal of every resting order: expiry at close or instrument mass cancel
    logic clear;
    reason_e clear_reason;
    logic clear_second;
    logic reverse;
    logic second_reverse;
    pos_t second_limit;
    pos_t new_base;
    // order named by a cancel or replace
    ord_rec_t named_record;
    logic crosses;
    oidx_t named_prev;
    oidx_t named_next;
    lidx_t insert_level;
    // the uncross of an INSTR_PHASE is done
    logic auctioned;
    // stop book: the entry, walk or lookup works on the stop ladders, and the order running
    // is a triggered stop
    logic stop_book;
    logic triggered;
    // stop passes of a clearing walk, from the first pass's limit
    logic clear_stops;
    pos_t first_limit;
    logic first_reverse;
    // best trigger search, then the step to go on with or the end of the message
    side_e seek_side;
    logic seek_more;
    step_e resume;
    logic resume_end;
  } ctx_t;

  // context fields that no issue reads, written in the cycle after the step's execute
  typedef struct packed {
    pos_t rel;
    word_t word;
    lvl_rec_t rec;
  } slot_late_t;

  typedef struct packed {
    logic acked;
    evidx_t evidx;
    level_qty_t dry_sum;
    level_qty_t dry_whole;
    oidx_t last;
    logic hidden;
    qty_t traded;
    qty_t orders;
    logic changed;
    qty_t remaining;
    slot_late_t [SLOTS-1:0] walk_queue;
  } ctx_late_t;

  // reads of one step, decided at issue and carried to execute
  typedef struct packed {
    logic hdr_rd;
    logic ord_rd;
    oidx_t ord_addr;
    logic next_rd;
    logic prev_rd;
    oidx_t link_addr;
    logic lvl_rd;
    lidx_t lvl_addr;
    logic [1:0] lvl_slot;
    logic bkt_rd;
    bidx_t [BUCKET_RAMS-1:0] bkt_addr;
    key_t key;
    // one bitmap read per side, indexed by side
    logic [1:0] bmp_rd;
    bmp_addr_t [1:0] bmp_addr;
    logic pf_load;
    logic fill;
    logic found;
    logic [1:0] found_slot;
    pos_t found_rel;
    word_t found_word;
    scan_t scan;
  } plan_t;

  // writes of one step
  typedef struct packed {
    logic hdr_wr;
    hdr_t hdr_data;
    logic ord_wr;
    oidx_t ord_addr;
    ord_rec_t ord_data;
    logic next_wr;
    oidx_t next_addr;
    oidx_t next_data;
    logic prev_wr;
    oidx_t prev_addr;
    oidx_t prev_data;
    logic lvl_wr;
    lidx_t lvl_addr;
    lvl_rec_t lvl_data;
    logic way_wr;
    way_sel_t way_sel;
    bidx_t way_addr;
    way_t way_data;
    logic bmp_wr;
    bmp_addr_t bmp_addr;
    word_t bmp_data;
  } writes_t;

  // a step of the auction walk, passed on by the execute stage
  typedef struct packed {
    writes_t writes;
    hdr_t hdr;
    logic [1:0] rpt_valid;
    report_t [1:0] rpt;
    logic md_valid;
    md_event_t md;
    logic [1:0] unlink_valid;
    oidx_t [1:0] unlink_index;
    logic fill;
    logic back;
  } auction_step_t;

  function automatic logic [31:0] level_hash(key_t key, logic [31:0] mul);
    logic [31:0] product;
    product = 32'(key) * mul;
    return product;
  endfunction

  // bits after bit_index in walk order: above it walking up, below it walking down
  function automatic word_t beyond_mask(logic [WORD_BITS-1:0] bit_index, logic up);
    word_t below;
    word_t at;
    at = word_t'(1) << bit_index;
    below = at - word_t'(1);
    return up ? ~(below | at) : below;
  endfunction

  // first set bit in walk order
  function automatic logic [WORD_BITS-1:0] first_bit(word_t bits, logic up);
    logic [WORD_BITS-1:0] index;
    index = '0;
    if (up) begin
      for (int i = WORD_TICKS - 1; i >= 0; i--) begin
        if (bits[i]) begin
          index = WORD_BITS'(i);
        end
      end
    end else begin
      for (int i = 0; i < WORD_TICKS; i++) begin
        if (bits[i]) begin
          index = WORD_BITS'(i);
        end
      end
    end
    return index;
  endfunction

  // each function below reads a few fields of the structs it is given
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic report_t make_report(core_msg_t msg, rpt_type_e rpt_type, reason_e reason,
                                          side_e side, logic aggressor, logic kept, logic done,
                                          part_t participant, clord_t clord_id, handle_t handle,
                                          price_t price, qty_t qty, qty_t leaves);
    report_t rpt;
    rpt = '0;
    rpt.route_by_port = 1'b0;
    rpt.port = msg.port;
    rpt.rpt_type = rpt_type;
    rpt.reason = reason;
    rpt.side = side;
    rpt.late = msg.late;
    rpt.aggressor = aggressor;
    rpt.priority_kept = kept;
    rpt.done = done;
    rpt.participant = participant;
    rpt.instrument = msg.instrument;
    rpt.seq = msg.seq;
    rpt.clord_id = clord_id;
    rpt.handle = handle;
    rpt.price = price;
    rpt.qty = qty;
    rpt.leaves = leaves;
    return rpt;
  endfunction

  function automatic md_event_t make_md(core_msg_t msg, md_type_e md_type, side_e side,
                                        price_t price, qty_t word_a, qty_t word_b, qty_t word_c,
                                        qty_t word_d);
    md_event_t md;
    md.md_type = md_type;
    md.side = side;
    md.instrument = msg.instrument;
    md.seq = msg.seq;
    md.price = price;
    md.qty_a = word_a;
    md.qty_b = word_b;
    md.qty_c = word_c;
    md.qty_d = word_d;
    md.qty_e = '0;
    md.qty_f = '0;
    return md;
  endfunction

  // Level records. A level change or snapshot level whose quantity has passed 32 bits takes its
  // wide form, which carries bits [63:32] in word_c of a third beat. The short form stays two
  // beats, because a walk's level changes fill the market-data stream at one order every two
  // cycles.
  function automatic md_event_t make_level_md(core_msg_t msg, md_type_e md_type, side_e side,
                                              price_t price, level_qty_t qty, qty_t count);
    md_event_t md;
    logic wide;
    wide = qty[LEVEL_QTY_W-1:QTY_W] != '0;
    md = make_md(msg, md_type, side, price, qty[QTY_W-1:0], count,
                 qty_t'(qty[LEVEL_QTY_W-1:QTY_W]), '0);
    if (wide && md_type == MD_LEVEL_CHANGE) md.md_type = MD_LEVEL_CHANGE_WIDE;
    if (wide && md_type == MD_SNAPSHOT_LEVEL) md.md_type = MD_SNAPSHOT_LEVEL_WIDE;
    return md;
  endfunction

  // trade record, the level after the aggressor in words c, d and e
  function automatic md_event_t make_trade_md(core_msg_t msg, side_e side, price_t price,
                                              qty_t traded, qty_t orders, level_qty_t after,
                                              qty_t count_after);
    md_event_t md;
    md = make_md(msg, MD_TRADE, side, price, traded, orders, after[QTY_W-1:0], count_after);
    md.qty_e = qty_t'(after[LEVEL_QTY_W-1:QTY_W]);
    return md;
  endfunction

  // Level sums. The low word is added as a 32-bit quantity would be, and the high bits are
  // chosen among candidates formed from the level alone, so that a level update stays one
  // select behind the 32-bit add on the order read.
  localparam int LEVEL_HIGH_W = LEVEL_QTY_W - QTY_W;

  typedef logic [LEVEL_HIGH_W-1:0] level_high_t;
  // a signed change of a level in two's complement, magnitude below 2^33
  typedef logic [QTY_W+1:0] level_delta_t;

  // sum of two level quantities, also of a level and one quantity
  function automatic level_qty_t level_sum(level_qty_t first, level_qty_t second);
    logic [QTY_W:0] low;
    level_high_t high;
    low  = {1'b0, first[QTY_W-1:0]} + {1'b0, second[QTY_W-1:0]};
    high = first[LEVEL_QTY_W-1:QTY_W] + second[LEVEL_QTY_W-1:QTY_W];
    return {low[QTY_W] ? high + level_high_t'(1) : high, low[QTY_W-1:0]};
  endfunction

  function automatic level_qty_t level_plus(level_qty_t level, qty_t amount);
    return level_sum(level, level_qty_t'(amount));
  endfunction

  function automatic level_qty_t level_less(level_qty_t level, qty_t amount);
    logic [QTY_W:0] low;
    level_high_t high;
    low  = {1'b0, level[QTY_W-1:0]} - {1'b0, amount};
    high = level[LEVEL_QTY_W-1:QTY_W];
    return {low[QTY_W] ? high - level_high_t'(1) : high, low[QTY_W-1:0]};
  endfunction

  // the two bits above the low word carry -2 to +1 into the high bits
  function automatic level_qty_t level_offset(level_qty_t level, level_delta_t delta);
    level_delta_t low;
    level_high_t  high;
    level_high_t  high_next;
    low  = {2'b00, level[QTY_W-1:0]} + delta;
    high = level[LEVEL_QTY_W-1:QTY_W];
    case (low[QTY_W+1:QTY_W])
      2'b01:   high_next = high + level_high_t'(1);
      2'b10:   high_next = high - level_high_t'(2);
      2'b11:   high_next = high - level_high_t'(1);
      default: high_next = high;
    endcase
    return {high_next, low[QTY_W-1:0]};
  endfunction

  function automatic level_delta_t level_delta(qty_t plus, qty_t minus);
    return {2'b00, plus} - {2'b00, minus};
  endfunction


  // report on the order being entered
  function automatic report_t own_report(ctx_t from, rpt_type_e rpt_type, reason_e reason,
                                         logic done, qty_t qty, qty_t leaves);
    return make_report(
        from.msg,
        rpt_type,
        reason,
        from.side,
        1'b0,
        1'b0,
        done,
        from.msg.participant,
        from.clord_id,
        from.handle,
        from.price,
        qty,
        leaves
    );
  endfunction

  // report on a resting order
  function automatic report_t rest_report(ord_rec_t record, core_msg_t msg, rpt_type_e rpt_type,
                                          reason_e reason, logic aggressor, logic done,
                                          price_t price, qty_t qty, qty_t leaves);
    return make_report(
        msg,
        rpt_type,
        reason,
        record.side,
        aggressor,
        1'b0,
        done,
        record.participant,
        record.clord_id,
        record.handle,
        price,
        qty,
        leaves
    );
  endfunction

  // shown quantity of an order coming to rest: min(D, remaining), or all of it for a plain order
  function automatic qty_t shown_at_rest(qty_t display, qty_t remaining);
    return (display != '0 && display < remaining) ? display : remaining;
  endfunction

  // a walker cancel reports nothing and returns gone when its order has ended
  function automatic logic walker_cancel(core_msg_t msg);
    return msg.kind == KIND_GATEWAY && msg.msg_type == MSG_CANCEL && msg.scope == WALK_SCOPE;
  endfunction

  function automatic ctx_t start_walk(ctx_t from, logic dry);
    ctx_t to;
    to = from;
    to.step = STEP_WALK;
    to.dry = dry;
    to.dry_sum = '0;
    to.dry_whole = '0;
    to.hidden = 1'b0;
    to.walk_queue = '0;
    to.traded = '0;
    to.orders = '0;
    to.changed = 1'b0;
    to.scan = '0;
    to.scan.limit_set = !from.market;
    to.scan.limit_rel = from.rel;
    return to;
  endfunction

  function automatic ctx_late_t late_fields(ctx_t from);
    ctx_late_t late;
    late.acked = from.acked;
    late.evidx = from.evidx;
    late.dry_sum = from.dry_sum;
    late.dry_whole = from.dry_whole;
    late.last = from.last;
    late.hidden = from.hidden;
    late.traded = from.traded;
    late.orders = from.orders;
    late.changed = from.changed;
    late.remaining = from.remaining;
    for (int k = 0; k < SLOTS; k++) begin
      late.walk_queue[k].rel  = from.walk_queue[k].rel;
      late.walk_queue[k].word = from.walk_queue[k].word;
      late.walk_queue[k].rec  = from.walk_queue[k].rec;
    end
    return late;
  endfunction

  // the pro-rata issue reads the remaining quantity and the queued level records, so the
  // pro-rata build keeps them in the execute stage (queue = 0)
  function automatic ctx_t with_late(ctx_t to, ctx_late_t late, logic queue);
    ctx_t merged;
    merged = to;
    merged.acked = late.acked;
    merged.evidx = late.evidx;
    merged.dry_sum = late.dry_sum;
    merged.dry_whole = late.dry_whole;
    merged.last = late.last;
    merged.hidden = late.hidden;
    merged.traded = late.traded;
    merged.orders = late.orders;
    merged.changed = late.changed;
    if (queue) begin
      merged.remaining = late.remaining;
      for (int k = 0; k < SLOTS; k++) begin
        merged.walk_queue[k].rel  = late.walk_queue[k].rel;
        merged.walk_queue[k].word = late.walk_queue[k].word;
        merged.walk_queue[k].rec  = late.walk_queue[k].rec;
      end
    end
    return merged;
  endfunction

  // way wrapper of a level index, numbered bucket RAM x WAYS + way
  function automatic way_sel_t way_select(lidx_t idx, int unsigned level_bits);
    lidx_t ram;
    lidx_t way_mask;
    ram = idx >> (level_bits - BUCKET_RAM_W);
    way_mask = (lidx_t'(1) << WAY_W) - lidx_t'(1);
    return way_sel_t'((ram << WAY_W) | (idx & way_mask));
  endfunction

  function automatic bidx_t way_bucket(lidx_t idx, int unsigned level_bits);
    lidx_t bucket_mask;
    bucket_mask = (lidx_t'(1) << (level_bits - BUCKET_RAM_W)) - lidx_t'(1);
    return bidx_t'((idx & bucket_mask) >> WAY_W);
  endfunction

  // ladder helpers: a unit passes the widths of its build
  function automatic bmp_addr_t book_bitmap_addr(logic book, instr_t instrument, side_e side,
                                                 widx_t circular, int unsigned instr_bits,
                                                 int unsigned word_index_bits);
    bmp_addr_t instrument_mask;
    instrument_mask = (bmp_addr_t'(1) << instr_bits) - bmp_addr_t'(1);
    return (bmp_addr_t'(book) << BMP_BOOK)
        | ((bmp_addr_t'(instrument) & instrument_mask) << (word_index_bits + 1))
        | (bmp_addr_t'(side) << word_index_bits) | bmp_addr_t'(circular);
  endfunction

  // an address in the order book's ladders
  function automatic bmp_addr_t bitmap_addr(instr_t instrument, side_e side, widx_t circular,
                                            int unsigned instr_bits, int unsigned word_index_bits);
    return book_bitmap_addr(1'b0, instrument, side, circular, instr_bits, word_index_bits);
  endfunction

  // the masks wrap to all ones at the widest ladder
  function automatic widx_t circular_word(widx_t relative, pos_t base_index,
                                          int unsigned word_index_bits);
    widx_t word_mask;
    word_mask = (widx_t'(1) << word_index_bits) - widx_t'(1);
    return (relative + widx_t'(base_index >> WORD_BITS)) & word_mask;
  endfunction

  function automatic pos_t circular_pos(pos_t relative, pos_t base_index, int unsigned ladder_bits);
    pos_t ladder_mask;
    ladder_mask = (pos_t'(1) << ladder_bits) - pos_t'(1);
    return (relative + base_index) & ladder_mask;
  endfunction

  function automatic pos_t relative_pos(pos_t cidx, pos_t base_index, int unsigned ladder_bits);
    pos_t ladder_mask;
    ladder_mask = (pos_t'(1) << ladder_bits) - pos_t'(1);
    return (cidx - base_index) & ladder_mask;
  endfunction

  // a summary turned so that bit i is the word i words past the base, by one rotation in
  // word_index_bits stages rather than a multiplexer per word. The bits above the build's
  // words are zero, and the masks wrap to all ones at the widest ladder.
  function automatic summary_t relative_summary(summary_t summary, pos_t base_index,
                                                int unsigned word_index_bits);
    summary_t word_mask;
    widx_t base_mask;
    widx_t base_word;
    logic [2*MAX_WORDS-1:0] doubled;
    word_mask = (summary_t'(1) << (1 << word_index_bits)) - summary_t'(1);
    base_mask = (widx_t'(1) << word_index_bits) - widx_t'(1);
    base_word = widx_t'(base_index >> WORD_BITS) & base_mask;
    doubled   = {summary_t'(0), summary & word_mask};
    doubled   = doubled | (doubled << (1 << word_index_bits));
    return summary_t'(doubled >> base_word) & word_mask;
  endfunction

  // stop ladders
  function automatic logic is_stop(ord_type_e ord_type);
    return ord_type == ORD_STOP || ord_type == ORD_STOP_LIMIT;
  endfunction

  // a buy trigger at or below the last price, or a sell trigger at or above it, as offsets
  function automatic logic stop_reached(hdr_t hdr, side_e side, pos_t trigger, pos_t last,
                                        int unsigned ladder_bits);
    pos_t trigger_rel;
    pos_t last_rel;
    trigger_rel = relative_pos(trigger, hdr.base_index, ladder_bits);
    last_rel = relative_pos(last, hdr.base_index, ladder_bits);
    return (side == SIDE_BUY) ? (trigger_rel <= last_rel) : (trigger_rel >= last_rel);
  endfunction

  // sides whose best trigger the last price has reached, indexed by side
  function automatic logic [1:0] triggered_sides(hdr_t hdr, pos_t last, int unsigned ladder_bits);
    logic [1:0] sides;
    for (int s = 0; s < 2; s++) begin
      sides[s] = hdr.best_valid[s] && stop_reached(hdr, side_e'(s), hdr.best_trigger[s], last,
                                                   ladder_bits);
    end
    return sides;
  endfunction

  // a new stop level becomes the best trigger of its side when it is lower (buy) or higher (sell)
  function automatic hdr_t stop_level_added(hdr_t hdr, side_e side, pos_t cidx,
                                            int unsigned ladder_bits);
    hdr_t to;
    pos_t rel;
    pos_t best_rel;
    to = hdr;
    rel = relative_pos(cidx, hdr.base_index, ladder_bits);
    best_rel = relative_pos(hdr.best_trigger[side], hdr.base_index, ladder_bits);
    if (!hdr.best_valid[side] || ((side == SIDE_BUY) ? (rel < best_rel) : (rel > best_rel))) begin
      to.best_valid[side]   = 1'b1;
      to.best_trigger[side] = cidx;
    end
    return to;
  endfunction

  // header after a stop level has left its word, whose remaining bits are given. When it was
  // the best trigger, the next one is in the same word or, found by a seek step, in another.
  typedef struct packed {
    hdr_t hdr;
    logic seek;
  } stop_left_t;

  function automatic stop_left_t stop_level_left(hdr_t hdr, side_e side, pos_t cidx, word_t bits,
                                                 int unsigned ladder_bits);
    stop_left_t left;
    widx_t word;
    pos_t ladder_mask;
    ladder_mask = (pos_t'(1) << ladder_bits) - pos_t'(1);
    word = widx_t'((cidx & ladder_mask) >> WORD_BITS);
    left.hdr = hdr;
    left.seek = 1'b0;
    if (bits == '0) begin
      left.hdr.stop_summary[side][word] = 1'b0;
    end
    if (hdr.best_valid[side] && hdr.best_trigger[side] == cidx) begin
      if (bits != '0) begin
        left.hdr.best_trigger[side] = (cidx & ~pos_t'(WORD_TICKS - 1))
            | pos_t'(first_bit(bits, side == SIDE_BUY));
      end else begin
        left.hdr.best_valid[side] = 1'b0;
        left.seek = left.hdr.stop_summary[side] != '0;
      end
    end
    return left;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
