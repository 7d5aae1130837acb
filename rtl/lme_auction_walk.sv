module lme_auction_walk
  import lme_pkg::*;
  import lme_match_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    parameter  int NUM_LEVELS      = 16384,
    parameter  int LADDER_TICKS    = 2048,
    parameter  int NUM_CONTEXTS    = 8,
    localparam int CTX_W           = NUM_CONTEXTS > 1 ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_en,
    input  logic                      i_start,
    input  logic          [CTX_W-1:0] i_start_ctx,
    input  core_msg_t                 i_start_msg,
    input  hdr_t                      i_start_hdr,
    input  logic                      i_issued,
    input  logic                      i_exec,
    // the header and previous link are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  book_rd_t                  i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_busy,
    output logic                      o_req,
    output logic          [CTX_W-1:0] o_ctx,
    output plan_t                     o_plan,
    output auction_step_t             o_step
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam int WORD_W = $clog2(LADDER_TICKS / WORD_TICKS);
  localparam int BUCKET_W = $clog2(NUM_LEVELS / (BUCKET_RAMS * WAYS));
  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;

  typedef logic [LADDER_W-1:0] rel_t;

  // a step is prepared, hashed, requested, then executed
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_HASH,
    ST_REQ,
    ST_EXEC,
    ST_WAIT,
    ST_SEARCH
  } state_e;

  // book work of the walk
  typedef enum logic [2:0] {
    WORK_BEST,
    WORK_RECORD,
    WORK_FILL,
    WORK_STOP,
    WORK_END
  } work_e;

  state_e state_r;
  work_e work_r;
  logic read_best_r;

  // the context and its command
  logic [CTX_W-1:0] ctx_r;
  core_msg_t msg_r;
  logic [1:0] ask_bid_valid_r;
  rel_t best_ask_r;
  rel_t best_bid_r;

  // best bid and ask words at the start
  logic [1:0] start_valid;
  logic [1:0][WORD_W-1:0] start_word;

  // step bundle, held from the request to the end of the execute cycle, with the
  // instrument's header as the walk keeps it
  plan_t plan_r;
  auction_step_t step_r;

  // price search and its reader
  logic search_start_r;
  logic search_cross_r;
  logic search_done;
  auc_result_t search_result;
  auc_result_t result_r;
  logic search_busy;
  logic reader_start_r;
  logic reader_req;
  plan_t reader_plan;
  logic reader_busy;
  logic [1:0] item_valid;
  logic [1:0] item_ready;
  auc_level_t [1:0] item;

  // fill cursors
  logic fill_request;
  logic fill_stop;
  logic fill_end;
  plan_t fill_plan;
  auction_step_t fill_step;

  // read data of the last step
  /* verilator lint_off UNUSEDSIGNAL */
  book_rd_t rd_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // next step, decided in the prepare cycle
  work_e work_nxt;
  logic read_best_nxt;
  plan_t plan_nxt;
  auction_step_t step_nxt;
  logic request_nxt;

  // best bid at or above the best ask
  logic crossed;

  // lookup of the last step
  logic hit;
  lidx_t hit_index;

  assign o_busy = state_r != ST_IDLE;
  assign o_req = (state_r == ST_REQ) || (state_r == ST_SEARCH && reader_req);
  assign o_ctx = ctx_r;
  assign o_plan = (state_r == ST_SEARCH) ? reader_plan : plan_r;

  // the bundle holds from the prepare cycle to the execute cycle of its step, and the core takes
  // it only in that cycle
  assign o_step = step_r;

  assign crossed = {best_bid_r[LADDER_W-1:WORD_BITS], first_bit(
      rd_r.bmp[SIDE_BUY], 1'b0
  )} >= {best_ask_r[LADDER_W-1:WORD_BITS], first_bit(
      rd_r.bmp[SIDE_SELL], 1'b1
  )};

  // level found by the lookup of the last step
  always_comb begin
    hit = 1'b0;
    hit_index = '0;
    for (int r = 0; r < BUCKET_RAMS; r++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (rd_r.way[r][w].valid && rd_r.way[r][w].key == plan_r.key) begin
          hit = 1'b1;
          hit_index = lidx_t'({1'(r), plan_r.bkt_addr[r][BUCKET_W-1:0], 2'(w)});
        end
      end
    end
  end

  lme_auction u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_start     (search_start_r),
      .i_cross     (search_cross_r),
      .i_ref_pos   (msg_r.cidx),
      .i_ref_price (msg_r.call_price),
      .i_low_valid (item_valid[0]),
      .o_low_ready (item_ready[0]),
      .i_low       (item[0]),
      .i_high_valid(item_valid[1]),
      .o_high_ready(item_ready[1]),
      .i_high      (item[1]),
      .o_busy      (search_busy),
      .o_done      (search_done),
      .o_result    (search_result)
  );

  lme_auction_read #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_start     (reader_start_r),
      .i_instrument(msg_r.instrument),
      .i_hdr       (step_r.hdr),
      .i_best_ask  (best_ask_r),
      .i_best_bid  (best_bid_r),
      .i_stop      (search_done),
      .i_issued    (i_issued && state_r == ST_SEARCH),
      .i_exec      (i_exec && state_r == ST_SEARCH),
      .i_way_data  (i_rd.way),
      .i_lvl_data  (i_rd.lvl),
      .i_bmp_data  (i_rd.bmp),
      .o_req       (reader_req),
      .o_plan      (reader_plan),
      .o_busy      (reader_busy),
      .o_item_valid(item_valid),
      .i_item_ready(item_ready),
      .o_item      (item)
  );

  lme_auction_fill #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS     (NUM_LEVELS),
      .LADDER_TICKS   (LADDER_TICKS)
  ) u_fill (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_start_hdr (i_start_hdr),
      .o_best_valid(start_valid),
      .o_best_word (start_word),
      .i_start     (state_r == ST_IDLE && i_start),
      .i_record    (work_r == WORK_RECORD),
      .i_volume    (result_r.volume),
      .i_prepare   (state_r == ST_PREP),
      .i_fill      (work_r == WORK_FILL),
      .i_stop      (work_r == WORK_STOP),
      .i_take      (state_r == ST_WAIT),
      .i_msg       (msg_r),
      .i_hdr       (step_r.hdr),
      .i_pos       (result_r.pos[LADDER_W-1:0]),
      .i_price     (result_r.price),
      .i_bmp_data  (rd_r.bmp),
      .i_hit       (hit),
      .i_hit_index (hit_index),
      .i_lvl_data  (rd_r.lvl),
      .i_ord_data  (rd_r.ord),
      .i_next_data (rd_r.next),
      .o_request   (fill_request),
      .o_stop      (fill_stop),
      .o_end       (fill_end),
      .o_plan      (fill_plan),
      .o_step      (fill_step)
  );

  // prepare the next step from the state and the data of the last one
  always_comb begin
    work_nxt = work_r;
    read_best_nxt = 1'b0;
    plan_nxt = '0;
    step_nxt = '0;
    step_nxt.hdr = step_r.hdr;
    request_nxt = 1'b0;

    case (work_r)
      // the words of the best bid and ask
      WORK_BEST: begin
        if (!ask_bid_valid_r[0] || !ask_bid_valid_r[1]) begin
          work_nxt = WORK_RECORD;
        end else begin
          plan_nxt.bmp_rd = 2'b11;
          plan_nxt.bmp_addr[SIDE_BUY] = bitmap_addr(
            msg_r.instrument,
            SIDE_BUY,
            circular_word(
              widx_t'(best_bid_r[LADDER_W-1:WORD_BITS]), step_r.hdr.base_index, WORD_W
            ),
            INSTR_IDX_W,
            WORD_W
          );
          plan_nxt.bmp_addr[SIDE_SELL] = bitmap_addr(
            msg_r.instrument,
            SIDE_SELL,
            circular_word(
              widx_t'(best_ask_r[LADDER_W-1:WORD_BITS]), step_r.hdr.base_index, WORD_W
            ),
            INSTR_IDX_W,
            WORD_W
          );
          read_best_nxt = 1'b1;
          request_nxt = 1'b1;
        end
      end

      // the auction record
      WORK_RECORD: begin
        step_nxt.md_valid = 1'b1;
        step_nxt.md = make_md(
          msg_r,
          MD_AUCTION,
          SIDE_BUY,
          result_r.price,
          result_r.volume[31:0],
          result_r.imbalance[31:0],
          qty_t'(result_r.surplus),
          '0
        );
        step_nxt.md.qty_e = qty_t'(result_r.volume >> 32);
        step_nxt.md.qty_f = qty_t'(result_r.imbalance >> 32);
        // an uncross that trades sets the last price to the auction price
        if (result_r.volume != '0) begin
          step_nxt.hdr.last_price = result_r.price;
          step_nxt.hdr.last_cidx = circular_pos(result_r.pos, step_r.hdr.base_index, LADDER_W);
          step_nxt.writes.hdr_wr = 1'b1;
        end
        work_nxt = (result_r.volume == '0) ? WORK_END : WORK_FILL;
        request_nxt = 1'b1;
      end

      // fills and the stop, from the cursors
      WORK_FILL, WORK_STOP: begin
        if (fill_end) begin
          work_nxt = WORK_END;
        end else if (fill_stop) begin
          work_nxt = WORK_STOP;
        end
        plan_nxt = fill_plan;
        step_nxt = fill_step;
        request_nxt = fill_request;
      end

      // back to the context, which sends the phase record and any expiry
      default: begin
        step_nxt.back = 1'b1;
        request_nxt   = 1'b1;
      end
    endcase

    step_nxt.writes.hdr_data = step_nxt.hdr;
  end

  // data of the executed step
  always_ff @(posedge i_clk) begin
    if (i_en && i_exec) begin
      rd_r <= i_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      work_r <= WORK_BEST;
      read_best_r <= 1'b0;
      ctx_r <= '0;
      msg_r <= '0;
      ask_bid_valid_r <= '0;
      best_ask_r <= '0;
      best_bid_r <= '0;
      plan_r <= '0;
      step_r <= '0;
      search_start_r <= 1'b0;
      reader_start_r <= 1'b0;
      search_cross_r <= 1'b0;
      result_r <= '0;
    end else if (i_en) begin
      search_start_r <= 1'b0;
      reader_start_r <= 1'b0;
      if (search_done) begin
        result_r <= search_result;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_PREP;
            work_r <= WORK_BEST;
            ctx_r <= i_start_ctx;
            msg_r <= i_start_msg;
            step_r.hdr <= i_start_hdr;
            result_r <= '0;
            result_r.pos <= i_start_msg.cidx;
            result_r.price <= i_start_msg.call_price;
            ask_bid_valid_r <= {start_valid[SIDE_SELL], start_valid[SIDE_BUY]};
            best_ask_r <= {start_word[SIDE_SELL], WORD_BITS'(0)};
            best_bid_r <= {start_word[SIDE_BUY], WORD_BITS'(0)};
          end
        end

        ST_PREP: begin
          if (request_nxt) begin
            state_r <= ST_HASH;
          end
          work_r <= work_nxt;
          read_best_r <= read_best_nxt;
          plan_r <= plan_nxt;
          step_r <= step_nxt;
        end

        // bucket addresses, in a cycle of their own for the multiplies
        ST_HASH: begin
          plan_r.bkt_addr[0] <= bidx_t'(level_hash(plan_r.key, HASH_MUL_0) >> (32 - BUCKET_W));
          plan_r.bkt_addr[1] <= bidx_t'(level_hash(plan_r.key, HASH_MUL_1) >> (32 - BUCKET_W));
          state_r <= ST_REQ;
        end

        ST_REQ: begin
          if (i_issued) begin
            state_r <= ST_EXEC;
          end
        end

        ST_EXEC: begin
          state_r <= step_r.back ? ST_IDLE : ST_WAIT;
        end

        // the reader has the steps until the price is found and its last step is back
        ST_SEARCH: begin
          if (!search_busy && !search_start_r && !reader_busy && !reader_start_r) begin
            state_r <= ST_PREP;
            work_r  <= WORK_RECORD;
          end
        end

        // the data of the executed step is taken in
        default: begin
          state_r <= ST_PREP;
          if (read_best_r) begin
            best_bid_r[WORD_BITS-1:0] <= first_bit(rd_r.bmp[SIDE_BUY], 1'b0);
            best_ask_r[WORD_BITS-1:0] <= first_bit(rd_r.bmp[SIDE_SELL], 1'b1);
            search_start_r <= 1'b1;
            search_cross_r <= crossed;
            reader_start_r <= crossed;
            state_r <= ST_SEARCH;
          end
        end
      endcase
    end
  end

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_start |-> state_r == ST_IDLE);

  a_issue_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_issued |-> state_r == ST_REQ || state_r == ST_SEARCH);

  a_exec_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_exec |-> state_r == ST_EXEC || state_r == ST_SEARCH);

  a_fill_level_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_PREP && work_r == WORK_FILL && !request_nxt |-> work_nxt != WORK_FILL);

endmodule
