# M064: > becomes >= in the walker's sequence bound of lme_mcancel, at default sizes, under
# the rule that an order read from a chain never carries the walked request's own number

# the rule module takes the place of i_rd_seq inside the walker, in both designs
[gold]
read_slang --ignore-assertions --keep-hierarchy --top lme_mcancel rtl/lme_pkg.sv rtl/lme_ram_pkg.sv rtl/lme_sweep.sv rtl/lme_fifo.sv rtl/lme_ram_1r1w.sv rtl/lme_mcancel.sv formal/eqy/M064_rule.sv
hierarchy -top lme_mcancel
cd lme_mcancel
rename i_rd_seq rd_seq_apart
delete -port w:rd_seq_apart
add -input i_rd_seq 64
connect -port u_rule i_seq i_rd_seq
connect -port u_rule o_seq rd_seq_apart
cd
prep -flatten -top lme_mcancel

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py mutate --id M064 --out build/proofs/M064/rtl
read_slang --ignore-assertions --keep-hierarchy --top lme_mcancel rtl/lme_pkg.sv rtl/lme_ram_pkg.sv rtl/lme_sweep.sv rtl/lme_fifo.sv rtl/lme_ram_1r1w.sv build/proofs/M064/rtl/lme_mcancel.sv formal/eqy/M064_rule.sv
hierarchy -top lme_mcancel
cd lme_mcancel
rename i_rd_seq rd_seq_apart
delete -port w:rd_seq_apart
add -input i_rd_seq 64
connect -port u_rule i_seq i_rd_seq
connect -port u_rule o_seq rd_seq_apart
cd
prep -flatten -top lme_mcancel

# named nets in one partition, registers still cut points
[collect *]
group *

[strategy sat]
use sat
depth 1
