[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions lme_pkg.sv lme_ram_pkg.sv lme_prio_enc.sv lme_rr_arb.sv lme_fifo.sv lme_ram_sp.sv lme_fifo_sram.sv lme_seq_merge.sv lme_seq.sv lme_seq_env.sv --top lme_seq_env -G NUM_GATEWAYS=4 -G HOLD_DEPTH=4 -G TIME_BITS=64
read_verilog -formal lme_seq_proof.v
hierarchy -top lme_seq_proof
proc
setundef -undriven -anyseq
prep -top lme_seq_proof

[files]
rtl/lme_pkg.sv
rtl/lme_ram_pkg.sv
rtl/lme_prio_enc.sv
rtl/lme_rr_arb.sv
rtl/lme_fifo.sv
rtl/lme_ram_sp.sv
rtl/lme_fifo_sram.sv
rtl/lme_seq_merge.sv
rtl/lme_seq.sv
dv/unit/seq/lme_seq_dut.svh
formal/lme_seq_env.sv
formal/lme_seq_proof.v
