module lme_core_ctl
  import lme_pkg::*;
#(
    parameter int N_ROOM = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic   [N_ROOM-1:0] i_room,
    input  logic                i_replay_hold,
    output logic                o_core_en,
    output cycle_t              o_core_cycle
);

  logic   core_en_r;
  logic   core_en_nxt;
  cycle_t cycle_r;
  cycle_t cycle_nxt;

  assign core_en_nxt = (&i_room) && !i_replay_hold;
  assign cycle_nxt   = core_en_r ? cycle_r + cycle_t'(1) : cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_en_r <= 1'b0;
      cycle_r   <= '0;
    end else begin
      core_en_r <= core_en_nxt;
      cycle_r   <= cycle_nxt;
    end
  end

  assign o_core_en    = core_en_r;
  assign o_core_cycle = cycle_r;

  // assertions
  a_no_advance_without_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_room) |=> !o_core_en);

  a_no_advance_in_replay_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_hold |=> !o_core_en);

  a_cycle_holds_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_core_en |=> $stable(o_core_cycle));

  a_cycle_counts_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_core_en |=> o_core_cycle == $past(
      o_core_cycle
  ) + cycle_t'(1));

endmodule
