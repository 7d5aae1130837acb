package lme_dispatch_pkg;

  import lme_pkg::*;

  // An order's trigger and trigger position share their bits with an admin command's hash delta
  // and reference shift, because no message uses both pairs. That keeps the entry within ten
  // 64-bit macro columns.
  typedef struct packed {
    price_t trigger;
    logic   spare;
    pos_t   trigger_pos;
  } order_part_t;

  typedef struct packed {
    state_hash_t    hash_delta;
    logic [POS_W:0] ref_shift;
  } admin_part_t;

  typedef union packed {
    order_part_t order;
    admin_part_t admin;
  } shared_part_t;

  // pending buffer entry: the message less the fields only the journal uses
  typedef struct packed {
    kind_e              kind;
    reason_e            reason;
    seq_t               seq;
    logic               late;
    port_t              port;
    msg_type_e          msg_type;
    side_e              side;
    ord_type_e          ord_type;
    tif_e               tif;
    part_t              participant;
    instr_t             instrument;
    clord_t             clord_id;
    price_t             price;
    qty_t               qty;
    qty_t               display;
    logic               handle_valid;
    handle_t            handle;
    stp_group_t         stp_group;
    logic [7:0]         scope;
    admin_op_e          admin_op;
    phase_e             phase;
    pos_t               pos;
    pos_t               cidx;
    pos_t               trigger_cidx;
    logic [TICKS_W-1:0] protect_ticks;
    qty_t               min_alloc;
    stp_mode_e          stp_mode;
    port_t              home;
    shared_part_t       shared;
    price_t             call_price;
  } pend_rec_t;

  // the journal-only fields stay behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pend_rec_t pack_rec(core_msg_t msg);
    pend_rec_t rec;
    rec.kind = msg.kind;
    rec.reason = msg.reason;
    rec.seq = msg.seq;
    rec.late = msg.late;
    rec.port = msg.port;
    rec.msg_type = msg.msg_type;
    rec.side = msg.side;
    rec.ord_type = msg.ord_type;
    rec.tif = msg.tif;
    rec.participant = msg.participant;
    rec.instrument = msg.instrument;
    rec.clord_id = msg.clord_id;
    rec.price = msg.price;
    rec.qty = msg.qty;
    rec.display = msg.display;
    rec.handle_valid = msg.handle_valid;
    rec.handle = msg.handle;
    rec.stp_group = msg.stp_group;
    rec.scope = msg.scope;
    rec.admin_op = msg.admin_op;
    rec.phase = msg.phase;
    rec.pos = msg.pos;
    rec.cidx = msg.cidx;
    rec.trigger_cidx = msg.trigger_cidx;
    rec.protect_ticks = msg.protect_ticks;
    rec.min_alloc = msg.min_alloc;
    rec.stp_mode = msg.stp_mode;
    rec.home = msg.home;
    if (msg.kind == KIND_ADMIN) begin
      rec.shared.admin = '{hash_delta: msg.hash_delta, ref_shift: msg.ref_shift};
    end else begin
      rec.shared.order = '{trigger: msg.trigger, spare: 1'b0, trigger_pos: msg.trigger_pos};
    end
    rec.call_price = msg.call_price;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic core_msg_t unpack_rec(pend_rec_t rec);
    core_msg_t msg;
    msg = '0;
    msg.kind = rec.kind;
    msg.reason = rec.reason;
    msg.seq = rec.seq;
    msg.late = rec.late;
    msg.port = rec.port;
    msg.msg_type = rec.msg_type;
    msg.side = rec.side;
    msg.ord_type = rec.ord_type;
    msg.tif = rec.tif;
    msg.participant = rec.participant;
    msg.instrument = rec.instrument;
    msg.clord_id = rec.clord_id;
    msg.price = rec.price;
    msg.qty = rec.qty;
    msg.display = rec.display;
    msg.handle_valid = rec.handle_valid;
    msg.handle = rec.handle;
    msg.stp_group = rec.stp_group;
    msg.scope = rec.scope;
    msg.admin_op = rec.admin_op;
    msg.phase = rec.phase;
    msg.pos = rec.pos;
    msg.cidx = rec.cidx;
    msg.trigger_cidx = rec.trigger_cidx;
    msg.protect_ticks = rec.protect_ticks;
    msg.min_alloc = rec.min_alloc;
    msg.stp_mode = rec.stp_mode;
    msg.home = rec.home;
    if (rec.kind == KIND_ADMIN) begin
      msg.hash_delta = rec.shared.admin.hash_delta;
      msg.ref_shift  = rec.shared.admin.ref_shift;
    end else begin
      msg.trigger     = rec.shared.order.trigger;
      msg.trigger_pos = rec.shared.order.trigger_pos;
    end
    msg.call_price = rec.call_price;
    return msg;
  endfunction

endpackage
