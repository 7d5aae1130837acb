[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions lme_pkg.sv lme_ram_pkg.sv lme_ram_1r1w.sv lme_sweep.sv lme_freelist.sv lme_freelist_env.sv --top lme_freelist_env -G NUM_ORDERS=32 -G WORD_W=4
read_verilog -formal lme_freelist_proof.v
hierarchy -top lme_freelist_proof
proc
setundef -undriven -anyseq
prep -top lme_freelist_proof

[files]
rtl/lme_pkg.sv
rtl/lme_ram_pkg.sv
rtl/lme_ram_1r1w.sv
rtl/lme_sweep.sv
rtl/lme_freelist.sv

[file lme_freelist_env.sv]
// the allocator at 32 orders in 4-bit words (eight leaf words, two summary groups) with free inputs and a tracked index k; o_bad is raised when k is
// handed out (delivered with a valid handle) while it is already out
module lme_freelist_env
  import lme_pkg::*;
#(
    parameter  int NUM_ORDERS = 16,
    parameter  int WORD_W     = 4,
    localparam int ORDER_W    = $clog2(NUM_ORDERS)
) (
    input  logic i_clk,
    output logic o_assume_ok,
    output logic o_bad
);

  // free inputs, left undriven and made arbitrary in every cycle
  logic rst_n;
  logic replay;
  logic in_valid;
  alloc_msg_t in_msg;
  logic out_ready;
  logic free_valid;
  logic [ORDER_W-1:0] free_index;
  logic [ORDER_W-1:0] track_in;

  logic in_ready;
  logic out_valid;
  alloc_msg_t out_msg;
  logic init_done;

  lme_freelist #(
      .NUM_ORDERS(NUM_ORDERS),
      .WORD_W    (WORD_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_replay    (replay),
      .i_valid     (in_valid),
      .o_ready     (in_ready),
      .i_msg       (in_msg),
      .o_valid     (out_valid),
      .i_ready     (out_ready),
      .o_msg       (out_msg),
      .i_free_valid(free_valid),
      .i_free_index(free_index),
      .o_init_done (init_done)
  );

  // symbolic index, taken in the first cycle and held
  logic started_r = 1'b0;
  logic [ORDER_W-1:0] track_r;
  logic track_out_r;
  logic deliver_track;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      track_r <= track_in;
    end
  end

  assign deliver_track = out_valid && out_ready && out_msg.handle_valid
      && out_msg.handle[ORDER_W-1:0] == track_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !started_r) begin
      track_out_r <= 1'b0;
    end else if (deliver_track) begin
      track_out_r <= 1'b1;
    end else if (free_valid && free_index == track_r) begin
      track_out_r <= 1'b0;
    end
  end

  // reset first, sequencer messages carry no handle, k is freed only while it is out
  assign o_assume_ok = (started_r || !rst_n) && (replay || !in_msg.handle_valid)
      && !(started_r && free_valid && free_index == track_r && !track_out_r);

  assign o_bad = started_r && rst_n && deliver_track && track_out_r;

endmodule

[file lme_freelist_proof.v]
module lme_freelist_proof (
    input clk
);
  wire assume_ok;
  wire bad;

  lme_freelist_env u_env (
      .i_clk      (clk),
      .o_assume_ok(assume_ok),
      .o_bad      (bad)
  );

  always @(*) begin
    assume (assume_ok);
    assert (!bad);
  end
endmodule
