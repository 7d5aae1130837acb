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
  a_enable_follows_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_core_en == $past(
      core_en_nxt
  ));

  a_cycle_counts_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_core_cycle == $past(
      o_core_cycle
  ) + cycle_t'($past(
      o_core_en
  )));

endmodule
