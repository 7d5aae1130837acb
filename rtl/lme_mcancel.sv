module lme_mcancel
  import lme_pkg::*;
#(
    parameter  int NUM_ORDERS       = 1024,
    parameter  int NUM_PARTICIPANTS = 16,
    parameter  int NUM_INSTRUMENTS  = 4096,
    parameter  int REQ_DEPTH        = 8,
    localparam int ORDER_W          = $clog2(NUM_ORDERS),
    localparam int PART_IDX_W       = $clog2(NUM_PARTICIPANTS),
    localparam int INSTR_IDX_W      = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_core_en,
    input  logic                        i_advance,
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    // a request keeps only the fields a walk and its report use
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_msg_t                   i_req_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_start_valid,
    output logic      [ PART_IDX_W-1:0] o_start_part,
    input  logic                        i_start_issue,
    // the chain unit's last stage: a returned walk operation, and every link and unlink
    input  logic                        i_chain_walk,
    input  logic      [    ORDER_W-1:0] i_chain_head,
    input  logic      [    ORDER_W-1:0] i_chain_tail,
    input  logic                        i_chain_empty,
    input  logic                        i_chain_change,
    input  logic      [ PART_IDX_W-1:0] i_chain_part,
    input  logic      [    ORDER_W-1:0] i_chain_new_tail,
    input  logic                        i_chain_unlink,
    input  logic      [    ORDER_W-1:0] i_chain_index,
    input  logic      [    ORDER_W-1:0] i_chain_next,
    input  logic                        i_chain_is_tail,
    output logic                        o_rd_valid,
    output logic      [    ORDER_W-1:0] o_rd_index,
    input  logic      [    ORDER_W-1:0] i_rd_next,
    input  seq_t                        i_rd_seq,
    input  logic      [INSTR_IDX_W-1:0] i_rd_instr,
    output logic                        o_cancel_valid,
    input  logic                        i_cancel_ready,
    output core_msg_t                   o_cancel_msg,
    output logic                        o_end_valid,
    input  logic                        i_end_ready,
    output report_t                     o_end_rpt,
    output logic                        o_init_done
);

  localparam int BANK_DEPTH = NUM_PARTICIPANTS / 2;
  localparam int BANK_W = $clog2(BANK_DEPTH);
  localparam int CANCEL_DEPTH = 4;

  typedef enum logic [1:0] {
    REQ_HOME = 2'd0,
    REQ_PART = 2'd1,
    REQ_DISCONNECT = 2'd2
  } req_kind_e;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_HOME = 2'd1,
    ST_WALK = 2'd2,
    ST_END  = 2'd3
  } state_e;

  typedef struct packed {
    req_kind_e kind;
    logic      one_instr;
    part_t     participant;
    instr_t    instrument;
    port_t     port;
    seq_t      seq;
    logic      late;
    clord_t    clord_id;
  } req_t;

  typedef struct packed {
    logic [PART_IDX_W-1:0]  part;
    logic [INSTR_IDX_W-1:0] instr;
    handle_t                handle;
  } cancel_t;

  localparam int REQ_W = $bits(req_t);
  localparam int CANCEL_W = $bits(cancel_t);
  localparam int REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int CANCEL_COUNT_W = $clog2(CANCEL_DEPTH + 1);

  // init sweep of the home table
  logic init_done_r;
  logic [BANK_W-1:0] sweep_r;
  logic sweep_write;

  // request queue, and the request straight from the take while the queue is empty
  req_t req_in;
  // a home move takes only the home port of the scope
  /* verilator lint_off UNUSEDSIGNAL */
  part_config_t part_config;
  /* verilator lint_on UNUSEDSIGNAL */
  req_t req_head;
  req_t req_next;
  logic req_push;
  logic req_pop;
  logic req_bypass;
  logic req_load;
  logic load_ready;
  logic req_valid;
  // only the queue's valid drives logic, its empty flag only an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQ_COUNT_W-1:0] req_count;
  logic req_empty;
  logic req_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // active request
  state_e state_r;
  req_t act_r;
  qty_t issued_r;
  logic walk_over;

  // home table and scan
  logic [1:0] home_rd;
  logic [BANK_W-1:0] home_rd_addr;
  logic [1:0] home_wr;
  logic [BANK_W-1:0] home_wr_addr;
  port_t home_wr_data;
  port_t home_rdata[2];
  logic [1:0] load_match;
  logic [1:0] scan_match;
  logic scan_holds;
  logic scan_data;
  logic scan_last;
  logic scan_read;
  logic load_disconnect;
  logic load_scan;
  logic scan_left_r;
  logic scan_rd_r;
  logic [BANK_W-1:0] scan_r;

  // participants found and not yet started
  logic [1:0] cand_r;
  logic [BANK_W-1:0] cand_pair_r;
  logic start_pick;

  // next participant: its walk operation in the chain unit, then its head and tail
  logic slot_wait_r;
  logic slot_full_r;
  logic [PART_IDX_W-1:0] next_part_r;
  logic [ORDER_W-1:0] next_head_r;
  logic [ORDER_W-1:0] next_tail_r;
  logic slot_head_unlinked;
  logic slot_emptied;
  logic [ORDER_W-1:0] slot_head;
  logic [ORDER_W-1:0] slot_tail;

  // cursor
  logic walking_r;
  logic [PART_IDX_W-1:0] part_r;
  logic [ORDER_W-1:0] cur_r;
  logic [ORDER_W-1:0] tail_r;
  logic rd_r;
  logic cursor_open;
  logic take_slot;
  logic take_walk;
  logic cur_unlinked;
  logic next_unlinked;
  logic newer;
  logic in_scope;
  logic last;
  logic [ORDER_W-1:0] step_to;
  logic read_step;
  logic read_head;
  logic read_issue;
  logic decide;
  logic part_done;

  // cancel queue
  cancel_t cancel_in;
  cancel_t cancel_head;
  logic cancel_push;
  logic cancel_room;
  // room is the queue's ready, so its count and full flag go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CANCEL_COUNT_W-1:0] cancel_count;
  logic cancel_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cancel_empty;

  // init sweep, both banks at once, in step with the chain unit's own sweep
  assign sweep_write = i_advance && !init_done_r;

  lme_sweep #(
      .LENGTH (BANK_DEPTH),
      .INDEX_W(BANK_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_advance),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  assign o_init_done = init_done_r;

  // request decode
  assign part_config = part_config_t'(i_req_msg.scope);

  always_comb begin
    req_in = '0;
    req_in.participant = i_req_msg.participant;
    req_in.instrument = i_req_msg.instrument;
    req_in.port = i_req_msg.port;
    req_in.seq = i_req_msg.seq;
    req_in.late = i_req_msg.late;
    req_in.clord_id = i_req_msg.clord_id;
    if (i_req_msg.kind == KIND_DISCONNECT) begin
      req_in.kind = REQ_DISCONNECT;
    end else if ((i_req_msg.kind == KIND_ADMIN) && (i_req_msg.admin_op == ADMIN_PART_CONFIG)) begin
      req_in.kind = REQ_HOME;
      req_in.port = part_config.home;
    end else begin
      req_in.kind = REQ_PART;
      req_in.one_instr = i_req_msg.scope == SCOPE_PART_INSTR;
    end
  end

  // request queue in take order. Home writes queue with the walks, so that a disconnect sees the
  // homes of exactly the PART_CONFIG commands sequenced before it.
  assign req_push = i_core_en && i_req_valid;
  assign load_ready = i_advance && init_done_r && (state_r == ST_IDLE);
  assign req_pop = load_ready && req_valid;
  assign req_bypass = load_ready && req_push && !req_valid;
  assign req_load = req_pop || req_bypass;
  assign req_next = req_valid ? req_head : req_in;

  lme_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(req_push && !req_bypass),
      .o_ready(o_req_ready),
      .i_data (req_in),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req_head),
      .o_count(req_count),
      .o_empty(req_empty),
      .o_full (req_full)
  );

  // home table
  // pair 0 is read in every enabled cycle that the scan leaves the port alone, so a disconnect
  // compares its first pair when it is loaded and reads the second at once. A home write is
  // followed by at least one enabled cycle in ST_END, which reads pair 0 again before any load.
  assign scan_holds = (state_r == ST_WALK) && scan_left_r;
  assign scan_data = i_advance && scan_holds && scan_rd_r;
  assign scan_last = 32'(scan_r) == BANK_DEPTH - 1;
  // a read follows a pair without a match at once, or waits until both of a pair have started
  assign scan_read = i_advance && scan_holds && (scan_rd_r ? ((scan_match == '0) && !scan_last)
                                                            : (cand_r == '0));
  assign load_disconnect = req_load && (req_next.kind == REQ_DISCONNECT);
  assign load_scan = load_disconnect && (load_match == '0);
  assign home_rd = (scan_read || (i_advance && !scan_holds)) ? 2'b11 : 2'b00;
  always_comb begin
    home_rd_addr = '0;
    // pair 1 is read at every disconnect load, so that the address does not wait for the compare
    // of pair 0, and the data count as scanned only when pair 0 held no participant on the port
    if (load_disconnect) begin
      home_rd_addr = BANK_W'(1);
    end else if (scan_read) begin
      home_rd_addr = scan_rd_r ? scan_r + 1'b1 : scan_r;
    end
  end

  always_comb begin
    home_wr = '0;
    home_wr_addr = BANK_W'(act_r.participant[PART_IDX_W-1:0] >> 1);
    home_wr_data = act_r.port;
    if (sweep_write) begin
      home_wr = 2'b11;
      home_wr_addr = sweep_r;
      home_wr_data = '0;
    end else if (i_advance && (state_r == ST_HOME)) begin
      home_wr[act_r.participant[0]] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_home
    lme_ram_1r1w #(
        .WIDTH(PORT_W),
        .DEPTH(BANK_DEPTH)
    ) u_home (
        .i_clk    (i_clk),
        .i_rd_en  (home_rd[bank]),
        .i_rd_addr(home_rd_addr),
        .o_rd_data(home_rdata[bank]),
        .i_wr_en  (home_wr[bank]),
        .i_wr_addr(home_wr_addr),
        .i_wr_data(home_wr_data)
    );
    assign load_match[bank] = home_rdata[bank] == req_next.port;
    assign scan_match[bank] = home_rdata[bank] == act_r.port;
  end

  // the next participant's walk operation, lower participant of a pair first
  assign start_pick = !cand_r[0];
  assign o_start_valid = i_advance && (state_r == ST_WALK) && (cand_r != '0) && !slot_wait_r
      && !slot_full_r;
  assign o_start_part = PART_IDX_W'({cand_pair_r, start_pick});

  // the next participant's head and tail, kept in step with its chain until the cursor takes them
  assign slot_head_unlinked = slot_full_r && i_chain_unlink && (i_chain_index == next_head_r);
  assign slot_emptied = slot_head_unlinked && i_chain_is_tail;
  assign slot_head = slot_head_unlinked ? i_chain_next : next_head_r;
  assign slot_tail = (i_chain_change && (i_chain_part == next_part_r)) ? i_chain_new_tail : next_tail_r;

  // cursor: it takes the waiting head, or the head of a walk operation that returns while the
  // cursor is free
  assign cursor_open = i_advance && (!walking_r || part_done);
  assign take_slot = cursor_open && slot_full_r && !slot_emptied;
  assign take_walk = cursor_open && i_chain_walk && !i_chain_empty;

  // walk step: read the cursor's next link, sequence number and instrument, then decide. A head
  // that arrives while the cursor is idle is read in its own cycle.
  assign cur_unlinked = walking_r && i_chain_unlink && (i_chain_index == cur_r);
  assign read_step = i_advance && walking_r && !rd_r && !cur_unlinked && cancel_room;
  assign read_head = i_chain_walk && !i_chain_empty && !walking_r && cancel_room;
  assign read_issue = read_step || read_head;
  assign decide = i_advance && walking_r && rd_r && !cur_unlinked;
  assign o_rd_valid = read_issue;
  // the select is a register, so the enable reaches only the read's valid, but a returned head
  // goes from the participant record's read data to this address in one cycle
  assign o_rd_index = walking_r ? cur_r : i_chain_head;

  // an unlink of the order the walker steps to in this cycle gives that order's next instead
  assign next_unlinked = i_chain_unlink && (i_chain_index == i_rd_next);
  assign newer = i_rd_seq > act_r.seq;
  assign in_scope = !act_r.one_instr || (i_rd_instr == act_r.instrument[INSTR_IDX_W-1:0]);
  assign last = (cur_r == tail_r) || (next_unlinked && i_chain_is_tail);
  assign step_to = next_unlinked ? i_chain_next : i_rd_next;

  always_comb begin
    part_done = 1'b0;
    if (i_advance && walking_r) begin
      if (cur_unlinked) begin
        part_done = i_chain_is_tail;
      end else if (decide) begin
        part_done = newer || last;
      end
    end
  end

  assign cancel_push = decide && !newer && in_scope;
  assign cancel_in.part = part_r;
  assign cancel_in.instr = i_rd_instr;
  assign cancel_in.handle = make_handle(ORDER_W, handle_t'(cur_r), i_rd_seq[HANDLE_W-1:0]);

  // the request ends once the scan is over and no participant is left anywhere
  assign walk_over = (state_r == ST_WALK) && !scan_left_r && (cand_r == '0) && !slot_wait_r
      && !slot_full_r && !walking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      scan_left_r <= 1'b0;
      scan_rd_r <= 1'b0;
      scan_r <= '0;
      cand_r <= '0;
      slot_wait_r <= 1'b0;
      slot_full_r <= 1'b0;
      walking_r <= 1'b0;
      rd_r <= 1'b0;
    end else if (i_advance) begin
      case (state_r)
        ST_IDLE: begin
          if (req_load) begin
            state_r <= (req_next.kind == REQ_HOME) ? ST_HOME : ST_WALK;
          end
        end
        ST_HOME: state_r <= ST_END;
        ST_WALK: begin
          if (walk_over) begin
            state_r <= ST_END;
          end
        end
        default: begin
          if (o_end_valid && i_end_ready) begin
            state_r <= ST_IDLE;
          end
        end
      endcase

      // participants to walk: one for a participant request, the homes on the port for a
      // disconnect, whose scan goes on from pair 1
      if (req_load) begin
        scan_left_r <= req_next.kind == REQ_DISCONNECT;
        scan_rd_r   <= load_scan;
        scan_r      <= BANK_W'(1);
        case (req_next.kind)
          REQ_PART: cand_r <= req_next.participant[0] ? 2'b10 : 2'b01;
          REQ_DISCONNECT: cand_r <= load_match;
          default: cand_r <= '0;
        endcase
      end else begin
        if (scan_data) begin
          cand_r <= scan_match;
          scan_rd_r <= scan_read;
          if (scan_last) begin
            scan_left_r <= 1'b0;
          end else begin
            scan_r <= scan_r + 1'b1;
          end
        end else if (scan_read) begin
          scan_rd_r <= 1'b1;
        end
        if (i_start_issue) begin
          cand_r[start_pick] <= 1'b0;
        end
      end

      // walk operation in flight, then the head and tail it returned
      if (i_start_issue) begin
        slot_wait_r <= 1'b1;
      end else if (i_chain_walk) begin
        slot_wait_r <= 1'b0;
      end
      if (i_chain_walk) begin
        slot_full_r <= !i_chain_empty && !cursor_open;
      end else if (take_slot || slot_emptied) begin
        slot_full_r <= 1'b0;
      end

      if (take_slot || take_walk) begin
        walking_r <= 1'b1;
      end else if (part_done) begin
        walking_r <= 1'b0;
      end
      if (take_slot || take_walk) begin
        rd_r <= read_head;
      end else if (cur_unlinked || decide) begin
        rd_r <= 1'b0;
      end else if (read_step) begin
        rd_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      if (req_load) begin
        act_r <= req_next;
        cand_pair_r <= (req_next.kind == REQ_DISCONNECT) ? '0
            : BANK_W'(req_next.participant[PART_IDX_W-1:0] >> 1);
      end else if (scan_data) begin
        cand_pair_r <= scan_r;
      end

      if (i_start_issue) begin
        next_part_r <= o_start_part;
      end
      if (i_chain_walk) begin
        next_head_r <= i_chain_head;
        next_tail_r <= i_chain_tail;
      end else if (slot_full_r) begin
        next_head_r <= slot_head;
        next_tail_r <= slot_tail;
      end

      // cursor and the participant's tail, kept in step with every chain change
      if (take_slot) begin
        part_r <= next_part_r;
        cur_r  <= slot_head;
        tail_r <= slot_tail;
      end else if (take_walk) begin
        part_r <= next_part_r;
        cur_r  <= i_chain_head;
        tail_r <= i_chain_tail;
      end else if (walking_r) begin
        if (i_chain_change && (i_chain_part == part_r)) begin
          tail_r <= i_chain_new_tail;
        end
        if (cur_unlinked && !i_chain_is_tail) begin
          cur_r <= i_chain_next;
        end else if (decide && !part_done) begin
          cur_r <= step_to;
        end
      end
    end
  end

  // cancels issued in this request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else if (req_load) begin
      issued_r <= '0;
    end else if (cancel_push) begin
      issued_r <= issued_r + 1'b1;
    end
  end

  // cancel queue to the dispatcher
  lme_fifo #(
      .WIDTH(CANCEL_W),
      .DEPTH(CANCEL_DEPTH)
  ) u_cancel_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(cancel_push),
      .o_ready(cancel_room),
      .i_data (cancel_in),
      .o_valid(o_cancel_valid),
      .i_ready(i_cancel_ready),
      .o_data (cancel_head),
      .o_count(cancel_count),
      .o_empty(cancel_empty),
      .o_full (cancel_full)
  );

  always_comb begin
    o_cancel_msg = '0;
    o_cancel_msg.kind = KIND_GATEWAY;
    o_cancel_msg.reason = RSN_NONE;
    o_cancel_msg.seq = act_r.seq;
    o_cancel_msg.late = act_r.late;
    o_cancel_msg.port = act_r.port;
    o_cancel_msg.msg_type = MSG_CANCEL;
    o_cancel_msg.participant = part_t'(cancel_head.part);
    o_cancel_msg.instrument = instr_t'(cancel_head.instr);
    o_cancel_msg.handle = cancel_head.handle;
    o_cancel_msg.scope = WALK_SCOPE;
  end

  // end of the request, once every cancel has left
  assign o_end_valid = (state_r == ST_END) && cancel_empty;

  always_comb begin
    o_end_rpt = '0;
    o_end_rpt.route_by_port = act_r.kind == REQ_DISCONNECT;
    o_end_rpt.port = act_r.port;
    // a home write ends without a report, which the dispatcher tells by the type
    o_end_rpt.rpt_type = (act_r.kind == REQ_HOME) ? RPT_ACK : RPT_MASS_ACK;
    o_end_rpt.late = act_r.late;
    o_end_rpt.done = 1'b1;
    o_end_rpt.seq = act_r.seq;
    // the second report of its cause, behind the acknowledgement at the take
    o_end_rpt.event_index = evidx_t'(1);
    o_end_rpt.qty = issued_r;
    if (act_r.kind != REQ_DISCONNECT) begin
      o_end_rpt.participant = act_r.participant;
      o_end_rpt.instrument = act_r.instrument;
      o_end_rpt.clord_id = act_r.clord_id;
    end
  end

  // assertions
  if (NUM_PARTICIPANTS < 4 || (NUM_PARTICIPANTS & (NUM_PARTICIPANTS - 1)) != 0) begin : g_size_check
    $error("lme_mcancel: NUM_PARTICIPANTS must be a power of two of at least 4");
  end

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> o_req_ready);

  a_request_participant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_push && (req_in.kind != REQ_DISCONNECT) |-> 32'(req_in.participant) < NUM_PARTICIPANTS);

  a_request_instrument_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_push && req_in.one_instr |-> 32'(req_in.instrument) < NUM_INSTRUMENTS);

  a_request_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> init_done_r);

  a_bypass_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_bypass |-> req_empty);

  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_push |-> cancel_room);

  a_cancel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cancel_valid && !i_cancel_ready |=> o_cancel_valid && $stable(
      o_cancel_msg
  ));

  a_cancel_with_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cancel_valid && i_cancel_ready |-> i_core_en);

  a_cancel_every_second_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_push |=> !cancel_push);

  a_end_with_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_valid && i_end_ready |-> i_core_en);

  a_start_issued_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_issue |-> o_start_valid);

  a_walk_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_walk |-> slot_wait_r && !slot_full_r);

  a_scan_one_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_data |-> cand_r == '0);

  a_walk_older_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_push |-> i_rd_seq < act_r.seq);

  a_cursor_not_unlinked_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_unlinked && !i_chain_is_tail |-> i_chain_next != cur_r);

  a_next_head_not_unlinked_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_head_unlinked && !i_chain_is_tail |-> i_chain_next != next_head_r);

`ifndef SYNTHESIS
  // orders in a chain, followed from the chain unit's update stage. A freed order at the cursor
  // or as the waiting head would let a cancel name a handle that has since been reused.
  logic linked_r[NUM_ORDERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_ORDERS; i++) begin
        linked_r[i] <= 1'b0;
      end
    end else if (i_chain_change) begin
      linked_r[i_chain_index] <= !i_chain_unlink;
    end
  end

  a_cursor_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking_r |-> linked_r[cur_r]);

  a_next_head_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_full_r |-> linked_r[next_head_r]);
`endif

endmodule
