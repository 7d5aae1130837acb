// the sequencer with free inputs, HOLD_W, CTRL.REPLAY and the replay takes among them, all free
// in every cycle; o_bad is raised when a message that is not late leaves the merge without the
// smallest key of every head, with a timestamp above the release horizon, or while a queue holds
// a key the compare tree has not seen (the sequencer's own merge_order_ok, which its
// a_merge_order assertion checks in simulation), or when the windows break their rules: W_R
// below W_L, the horizon falling, or W_L above the HOLD_W of the cycle before
module lme_seq_env
  import lme_pkg::*;
#(
    parameter int NUM_GATEWAYS = 2,
    parameter int HOLD_DEPTH   = 2,
    parameter int TIME_BITS    = 12
) (
    input  logic i_clk,
    output logic o_assume_ok,
    output logic o_bad,
    output logic o_on_time_release
);

  logic clk;

  assign clk = i_clk;

  // the sequencer's inputs are left undriven and made arbitrary in every cycle
  `include "lme_seq_dut.svh"

  logic started_r = 1'b0;
  logic running_r = 1'b0;
  time_ns_t now_r;
  time_ns_t horizon_prev_r;
  logic [13:0] hold_w_prev_r;
  logic windows_ok;
  logic narrow;
  logic slots_ok;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    running_r <= started_r && rst_n;
    now_r <= now;
    horizon_prev_r <= u_dut.horizon_r;
    hold_w_prev_r <= hold_w;
  end

  // narrow time: only the low TIME_BITS bits of every time may be set (none at TIME_BITS 64)
  always_comb begin
    narrow = (now >> TIME_BITS) == '0;
    slots_ok = 1'b1;
    for (int p = 0; p < NUM_GATEWAYS; p++) begin
      narrow = narrow && ((hold_msg[p].timestamp >> TIME_BITS) == '0)
          && ((hold_msg[p].arrival >> TIME_BITS) == '0);
      slots_ok = slots_ok && (32'(hold_msg[p].slot) < NUM_GATEWAYS);
    end
  end

  // reset first, time never decreases, slots in range
  assign o_assume_ok = (started_r || !rst_n) && (!started_r || now >= now_r) && narrow && slots_ok;

  assign windows_ok = (u_dut.wr_r >= u_dut.wl_r)
      && (!running_r || ((u_dut.horizon_r >= horizon_prev_r) && (u_dut.wl_r <= hold_w_prev_r)));

  assign o_bad = started_r && rst_n && (!u_dut.merge_order_ok || !windows_ok);

  // a held message that is not late leaves, so the proofs are not vacuous
  assign o_on_time_release = started_r && rst_n && u_dut.merge_release && !u_dut.held_late;

endmodule
