module lme_pchain
  import lme_pkg::*;
#(
    parameter  int NUM_ORDERS       = 1024,
    parameter  int NUM_PARTICIPANTS = 16,
    parameter  int NUM_INSTRUMENTS  = 4096,
    localparam int ORDER_W          = $clog2(NUM_ORDERS),
    localparam int UNLINK_PORTS     = 2
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_core_en,
    input  logic                                      i_link_valid,
    input  part_t                                     i_link_part,
    input  logic      [     ORDER_W-1:0]              i_link_index,
    input  seq_t                                      i_link_seq,
    input  instr_t                                    i_link_instr,
    input  logic                                      i_drop_valid,
    input  logic      [     ORDER_W-1:0]              i_drop_index,
    input  logic      [UNLINK_PORTS-1:0]              i_unlink_valid,
    input  logic      [UNLINK_PORTS-1:0][ORDER_W-1:0] i_unlink_index,
    output logic                                      o_free_valid,
    output logic      [     ORDER_W-1:0]              o_free_index,
    output logic                                      o_room,
    input  logic                                      i_walk_valid,
    output logic                                      o_walk_ready,
    input  core_msg_t                                 i_walk_msg,
    output logic                                      o_cancel_valid,
    input  logic                                      i_cancel_ready,
    output core_msg_t                                 o_cancel_msg,
    output logic                                      o_walk_end_valid,
    input  logic                                      i_walk_end_ready,
    output report_t                                   o_walk_end_rpt,
    output logic                                      o_init_done
);

  localparam int PART_IDX_W = $clog2(NUM_PARTICIPANTS);
  localparam int INSTR_IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int PART_BANK_DEPTH = NUM_PARTICIPANTS / 2;
  localparam int PART_BANK_W = (PART_BANK_DEPTH > 1) ? $clog2(PART_BANK_DEPTH) : 1;
  localparam int COUNT_W = ORDER_W + 1;
  localparam int LINK_DEPTH = 8;
  localparam int LINK_COUNT_W = $clog2(LINK_DEPTH + 1);
  localparam int UNLINK_DEPTH = 16;
  localparam int UNLINK_PTR_W = $clog2(UNLINK_DEPTH);
  localparam int UNLINK_COUNT_W = $clog2(UNLINK_DEPTH + 1);
  // the core stops one cycle after the room falls, so the room covers two cycles of the most
  // input a cycle: one link or drop, and an unlink on each port
  localparam int ROOM_CYCLES = 2;
  localparam int LINK_ROOM = ROOM_CYCLES;
  localparam int UNLINK_ROOM = ROOM_CYCLES * UNLINK_PORTS;
  // a held write buffer still takes the writes of the two operations in flight
  localparam int WB_DEPTH = 8;
  localparam int HOLD_MARGIN = 4;

  typedef enum logic [1:0] {
    OP_LINK   = 2'd0,
    OP_DROP   = 2'd1,
    OP_UNLINK = 2'd2,
    OP_WALK   = 2'd3
  } op_e;

  // order RAMs, each with the hold of its write buffer
  typedef enum int {
    RAM_PART = 0,
    RAM_PREV = 1,
    RAM_NEXT = 2,
    RAM_NEXT_COPY = 3,
    RAM_SEQ = 4,
    RAM_INSTR = 5
  } order_ram_e;

  localparam int ORDER_RAMS = RAM_INSTR + 1;

  typedef struct packed {
    logic                   drop;
    logic [PART_IDX_W-1:0]  part;
    logic [ORDER_W-1:0]     index;
    seq_t                   seq;
    logic [INSTR_IDX_W-1:0] instr;
  } link_entry_t;

  typedef struct packed {
    logic [ORDER_W-1:0] head;
    logic [ORDER_W-1:0] tail;
    logic [COUNT_W-1:0] count;
  } part_rec_t;

  localparam int LINK_ENTRY_W = $bits(link_entry_t);
  localparam int PART_REC_W = $bits(part_rec_t);

  logic advance;

  // init sweep
  logic init_done_r;
  logic [PART_BANK_W-1:0] sweep_r;
  logic sweep_write;

  // link and drop queue
  link_entry_t link_in;
  link_entry_t link_head;
  logic link_push;
  logic link_pop;
  logic link_valid;
  logic link_ready;
  logic [LINK_COUNT_W-1:0] link_count;
  // the queue's room is taken from its count
  /* verilator lint_off UNUSEDSIGNAL */
  logic link_empty;
  logic link_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // unlink queue, two writes a cycle
  logic [ORDER_W-1:0] unlink_ring_r[UNLINK_DEPTH];
  logic [UNLINK_PTR_W-1:0] unlink_write_r;
  logic [UNLINK_PTR_W-1:0] unlink_read_r;
  logic [UNLINK_COUNT_W-1:0] unlink_count_r;
  logic [UNLINK_COUNT_W-1:0] unlink_count_nxt;
  logic [1:0] unlink_push;
  logic unlink_pop;
  logic [ORDER_W-1:0] unlink_head;

  // issue
  logic ram_hold;
  logic issue_ok;
  logic issue_link;
  logic issue_unlink;
  logic issue_walk;

  // lookup stage: order links read
  logic lookup_valid_r;
  op_e lookup_op_r;
  logic [ORDER_W-1:0] lookup_index_r;
  logic [PART_IDX_W-1:0] lookup_part_r;
  seq_t lookup_seq_r;
  logic [INSTR_IDX_W-1:0] lookup_instr_r;
  logic [PART_IDX_W-1:0] lookup_part;
  logic [ORDER_W-1:0] lookup_prev;
  logic [ORDER_W-1:0] lookup_next;

  // update stage: participant record read, then every write
  logic update_valid_r;
  op_e update_op_r;
  logic [ORDER_W-1:0] update_index_r;
  logic [PART_IDX_W-1:0] update_part_r;
  seq_t update_seq_r;
  logic [INSTR_IDX_W-1:0] update_instr_r;
  logic [ORDER_W-1:0] update_prev_r;
  logic [ORDER_W-1:0] update_next_r;
  part_rec_t update_rec;
  part_rec_t update_rec_nxt;
  logic update_is_head;
  logic update_is_tail;
  logic update_middle;
  logic update_link;
  logic update_unlink;
  logic update_walk;

  // ram ports
  logic [ORDER_W-1:0] ord_rd_addr;
  logic ord_rd;
  logic [PART_IDX_W-1:0] ord_part_rdata;
  logic [ORDER_W-1:0] prev_rdata;
  logic [ORDER_W-1:0] next_rdata;
  logic [ORDER_W-1:0] next_copy_rdata;
  seq_t seq_rdata;
  logic [INSTR_IDX_W-1:0] instr_rdata;
  logic prev_wr;
  logic [ORDER_W-1:0] prev_wr_addr;
  logic [ORDER_W-1:0] prev_wr_data;
  logic next_wr;
  logic [ORDER_W-1:0] next_wr_addr;
  logic [ORDER_W-1:0] next_wr_data;
  logic [1:0] part_rd;
  logic [PART_BANK_W-1:0] part_rd_addr;
  logic [1:0] part_wr;
  logic [PART_BANK_W-1:0] part_wr_addr;
  part_rec_t part_wr_data;
  logic [PART_REC_W-1:0] part_rdata[2];
  logic [ORDER_RAMS-1:0] order_hold;
  logic [1:0] part_hold;

  // walker
  logic walk_start;
  logic [PART_IDX_W-1:0] walk_part;
  logic walk_rd;
  logic [ORDER_W-1:0] walk_rd_index;
  logic walk_init_done;

  // the unit also advances in a stopped cycle while its own room is low, because the queues drain
  // only here. The number of such steps depends only on the unit's state, so it is the same on
  // replay, and the core cannot restart before the room is back.
  assign advance = i_core_en || !o_room;

  // init sweep over both participant banks at once
  assign sweep_write = advance && !init_done_r;

  lme_sweep #(
      .LENGTH (PART_BANK_DEPTH),
      .INDEX_W(PART_BANK_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (advance),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  // link and drop queue
  assign link_push = i_core_en && (i_link_valid || i_drop_valid);
  assign link_in.drop = i_drop_valid;
  assign link_in.part = i_link_part[PART_IDX_W-1:0];
  assign link_in.index = i_drop_valid ? i_drop_index : i_link_index;
  assign link_in.seq = i_link_seq;
  assign link_in.instr = i_link_instr[INSTR_IDX_W-1:0];

  lme_fifo #(
      .WIDTH(LINK_ENTRY_W),
      .DEPTH(LINK_DEPTH)
  ) u_link_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(link_push),
      .o_ready(link_ready),
      .i_data (link_in),
      .o_valid(link_valid),
      .i_ready(link_pop),
      .o_data (link_head),
      .o_count(link_count),
      .o_empty(link_empty),
      .o_full (link_full)
  );

  // unlink queue
  assign unlink_push[0] = i_core_en && i_unlink_valid[0];
  assign unlink_push[1] = i_core_en && i_unlink_valid[1];
  assign unlink_head = unlink_ring_r[unlink_read_r];
  assign unlink_count_nxt = unlink_count_r + UNLINK_COUNT_W'(unlink_push[0])
      + UNLINK_COUNT_W'(unlink_push[1]) - UNLINK_COUNT_W'(unlink_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unlink_write_r <= '0;
      unlink_read_r  <= '0;
      unlink_count_r <= '0;
    end else if (advance) begin
      unlink_write_r <= unlink_write_r + UNLINK_PTR_W'(unlink_push[0]) + UNLINK_PTR_W'(unlink_push[1]);
      unlink_read_r <= unlink_read_r + UNLINK_PTR_W'(unlink_pop);
      unlink_count_r <= unlink_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unlink_push[0]) begin
      unlink_ring_r[unlink_write_r] <= i_unlink_index[0];
    end
    if (unlink_push[1]) begin
      unlink_ring_r[unlink_write_r+UNLINK_PTR_W'(unlink_push[0])] <= i_unlink_index[1];
    end
  end

  // room counted before this cycle's input
  assign o_room = (32'(link_count) <= LINK_DEPTH - LINK_ROOM) && (32'(unlink_count_r) <= UNLINK_DEPTH - UNLINK_ROOM);

  // issue. Links and drops go ahead of unlinks, so an order is always linked before it is
  // unlinked. A walk start waits for the link queue to empty, so every order taken before the
  // request is in the chain when the walk reads the head.
  assign ram_hold = (|order_hold) || (|part_hold);
  assign issue_ok = advance && init_done_r && !ram_hold;
  assign issue_link = issue_ok && link_valid;
  assign issue_walk = issue_ok && !link_valid && walk_start;
  assign issue_unlink = issue_ok && !link_valid && !walk_start && (unlink_count_r != '0);
  assign link_pop = issue_link;
  assign unlink_pop = issue_unlink;
  assign ord_rd = issue_unlink;
  assign ord_rd_addr = unlink_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
      update_valid_r <= 1'b0;
    end else if (advance) begin
      lookup_valid_r <= issue_link || issue_unlink || issue_walk;
      update_valid_r <= lookup_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      if (issue_link || issue_unlink || issue_walk) begin
        if (issue_walk) begin
          lookup_op_r <= OP_WALK;
        end else begin
          lookup_op_r <= issue_unlink ? OP_UNLINK : (link_head.drop ? OP_DROP : OP_LINK);
        end
        lookup_index_r <= issue_unlink ? unlink_head : link_head.index;
        lookup_part_r  <= issue_walk ? walk_part : link_head.part;
        lookup_seq_r   <= link_head.seq;
        lookup_instr_r <= link_head.instr;
      end
      if (lookup_valid_r) begin
        update_op_r <= lookup_op_r;
        update_index_r <= lookup_index_r;
        update_part_r <= lookup_part;
        update_seq_r <= lookup_seq_r;
        update_instr_r <= lookup_instr_r;
        update_prev_r <= lookup_prev;
        update_next_r <= lookup_next;
      end
    end
  end

  // lookup stage: the ram data misses only the writes of the operation now in the update stage
  always_comb begin
    lookup_part = lookup_part_r;
    lookup_prev = prev_rdata;
    lookup_next = next_rdata;
    if (lookup_op_r == OP_UNLINK) begin
      lookup_part = ord_part_rdata;
      if (update_valid_r && update_link && (update_index_r == lookup_index_r)) begin
        lookup_part = update_part_r;
      end
    end
    if (prev_wr && (prev_wr_addr == lookup_index_r)) begin
      lookup_prev = prev_wr_data;
    end
    if (next_wr && (next_wr_addr == lookup_index_r)) begin
      lookup_next = next_wr_data;
    end
  end

  assign part_rd[0] = advance && lookup_valid_r && (lookup_op_r != OP_DROP) && !lookup_part[0];
  assign part_rd[1] = advance && lookup_valid_r && (lookup_op_r != OP_DROP) && lookup_part[0];
  assign part_rd_addr = PART_BANK_W'(lookup_part >> 1);

  // update stage
  assign update_link = update_op_r == OP_LINK;
  assign update_unlink = update_op_r == OP_UNLINK;
  assign update_walk = update_op_r == OP_WALK;
  assign update_rec = part_rec_t'(part_rdata[update_part_r[0]]);
  assign update_is_head = update_rec.head == update_index_r;
  assign update_is_tail = update_rec.tail == update_index_r;
  assign update_middle = !update_is_head && !update_is_tail;

  always_comb begin
    update_rec_nxt = update_rec;
    if (update_link) begin
      update_rec_nxt.head  = (update_rec.count == '0) ? update_index_r : update_rec.head;
      update_rec_nxt.tail  = update_index_r;
      update_rec_nxt.count = update_rec.count + 1'b1;
    end else begin
      update_rec_nxt.head  = update_is_head ? update_next_r : update_rec.head;
      update_rec_nxt.tail  = update_is_tail ? update_prev_r : update_rec.tail;
      update_rec_nxt.count = update_rec.count - 1'b1;
    end
  end

  // writes
  always_comb begin
    prev_wr = 1'b0;
    prev_wr_addr = update_next_r;
    prev_wr_data = update_prev_r;
    next_wr = 1'b0;
    next_wr_addr = update_prev_r;
    next_wr_data = update_next_r;
    if (update_valid_r && update_link) begin
      prev_wr = 1'b1;
      prev_wr_addr = update_index_r;
      prev_wr_data = update_rec.tail;
      next_wr = update_rec.count != '0;
      next_wr_addr = update_rec.tail;
      next_wr_data = update_index_r;
    end else if (update_valid_r && update_unlink && update_middle) begin
      prev_wr = 1'b1;
      next_wr = 1'b1;
    end
  end

  always_comb begin
    part_wr = '0;
    part_wr_addr = PART_BANK_W'(update_part_r >> 1);
    part_wr_data = update_rec_nxt;
    if (sweep_write) begin
      part_wr = 2'b11;
      part_wr_addr = sweep_r;
      part_wr_data = '0;
    end else if (update_valid_r && (update_link || update_unlink)) begin
      part_wr[update_part_r[0]] = 1'b1;
    end
  end

  assign o_free_valid = advance && update_valid_r && (update_op_r inside {OP_DROP, OP_UNLINK});
  assign o_free_index = update_index_r;
  assign o_init_done  = init_done_r && walk_init_done;

  // order rams
  lme_ram_pdp #(
      .WIDTH      (PART_IDX_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_order_part (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(ord_rd),
      .i_rd_addr (ord_rd_addr),
      .o_rd_data (ord_part_rdata),
      .i_wr_valid(update_valid_r && update_link),
      .i_wr_addr (update_index_r),
      .i_wr_data (update_part_r),
      .o_hold    (order_hold[RAM_PART])
  );

  lme_ram_pdp #(
      .WIDTH      (ORDER_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_prev (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(ord_rd),
      .i_rd_addr (ord_rd_addr),
      .o_rd_data (prev_rdata),
      .i_wr_valid(prev_wr),
      .i_wr_addr (prev_wr_addr),
      .i_wr_data (prev_wr_data),
      .o_hold    (order_hold[RAM_PREV])
  );

  lme_ram_pdp #(
      .WIDTH      (ORDER_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_next (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(ord_rd),
      .i_rd_addr (ord_rd_addr),
      .o_rd_data (next_rdata),
      .i_wr_valid(next_wr),
      .i_wr_addr (next_wr_addr),
      .i_wr_data (next_wr_data),
      .o_hold    (order_hold[RAM_NEXT])
  );

  // second copy of the next links and the order sequence numbers, read by the mass-cancel walker
  lme_ram_pdp #(
      .WIDTH      (ORDER_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_next_copy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(walk_rd),
      .i_rd_addr (walk_rd_index),
      .o_rd_data (next_copy_rdata),
      .i_wr_valid(next_wr),
      .i_wr_addr (next_wr_addr),
      .i_wr_data (next_wr_data),
      .o_hold    (order_hold[RAM_NEXT_COPY])
  );

  lme_ram_pdp #(
      .WIDTH      (SEQ_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_seq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(walk_rd),
      .i_rd_addr (walk_rd_index),
      .o_rd_data (seq_rdata),
      .i_wr_valid(update_valid_r && update_link),
      .i_wr_addr (update_index_r),
      .i_wr_data (update_seq_r),
      .o_hold    (order_hold[RAM_SEQ])
  );

  lme_ram_pdp #(
      .WIDTH      (INSTR_IDX_W),
      .DEPTH      (NUM_ORDERS),
      .WB_DEPTH   (WB_DEPTH),
      .HOLD_MARGIN(HOLD_MARGIN)
  ) u_instr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_rd_valid(walk_rd),
      .i_rd_addr (walk_rd_index),
      .o_rd_data (instr_rdata),
      .i_wr_valid(update_valid_r && update_link),
      .i_wr_addr (update_index_r),
      .i_wr_data (update_instr_r),
      .o_hold    (order_hold[RAM_INSTR])
  );

  // mass-cancel walker
  lme_mcancel #(
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_PARTICIPANTS(NUM_PARTICIPANTS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS)
  ) u_walker (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_core_en       (i_core_en),
      .i_advance       (advance),
      .i_req_valid     (i_walk_valid),
      .o_req_ready     (o_walk_ready),
      .i_req_msg       (i_walk_msg),
      .o_start_valid   (walk_start),
      .o_start_part    (walk_part),
      .i_start_issue   (issue_walk),
      .i_chain_walk    (advance && update_valid_r && update_walk),
      .i_chain_head    (update_rec.head),
      .i_chain_tail    (update_rec.tail),
      .i_chain_empty   (update_rec.count == '0),
      .i_chain_change  (advance && update_valid_r && (update_link || update_unlink)),
      .i_chain_part    (update_part_r),
      .i_chain_new_tail(update_rec_nxt.tail),
      .i_chain_unlink  (advance && update_valid_r && update_unlink),
      .i_chain_index   (update_index_r),
      .i_chain_next    (update_next_r),
      .i_chain_is_tail (update_is_tail),
      .o_rd_valid      (walk_rd),
      .o_rd_index      (walk_rd_index),
      .i_rd_next       (next_copy_rdata),
      .i_rd_seq        (seq_rdata),
      .i_rd_instr      (instr_rdata),
      .o_cancel_valid  (o_cancel_valid),
      .i_cancel_ready  (i_cancel_ready),
      .o_cancel_msg    (o_cancel_msg),
      .o_end_valid     (o_walk_end_valid),
      .i_end_ready     (i_walk_end_ready),
      .o_end_rpt       (o_walk_end_rpt),
      .o_init_done     (walk_init_done)
  );

  // participant records, two banks by the low participant bit so the sweep clears two a cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_part_bank
    lme_ram_pdp #(
        .WIDTH      (PART_REC_W),
        .DEPTH      (PART_BANK_DEPTH),
        .WB_DEPTH   (WB_DEPTH),
        .HOLD_MARGIN(HOLD_MARGIN)
    ) u_part (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (advance),
        .i_rd_valid(part_rd[bank]),
        .i_rd_addr (part_rd_addr),
        .o_rd_data (part_rdata[bank]),
        .i_wr_valid(part_wr[bank]),
        .i_wr_addr (part_wr_addr),
        .i_wr_data (part_wr_data),
        .o_hold    (part_hold[bank])
    );
  end

  // assertions
  a_one_link_or_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en |-> !(i_link_valid && i_drop_valid));

  a_link_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_push |-> link_ready);

  a_unlink_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(unlink_count_nxt) <= UNLINK_DEPTH);

  a_no_input_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_core_en |-> !link_push && (unlink_push == '0));

  a_link_participant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_link_valid |-> 32'(i_link_part) < NUM_PARTICIPANTS);

  a_link_instrument_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_link_valid |-> 32'(i_link_instr) < NUM_INSTRUMENTS);

  a_no_traffic_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !init_done_r |-> !link_valid && (unlink_count_r == '0) && !lookup_valid_r && !update_valid_r);

  a_unlink_from_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && update_unlink |-> update_rec.count != '0);

  a_single_order_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && update_unlink |-> (update_is_head && update_is_tail) == (update_rec.count == COUNT_W'(1)));

  a_chain_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && (update_link || update_unlink) && (update_rec.count == COUNT_W'(1))
      |-> update_rec.head == update_rec.tail);

  a_links_not_self :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && update_unlink && update_middle
      |-> (update_prev_r != update_index_r) && (update_next_r != update_index_r) && (update_prev_r != update_next_r));

  a_chain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && update_link |-> 32'(update_rec.count) < NUM_ORDERS);

  a_link_not_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && update_valid_r && update_link && (update_rec.count != '0)
      |-> (update_rec.head != update_index_r) && (update_rec.tail != update_index_r));

`ifndef SYNTHESIS
  // every order is linked once, unlinked once and freed once
  logic linked_r[NUM_ORDERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_ORDERS; i++) begin
        linked_r[i] <= 1'b0;
      end
    end else if (advance && update_valid_r) begin
      case (update_op_r)
        OP_LINK: begin
          a_link_once : assert (!linked_r[update_index_r]);
          linked_r[update_index_r] <= 1'b1;
        end
        OP_UNLINK: begin
          a_unlink_linked : assert (linked_r[update_index_r]);
          linked_r[update_index_r] <= 1'b0;
        end
        OP_DROP: begin
          a_drop_unlinked : assert (!linked_r[update_index_r]);
        end
        default: begin
        end
      endcase
    end
  end
`endif

endmodule
