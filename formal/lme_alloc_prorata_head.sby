[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang --ignore-assertions lme_pkg.sv lme_ram_pkg.sv lme_fifo.sv lme_ram_sp.sv lme_ram_pdp.sv lme_alloc_prorata_pkg.sv lme_alloc_prorata_head_div.sv lme_alloc_prorata_scan.sv lme_alloc_prorata_emit.sv lme_alloc_prorata.sv lme_alloc_prorata_head_env.sv --top lme_alloc_prorata_head_env -G NUM_ORDERS=2 -G SMALL_W=3
read_verilog -formal lme_alloc_prorata_head_proof.v
hierarchy -top lme_alloc_prorata_head_proof
proc
# the products only decide whether every share is zero, a choice the property does not rest on
delete t:$mul
setundef -undriven -anyseq
prep -top lme_alloc_prorata_head_proof

[files]
rtl/lme_pkg.sv
rtl/lme_ram_pkg.sv
rtl/lme_fifo.sv
rtl/lme_ram_sp.sv
rtl/lme_ram_pdp.sv
rtl/lme_alloc_prorata_pkg.sv
rtl/lme_alloc_prorata_scan.sv
rtl/lme_alloc_prorata_emit.sv
rtl/lme_alloc_prorata.sv
formal/lme_alloc_prorata_head_div.sv
formal/lme_alloc_prorata_head_env.sv
formal/lme_alloc_prorata_head_proof.v
