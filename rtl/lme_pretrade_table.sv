module lme_pretrade_table
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS  = 512,
    parameter int NUM_PARTICIPANTS = 256,
    parameter int LADDER_TICKS     = 2048
) (
    input  msg_t                   i_msg,
    input  logic                   i_handle_valid,
    input  instr_entry_t           i_instr,
    input  part_entry_t            i_part,
    input  logic                   i_ref_error,
    input  reason_e                i_ref_reason,
    input  instr_entry_t           i_ref_entry,
    input  logic         [POS_W:0] i_ref_shift,
    output reason_e                o_early_reason,
    output logic                   o_admin_error,
    output reason_e                o_admin_reason,
    output logic                   o_order_check,
    output logic                   o_limit_check,
    output logic                   o_trigger_check,
    output logic                   o_store_check,
    output logic         [POS_W:0] o_ref_shift,
    output pos_t                   o_pos,
    output pos_t                   o_cidx,
    output logic                   o_call_market,
    output logic                   o_write_instr,
    output instr_entry_t           o_instr,
    output logic                   o_write_part,
    output part_entry_t            o_part
);

  localparam int LADDER_W = $clog2(LADDER_TICKS);
  localparam logic [LADDER_W-1:0] LAST_POS = LADDER_W'(LADDER_TICKS - 1);

  // the checks read only some fields of the message and its scope
  /* verilator lint_off UNUSEDSIGNAL */
  msg_t message;
  part_config_t part_config;
  /* verilator lint_on UNUSEDSIGNAL */
  instr_entry_t instr;
  part_entry_t part;
  logic instr_in_range;
  logic part_in_range;
  logic gateway;
  logic is_new;
  logic is_replace;
  logic is_cancel;
  logic limit_day;
  logic stop_type;
  logic phase_ok;
  logic max_qty_bad;
  logic needs_instr;
  logic needs_part;
  logic transition_ok;
  logic call_phase;
  logic [TICKS_W:0] limit_sum;
  logic [LADDER_W-1:0] limit_pos;
  logic [LADDER_W-1:0] limit_cidx;

  assign message = i_msg;
  assign part_config = part_config_t'(message.scope);
  assign instr = i_instr;
  assign part = i_part;
  assign instr_in_range = 32'(message.instrument) < NUM_INSTRUMENTS;
  assign part_in_range = 32'(message.participant) < NUM_PARTICIPANTS;
  assign gateway = message.kind == KIND_GATEWAY && message.reason == RSN_NONE;
  assign is_new = gateway && message.msg_type == MSG_NEW;
  assign is_replace = gateway && message.msg_type == MSG_REPLACE;
  assign is_cancel = gateway && message.msg_type == MSG_CANCEL;
  assign limit_day = message.ord_type == ORD_LIMIT && message.tif == TIF_DAY;
  assign stop_type = message.ord_type == ORD_STOP || message.ord_type == ORD_STOP_LIMIT;
  assign call_phase = instr.phase == PHASE_PRE_OPEN || instr.phase == PHASE_CLOSING;
  assign max_qty_bad = instr.max_qty != '0 && message.qty > instr.max_qty;

  // protection limit around the reference position, clipped to the ladder
  always_comb begin
    limit_sum = (TICKS_W + 1)'(instr.ref_pos[LADDER_W-1:0]) + (TICKS_W + 1)'(instr.protect_ticks);
    if (message.side == SIDE_BUY) begin
      limit_pos = (limit_sum > (TICKS_W + 1)'(LAST_POS)) ? LAST_POS : LADDER_W'(limit_sum);
    end else begin
      limit_pos = (instr.protect_ticks > TICKS_W'(instr.ref_pos[LADDER_W-1:0])) ? '0
          : instr.ref_pos[LADDER_W-1:0] - LADDER_W'(instr.protect_ticks);
    end
    limit_cidx = limit_pos + instr.base_index[LADDER_W-1:0];
  end

  // phase table
  always_comb begin
    phase_ok = 1'b1;
    if ((is_new && (limit_day || message.ord_type == ORD_MARKET || stop_type)) || is_replace) begin
      phase_ok = instr.phase == PHASE_PRE_OPEN || instr.phase == PHASE_CONTINUOUS
          || instr.phase == PHASE_CLOSING;
    end else if (is_new) begin
      phase_ok = instr.phase == PHASE_CONTINUOUS;
    end else if (is_cancel) begin
      phase_ok = instr.phase != PHASE_CLOSED;
    end
  end

  // transition table
  always_comb begin
    case (instr.phase)
      PHASE_CLOSED:
      transition_ok = message.scope == 8'(PHASE_PRE_OPEN) || message.scope == 8'(PHASE_CONTINUOUS);
      PHASE_PRE_OPEN:
      transition_ok = message.scope == 8'(PHASE_CONTINUOUS) || message.scope == 8'(PHASE_CLOSED);
      PHASE_CONTINUOUS:
      transition_ok = message.scope == 8'(PHASE_HALTED) || message.scope == 8'(PHASE_CLOSING)
          || message.scope == 8'(PHASE_CLOSED);
      PHASE_HALTED:
      transition_ok = message.scope == 8'(PHASE_CONTINUOUS) || message.scope == 8'(PHASE_PRE_OPEN)
          || message.scope == 8'(PHASE_CLOSED);
      PHASE_CLOSING: transition_ok = message.scope == 8'(PHASE_CLOSED);
      default: transition_ok = 1'b0;
    endcase
  end

  always_comb begin
    case (message.admin_op)
      ADMIN_INSTR_REF, ADMIN_INSTR_TICK, ADMIN_INSTR_LIMITS, ADMIN_INSTR_PROTECT,
          ADMIN_INSTR_PHASE, ADMIN_INSTR_ENABLE, ADMIN_INSTR_CANCEL, ADMIN_SNAPSHOT:
      needs_instr = 1'b1;
      ADMIN_PART_CANCEL: needs_instr = message.scope == 8'(SCOPE_PART_INSTR);
      default: needs_instr = 1'b0;
    endcase
    needs_part = message.admin_op == ADMIN_PART_CONFIG || message.admin_op == ADMIN_PART_CANCEL;
  end

  always_comb begin
    o_early_reason = message.reason;
    o_admin_error = 1'b0;
    o_admin_reason = RSN_NONE;
    o_ref_shift = '0;
    o_pos = '0;
    o_cidx = '0;
    o_instr = instr;
    o_part = part;
    o_write_instr = 1'b0;
    o_write_part = 1'b0;

    // order checks in the specified order; LOT and the ladder checks follow later
    if (is_new && !instr.enable) begin
      o_early_reason = RSN_INSTR_DISABLED;
    end else if (is_new && !part.enable) begin
      o_early_reason = RSN_PART_DISABLED;
    end else if (!phase_ok) begin
      o_early_reason = RSN_PHASE;
    end else if ((is_new || is_replace) && max_qty_bad) begin
      o_early_reason = RSN_MAX_QTY;
    end
    o_order_check = is_new || is_replace;
    o_limit_check = (is_new || is_replace)
        && (message.ord_type == ORD_LIMIT || message.ord_type == ORD_STOP_LIMIT);
    o_trigger_check = (is_new || is_replace) && stop_type;
    o_store_check = is_new && !i_handle_valid;

    // a market order in a call phase rests at its protection limit
    o_call_market = is_new && message.ord_type == ORD_MARKET && call_phase;
    if (o_call_market) begin
      o_pos  = pos_t'(limit_pos);
      o_cidx = pos_t'(limit_cidx);
    end

    // admin commands
    if (message.kind == KIND_ADMIN) begin
      if (message.admin_op == ADMIN_NONE || message.admin_op > ADMIN_CHECKPOINT) begin
        o_admin_error  = 1'b1;
        o_admin_reason = RSN_FIELD;
      end else if (needs_instr && !instr_in_range) begin
        o_admin_error  = 1'b1;
        o_admin_reason = RSN_INSTRUMENT;
      end else if (needs_part && !part_in_range) begin
        o_admin_error  = 1'b1;
        o_admin_reason = RSN_PARTICIPANT;
      end else begin
        case (message.admin_op)
          ADMIN_INSTR_REF, ADMIN_INSTR_TICK: begin
            o_admin_error = i_ref_error;
            o_admin_reason = i_ref_reason;
            o_instr = i_ref_entry;
            o_write_instr = !i_ref_error;
            if (message.admin_op == ADMIN_INSTR_REF && !i_ref_error) begin
              // the core gets the word move and the base index before it
              o_ref_shift = i_ref_shift;
              o_pos = i_ref_entry.ref_pos;
              o_cidx = instr.base_index;
            end
            if (message.admin_op == ADMIN_INSTR_TICK && !i_ref_error) begin
              o_pos = i_ref_entry.ref_pos;
            end
          end
          ADMIN_INSTR_LIMITS: begin
            o_instr.max_qty = message.qty;
            o_instr.band_ticks = message.handle;
            o_write_instr = 1'b1;
          end
          ADMIN_INSTR_PROTECT: begin
            o_instr.protect_ticks = message.qty;
            o_instr.min_alloc = message.handle;
            o_write_instr = 1'b1;
          end
          ADMIN_INSTR_PHASE: begin
            if (transition_ok) begin
              o_instr.phase = phase_e'(message.scope[2:0]);
              o_write_instr = 1'b1;
              // the uncross chooses between prices by their distance to the reference
              o_cidx = instr.ref_pos;
            end else begin
              o_admin_error  = 1'b1;
              o_admin_reason = RSN_PHASE;
            end
            // the core needs the phase before the change for the book work
            o_pos = pos_t'(instr.phase);
          end
          ADMIN_INSTR_ENABLE: begin
            o_instr.enable = message.scope[0];
            o_write_instr = 1'b1;
            // the core sets the last price to the reference price, from call_price
            o_pos = instr.ref_pos;
            o_cidx = instr.base_index;
          end
          ADMIN_PART_CONFIG: begin
            o_part.enable = part_config.enable;
            o_part.stp_mode = part_config.stp_mode;
            o_part.home = part_config.home;
            o_write_part = 1'b1;
          end
          default: ;
        endcase
      end
      o_early_reason  = o_admin_error ? RSN_ADMIN : RSN_NONE;
      o_order_check   = 1'b0;
      o_limit_check   = 1'b0;
      o_trigger_check = 1'b0;
      o_store_check   = 1'b0;
    end
  end

  // assertions
  always_comb begin
    if (message.kind != KIND_ADMIN) begin
      a_orders_write_nothing : assert (!o_write_instr && !o_write_part && !o_admin_error);
    end
  end

endmodule
