// the sequencer with free inputs; o_bad is raised when a message that is not late
// leaves the merge without the smallest key of every head, before it is due, or
// while a queue holds a key the compare tree has not seen (the sequencer's own
// merge_order_ok, which its a_merge_order assertion checks in simulation)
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

  // free inputs, left undriven and made arbitrary in every cycle
  logic rst_n;
  time_ns_t now;
  logic [13:0] hold_w;
  logic [NUM_GATEWAYS-1:0] hold_valid;
  msg_t [NUM_GATEWAYS-1:0] hold_msg;
  logic [NUM_GATEWAYS-1:0] rej_valid;
  msg_t [NUM_GATEWAYS-1:0] rej_msg;
  logic admin_valid;
  msg_t admin_msg;
  logic out_ready;

  logic [NUM_GATEWAYS-1:0] hold_ready;
  logic [NUM_GATEWAYS-1:0] rej_ready;
  logic admin_ready;
  logic out_valid;
  seq_msg_t out_msg;
  logic late;
  logic idle;
  logic init_done;

  lme_seq #(
      .NUM_GATEWAYS(NUM_GATEWAYS),
      .HOLD_DEPTH  (HOLD_DEPTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_time       (now),
      .i_hold_w     (hold_w),
      .i_hold_valid (hold_valid),
      .o_hold_ready (hold_ready),
      .i_hold_msg   (hold_msg),
      .i_rej_valid  (rej_valid),
      .o_rej_ready  (rej_ready),
      .i_rej_msg    (rej_msg),
      .i_admin_valid(admin_valid),
      .o_admin_ready(admin_ready),
      .i_admin_msg  (admin_msg),
      .o_valid      (out_valid),
      .i_ready      (out_ready),
      .o_msg        (out_msg),
      .o_late       (late),
      .o_idle       (idle),
      .o_init_done  (init_done)
  );

  logic started_r = 1'b0;
  time_ns_t now_r;
  logic narrow;
  logic slots_ok;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    now_r <= now;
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

  assign o_bad = started_r && rst_n && !u_dut.merge_order_ok;

  // a held message that is not late leaves, so the proofs are not vacuous
  assign o_on_time_release = started_r && rst_n && u_dut.merge_release && !u_dut.held_late;

endmodule
