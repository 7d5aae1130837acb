+incdir+dv/tb
rtl/lme_pkg.sv
dv/tb/lme_ref_pkg.sv
dv/model_selftest/tb_lme_prorata_model.sv
