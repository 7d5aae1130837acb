[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions lme_pkg.sv lme_regs.sv lme_regs_env.sv --top lme_regs_env -G NUM_GATEWAYS=2 -G NUM_COUNTERS=1 -G COUNT_ADD_W=1
read_verilog -formal lme_regs_proof.v
hierarchy -top lme_regs_proof
proc
setundef -undriven -anyseq
prep -top lme_regs_proof
# a register read past the end of its array gives x, which the read decode never selects,
# so those bits are left free
techmap t:$shiftx t:$bmux
setundef -anyseq

[files]
rtl/lme_pkg.sv
rtl/lme_regs.sv
formal/lme_regs_env.sv
formal/lme_regs_proof.v
